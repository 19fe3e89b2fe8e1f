"""Prime fields of the NTT engine: the BLS12-381 scalar field and the test primes."""

import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from curves import BLS12_381_R, is_prime  # noqa: E402

ROOT_LOG = 24  # LOG_MAX at the largest build
TEST_FIELD_BITS = (64, 96, 128)
TEST_TWO_ADICITY = 32
BLS12_381_GENERATOR = 7
SIGMA_START = 3
FIELD_BITS = (255,) + TEST_FIELD_BITS


def container_bits(field_bits):
    return ((field_bits + 3 + 63) // 64) * 64


def find_test_prime(bits, two_adicity=TEST_TWO_ADICITY):
    """p = k * 2^s + 1 of exactly `bits` bits.

    k is the smallest odd integer at or above floor(sqrt(2) * 2^(bits - s - 1))
    that makes p prime. The start keeps the top bit set and gives a modulus
    with a mixed bit pattern rather than one just above a power of two. An odd
    k makes the 2-adicity of p - 1 exactly s.
    """
    head = bits - two_adicity - 1
    k = math.isqrt(1 << (2 * head + 1)) | 1
    while not is_prime(k * (1 << two_adicity) + 1):
        k += 2
    p = k * (1 << two_adicity) + 1
    assert p.bit_length() == bits
    return p


def two_adicity(p):
    s = 0
    while (p - 1) >> s & 1 == 0:
        s += 1
    return s


def smallest_non_residue(p):
    g = 2
    while pow(g, (p - 1) // 2, p) != p - 1:
        g += 1
    return g


class Field:
    """GF(p) with the engine's constants.

    The root table satisfies ROOT[k] = ROOT[k + 1]^2 with
    ROOT[24] = g^((p - 1) / 2^24). g is 7 for BLS12-381 and the smallest
    quadratic non-residue for a test prime, so ROOT[24] has order exactly
    2^24. sigma is the smallest integer from 3 up with sigma^(2^24) != 1, so
    it is no root of unity of order 2^k for any k <= 24.
    """

    def __init__(self, bits, p, generator):
        self.bits = bits
        self.p = p
        self.generator = generator
        self.container_bits = container_bits(bits)
        self.mont_r = 1 << self.container_bits
        self.p_ninv = (-pow(p, -1, 1 << 64)) % (1 << 64)
        self.mont_one = self.mont_r % p
        self.mont_r2 = self.mont_r * self.mont_r % p

        root = pow(generator, (p - 1) >> ROOT_LOG, p)
        roots = [root]
        for _ in range(ROOT_LOG):
            roots.append(roots[-1] * roots[-1] % p)
        self.roots = roots[::-1]

        sigma = SIGMA_START
        while pow(sigma, 1 << ROOT_LOG, p) == 1:
            sigma += 1
        self.sigma = sigma
        self.sigma_inv = pow(sigma, -1, p)
        self.inv_two = pow(2, -1, p)
        self.inv_pow2 = [pow(self.inv_two, k, p) for k in range(ROOT_LOG + 1)]

    # ARITHMETIC
    def add(self, a, b):
        return (a + b) % self.p

    def sub(self, a, b):
        return (a - b) % self.p

    def mul(self, a, b):
        return a * b % self.p

    def pow(self, a, e):
        return pow(a, e, self.p)

    def inv(self, a):
        if a % self.p == 0:
            raise ZeroDivisionError("no inverse of zero")
        return pow(a, self.p - 2, self.p)

    # MONTGOMERY FORM
    def to_mont(self, a):
        return a * self.mont_r % self.p

    def from_mont(self, a):
        return a * pow(self.mont_r, -1, self.p) % self.p

    def mont_mul(self, a, b):
        """a * b * R^-1 mod p by word-serial reduction, as the multiplier computes it."""
        t = a * b
        for _ in range(self.container_bits // 64):
            m = (t & ((1 << 64) - 1)) * self.p_ninv & ((1 << 64) - 1)
            t = (t + m * self.p) >> 64
        return t - self.p if t >= self.p else t

    def constants(self):
        """Every constant of the RTL package, plain integers, keyed by package function."""
        return {
            "field_p": self.p,
            "field_p_ninv": self.p_ninv,
            "field_mont_one": self.mont_one,
            "field_mont_r2": self.mont_r2,
            "field_sigma": self.sigma,
            "field_sigma_mont": self.to_mont(self.sigma),
            "field_sigma_inv_mont": self.to_mont(self.sigma_inv),
            "field_root": list(self.roots),
            "field_root_mont": [self.to_mont(x) for x in self.roots],
            "field_inv_pow2_mont": [self.to_mont(x) for x in self.inv_pow2],
        }


_FIELDS = {}


def field(bits):
    """The field of the build with FIELD_BITS = bits."""
    if bits not in _FIELDS:
        if bits == 255:
            _FIELDS[bits] = Field(255, BLS12_381_R, BLS12_381_GENERATOR)
        elif bits in TEST_FIELD_BITS:
            p = find_test_prime(bits)
            _FIELDS[bits] = Field(bits, p, smallest_non_residue(p))
        else:
            raise KeyError(f"no field of {bits} bits")
    return _FIELDS[bits]


def all_fields():
    return [field(bits) for bits in FIELD_BITS]
