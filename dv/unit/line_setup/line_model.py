"""Line setup of the specification on Python integers and doubles."""

import math
import struct
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "interp_persp"))
from fp_model import encode, persp_shift  # noqa: E402, F401

GUARD = 16384 * 256


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def mul_f32(a, b):
    """Product of two finite binary32 words, subnormal inputs taken as zeros."""
    sign = ((a ^ b) >> 31) & 1
    if (a >> 23) & 0xFF == 0 or (b >> 23) & 0xFF == 0:
        return sign << 31
    return (sign << 31) | encode(Fraction(f32(a & 0x7FFFFFFF)) * Fraction(f32(b & 0x7FFFFFFF)))


def scale_f32(bits, shift):
    """bits * 2^shift, exact, flushed to zero below 2^-126 and saturated to infinity."""
    expo = (bits >> 23) & 0xFF
    if expo == 0xFF:
        return bits
    if expo == 0:
        return bits & 0x80000000
    biased = expo + shift
    if biased >= 255:
        return (bits & 0x80000000) | (0xFF << 23)
    if biased <= 0:
        return bits & 0x80000000
    return (bits & 0x807FFFFF) | (biased << 23)


def snap(coord):
    return (signed(coord, 32) + 8) >> 4


def inside(vertex):
    return all(-GUARD <= signed(vertex[k], 32) <= GUARD for k in ("x", "y"))


def unorm8(bits):
    expo = (bits >> 23) & 0xFF
    if (expo == 0xFF and bits & 0x7FFFFF) or bits >> 31 or expo == 0:
        return 0
    value = Fraction(f32(bits)) if expo < 0xFF else Fraction(2)
    if value >= 1:
        return 255
    return math.floor(value * 255 + Fraction(1, 2))


def recip(a):
    e = a.bit_length() - 1
    m = a << (31 - e) if e <= 31 else a >> (e - 31)
    r = ((2**24 // (257 + 2 * ((m >> 24) - 128)) + 1) >> 1) << 16
    for _ in range(2):
        d = (2**63 - m * r) >> 31
        r = (r * d) >> 31
    return r, e


def gradient(n, r, e, width):
    g = (n * r + 2 ** (14 + e)) >> (15 + e)
    return max(-(2 ** (width - 1)), min(2 ** (width - 1) - 1, g))


def half_of(value):
    return min(max(value >> 1, 1), 4095)


def major_count(p0, p1, x_major):
    k = 0 if x_major else 1
    return abs((p1[k] >> 4) - (p0[k] >> 4))


class LineSetupModel:
    """Tokens of each primitive, in order, and the reject and cull counts."""

    def __init__(self, width, height):
        self.width = width
        self.height = height
        self.stipple_next = 0
        self.rejects = 0
        self.culls = 0

    def prim(self, prim, state):
        if prim["kind"] == 2:
            return self.outline(prim, state)
        v0 = prim["v"][0]
        v1 = prim["v"][0] if prim["kind"] == 0 else prim["v"][1]
        point = prim["kind"] == 0
        s0 = self.stipple_next if prim["strip_cont"] else 0
        if not (inside(v0) and inside(v1)):
            self.rejects += 1
            self.stipple_next = s0
            return [{"present": 0, "prim_last": 1}]
        p0, p1 = (snap(v0["x"]), snap(v0["y"])), (snap(v1["x"]), snap(v1["y"]))
        if not point and p0 == p1:
            self.culls += 1
            self.stipple_next = s0
            return [{"present": 0, "prim_last": 1}]
        return [self.line(v0, v1, state, point, s0, 1, prim["draw_idx"])]

    def outline(self, prim, state):
        # A triangle that draws no edge passes the count on unchanged
        v = list(prim["v"])
        s0 = self.stipple_next if prim["strip_cont"] else 0
        self.stipple_next = s0
        if not all(inside(x) for x in v):
            self.rejects += 1
            return [{"present": 0, "prim_last": 1}]
        p = [(snap(x["x"]), snap(x["y"])) for x in v]
        area2 = (p[1][0] - p[0][0]) * (p[2][1] - p[0][1]) - (p[2][0] - p[0][0]) * (p[1][1] - p[0][1])
        front = area2 < 0 if state["front_cw"] else area2 > 0
        if area2 == 0 or (state["cull"] == 1 and not front) or (state["cull"] == 2 and front):
            self.culls += 1
            return [{"present": 0, "prim_last": 1}]
        if area2 < 0:
            v[1], v[2] = v[2], v[1]
        edges = [(v[0], v[1]), (v[1], v[2]), (v[2], v[0])]
        drawn = [e for e in edges if e[0]["edge_flag"]]
        if not drawn:
            return [{"present": 0, "prim_last": 1}]
        tokens = []
        for n, (va, vb) in enumerate(drawn):
            tokens.append(self.line(va, vb, state, False, s0, int(n == len(drawn) - 1), prim["draw_idx"]))
            s0 = (s0 + tokens[-1]["count"]) & 0xFFFF
        return tokens

    def line(self, va, vb, state, point, s0, last, draw_idx):
        x0, y0 = snap(va["x"]), snap(va["y"])
        x1, y1 = (x0, y0) if point else (snap(vb["x"]), snap(vb["y"]))
        dx, dy = x1 - x0, y1 - y0
        x_major = abs(dx) >= abs(dy)
        count = major_count((x0, y0), (x1, y1), x_major)
        self.stipple_next = (s0 + count) & 0xFFFF
        smooth = not point and state["line_mode"] == 2
        if point:
            half = half_of(state["point_size"])
        elif state["line_mode"] == 0:
            half = 8
        else:
            half = half_of(state["line_width"])
        band = half + (16 if smooth else 0)
        cap = 8 if smooth else 0

        # Box, which reaches H + 24 along the minor axis for an anti-aliased line to hold its widened band
        reach = half + (24 if smooth else 0)
        if point:
            xr = yr = half
        elif x_major:
            xr, yr = cap, reach
        else:
            xr, yr = reach, cap
        box = [(min(x0, x1) - xr) >> 4, (max(x0, x1) + xr) >> 4, (min(y0, y1) - yr) >> 4, (max(y0, y1) + yr) >> 4]
        if box[1] < 0 or box[0] > self.width - 1 or box[3] < 0 or box[2] > self.height - 1:
            self.culls += 1
            return {"present": 0, "prim_last": last, "count": count}
        box = [max(box[0], 0), min(box[1], self.width - 1), max(box[2], 0), min(box[3], self.height - 1)]

        # Planes
        length2 = 1 if point else dx * dx + dy * dy
        r, e = recip(length2)
        dz = 0 if point else vb["z"] - va["z"]
        zgx, zgy = gradient(dz * dx, r, e, 40), gradient(dz * dy, r, e, 40)
        attrs0 = [(va["attr"] >> (32 * k)) & 0xFFFFFFFF for k in range(8)]
        attrs1 = [(vb["attr"] >> (32 * k)) & 0xFFFFFFFF for k in range(8)]
        c0 = [unorm8(a) for a in attrs0[:4]]
        c1 = c0 if point else [unorm8(a) for a in attrs1[:4]]
        flat = c0 == c1
        shade_ext = state["shade_ext"]
        attr_count = state["attr_count"]
        color_flat = int(flat and not shade_ext)
        rgba = sum(c << (8 * k) for k, c in enumerate(c0))
        colors = None
        if not shade_ext and not flat:
            colors = [(c0[k], gradient((c1[k] - c0[k]) * dx, r, e, 28), gradient((c1[k] - c0[k]) * dy, r, e, 28))
                      for k in range(4)]
        persp = None
        # Perspective planes start from the end with the smaller rhw, the first of equal ones
        persp_ref = int(bool(shade_ext) and not point and f32(vb["rhw"]) < f32(va["rhw"]))
        if shade_ext:
            # Both rhw, and so every q, times the power of two that brings the larger to the top binade
            shift = persp_shift(va["rhw"], vb["rhw"])
            rhw0, rhw1 = scale_f32(va["rhw"], shift), scale_f32(vb["rhw"], shift)
            persp = []
            for plane in range(1 + attr_count):
                if plane == 0:
                    q0, q1 = f32(rhw0), f32(rhw1)
                else:
                    q0, q1 = f32(mul_f32(attrs0[plane - 1], rhw0)), f32(mul_f32(attrs1[plane - 1], rhw1))
                if point:
                    persp.append((q0, 0.0, 0.0))
                else:
                    persp.append((q1 if persp_ref else q0, (q1 - q0) * dx / length2, (q1 - q0) * dy / length2))
        if shade_ext:
            length = 3 + (96 * (attr_count + 1) + 127) // 128
        else:
            length = 3 if flat else 5

        # Edges as (a, b, c, incl_zero)
        if point:
            edges = [(1, 0, half - x0, 1), (-1, 0, x0 + half, 0), (0, 1, half - y0, 1), (0, -1, y0 + half, 0)]
        else:
            k = dy * x0 - dx * y0
            if x_major:
                sg = -1 if dx < 0 else 1
                ha = band * abs(dx)
                edges = [(-sg * dy, sg * dx, sg * k + ha, 1), (sg * dy, -sg * dx, ha - sg * k, 0),
                         (sg, 0, cap - sg * x0, 1), (-sg, 0, cap + sg * x1, 0)]
            else:
                sg = -1 if dy < 0 else 1
                ha = band * abs(dy)
                edges = [(sg * dy, -sg * dx, ha - sg * k, 1), (-sg * dy, sg * dx, sg * k + ha, 0),
                         (0, sg, cap - sg * y0, 1), (0, -sg, cap + sg * y1, 0)]
        return {
            "present": 1, "prim_last": last, "count": count,
            "kind": 2 if smooth else 1, "color_flat": color_flat,
            "nplanes": 1 + attr_count if shade_ext else 0, "len": length, "draw_idx": draw_idx,
            "box": box, "s0": s0, "smooth": smooth, "length2": length2,
            "geom": {"x0": x0, "y0": y0, "x1": x1, "y1": y1, "half_width": half, "point": int(point),
                     "x_major": int(x_major), "color": rgba if color_flat else 0},
            "z": (va["z"], zgx, zgy), "colors": colors, "persp": persp, "persp_ref": persp_ref,
            "edges": edges, "edge_en": 0 if point else 15,
        }
