"""Curve parameters: BLS12-381 G1 and prime-order toy curves y^2 = x^3 + b."""

import random

BLS12_381_P = int(
    "1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab", 16)
BLS12_381_R = int("73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001", 16)
BLS12_381_B = 4

TOY_FIELD_BITS = (64, 96, 128)


def is_prime(n):
    if n < 2:
        return False
    small = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41, 43, 47)
    for q in small:
        if n % q == 0:
            return n == q
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
    for a in small:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def sqrt_mod(a, p):
    """Square root for p = 3 mod 4, or None."""
    a %= p
    root = pow(a, (p + 1) // 4, p)
    return root if root * root % p == a else None


def cornacchia3(p):
    """a, b with p = a^2 + 3 b^2, for a prime p = 1 mod 3."""
    root = sqrt_mod(p - 3, p)
    if root is None:
        return None
    r0, r1 = p, root
    limit = 1 << ((p.bit_length() + 1) // 2)
    while r1 * r1 >= p and r1 >= limit // 2:
        r0, r1 = r1, r0 % r1
    while r1 * r1 >= p:
        r0, r1 = r1, r0 % r1
    rest = p - r1 * r1
    if rest % 3:
        return None
    b2 = rest // 3
    b = int(round(b2 ** 0.5))
    for cand in (b - 1, b, b + 1):
        if cand >= 0 and cand * cand == b2:
            return r1, cand
    return None


class Curve:
    """Short Weierstrass curve y^2 = x^3 + b over F_p with prime order r."""

    def __init__(self, name, p, r, b):
        self.name = name
        self.p = p
        self.r = r
        self.b = b
        self.field_bits = p.bit_length()
        self.scalar_bits = r.bit_length()
        self.container_bits = ((self.field_bits + 3 + 63) // 64) * 64
        self.mont_r = 1 << self.container_bits

    def to_mont(self, value):
        return value * self.mont_r % self.p

    def from_mont(self, value):
        return value * pow(self.mont_r, -1, self.p) % self.p

    def constants(self):
        p, big_r = self.p, self.mont_r
        return {
            "FIELD_BITS": self.field_bits,
            "SCALAR_BITS": self.scalar_bits,
            "P": p,
            "P_NINV": (-pow(p, -1, 1 << 64)) % (1 << 64),
            "MONT_ONE": big_r % p,
            "MONT_R2": big_r * big_r % p,
            "MONT_R3": pow(big_r, 3, p),
            "B": self.b,
            "B_MONT": self.b * big_r % p,
            "B3_MONT": 3 * self.b * big_r % p,
            "ORDER": self.r,
        }


def _affine_add(pt1, pt2, p):
    if pt1 is None:
        return pt2
    if pt2 is None:
        return pt1
    (x1, y1), (x2, y2) = pt1, pt2
    if x1 == x2:
        if (y1 + y2) % p == 0:
            return None
        lam = 3 * x1 * x1 * pow(2 * y1, -1, p) % p
    else:
        lam = (y2 - y1) * pow(x2 - x1, -1, p) % p
    x3 = (lam * lam - x1 - x2) % p
    return x3, (lam * (x1 - x3) - y1) % p


def _scalar_mul(k, pt, p):
    acc = None
    while k:
        if k & 1:
            acc = _affine_add(acc, pt, p)
        pt = _affine_add(pt, pt, p)
        k >>= 1
    return acc


def _random_point(p, b, rng):
    while True:
        x = rng.randrange(p)
        y = sqrt_mod(x * x * x + b, p)
        if y is not None:
            return x, y


def find_toy_curve(bits, seed=0x6A76):
    """First prime-order j = 0 curve over a prime p = 7 mod 12 of exactly `bits` bits."""
    rng = random.Random(seed + bits)
    p = (1 << (bits - 1)) + rng.getrandbits(bits - 2)
    p -= p % 12
    p += 7
    while True:
        if p.bit_length() == bits and is_prime(p):
            ab = cornacchia3(p)
            if ab is not None:
                a, b3 = ab
                traces = {2 * a, -2 * a, a + 3 * b3, -(a + 3 * b3), a - 3 * b3, -(a - 3 * b3)}
                orders = sorted(p + 1 - t for t in traces if is_prime(p + 1 - t) and p + 1 - t != p)
                for order in orders:
                    for coeff in range(1, 64):
                        point = _random_point(p, coeff, rng)
                        if _scalar_mul(order, point, p) is None:
                            return Curve(f"TOY{bits}", p, order, coeff)
        p += 12


def all_curves():
    curves = [Curve("BLS12_381", BLS12_381_P, BLS12_381_R, BLS12_381_B)]
    curves += [find_toy_curve(bits) for bits in TOY_FIELD_BITS]
    return curves


def curve_by_name(name):
    for curve in all_curves():
        if curve.name == name:
            return curve
    raise KeyError(name)
