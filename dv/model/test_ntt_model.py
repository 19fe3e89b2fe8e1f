import math
import random

import galois
import pytest

import gen_ntt_case
import gen_ntt_fields
import ntt_model as model
from ntt_field import FIELD_BITS, ROOT_LOG, TEST_FIELD_BITS, TEST_TWO_ADICITY, field, find_test_prime, two_adicity


def galois_field(fld):
    # The generator is given so that galois does not factor p - 1.
    return galois.GF(fld.p, primitive_element=fld.generator, verify=False)


def random_vector(fld, size, rng):
    return [rng.randrange(fld.p) for _ in range(size)]


# FIELDS
@pytest.mark.parametrize("bits", TEST_FIELD_BITS)
def test_test_prime_rule(bits):
    p = find_test_prime(bits)
    assert p.bit_length() == bits
    assert two_adicity(p) == TEST_TWO_ADICITY >= ROOT_LOG
    assert galois.is_prime(p)
    k = p >> TEST_TWO_ADICITY
    start = math.isqrt(1 << (2 * (bits - TEST_TWO_ADICITY - 1) + 1)) | 1
    assert all(not galois.is_prime(c * (1 << TEST_TWO_ADICITY) + 1) for c in range(start, k, 2))


def test_bls12_381_field():
    fld = field(255)
    assert fld.p == 0x73EDA753299D7D483339D80809A1D80553BDA402FFFE5BFEFFFFFFFF00000001
    assert two_adicity(fld.p) == 32
    assert fld.generator == 7
    assert fld.container_bits == 320


@pytest.mark.parametrize("bits", FIELD_BITS)
def test_roots_against_galois(bits):
    fld = field(bits)
    gf = galois_field(fld)
    assert not gf(fld.generator).is_square()
    assert int(gf(fld.generator) ** ((fld.p - 1) >> ROOT_LOG)) == fld.roots[ROOT_LOG]
    assert fld.roots[0] == 1
    for k in range(1, ROOT_LOG + 1):
        w = gf(fld.roots[k])
        assert int(w ** (1 << k)) == 1
        assert int(w ** (1 << (k - 1))) == fld.p - 1
        assert fld.roots[k - 1] == fld.roots[k] ** 2 % fld.p


@pytest.mark.parametrize("bits", FIELD_BITS)
def test_inverses_against_galois(bits):
    fld = field(bits)
    gf = galois_field(fld)
    rng = random.Random(bits)
    for a in [1, 2, fld.p - 1] + random_vector(fld, 20, rng):
        assert fld.inv(a) == int(gf(a) ** -1)
    assert fld.sigma_inv == int(gf(fld.sigma) ** -1)
    for k in range(ROOT_LOG + 1):
        assert fld.inv_pow2[k] == int(gf(2) ** -k)
    with pytest.raises(ZeroDivisionError):
        fld.inv(0)


@pytest.mark.parametrize("bits", FIELD_BITS)
def test_sigma_rule(bits):
    fld = field(bits)
    assert fld.sigma >= 3
    assert pow(fld.sigma, 1 << ROOT_LOG, fld.p) != 1
    assert all(pow(c, 1 << ROOT_LOG, fld.p) == 1 for c in range(3, fld.sigma))


@pytest.mark.parametrize("bits", FIELD_BITS)
def test_montgomery_constants(bits):
    fld = field(bits)
    p, big_r = fld.p, 1 << fld.container_bits
    assert fld.container_bits == ((bits + 3 + 63) // 64) * 64
    assert (fld.p_ninv * p + 1) % (1 << 64) == 0
    assert fld.mont_one == big_r % p
    rng = random.Random(bits + 1)
    for _ in range(20):
        a, b = random_vector(fld, 2, rng)
        assert fld.mont_mul(a, b) == a * b * pow(big_r, -1, p) % p
        assert fld.mont_mul(a, fld.mont_r2) == fld.to_mont(a)
        assert fld.from_mont(fld.to_mont(a)) == a
    assert fld.mont_mul(fld.mont_one, 1) == 1


def test_package_is_current():
    assert gen_ntt_fields.render() == (gen_ntt_fields.default_out()).read_text()


@pytest.mark.parametrize("bits", FIELD_BITS)
def test_package_constants(bits):
    fld = field(bits)
    table = fld.constants()
    assert table["field_root_mont"][ROOT_LOG] == fld.to_mont(fld.roots[ROOT_LOG])
    assert fld.mont_mul(table["field_sigma_mont"], table["field_sigma_inv_mont"]) == fld.mont_one
    for k in range(ROOT_LOG + 1):
        assert fld.from_mont(table["field_inv_pow2_mont"][k]) * (1 << k) % fld.p == 1
    text = gen_ntt_fields.render()
    assert f"{bits}: return 256'h{fld.p:x};" in text
    assert f"{bits}: return 64'h{fld.p_ninv:x};" in text


# TRANSFORMS
def test_direct_against_galois_matrix():
    fld = field(64)
    gf = galois_field(fld)
    rng = random.Random(7)
    n, size = 4, 16
    x = random_vector(fld, size, rng)
    w = gf(fld.roots[n])
    matrix = gf([[int(w ** (j * k)) for j in range(size)] for k in range(size)])
    expected = [int(v) for v in matrix @ gf(x)]
    assert model.ntt_direct(fld, x) == expected


@pytest.mark.parametrize("bits", [64, 255])
def test_coset_against_galois_matrix(bits):
    fld = field(bits)
    gf = galois_field(fld)
    rng = random.Random(bits + 8)
    n, size = 3, 8
    x = random_vector(fld, size, rng)
    h = gf(rng.randrange(2, fld.p))
    w = gf(fld.roots[n])
    forward = gf([[int(h ** j * w ** (j * k)) for j in range(size)] for k in range(size)])
    inverse = gf([[int(h ** -j * gf(size) ** -1 * w ** (-j * k)) for k in range(size)] for j in range(size)])
    assert model.ntt_direct(fld, x, False, int(h)) == [int(v) for v in forward @ gf(x)]
    assert model.ntt_direct(fld, x, True, int(h)) == [int(v) for v in inverse @ gf(x)]


@pytest.mark.parametrize("bits", FIELD_BITS)
@pytest.mark.parametrize("n", [1, 2, 3, 5, 8])
def test_direct_against_recursion(bits, n):
    fld = field(bits)
    rng = random.Random(n * 1000 + bits)
    x = random_vector(fld, 1 << n, rng)
    shift = rng.randrange(2, fld.p)
    for inverse in (False, True):
        for h in (1, shift):
            assert model.ntt_direct(fld, x, inverse, h) == model.ntt(fld, x, inverse, h)


def test_direct_against_recursion_largest():
    fld = field(64)
    rng = random.Random(10)
    x = random_vector(fld, 1 << model.DIRECT_LOG_MAX, rng)
    assert model.ntt_direct(fld, x, False, 5) == model.ntt(fld, x, False, 5)
    assert model.ntt_direct(fld, x, True, 5) == model.ntt(fld, x, True, 5)
    with pytest.raises(ValueError):
        model.ntt_direct(fld, x + x)


@pytest.mark.parametrize("bits", FIELD_BITS)
def test_round_trip(bits):
    fld = field(bits)
    rng = random.Random(bits + 2)
    for n in (1, 4, 11):
        x = random_vector(fld, 1 << n, rng)
        shift = rng.randrange(2, fld.p)
        assert model.ntt(fld, model.ntt(fld, x, False, shift), True, shift) == x
    x = random_vector(fld, 64, rng)
    assert model.ntt_direct(fld, model.ntt_direct(fld, x, False, 9), True, 9) == x


def test_special_inputs():
    fld = field(96)
    p = fld.p
    assert model.ntt(fld, [0] * 8) == [0] * 8
    assert model.ntt(fld, [1] + [0] * 7) == [1] * 8
    assert model.ntt(fld, [p - 1] * 4) == [p - 4, 0, 0, 0]
    # n = 1 inverse, the case that needs the unswapped i = 0 butterfly
    assert model.ntt(fld, [3, 5], inverse=True) == [4, p - 1]
    assert model.transform_stages(fld, [3, 5], inverse=True) == [8, p - 2]


@pytest.mark.parametrize("bits", [64, 255])
def test_stage_transform(bits):
    fld = field(bits)
    rng = random.Random(bits + 3)
    for n in range(1, 9):
        x = random_vector(fld, 1 << n, rng)
        for inverse in (False, True):
            assert model.transform_stages(fld, x, inverse) == model.transform(fld, x, inverse)


def test_stage_twiddles():
    fld = field(128)
    for stage in range(8):
        table = model.stage_twiddles(fld, stage)
        assert len(table) == 1 << stage
        w = fld.roots[stage + 1]
        assert table == [pow(w, i, fld.p) for i in range(1 << stage)]
        for i in range(1, 1 << stage):
            assert pow(w, -i, fld.p) == (-table[(1 << stage) - i]) % fld.p


def test_representation_is_kept():
    fld = field(64)
    rng = random.Random(11)
    x = random_vector(fld, 32, rng)
    mont = [fld.to_mont(v) for v in x]
    result = model.run_job(fld, mont, 5, inverse=True, coset=True, shift=3, sub_log_max=4).dst
    assert result == [fld.to_mont(v) for v in model.ntt(fld, x, True, 3)]


# FACTOR TABLES
@pytest.mark.parametrize("bits", [64, 255])
def test_factor_tables(bits):
    fld = field(bits)
    p = fld.p
    rng = random.Random(bits + 4)
    for log_max, n in ((24, 24), (24, 13), (12, 7)):
        shift = rng.randrange(2, p)
        tables = model.factor_tables(fld, log_max, n, shift)
        assert all(len(t) == 256 for base in tables.values() for t in base)
        for e in [0, 1, 255, 256, (1 << log_max) - 1] + [rng.randrange(1 << log_max) for _ in range(20)]:
            assert model.factor(fld, tables["w"], e) == pow(fld.roots[log_max], e, p)
            if e < 1 << n:
                assert model.factor(fld, tables["h"], e) == pow(shift, e, p)
                assert model.factor(fld, tables["h_inv"], e) == fld.inv_pow2[n] * pow(shift, -e, p) % p
        w_n = fld.roots[n]
        for e in [0, 1, (1 << n) - 1, rng.randrange(1 << n)]:
            assert model.factor(fld, tables["w"], model.w_exponent(e, n, log_max, False)) == pow(w_n, e, p)
            assert model.factor(fld, tables["w"], model.w_exponent(e, n, log_max, True)) == pow(w_n, -e, p)


def test_digits():
    assert model.digits(0x123456) == [0x56, 0x34, 0x12]
    with pytest.raises(ValueError):
        model.digits(1 << 24)


# CHECKSUMS
@pytest.mark.parametrize("bits", FIELD_BITS)
def test_checksum_identity(bits):
    fld = field(bits)
    p = fld.p
    rng = random.Random(bits + 5)
    for n in (1, 3, 6):
        size = 1 << n
        for inverse in (False, True):
            s, v = model.checksum_weights(fld, size, inverse)
            assert s[size - 1] == 1 and s[0] == pow(fld.sigma, size - 1, p)
            w = model.root(fld, n, inverse)
            closed = [(pow(fld.sigma, size, p) - 1) * fld.inv(fld.sigma - pow(w, j, p)) % p for j in range(size)]
            assert v == closed
            assert all(v)
            x = random_vector(fld, size, rng)
            y = model.transform(fld, x, inverse)
            assert model.weighted_sum(fld, s, y) == model.weighted_sum(fld, v, x)
            y[rng.randrange(size)] += 1
            assert model.weighted_sum(fld, s, y) != model.weighted_sum(fld, v, x)


# PASS PLAN
def test_plan_shapes():
    plan = model.pass_plan(13, 7, inverse=False, coset=True)
    assert [(q.name, q.reads, q.writes) for q in plan] == [
        ("A", "src", "dst"), ("B", "dst", "scratch"), ("C", "scratch", "dst"),
        ("D", "dst", "scratch"), ("E", "scratch", "dst")]
    assert [(q.rows, q.row_size) for q in plan] == [(128, 64), (64, 128), (64, 128), (128, 64), (128, 64)]
    assert [(q.scale_point, q.base) for q in plan] == [
        (None, None), ("input", "h"), (None, None), ("input", "w"), (None, None)]
    inverse = model.pass_plan(13, 7, inverse=True, coset=False)
    assert [(q.scale_point, q.base) for q in inverse] == [
        (None, None), ("output", "w"), (None, None), ("output", "h_inv"), (None, None)]
    assert [(q.scale_point, q.base) for q in model.pass_plan(7, 7)] == [(None, None)]
    assert [(q.scale_point, q.base) for q in model.pass_plan(7, 7, inverse=True)] == [("output", "h_inv")]
    for bad in (0, 15):
        with pytest.raises(ValueError):
            model.pass_plan(bad, 7)


@pytest.mark.parametrize("n,sub_log_max", [(7, 6), (12, 6), (13, 7), (24, 12)])
def test_plan_exponent_ranges(n, sub_log_max):
    log_max = 2 * sub_log_max
    rows, cols = model.split(n)
    rng = random.Random(n)
    for inverse in (False, True):
        for q in model.pass_plan(n, sub_log_max, inverse, coset=True):
            if q.exponent is None:
                continue
            limit = 1 << (log_max if q.base == "w" else n)
            corners = [(0, 0), (q.rows - 1, q.row_size - 1), (q.rows - 1, 0), (0, q.row_size - 1)]
            for row, element in corners + [(rng.randrange(q.rows), rng.randrange(q.row_size)) for _ in range(50)]:
                assert 0 <= q.exponent(row, element) < limit
    forward = model.pass_plan(n, sub_log_max, False, True)
    assert forward[1].exponent(3, 2) == cols * 2 + 3
    assert forward[3].exponent(3, 2) == model.w_exponent(6, n, log_max, False)
    inverse = model.pass_plan(n, sub_log_max, True, True)
    assert inverse[1].exponent(3, 2) == model.w_exponent(6, n, log_max, True)
    assert inverse[3].exponent(3, 2) == 3 + rows * 2


def check_job(fld, n, sub_log_max, batch, inverse, coset, rng):
    size = 1 << n
    shift = rng.randrange(2, fld.p) if coset else 1
    src = random_vector(fld, batch * size, rng)
    result = model.run_job(fld, src, n, batch, inverse, coset, shift, fld.inv(shift), sub_log_max)
    rows, cols = model.split(n)
    for b in range(batch):
        poly = src[b * size:(b + 1) * size]
        if n <= model.DIRECT_LOG_MAX:
            expected = model.ntt_direct(fld, poly, inverse, shift)
        else:
            expected = model.ntt(fld, poly, inverse, shift)
        assert result.dst[b * size:(b + 1) * size] == expected
        if n > sub_log_max:
            # pass D leaves the result in scratch as an R x C matrix
            scratch = result.scratch[b * size:(b + 1) * size]
            assert scratch == [expected[k1 + rows * k2] for k1 in range(rows) for k2 in range(cols)]
    for record in result.passes:
        assert record.input_total == record.output_total
    return result


@pytest.mark.parametrize("n,sub_log_max", [(7, 6), (8, 6), (9, 6), (13, 7)])
@pytest.mark.parametrize("inverse", [False, True])
@pytest.mark.parametrize("coset", [False, True])
def test_six_step(n, sub_log_max, inverse, coset):
    rng = random.Random(n * 4 + inverse * 2 + coset)
    result = check_job(field(64), n, sub_log_max, 1, inverse, coset, rng)
    assert [record.name for record in result.passes] == list("ABCDE")


@pytest.mark.parametrize("bits", FIELD_BITS)
@pytest.mark.parametrize("n,sub_log_max,batch", [(7, 6, 4), (6, 6, 3), (1, 6, 5), (12, 6, 1), (4, 3, 4)])
def test_batches_and_limits(bits, n, sub_log_max, batch):
    rng = random.Random(bits + n + batch)
    for inverse in (False, True):
        check_job(field(bits), n, sub_log_max, batch, inverse, True, rng)


def dft(fld, x, w):
    return [sum(v * pow(w, j * k, fld.p) for j, v in enumerate(x)) % fld.p for k in range(len(x))]


@pytest.mark.parametrize("n,sub_log_max,batch", [(7, 6, 2), (8, 6, 1)])
@pytest.mark.parametrize("inverse", [False, True])
def test_pass_buffers(n, sub_log_max, batch, inverse):
    fld = field(96)
    p = fld.p
    rng = random.Random(n * 10 + inverse)
    size = 1 << n
    rows, cols = model.split(n)
    shift = rng.randrange(2, p)
    shift_inv = fld.inv(shift)
    src = random_vector(fld, batch * size, rng)
    buffers = {"src": list(src), "dst": random_vector(fld, batch * size, rng),
               "scratch": random_vector(fld, batch * size, rng)}
    tables = model.factor_tables(fld, 2 * sub_log_max, n, shift, shift_inv)
    plan = model.pass_plan(n, sub_log_max, inverse, coset=True)

    # sub-transform roots, inverse output scaling
    sign = -1 if inverse else 1
    w_n = pow(fld.roots[n], sign, p)
    w_r, w_c = pow(w_n, cols, p), pow(w_n, rows, p)
    scale = [pow(shift_inv, k, p) * pow(2, -n, p) % p for k in range(size)]

    for number, plan_pass in enumerate(plan):
        before = {name: list(values) for name, values in buffers.items()}
        model.run_pass(fld, plan_pass, buffers, size, batch, tables)
        assert buffers["src"] == src
        assert buffers[plan_pass.reads] == before[plan_pass.reads]
        for b in range(batch):
            got = buffers[plan_pass.writes][b * size:(b + 1) * size]
            x = before[plan_pass.reads][b * size:(b + 1) * size]
            if number in (0, 4):
                # R x C to C x R
                want = [x[cols * j1 + j2] for j2 in range(cols) for j1 in range(rows)]
            elif number == 2:
                want = [x[rows * j2 + k1] for k1 in range(rows) for j2 in range(cols)]
            elif number == 1 and not inverse:
                want = []
                for j2 in range(cols):
                    column = [x[rows * j2 + j1] * pow(shift, cols * j1 + j2, p) % p for j1 in range(rows)]
                    want += dft(fld, column, w_r)
            elif number == 1:
                want = []
                for j2 in range(cols):
                    column = dft(fld, x[rows * j2:rows * (j2 + 1)], w_r)
                    want += [v * pow(w_n, j2 * k1, p) % p for k1, v in enumerate(column)]
            elif not inverse:
                want = []
                for k1 in range(rows):
                    want += dft(fld, [x[cols * k1 + j2] * pow(w_n, j2 * k1, p) % p for j2 in range(cols)], w_c)
            else:
                want = []
                for k1 in range(rows):
                    row = dft(fld, x[cols * k1:cols * (k1 + 1)], w_c)
                    want += [v * scale[k1 + rows * k2] % p for k2, v in enumerate(row)]
            assert got == want, f"pass {plan_pass.name}, polynomial {b}"

    for b in range(batch):
        poly = src[b * size:(b + 1) * size]
        assert buffers["dst"][b * size:(b + 1) * size] == model.ntt_direct(fld, poly, inverse, shift)


def test_single_pass_leaves_scratch():
    fld = field(64)
    rng = random.Random(12)
    src = random_vector(fld, 64, rng)
    scratch = random_vector(fld, 64, rng)
    result = model.run_job(fld, src, 6, sub_log_max=6, scratch=scratch)
    assert result.scratch == scratch
    assert [record.name for record in result.passes] == ["single"]


def test_job_limits():
    fld = field(64)
    with pytest.raises(ValueError):
        model.run_job(fld, [0] * 256, 6, batch=4, sub_log_max=3)
    with pytest.raises(ValueError):
        model.run_job(fld, [0] * 10, 3, batch=1)


# READ AND WRITE ORDER
@pytest.mark.parametrize("n,sub_log_max,batch", [(13, 7, 2), (7, 6, 1), (4, 3, 4), (5, 3, 2)])
def test_transpose_order(n, sub_log_max, batch):
    size = 1 << n
    for q in model.pass_plan(n, sub_log_max):
        reads = list(model.read_order(q, n, batch))
        writes = list(model.write_order(q, n, batch))
        assert sorted(reads) == list(range(batch * size))
        assert sorted(writes) == list(range(batch * size))
        if q.kind != "transpose":
            assert reads == writes
            continue
        # the element read at position t of a tile is written at position t of its transpose
        height, width = model.tile_shape(q.rows, q.row_size)
        tile = height * width
        src = list(range(batch * size))
        expected = []
        for b in range(batch):
            expected += model.transpose(src[b * size:(b + 1) * size], q.rows, q.row_size)
        for start in range(0, batch * size, tile):
            block = reads[start:start + tile]
            written = [block[i * width + c] for c in range(width) for i in range(height)]
            for target, value in zip(writes[start:start + tile], written):
                assert expected[target] == value


def test_first_bad_in_tile_order():
    plan = model.pass_plan(13, 7)
    # elements 16 and 960 lie in the second and the first tile of pass A
    assert model.first_bad(plan[0], 13, 1, [16, 960]) == 960
    assert model.first_bad(plan[0], 13, 1, [16, 5000]) == 16
    assert model.first_bad(plan[1], 13, 1, [16, 960]) == 16
    assert model.first_bad(model.pass_plan(6, 6)[0], 6, 2, [100, 70]) == 70
    assert model.first_bad(plan[0], 13, 1, []) is None


def test_sweep_runs():
    abort = {"kind": "abort", "event": "written", "pass": 0, "delay": 4}
    phases = [{"jobs": [{"n": 5}]},
              {"sweep": {"count": 3, "step": 2}, "jobs": [{"n": 7, "actions": [abort], "name": "swept"}]}]
    runs = gen_ntt_case.expand_sweeps(phases)
    assert len(runs) == 4 and runs[0] is phases[0]
    assert [run["jobs"][0]["actions"][0]["delay"] for run in runs[1:]] == [4, 6, 8]
    assert [run["jobs"][0]["name"] for run in runs[1:]] == ["swept, run 0", "swept, run 1", "swept, run 2"]
    assert all("sweep" not in run for run in runs) and abort["delay"] == 4
