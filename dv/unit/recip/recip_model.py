"""Reciprocal of the specification, on Python integers."""


def seed(index):
    return (2**24 // (257 + 2 * index) + 1) >> 1


def recip(a):
    """Returns (r, e) for an integer a >= 1."""
    e = a.bit_length() - 1
    m = a << (31 - e) if e <= 31 else a >> (e - 31)
    r = seed((m >> 24) - 128) << 16
    for _ in range(2):
        p = m * r
        d = (2**63 - p) >> 31
        r = (r * d) >> 31
    return r, e


def gradient(n, r, e, width):
    """Plane gradient with 16 fraction bits, clamped to a signed field."""
    g = (n * r + 2 ** (14 + e)) >> (15 + e)
    lo, hi = -(2 ** (width - 1)), 2 ** (width - 1) - 1
    return max(lo, min(hi, g))
