"""Binary32 with round to nearest even and flush to zero after rounding, on rationals."""
import math
from fractions import Fraction

NAN = "nan"

# Setup's scale of the rhw of a primitive, as PerspTop and PerspLow in mdr_fp_pkg
PERSP_TOP = 103
PERSP_LOW = 13


def decode(bits):
    """Value of a binary32 word as a Fraction, 'inf'/'-inf', NaN, or a signed zero tuple."""
    sign = -1 if bits >> 31 else 1
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    if exp == 0xFF:
        return NAN if frac else ("inf", sign)
    if exp == 0:
        return ("zero", sign)
    return sign * Fraction((1 << 23) | frac, 1 << 23) * Fraction(2) ** (exp - 127)


def encode(value, zero_sign=1):
    """Rounds an exact rational to binary32 with RNE and flush to zero."""
    if value == 0:
        return 0 if zero_sign > 0 else 0x80000000
    sign = 0x80000000 if value < 0 else 0
    mag = abs(value)
    exp = math.floor(math.log2(mag.numerator) - math.log2(mag.denominator))
    while Fraction(2) ** exp > mag:
        exp -= 1
    while Fraction(2) ** (exp + 1) <= mag:
        exp += 1
    scaled = mag / Fraction(2) ** (exp - 23)
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    if whole == 1 << 24:
        whole >>= 1
        exp += 1
    biased = exp + 127
    if biased >= 255:
        return sign | 0x7F800000
    if biased <= 0:
        return sign
    return sign | biased << 23 | (whole & 0x7FFFFF)


def mul(a, b):
    x, y = decode(a), decode(b)
    sign = -1 if (a ^ b) >> 31 else 1
    if x == NAN or y == NAN:
        return NAN
    if isinstance(x, tuple) or isinstance(y, tuple):
        kinds = {x[0] if isinstance(x, tuple) else "num", y[0] if isinstance(y, tuple) else "num"}
        if kinds == {"inf", "zero"}:
            return NAN
        if "inf" in kinds:
            return 0x7F800000 | (0x80000000 if sign < 0 else 0)
        return 0 if sign > 0 else 0x80000000
    return encode(x * y, sign)


def add(a, b):
    x, y = decode(a), decode(b)
    if x == NAN or y == NAN:
        return NAN
    xi = isinstance(x, tuple) and x[0] == "inf"
    yi = isinstance(y, tuple) and y[0] == "inf"
    if xi and yi:
        return NAN if x[1] != y[1] else a
    if xi:
        return a
    if yi:
        return b
    xv = 0 if isinstance(x, tuple) else x
    yv = 0 if isinstance(y, tuple) else y
    total = xv + yv
    if total == 0:
        both_negative = (a >> 31) and (b >> 31)
        return 0x80000000 if both_negative else 0
    return encode(total)


def sub(a, b):
    return add(a, b ^ 0x80000000)


def from_int(value, frac_bits):
    return encode(Fraction(value, 1 << frac_bits)) if value else 0


def same(got, want):
    if want == NAN:
        return ((got >> 23) & 0xFF) == 0xFF and (got & 0x7FFFFF) != 0
    return got == want


def persp_shift(*rhws):
    """s of the scale 2^s that setup applies to every rhw word of a primitive: the largest goes to the binade of
    2^(PERSP_TOP - 127), or, where the rhw spread more than PERSP_TOP - PERSP_LOW binades, the smallest to that
    of 2^(PERSP_LOW - 127), never past the largest binade."""
    exps = [(w >> 23) & 0xFF for w in rhws]
    return min(max(PERSP_TOP - max(exps), PERSP_LOW - min(exps)), 254 - max(exps))
