import random

import galois
import pytest

from gen_case import CaseWriter, array_offset, expand_sweeps, make_points, make_scalars, mapped_range, unmapped_ranges
from msm_model import BLS12_381_COFACTOR, Engine

TOYS = ("TOY64", "TOY96", "TOY128")


@pytest.mark.parametrize("name", TOYS + ("BLS12_381",))
def test_inverse_against_galois(name):
    eng = Engine(name, 13)
    # A primitive element is given so that galois does not factor p - 1.
    field = galois.GF(eng.p, primitive_element=2, verify=False)
    rng = random.Random(1)
    for _ in range(20):
        a = rng.randrange(1, eng.p)
        assert eng.inv(a) == int(field(a) ** -1)
        assert eng.inv(a) * a % eng.p == 1


@pytest.mark.parametrize("name", TOYS)
def test_toy_curve_prime_order(name):
    eng = Engine(name, 13)
    rng = random.Random(2)
    for _ in range(4):
        point = eng.random_point(rng)
        assert eng.on_curve(point)
        assert eng.mul(eng.r, point) is None
        assert eng.mul(eng.r - 1, point) == eng.neg(point)


def test_bls_points_in_subgroup():
    eng = Engine("BLS12_381", 13)
    rng = random.Random(3)
    assert (eng.p + 1 - (-0xD201000000010000 + 1)) == BLS12_381_COFACTOR * eng.r
    for point in eng.random_points(3, rng):
        assert eng.on_curve(point)
        assert eng.mul(eng.r, point) is None


def test_montgomery_round_trip():
    eng = Engine("TOY64", 13)
    rng = random.Random(4)
    for _ in range(50):
        a, b = rng.randrange(eng.p), rng.randrange(eng.p)
        assert eng.from_mont(eng.to_mont(a)) == a
        assert eng.mont_mul(eng.to_mont(a), eng.to_mont(b)) == eng.to_mont(a * b % eng.p)


@pytest.mark.parametrize("name,bits", [("TOY64", 8), ("TOY64", 13), ("TOY96", 10), ("BLS12_381", 13), ("BLS12_381", 16)])
def test_digits_recompose(name, bits):
    eng = Engine(name, bits)
    rng = random.Random(5)
    specials = [0, 1, eng.r - 1, eng.r - 2, (1 << (eng.sb - 1)), (1 << bits) - 1]
    for k in specials + [rng.randrange(eng.r) for _ in range(200)]:
        ds = eng.digits(k)
        assert len(ds) == eng.nw
        assert sum(d << (bits * w) for w, d in enumerate(ds)) == k
        assert all(-(1 << (bits - 1)) < d <= (1 << (bits - 1)) for d in ds)


def test_group_law():
    eng = Engine("TOY64", 13)
    rng = random.Random(6)
    p1, p2 = eng.random_point(rng), eng.random_point(rng)
    assert eng.add(p1, eng.neg(p1)) is None
    assert eng.add(p1, p1) == eng.mul(2, p1)
    assert eng.add(eng.add(p1, p2), p2) == eng.add(p1, eng.mul(2, p2))
    assert eng.mul(5, p1) == eng.add(eng.mul(3, p1), eng.mul(2, p1))


@pytest.mark.parametrize("name,bits,first,count", [
    ("TOY64", 8, 0, 0), ("TOY64", 13, 0, 0), ("TOY64", 13, 1, 2), ("TOY96", 10, 3, 0), ("BLS12_381", 13, 18, 2)])
def test_bucket_method_against_plain(name, bits, first, count):
    eng = Engine(name, bits)
    rng = random.Random(7)
    n = 12
    points = eng.random_points(n, rng)
    scalars = [rng.randrange(eng.r) for _ in range(n)]
    points[3] = None
    scalars[4] = eng.r - 1
    scalars[5] = 0
    result, passes = eng.job_result(scalars, points, first, count)
    ranged = [eng.range_scalar(k, first, count) for k in scalars]
    live = [(k, pt) for k, pt in zip(ranged, points) if pt is not None]
    assert result == eng.msm_plain([k for k, _ in live], [pt for _, pt in live])
    if first == 0 and count == 0:
        assert result == eng.msm_plain([k for k, _ in zip(scalars, points) if _], [pt for pt in points if pt])
    assert len(passes) == (count or eng.nw - first)


def test_descriptor_checks():
    eng = Engine("TOY64", 13)
    assert eng.check_desc(1 << 24, 0, 0, 0, 0, 0, 0) is None
    assert eng.check_desc((1 << 24) + 1, 0, 0, 1, 0, 0, 0) == 0x8
    assert eng.check_desc(1, 0, 0, 0x100, 0, 0, 0) == 0x9
    assert eng.check_desc(1, eng.nw, 0, 0, 0, 0, 0) == 0xA
    assert eng.check_desc(1, 1, eng.nw, 0, 0, 0, 0) == 0xA
    assert eng.check_desc(1, 0, 0, 0, 0, 1, 0) == 0xB


def test_element_checks():
    eng = Engine("TOY64", 13)
    rng = random.Random(8)
    x, y = eng.random_point(rng)
    xc, yc = eng.to_mont(x), eng.to_mont(y)
    assert eng.check_element(xc, yc, 0, 5, False) is None
    assert eng.check_element(1 << (eng.cb - 2), 0, 0, 5, False) is None
    assert eng.check_element(xc, yc, 0, eng.r, False) == 0x5
    assert eng.check_element(xc | 1 << (eng.cb - 1), yc, 0, 5, False) == 0x2
    assert eng.check_element(eng.p, yc, 0, 5, False) == 0x3
    assert eng.check_element(xc, yc ^ 1, 0, 5, False) == 0x6
    assert eng.check_element(xc, yc, 0, eng.r, True) == 0x1


def test_array_placement():
    assert array_offset(0xE00, 96) == 0xE00
    assert array_offset("page_end", 96) == 0xE00
    assert array_offset("page_end", 32) == 0xE00
    assert array_offset("page_end", 16 * 96) == 0xA00
    assert array_offset("page_end", 33 * 96) == 0x200
    assert array_offset("page_end", 64 * 96) == 0x800
    assert array_offset("page_end", 0) == 0


def test_unmapped_memory():
    region = 0x2_0000_0000
    assert mapped_range(region + 0xE00, 96, region, "exact") == (region + 0xE00, region + 0xE60)
    assert mapped_range(region + 0xE00, 96, region, "page") == (region + 0xE00, region + 0x1000)
    assert mapped_range(region + 0xE00, 96, region, "region") == (region, region + 0x0100_0000)
    mapped = [(0x3000, 0x3060), (0x1000, 0x2000), (0x1800, 0x2400), (0x5000, 0x5000)]
    gaps = unmapped_ranges(mapped)
    assert gaps == [(0, 0x1000), (0x2400, 0x3000), (0x3060, (1 << 64) - 1)]
    for lo, hi in mapped[:3]:
        assert not any(glo < hi and lo < ghi for glo, ghi in gaps)


def test_pool_points_and_few_scalars():
    eng = Engine("TOY64", 8)
    rng = random.Random(9)
    points = make_points({"pool": 3}, 200, eng, rng)
    xs = {pt[0] for pt in points}
    assert len(xs) <= 3 and all(eng.on_curve(pt) for pt in points)
    assert len(set(points)) > len(xs)
    scalars = make_scalars({"few": 4}, 200, eng, rng)
    assert len(set(scalars)) <= 4 and all(k < eng.r for k in scalars)


def test_sweep_runs():
    abort = {"do": "abort", "event": "accum", "delay": 5}
    phases = [{"jobs": [{"count": 4}]},
              {"sweep": {"count": 3, "step": 2}, "actions": [abort], "jobs": [{"count": 48}, {"count": 2}]}]
    runs = expand_sweeps(phases)
    assert len(runs) == 4 and runs[0] is phases[0]
    assert [run["actions"][0]["delay"] for run in runs[1:]] == [5, 7, 9]
    assert all("sweep" not in run for run in runs)
    assert "sweep_of" not in runs[1]["jobs"][0]
    assert [job["sweep_of"] for run in runs[2:] for job in run["jobs"]] == [1, 2, 1, 2]

    case = {"build": {"curve": "TOY64", "window_bits": 8, "batch_max": 16}, "phases": phases}
    writer = CaseWriter(case)
    writer.summary = []
    writer.write()
    assert writer.regions == [0, 1, 2, 1, 2, 1, 2]
    assert writer.elements[5] == writer.elements[1] and writer.elements[6] == writer.elements[2]
    assert sum(line.startswith("beat ") for line in writer.lines) == (writer.eng.pb + 1) * (4 + 48 + 2)
