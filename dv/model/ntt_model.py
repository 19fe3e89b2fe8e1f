"""Reference model of the NTT engine: transforms, the pass plan and the checksums."""

import pathlib
import sys
from dataclasses import dataclass, field as dataclass_field

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from ntt_field import field  # noqa: E402,F401

DIRECT_LOG_MAX = 10
DIGIT_BITS = 8
DIGITS = 3


def log2_exact(size):
    n = size.bit_length() - 1
    if size < 1 or size != 1 << n:
        raise ValueError(f"size {size} is not a power of two")
    return n


def root(fld, n, inverse=False):
    """w_N for N = 2^n, the root that the engine's tables use."""
    w = fld.roots[n]
    return fld.inv(w) if inverse else w


# TRANSFORMS BY THE DEFINITION
def ntt_direct(fld, x, inverse=False, shift=1):
    """Forward or inverse NTT by the sums of the definition, natural order."""
    p = fld.p
    size = len(x)
    n = log2_exact(size)
    if n > DIRECT_LOG_MAX:
        raise ValueError(f"direct transform limited to 2^{DIRECT_LOG_MAX} points")
    w = root(fld, n, inverse)
    powers = [1] * size
    for e in range(1, size):
        powers[e] = powers[e - 1] * w % p
    if not inverse:
        xs = [x[j] * pow(shift, j, p) % p for j in range(size)]
        return [sum(xs[j] * powers[j * k % size] for j in range(size)) % p for k in range(size)]
    shift_inv = fld.inv(shift)
    scale = fld.inv_pow2[n]
    out = []
    for j in range(size):
        total = sum(x[k] * powers[j * k % size] for k in range(size)) % p
        out.append(total * scale % p * pow(shift_inv, j, p) % p)
    return out


# TRANSFORMS BY RECURSION
def _radix2(x, w, p):
    size = len(x)
    if size == 1:
        return list(x)
    half = size // 2
    w2 = w * w % p
    even = _radix2(x[0::2], w2, p)
    odd = _radix2(x[1::2], w2, p)
    out = [0] * size
    factor = 1
    for k in range(half):
        t = odd[k] * factor % p
        out[k] = (even[k] + t) % p
        out[k + half] = (even[k] - t) % p
        factor = factor * w % p
    return out


def transform(fld, x, inverse=False):
    """Unnormalized transform y_k = sum_j x_j w^(+-jk), by radix-2 decimation in time."""
    n = log2_exact(len(x))
    return _radix2([v % fld.p for v in x], root(fld, n, inverse), fld.p)


def ntt(fld, x, inverse=False, shift=1):
    """Forward or inverse NTT of any power-of-two size, natural order."""
    p = fld.p
    size = len(x)
    n = log2_exact(size)
    if not inverse:
        factor, xs = 1, []
        for v in x:
            xs.append(v * factor % p)
            factor = factor * shift % p
        return transform(fld, xs)
    y = transform(fld, x, inverse=True)
    factor, shift_inv = fld.inv_pow2[n], fld.inv(shift)
    out = []
    for v in y:
        out.append(v * factor % p)
        factor = factor * shift_inv % p
    return out


# FACTOR TABLES
def digits(exponent):
    """Three 8-bit digits of an exponent below 2^24, lowest first."""
    if not 0 <= exponent < 1 << (DIGIT_BITS * DIGITS):
        raise ValueError(f"exponent {exponent} out of range")
    mask = (1 << DIGIT_BITS) - 1
    return [exponent >> (DIGIT_BITS * i) & mask for i in range(DIGITS)]


def digit_tables(fld, base, low_scale=1):
    """T_i[d] = base^(d * 256^i), with T_0 multiplied by low_scale."""
    p = fld.p
    tables = []
    step = base % p
    for i in range(DIGITS):
        entry = low_scale % p if i == 0 else 1
        table = []
        for _ in range(1 << DIGIT_BITS):
            table.append(entry)
            entry = entry * step % p
        tables.append(table)
        step = pow(step, 1 << DIGIT_BITS, p)
    return tables


def factor_tables(fld, log_max, n, shift=1, shift_inv=None):
    """The nine factor tables: w in base W = ROOT[LOG_MAX], h, and h^-1 with 2^-n folded in."""
    if shift_inv is None:
        shift_inv = fld.inv(shift)
    return {
        "w": digit_tables(fld, fld.roots[log_max]),
        "h": digit_tables(fld, shift),
        "h_inv": digit_tables(fld, shift_inv, fld.inv_pow2[n]),
    }


def factor(fld, tables, exponent):
    t0, t1, t2 = tables
    d0, d1, d2 = digits(exponent)
    return t0[d0] * t1[d1] % fld.p * t2[d2] % fld.p


def w_exponent(e, n, log_max, inverse):
    """Exponent of w_N^(+-e) in the base W = ROOT[LOG_MAX]."""
    modulus = 1 << log_max
    value = e * (1 << (log_max - n)) % modulus
    return (-value) % modulus if inverse else value


# STAGE TWIDDLES
def stage_twiddles(fld, stage):
    """Table of the stage with span 2^stage: w_(2^(stage+1))^i for i < 2^stage."""
    w = fld.roots[stage + 1]
    table = [1]
    for _ in range((1 << stage) - 1):
        table.append(table[-1] * w % fld.p)
    return table


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


def transform_stages(fld, x, inverse=False):
    """Unnormalized transform by decimation-in-frequency stages that read only the stage tables.

    The inverse takes w^(-i) = -w^(2^d - i) for 0 < i < 2^d by swapping the
    subtraction operands. At i = 0 the factor is 1 in both directions.
    """
    p = fld.p
    n = log2_exact(len(x))
    data = [v % p for v in x]
    for stage in range(n - 1, -1, -1):
        span = 1 << stage
        table = stage_twiddles(fld, stage)
        for start in range(0, len(data), 2 * span):
            for i in range(span):
                a, b = data[start + i], data[start + i + span]
                data[start + i] = (a + b) % p
                if inverse and i:
                    data[start + i + span] = (b - a) * table[span - i] % p
                else:
                    data[start + i + span] = (a - b) * table[i] % p
    return [data[bit_reverse(k, n)] for k in range(len(data))]


# CHECKSUM WEIGHTS
def checksum_weights(fld, size, inverse=False):
    """Output weights s_k = sigma^(M-1-k) and input weights v = T s for rows of `size`."""
    p = fld.p
    s = [0] * size
    value = 1
    for k in range(size - 1, -1, -1):
        s[k] = value
        value = value * fld.sigma % p
    return s, transform(fld, s, inverse)


def weighted_sum(fld, weights, values):
    return sum(a * b for a, b in zip(weights, values)) % fld.p


# PASS PLAN
@dataclass
class Pass:
    name: str
    reads: str
    writes: str
    kind: str  # transform or transpose
    rows: int  # rows per polynomial, the source matrix rows for a transpose
    row_size: int  # elements per row, the source matrix columns for a transpose
    inverse: bool = False
    scale_point: str = None  # input, output or None
    base: str = None  # w, h or h_inv
    exponent: object = None  # exponent(row, element) in the base


@dataclass
class PassRecord:
    name: str
    input_total: int = None  # checksum input side, or element sum read
    output_total: int = None  # checksum output side, or element sum written


@dataclass
class JobResult:
    dst: list
    scratch: list
    passes: list = dataclass_field(default_factory=list)


def split(n):
    """R = 2^ceil(n/2) and C = 2^floor(n/2)."""
    return 1 << ((n + 1) // 2), 1 << (n // 2)


def pass_plan(n, sub_log_max, inverse=False, coset=False):
    log_max = 2 * sub_log_max
    if not 1 <= n <= log_max:
        raise ValueError(f"log size {n} out of range")

    if n <= sub_log_max:
        if inverse:
            return [Pass("single", "src", "dst", "transform", 1, 1 << n, True, "output", "h_inv", lambda r, j: j)]
        if coset:
            return [Pass("single", "src", "dst", "transform", 1, 1 << n, False, "input", "h", lambda r, j: j)]
        return [Pass("single", "src", "dst", "transform", 1, 1 << n)]

    rows, cols = split(n)
    if inverse:
        pass_b = Pass("B", "dst", "scratch", "transform", cols, rows, True, "output", "w",
                      lambda j2, k1: w_exponent(j2 * k1, n, log_max, True))
        pass_d = Pass("D", "dst", "scratch", "transform", rows, cols, True, "output", "h_inv",
                      lambda k1, k2: k1 + rows * k2)
    else:
        if coset:
            pass_b = Pass("B", "dst", "scratch", "transform", cols, rows, False, "input", "h",
                          lambda j2, j1: cols * j1 + j2)
        else:
            pass_b = Pass("B", "dst", "scratch", "transform", cols, rows)
        pass_d = Pass("D", "dst", "scratch", "transform", rows, cols, False, "input", "w",
                      lambda k1, j2: w_exponent(j2 * k1, n, log_max, False))
    return [
        Pass("A", "src", "dst", "transpose", rows, cols),
        pass_b,
        Pass("C", "scratch", "dst", "transpose", cols, rows),
        pass_d,
        Pass("E", "scratch", "dst", "transpose", rows, cols),
    ]


def transpose(block, rows, cols):
    """rows x cols row-major to cols x rows row-major."""
    return [block[i * cols + j] for j in range(cols) for i in range(rows)]


def run_pass(fld, plan_pass, buffers, size, batch, tables):
    p = fld.p
    source = buffers[plan_pass.reads]
    target = buffers[plan_pass.writes]
    record = PassRecord(plan_pass.name, 0, 0)

    if plan_pass.kind == "transpose":
        # element sums are FIELD_BITS wide and wrap, they are not reduced mod p
        for b in range(batch):
            block = source[b * size:(b + 1) * size]
            target[b * size:(b + 1) * size] = transpose(block, plan_pass.rows, plan_pass.row_size)
            record.input_total = (record.input_total + sum(block)) % (1 << fld.bits)
        record.output_total = record.input_total
        return record

    width = plan_pass.row_size
    out_weights, in_weights = checksum_weights(fld, width, plan_pass.inverse)
    base = tables[plan_pass.base] if plan_pass.base else None
    for b in range(batch):
        for row in range(plan_pass.rows):
            offset = b * size + row * width
            x = source[offset:offset + width]
            if plan_pass.scale_point == "input":
                x = [v * factor(fld, base, plan_pass.exponent(row, j)) % p for j, v in enumerate(x)]
            y = transform(fld, x, plan_pass.inverse)
            record.input_total = (record.input_total + weighted_sum(fld, in_weights, x)) % p
            record.output_total = (record.output_total + weighted_sum(fld, out_weights, y)) % p
            if plan_pass.scale_point == "output":
                y = [v * factor(fld, base, plan_pass.exponent(row, k)) % p for k, v in enumerate(y)]
            target[offset:offset + width] = y
    return record


def run_job(fld, src, n, batch=1, inverse=False, coset=False, shift=1, shift_inv=None,
            sub_log_max=12, dst=None, scratch=None):
    """The job as the engine runs it, pass by pass, with dst and scratch as memory holds them after it."""
    size = 1 << n
    if len(src) != batch * size:
        raise ValueError("src holds batch * 2^n elements")
    if batch * size > 1 << (2 * sub_log_max):
        raise ValueError("batch out of range")
    if not coset:
        shift, shift_inv = 1, 1
    buffers = {
        "src": list(src),
        "dst": list(dst) if dst is not None else [0] * len(src),
        "scratch": list(scratch) if scratch is not None else [0] * len(src),
    }
    tables = factor_tables(fld, 2 * sub_log_max, n, shift, shift_inv)
    result = JobResult(buffers["dst"], buffers["scratch"])
    for plan_pass in pass_plan(n, sub_log_max, inverse, coset):
        result.passes.append(run_pass(fld, plan_pass, buffers, size, batch, tables))
    if buffers["src"] != list(src):
        raise AssertionError("a pass wrote src")
    return result


# READ AND WRITE ORDER
TILE_SIDE = 16


def tile_shape(rows, cols):
    return min(TILE_SIDE, rows), min(TILE_SIDE, cols)


def read_order(plan_pass, n, batch):
    """Source indices of a pass in the order it reads them."""
    size = 1 << n
    if plan_pass.kind == "transform":
        yield from range(batch * size)
        return
    rows, cols = plan_pass.rows, plan_pass.row_size
    height, width = tile_shape(rows, cols)
    for b in range(batch):
        for tile_row in range(rows // height):
            for tile_col in range(cols // width):
                for i in range(height):
                    for c in range(width):
                        yield b * size + (tile_row * height + i) * cols + tile_col * width + c


def write_order(plan_pass, n, batch):
    """Target indices of a pass in the order it writes them."""
    size = 1 << n
    if plan_pass.kind == "transform":
        yield from range(batch * size)
        return
    rows, cols = plan_pass.rows, plan_pass.row_size
    height, width = tile_shape(rows, cols)
    for b in range(batch):
        for tile_row in range(rows // height):
            for tile_col in range(cols // width):
                for c in range(width):
                    for i in range(height):
                        yield b * size + (tile_col * width + c) * rows + tile_row * height + i


def first_bad(plan_pass, n, batch, bad):
    """The index that the engine reports for a set of bad source indices, or None."""
    bad = set(bad)
    if not bad:
        return None
    return next(index for index in read_order(plan_pass, n, batch) if index in bad)
