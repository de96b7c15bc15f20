"""Python reference of triangle setup, written from the specification."""
import struct
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "recip"))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "interp_persp"))
from fp_model import persp_shift  # noqa: E402
from recip_model import gradient, recip  # noqa: E402

GUARD = 16384 * 256
SUB_W = 20
MAX_ATTRS = 8
MAX_BEATS = 14


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unorm8(bits):
    """Binary32 to unorm8, exact floor(f*255 + 1/2)."""
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    if exp == 0xFF and frac:
        return 0
    if bits >> 31 or exp == 0:
        return 0
    if exp >= 127:
        return 255
    mant = frac | (1 << 23)
    # f = mant * 2^(exp - 150); floor(f*255 + 1/2) on rationals
    num = mant * 255 * 2 + (1 << (150 - exp))
    return num // (1 << (151 - exp))


class Pack:
    """Little-endian bit packer."""

    def __init__(self):
        self.value = 0
        self.pos = 0

    def add(self, value, width):
        self.value |= (value & ((1 << width) - 1)) << self.pos
        self.pos += width
        return self


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# STRUCT LAYOUTS
def pack_state(fill=0, cull=0, front_cw=0, shade_ext=0, attr_count=0):
    word0 = fill | cull << 2 | front_cw << 4 | shade_ext << 6 | attr_count << 11
    return word0


def pack_vertex(v):
    p = Pack()
    p.add(v["x"], 32).add(v["y"], 32).add(v["z"], 24).add(v.get("edge", 0), 1)
    p.add(v["rhw"], 32)
    for i in range(MAX_ATTRS):
        p.add(v["attr"][i] if i < len(v["attr"]) else 0, 32)
    return p.value


def pack_prim(prim):
    p = Pack()
    p.add(prim.get("eop", 0), 1)
    p.add(pack_state(**prim["state"]), 256)
    p.add(prim["draw_idx"], 8)
    p.add(0, 1)
    for v in prim["v"]:
        p.add(pack_vertex(v), 377)
    p.add(2, 2)
    assert p.pos == 1399
    return p.value


def pack_pass(width, height):
    p = Pack()
    p.add(0, 416 + 1 + 1 + 1 + 8 + 24 + 32 + 32 + 32 + 32)
    p.add(height, 13).add(width, 13)
    p.add(0, 16 + 32)
    assert p.pos == 653
    return p.value


REC_BITS = 1660
BEAT0 = 380


def unpack_rec(value):
    rec = {
        "eop": field(value, 0, 1),
        "prim_last": field(value, 1, 1),
        "present": field(value, 2, 1),
        "conservative": field(value, 3, 1),
        "edge_en": field(value, 4, 4),
        "edges": [],
        "beats": [field(value, BEAT0 + 128 * b, 128) for b in range(MAX_BEATS)],
    }
    for k in range(4):
        e = field(value, 8 + 93 * k, 93)
        rec["edges"].append((field(e, 0, 1), to_signed(field(e, 1, 22), 22),
                             to_signed(field(e, 23, 22), 22), to_signed(field(e, 45, 48), 48)))
    return rec


# SETUP
def snap(coord):
    return (coord + 8) >> 4


RANGE_LIMIT = 6


def needs_ranges(vs, X, Y, area2):
    """bitlen(W) + bitlen(H) - bitlen(|area2|) + E_max - E_mid >= 6, from the snapped positions and rhw."""
    extents = (max(X) - min(X)).bit_length() + (max(Y) - min(Y)).bit_length()
    by_value = sorted(vs, key=lambda v: bits_f32(v["rhw"]))
    spread = ((by_value[2]["rhw"] >> 23) & 0xFF) - ((by_value[1]["rhw"] >> 23) & 0xFF)
    return extents - abs(area2).bit_length() + spread >= RANGE_LIMIT


def persp_reference(vs):
    """Vertex of the smallest rhw, the lowest-numbered of equal ones."""
    values = [bits_f32(v["rhw"]) for v in vs]
    return values.index(min(values))


def order_key(bits):
    """Binary32 order with both zeros equal. Subnormals count as zeros."""
    if (bits >> 23) & 0xFF == 0:
        return 0.0
    return bits_f32(bits)


def attr_ranges(vs, attr_count):
    """Per attribute, the words that may stand as its smallest and as its largest vertex value."""
    ranges = []
    for i in range(attr_count):
        words = [v["attr"][i] & 0xFFFFFFFF for v in vs]
        low = min(order_key(w) for w in words)
        high = max(order_key(w) for w in words)
        ranges.append(({w for w in words if order_key(w) == low}, {w for w in words if order_key(w) == high}))
    return ranges


def setup(prim, width, height):
    """Returns (record dict in unpacked form, counter) with counter None, 'reject' or 'cull'."""
    if prim.get("eop"):
        return {"present": 0, "eop": 1}, None
    state = prim["state"]
    vs = prim["v"]
    if any(not (-GUARD <= to_signed(v[c], 32) <= GUARD) for v in vs for c in ("x", "y")):
        return {"present": 0, "eop": 0}, "reject"
    X = [snap(to_signed(v["x"], 32)) for v in vs]
    Y = [snap(to_signed(v["y"], 32)) for v in vs]
    area2 = (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0])
    front = (area2 > 0 and not state.get("front_cw", 0)) or (area2 < 0 and state.get("front_cw", 0))
    cull = state.get("cull", 0)
    if area2 == 0 or (cull == 1 and not front) or (cull == 2 and front):
        return {"present": 0, "eop": 0}, "cull"
    conservative = state.get("fill", 0) == 1
    xlo, xhi, ylo, yhi = min(X), max(X), min(Y), max(Y)
    if conservative:
        x0 = ((xlo + 15) >> 4) - 1
        y0 = ((ylo + 15) >> 4) - 1
    else:
        x0, y0 = xlo >> 4, ylo >> 4
    x1, y1 = xhi >> 4, yhi >> 4
    x0, x1 = max(x0, 0), min(x1, width - 1)
    y0, y1 = max(y0, 0), min(y1, height - 1)
    if x0 > x1 or y0 > y1:
        return {"present": 0, "eop": 0}, "cull"
    order = [0, 1, 2]
    if area2 < 0:
        order = [0, 2, 1]
        area2 = -area2
    vs = [vs[i] for i in order]
    X = [X[i] for i in order]
    Y = [Y[i] for i in order]
    r, e = recip(area2)
    dx1, dy1, dx2, dy2 = X[1] - X[0], Y[1] - Y[0], X[2] - X[0], Y[2] - Y[0]

    shade_ext = state.get("shade_ext", 0)
    attr_count = min(state.get("attr_count", 0), 8)
    colors = [[unorm8(v["attr"][c]) for c in range(4)] for v in vs]
    flat = (not shade_ext) and colors[0] == colors[1] == colors[2]

    # header
    ranges = bool(shade_ext) and needs_ranges(vs, X, Y, area2)
    persp_ref = persp_reference(vs) if shade_ext else 0
    if shade_ext:
        nplanes = attr_count + 1
        words = 3 * nplanes + (2 * attr_count if ranges else 0)
        length = 3 + (32 * words + 127) // 128
    else:
        nplanes = 0
        length = 3 if flat else 5
    aux = 0
    if flat:
        aux = colors[0][0] | colors[0][1] << 8 | colors[0][2] << 16 | colors[0][3] << 24
    hdr = Pack()
    hdr.add(0, 2).add(int(bool(front)), 1).add(int(ranges), 1).add(int(flat), 1).add(nplanes, 4).add(length, 4)
    hdr.add(prim["draw_idx"], 8).add(0, 16).add(x0, 12).add(x1, 12).add(y0, 12).add(y1, 12)
    hdr.add(persp_ref, 2).add(0, 1).add(aux, 40)
    geom = Pack()
    for i in range(3):
        geom.add(X[i], 20).add(Y[i], 20)
    geom.add(0, 8)

    # depth
    Z = [v["z"] for v in vs]
    dz1, dz2 = Z[1] - Z[0], Z[2] - Z[0]
    nx = dz1 * dy2 - dz2 * dy1
    ny = dz2 * dx1 - dz1 * dx2
    zp = Pack().add(Z[0], 24).add(gradient(nx, r, e, 40), 40).add(gradient(ny, r, e, 40), 40).add(0, 24)

    beats = [hdr.value, geom.value, zp.value] + [0] * (MAX_BEATS - 3)
    if shade_ext:
        persp = None  # checked with a tolerance
    elif not flat:
        cp = Pack()
        for c in range(4):
            C = [colors[i][c] for i in range(3)]
            d1, d2 = C[1] - C[0], C[2] - C[0]
            cnx = d1 * dy2 - d2 * dy1
            cny = d2 * dx1 - d1 * dx2
            cp.add(C[0], 8).add(gradient(cnx, r, e, 28), 28).add(gradient(cny, r, e, 28), 28)
        beats[3] = cp.value & ((1 << 128) - 1)
        beats[4] = cp.value >> 128

    edges = []
    for a, b in ((0, 1), (1, 2), (2, 0)):
        A = Y[a] - Y[b]
        B = X[b] - X[a]
        c = -(A * X[a] + B * Y[a])
        edges.append((int(A > 0 or (A == 0 and B > 0)), A, B, c))
    edges.append((0, 0, 0, 0))

    rec = {"present": 1, "eop": 0, "prim_last": 1, "conservative": int(conservative),
           "edge_en": 7, "edges": edges, "beats": beats, "length": length,
           "shade_ext": shade_ext, "nplanes": nplanes}
    if shade_ext:
        rec["persp"] = persp_planes(vs, attr_count, dx1, dy1, dx2, dy2, area2, persp_ref)
        rec["ranges"] = attr_ranges(vs, attr_count) if ranges else []
    return rec, None


# PERSPECTIVE PLANES
MIN_NORMAL = Fraction(1, 2**126)


def f32_value(bits):
    """Exact value of a finite binary32 word, subnormals as zero; None for infinities and NaN."""
    exp = (bits >> 23) & 0xFF
    if exp == 0xFF:
        return None
    if exp == 0:
        return Fraction(0)
    return Fraction(bits_f32(bits))


def scaled_rhw(bits, shift):
    """rhw * 2^shift, flushed to zero below 2^-126."""
    value = f32_value(bits) * Fraction(2) ** shift
    return value if abs(value) >= MIN_NORMAL else Fraction(0)


def persp_planes(vs, attr_count, dx1, dy1, dx2, dy2, area2, ref=0):
    """Exact planes of the scaled rhw and of each attribute times it: per plane the value at the
    reference, gx and gy, the magnitude bounds bx and by of the gradients' two terms, and the
    slacks sx and sy of the gradients for the binary32 vertex products, as Fractions. None when
    an rhw or attribute is infinite or NaN."""
    words = [v["rhw"] for v in vs] + [v["attr"][i] for v in vs for i in range(attr_count)]
    if any(f32_value(w) is None for w in words):
        return None
    shift = persp_shift(*(v["rhw"] for v in vs))
    rhw = [scaled_rhw(v["rhw"], shift) for v in vs]
    # Gradient weight of each vertex value: gx = sum(q_i * wy_i) / area2, the same for gy with wx
    wy = [dy1 - dy2, dy2, -dy1]
    wx = [dx2 - dx1, -dx2, dx1]
    planes = []
    for p in range(attr_count + 1):
        q = [w if p == 0 else f32_value(v["attr"][p - 1]) * w for v, w in zip(vs, rhw)]
        d1, d2 = q[1] - q[0], q[2] - q[0]
        gx = (d1 * dy2 - d2 * dy1) / area2
        gy = (d2 * dx1 - d1 * dx2) / area2
        bx = (abs(d1 * dy2) + abs(d2 * dy1)) / area2
        by = (abs(d2 * dx1) + abs(d1 * dx2)) / area2
        planes.append((q[ref], gx, gy, bx, by, product_slack(q, wy, area2), product_slack(q, wx, area2)))
    return planes


def product_slack(q, weights, area2):
    """Largest gradient error of vertex products rounded to binary32 (2^-24 of each) or flushed to
    zero under 2^-126, of differences flushed under 2^-126 and of a gradient flushed likewise."""
    rounded = sum(abs(value * weight) for value, weight in zip(q, weights)) / 2**24
    flushed = MIN_NORMAL * 4 * sum(abs(weight) for weight in weights)
    return (rounded + flushed) / area2 + MIN_NORMAL


def is_finite_word(bits):
    return (bits >> 23) & 0xFF != 0xFF
