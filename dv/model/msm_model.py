import functools
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from curves import curve_by_name, sqrt_mod  # noqa: E402

BEAT_BYTES = 32
SCALAR_BYTES = 32
DESC_BYTES = 64
RECORD_BYTES = 128
MAX_COUNT = 1 << 24
ARRAY_ALIGN = 512

# JOB STATUS
ST_OK = 0
ST_BAD_INPUT = 1
ST_BAD_DESC = 2
ST_DESC_ERROR = 3
ST_ABORTED = 4
ST_PERM_FAULT = 5

# REASONS
RSN_NONE = 0x0
RSN_BUS_ERROR = 0x1
RSN_ENCODING = 0x2
RSN_X_RANGE = 0x3
RSN_Y_RANGE = 0x4
RSN_SCALAR_RANGE = 0x5
RSN_OFF_CURVE = 0x6
RSN_DESC_COUNT = 0x8
RSN_DESC_ALIGN = 0x9
RSN_DESC_WINDOW = 0xA
RSN_DESC_RSVD = 0xB

# BLS12-381 G1 cofactor, (p + 1 - t) / r with t = x + 1 for x = -0xd201000000010000
BLS12_381_COFACTOR = 0x396C8C005555E1568C00AAAB0000AAAB


@functools.lru_cache(maxsize=None)
def _curve(name):
    return curve_by_name(name)


class Engine:
    """Field, group law and engine parameters for one build."""

    def __init__(self, curve_name, window_bits, batch_max=256):
        self.curve = _curve(curve_name)
        self.name = curve_name
        self.p = self.curve.p
        self.r = self.curve.r
        self.b = self.curve.b
        self.fe = self.curve.field_bits
        self.sb = self.curve.scalar_bits
        self.cb = self.curve.container_bits
        self.mont_r = 1 << self.cb
        self.mont_r_inv = pow(self.mont_r, -1, self.p)
        self.pb = (2 * self.cb + 255) // 256
        self.c = window_bits
        self.nw = self.sb // window_bits + 1
        self.nb = 1 << (window_bits - 1)
        self.batch_max = batch_max

    # FIELD
    def to_mont(self, value):
        return value * self.mont_r % self.p

    def from_mont(self, value):
        return value * self.mont_r_inv % self.p

    def mont_mul(self, a, b):
        return a * b * self.mont_r_inv % self.p

    def inv(self, value):
        if value % self.p == 0:
            raise ZeroDivisionError("inverse of zero")
        return pow(value, -1, self.p)

    def sqrt(self, value):
        return sqrt_mod(value, self.p)

    # GROUP LAW, AFFINE WITH None AS INFINITY
    def on_curve(self, point):
        if point is None:
            return True
        x, y = point
        return (y * y - x * x * x - self.b) % self.p == 0

    def neg(self, point):
        if point is None:
            return None
        x, y = point
        return x, (-y) % self.p

    def add(self, pt1, pt2):
        if pt1 is None:
            return pt2
        if pt2 is None:
            return pt1
        p = self.p
        (x1, y1), (x2, y2) = pt1, pt2
        if x1 == x2:
            if (y1 + y2) % p == 0:
                return None
            lam = 3 * x1 * x1 * self.inv(2 * y1) % p
        else:
            lam = (y2 - y1) * self.inv(x2 - x1) % p
        x3 = (lam * lam - x1 - x2) % p
        return x3, (lam * (x1 - x3) - y1) % p

    def mul(self, k, point):
        """k * point by plain double-and-add, k may be negative."""
        if k < 0:
            return self.mul(-k, self.neg(point))
        acc = None
        while k:
            if k & 1:
                acc = self.add(acc, point)
            point = self.add(point, point)
            k >>= 1
        return acc

    def msm_plain(self, scalars, points):
        acc = None
        for k, point in zip(scalars, points):
            acc = self.add(acc, self.mul(k, point))
        return acc

    # POINTS
    def random_point(self, rng):
        while True:
            x = rng.randrange(self.p)
            y = self.sqrt(x * x * x + self.b)
            if y is not None:
                if rng.getrandbits(1):
                    y = (-y) % self.p
                return x, y

    def random_points(self, count, rng):
        """Points of the prime-order group. BLS12-381 points walk from a few cofactor-cleared bases."""
        if self.name != "BLS12_381":
            return [self.random_point(rng) for _ in range(count)]
        bases = [self.mul(BLS12_381_COFACTOR, self.random_point(rng)) for _ in range(8)]
        points = []
        current = bases[0]
        for _ in range(count):
            current = self.add(current, bases[rng.randrange(len(bases))])
            points.append(current)
        return points

    # RECODING
    def digits(self, k):
        """Signed digits of every window, from window 0 up."""
        k &= (1 << self.sb) - 1
        mask = (1 << self.c) - 1
        half = 1 << (self.c - 1)
        carry = 0
        out = []
        for w in range(self.nw):
            v = ((k >> (self.c * w)) & mask) + carry
            if v > half:
                out.append(v - (1 << self.c))
                carry = 1
            else:
                out.append(v)
                carry = 0
        assert carry == 0, "top window produced a carry"
        return out

    def buckets(self, scalars, points, window):
        """Bucket contents of one window and its bucket-addition count."""
        table = [None] * self.nb
        adds = 0
        for k, point in zip(scalars, points):
            if point is None:
                continue
            d = self.digits(k)[window]
            if d == 0:
                continue
            signed = point if d > 0 else self.neg(point)
            table[abs(d) - 1] = self.add(table[abs(d) - 1], signed)
            adds += 1
        return table, adds

    def window_sum(self, table):
        running = None
        total = None
        for bucket in reversed(table):
            running = self.add(running, bucket)
            total = self.add(total, running)
        return total

    def window_range(self, first, count):
        if count == 0:
            count = self.nw - first
        return list(range(first + count - 1, first - 1, -1))

    def job_result(self, scalars, points, first, count):
        """Horner over the windows from the top down, with bucket contents of every pass."""
        total = None
        passes = []
        for w in self.window_range(first, count):
            table, adds = self.buckets(scalars, points, w)
            passes.append((w, table, adds))
            s_w = self.window_sum(table)
            total = self.mul(1 << self.c, total) if total is not None else None
            total = self.add(total, s_w)
        return total, passes

    def range_scalar(self, k, first, count):
        """The integer that a window range applies to k, for the plain cross-check."""
        ds = self.digits(k)
        return sum(ds[w] << (self.c * (w - first)) for w in self.window_range(first, count))

    # MEMORY FORMATS
    def encode_point(self, point, raw=None):
        """Point in memory, PB beats. raw=(x_container, y_container) bypasses encoding."""
        cbytes = self.cb // 8
        if raw is not None:
            xc, yc = raw
        elif point is None:
            xc, yc = 1 << (self.cb - 2), 0
        else:
            xc, yc = self.to_mont(point[0]), self.to_mont(point[1])
        data = xc.to_bytes(cbytes, "little") + yc.to_bytes(cbytes, "little")
        return data + bytes(self.pb * BEAT_BYTES - len(data))

    def encode_scalar(self, k):
        return k.to_bytes(SCALAR_BYTES, "little")

    def encode_desc(self, point_base, scalar_base, count, first, wcount, tag, flags=0, reserved=0):
        data = point_base.to_bytes(8, "little") + scalar_base.to_bytes(8, "little")
        data += (count & 0xFFFFFFFF).to_bytes(4, "little") + bytes([first & 0xFF, wcount & 0xFF])
        data += (flags & 0xFFFF).to_bytes(2, "little") + (tag & (2**64 - 1)).to_bytes(8, "little")
        data += reserved.to_bytes(32, "little")
        return data

    def check_desc(self, count, first, wcount, point_base, scalar_base, flags, reserved):
        """Descriptor checks in their order, None when the descriptor is good."""
        if count > MAX_COUNT:
            return RSN_DESC_COUNT
        if point_base % ARRAY_ALIGN or scalar_base % ARRAY_ALIGN:
            return RSN_DESC_ALIGN
        if first >= self.nw or first + wcount > self.nw:
            return RSN_DESC_WINDOW
        if flags or reserved:
            return RSN_DESC_RSVD
        return None

    def check_element(self, xc, yc, pad, k, bus_error):
        """Reason of one element's first failing check, None when it is good."""
        cb = self.cb
        flag_c = (xc >> (cb - 1)) & 1
        flag_i = (xc >> (cb - 2)) & 1
        flag_s = (xc >> (cb - 3)) & 1
        x = xc & ((1 << (cb - 3)) - 1)
        y_flags = yc >> (cb - 3)
        y = yc & ((1 << (cb - 3)) - 1)
        if bus_error:
            return RSN_BUS_ERROR
        if flag_c or flag_s or y_flags or pad or (flag_i and (x or y)):
            return RSN_ENCODING
        if not flag_i:
            if x >= self.p:
                return RSN_X_RANGE
            if y >= self.p:
                return RSN_Y_RANGE
        if k >= self.r:
            return RSN_SCALAR_RANGE
        if not flag_i:
            xa, ya = self.from_mont(x), self.from_mont(y)
            if not self.on_curve((xa, ya)):
                return RSN_OFF_CURVE
        return None

    def encode_record(self, status, reason=0, bad_index=0, tag=0, retries=0, result=None):
        data = ((status & 0xF) | ((reason & 0xF) << 4)).to_bytes(4, "little")
        data += bad_index.to_bytes(4, "little") + tag.to_bytes(8, "little")
        data += retries.to_bytes(4, "little") + bytes(12)
        if status == ST_OK:
            data += self.encode_point(result)
        return data + bytes(RECORD_BYTES - len(data))
