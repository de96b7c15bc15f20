import math
import os
import random
import re
import struct
import sys
from fractions import Fraction

import numpy as np
import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from env import RastTest  # noqa: E402
from ring import (TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx,  # noqa: E402
                  bits_f32, f32_bits)

POS4 = ((8, 8), (3, 5), (13, 6), (6, 13))
CORNERS = ((0, 0), (15, 15), (15, 0), (0, 15))
# v0 of the two triangles of test_persp_mixed that test_persp_two_small_limit draws, in 1/256 pixel
LIMIT_ORIGINS = {(27952, 4174), (25099, 38080)}
ERROR_LINE = re.compile(r"sh_out quad seq (\d+) at \((\d+), (\d+)\): pixel (\d) attribute (\d+) = (\S+), "
                        r"expected (?:np\.float64\()?([^)\s]+)\)? within (\S+)")


# STIMULUS

def one_pass(width, height, **layout):
    sc = Scene()
    sc.begin_pass(PassLayout(width=width, height=height, **layout))
    return sc


def close(sc, value=0x9E55):
    sc.end_pass()
    sc.fence(value)
    return sc


def f32(value):
    return struct.unpack("<f", struct.pack("<f", value))[0]


def from_bits(word):
    return struct.unpack("<f", struct.pack("<I", word))[0]


def raw_position(vertex):
    return round(vertex.x * 256), round(vertex.y * 256)


def exponent(value):
    return struct.unpack("<I", struct.pack("<f", value))[0] >> 23 & 0xFF


def binade(rng, biased, edge=None):
    """A binary32 in the binade of the biased exponent, at its low or high end or anywhere in it."""
    if edge == "low":
        mantissa = 1.0
    elif edge == "high":
        mantissa = 2.0 - 2.0 ** -23
    else:
        mantissa = rng.uniform(1.0, 2.0)
    return f32(math.ldexp(mantissa, biased - 127))


def spread_rhw(rng, small, decades):
    """Vertex 1/w with the vertices in small a factor 10^decades below the others."""
    big = 10 ** rng.uniform(-0.5, 1.0)
    low = big / 10 ** decades
    return [f32(low * rng.uniform(1.0, 1.5) if k in small else big * rng.uniform(0.7, 1.4)) for k in range(3)]


def attributes(rng, n):
    """n binary32 attribute values of one vertex."""
    out = []
    for i in range(n):
        pick = i % 4
        if pick == 0:
            out.append(rng.uniform(-4, 4))
        elif pick == 1:
            out.append(rng.uniform(-300, 300))
        elif pick == 2:
            out.append(rng.uniform(0, 1))
        else:
            out.append(rng.choice((-1, 1)) * 10 ** rng.uniform(-6, 6))
    return tuple(out)


def triangle_at(rng, width, height, size_lo, size_hi):
    """Three corners in pixels, at least a few pixels of area, around a random centre."""
    while True:
        cx, cy = rng.uniform(0, width), rng.uniform(0, height)
        size = rng.uniform(size_lo, size_hi)
        pts = [(cx + rng.uniform(-size, size), cy + rng.uniform(-size, size)) for _ in range(3)]
        (x0, y0), (x1, y1), (x2, y2) = pts
        if abs((x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)) >= 16:
            return pts


def spread_triangles(rng, count, width, height, n, decades_lo, decades_hi, size=(10, 40)):
    """Triangles whose small 1/w sits at each vertex in turn and then at two vertices."""
    placements = ((0,), (1,), (2,), (0, 1), (1, 2), (0, 2))
    verts = []
    for k in range(count):
        pts = triangle_at(rng, width, height, *size)
        rhw = spread_rhw(rng, placements[k % len(placements)], rng.uniform(decades_lo, decades_hi))
        verts += [Vtx(x, y, rhw=w, attrs=attributes(rng, n)) for (x, y), w in zip(pts, rhw)]
    return verts


def states(n, **extra):
    """A 1x draw and a 4x draw with centroid, both with external shading."""
    return (DrawState(shade_ext=1, attr_count=n, **extra),
            DrawState(shade_ext=1, attr_count=n, msaa4=1, centroid=1, sample_pos=CORNERS, **extra))


# BASE TEST

class PerspTest(RastTest):
    """Runs one frame and lists the primitive of every attribute mismatch beside the error."""

    kill_rate = 8

    async def scenario(self, env):
        await super().scenario(env)
        self.describe(env)

    def describe(self, env):
        if not env.model or not env.model.passes:
            return
        records = env.model.passes[-1]["records"]
        shown = set()
        for msg in env.quads.errors:
            m = ERROR_LINE.search(msg)
            if not m:
                continue
            seq = int(m.group(1))
            if seq in shown or seq >= len(records) or len(shown) >= 6:
                continue
            shown.add(seq)
            rec = records[seq]
            st = rec.state
            env.log.info(f"case seq {seq}: {rec.kind}, fill {st.fill}, msaa4 {st.msaa4}, centroid {st.centroid}, "
                         f"line_mode {st.line_mode}, attr_count {st.attr_count}")
            for k, v in enumerate(rec.verts):
                env.log.info(f"case seq {seq} v{k}: raw ({v.x}, {v.y}) snapped ({v.X}, {v.Y}) rhw {v.rhw!r} "
                             f"exponent {exponent(v.rhw)} attrs {[round(a, 9) for a in v.attrs]}")


# 1. SPREAD 1/W, SMALL AT EACH VERTEX AND AT TWO

@pyuvm.test()
class test_persp_spread_orders(PerspTest):
    # 10^0 to 10^7 between the vertices, four attributes, 1x and 4x with centroid
    def make_scene(self):
        rng = random.Random(3101)
        sc = one_pass(96, 96, clear_color=0xFF102030)
        for st in states(4):
            for lo, hi in ((0, 2), (2, 4), (4, 6), (6, 7)):
                sc.set_state(st)
                sc.draw(TOPO_TRIS, spread_triangles(rng, 6, 96, 96, 4, lo, hi))

        # second round on its own seed, so that the draws above keep their triangles
        more = random.Random(3201)
        for st in states(4):
            sc.set_state(st)
            sc.draw(TOPO_TRIS, spread_triangles(more, 24, 96, 96, 4, 0, 7))
        return close(sc)


# 2. SPREADS AROUND THE RECORD'S THRESHOLD

@pyuvm.test()
class test_persp_threshold(PerspTest):
    # biased exponents of the largest and the smallest 1/w 7, 8 and 9 apart, then of the largest and the
    # second smallest 3, 4 and 5 apart on triangles of 10 to 28 pixels, where the rule for ranges gives
    # 3 to 8 against its limit of 6, at the ends of their binades
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        edges = (("low", "high"), ("high", "low"), (None, None), ("low", "low"), ("high", "high"))
        rng = random.Random(3102)
        for st in states(3):
            sc.set_state(st)
            verts = []
            for k in range(18):
                diff = (7, 8, 9)[k % 3]
                low_edge, high_edge = edges[(k // 3) % len(edges)]
                top = rng.randrange(124, 131)
                high = binade(rng, top, high_edge)
                low = binade(rng, top - diff, low_edge)
                middle = binade(rng, rng.randrange(top - diff, top + 1))
                rhw = [high, low, middle]
                rng.shuffle(rhw)
                assert max(map(exponent, rhw)) - min(map(exponent, rhw)) == diff
                pts = triangle_at(rng, 64, 64, 10, 28)
                verts += [Vtx(x, y, rhw=w, attrs=attributes(rng, 3)) for (x, y), w in zip(pts, rhw)]
            sc.draw(TOPO_TRIS, verts)

        rng = random.Random(3202)
        for st in states(3):
            sc.set_state(st)
            verts = []
            for k in range(24):
                diff = (3, 4, 5)[k % 3]
                low_edge, high_edge = edges[(k // 3) % len(edges)]
                top = rng.randrange(124, 131)
                high = binade(rng, top, high_edge)
                second = binade(rng, top - diff, low_edge)
                smallest = binade(rng, top - diff - rng.choice((0, 0, 1, 4, 12, 20)))
                rhw = [high, second, smallest]
                rng.shuffle(rhw)
                assert sorted(map(exponent, rhw))[2] - sorted(map(exponent, rhw))[1] == diff
                pts = triangle_at(rng, 64, 64, 10, 28)
                verts += [Vtx(x, y, rhw=w, attrs=attributes(rng, 3)) for (x, y), w in zip(pts, rhw)]
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 3. A ZERO 1/W AT ONE VERTEX

@pyuvm.test()
class test_persp_zero_rhw(PerspTest):
    # one vertex at 1/w of +0, then subnormal, negative, infinite and NaN, whose attributes carry any value
    # while coverage, the image and the bound must still hold
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        for turn, rng in enumerate((random.Random(3103), random.Random(3203))):
            for st in states(4):
                sc.set_state(st)
                verts = []
                for k in range(9):
                    pts = triangle_at(rng, 64, 64, 12, 30)
                    rhw = [f32(10 ** rng.uniform(-1, 1)) for _ in range(3)]
                    rhw[k % 3] = (1e-40, -0.75, math.inf, math.nan)[k % 4] if turn else 0.0
                    verts += [Vtx(x, y, rhw=w, attrs=attributes(rng, 4)) for (x, y), w in zip(pts, rhw)]
                sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 4. ONE TO EIGHT ATTRIBUTES

@pyuvm.test()
class test_persp_attr_counts(PerspTest):
    # every attribute count with spread 1/w, the last attributes at wide magnitudes, and none at all
    def make_scene(self):
        rng = random.Random(3104)
        sc = one_pass(128, 64, clear_color=0xFF000000)
        for n in range(9):
            for st in states(n):
                sc.set_state(st)
                sc.draw(TOPO_TRIS, spread_triangles(rng, 3, 128, 64, n, 2.5, 7))
        return close(sc)


# 5. ATTRIBUTE OVERFLOW AND UNDERFLOW

def min_max_vertices(rng, n, reverse):
    """One vertex at the low end of every attribute and two at the high end, or the reverse."""
    lows, highs = [], []
    for i in range(n):
        scale = (1.0, 1e4, 1e-4, 1e30)[i % 4]
        lo = -scale * rng.uniform(0.5, 1.0)
        hi = scale * rng.uniform(0.5, 1.0)
        if i % 4 == 2:
            lo = -0.0 if reverse else 0.0
        lows.append(lo)
        highs.append(hi)
    one, two = (highs, lows) if reverse else (lows, highs)
    return [tuple(one), tuple(two), tuple(two)]


@pyuvm.test()
class test_persp_overflow(PerspTest):
    # the minimum at one vertex and the maximum at two, then the reverse, each with the small 1/w on
    # the lone vertex and on the pair, in fill and conservative mode so that centres past the edges
    # extrapolate out of the range
    def make_scene(self):
        rng = random.Random(3105)
        sc = one_pass(96, 96, clear_color=0xFF000000)
        for fill in (0, 1):
            for st in states(4, fill=fill):
                sc.set_state(st)
                verts = []
                for k in range(8):
                    reverse = k % 2
                    small = (0,) if k % 4 < 2 else (1, 2)
                    pts = triangle_at(rng, 96, 96, 8, 36)
                    rhw = spread_rhw(rng, small, rng.uniform(0, 7))
                    values = min_max_vertices(rng, 4, reverse)
                    verts += [Vtx(x, y, rhw=w, attrs=a) for (x, y), w, a in zip(pts, rhw, values)]
                sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 6. CONSERVATIVE MODE

@pyuvm.test()
class test_persp_conservative(PerspTest):
    # every pixel touched is covered, so centres outside the triangle carry clamped values
    def make_scene(self):
        rng = random.Random(3106)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        for st in states(4, fill=1):
            sc.set_state(st)
            sc.draw(TOPO_TRIS, spread_triangles(rng, 12, 64, 64, 4, 0, 7, size=(3, 24)))

        more = random.Random(3206)
        for st in states(4, fill=1):
            sc.set_state(st)
            sc.draw(TOPO_TRIS, spread_triangles(more, 12, 64, 64, 4, 0, 7, size=(3, 24)))
        return close(sc)


# 7. THIN TRIANGLES

@pyuvm.test()
class test_persp_thin(PerspTest):
    # slivers a pixel or less across and up to 60 pixels long, the small 1/w at the tip or on the base
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        for rng in (random.Random(3107), random.Random(3207)):
            placements = ((0,), (1,), (2,), (1, 2))
            for st in states(4):
                sc.set_state(st)
                verts = []
                for k in range(12):
                    angle = rng.uniform(0, 2 * math.pi)
                    length = rng.uniform(20, 60)
                    cx, cy = rng.uniform(10, 54), rng.uniform(10, 54)
                    dx, dy = math.cos(angle) * length / 2, math.sin(angle) * length / 2
                    base = rng.uniform(0.3, 1.5)
                    nx, ny = -math.sin(angle) * base / 2, math.cos(angle) * base / 2
                    pts = [(cx - dx, cy - dy), (cx + dx + nx, cy + dy + ny), (cx + dx - nx, cy + dy - ny)]
                    rhw = spread_rhw(rng, placements[k % 4], rng.uniform(2, 7))
                    verts += [Vtx(x, y, rhw=w, attrs=attributes(rng, 4)) for (x, y), w in zip(pts, rhw)]
                sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 8. LINES

@pyuvm.test()
class test_persp_lines(PerspTest):
    # aliased, wide and anti-aliased lines whose ends' 1/w differ by up to 10^7, 1x and 4x
    def make_scene(self):
        rng = random.Random(3108)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        for mode, width in ((0, 16), (1, 40), (2, 24)):
            for st in states(4, line_mode=mode, line_width=width):
                sc.set_state(st)
                verts = []
                for k in range(10):
                    angle = rng.uniform(0, 2 * math.pi)
                    length = rng.uniform(12, 50)
                    cx, cy = rng.uniform(8, 56), rng.uniform(8, 56)
                    dx, dy = math.cos(angle) * length / 2, math.sin(angle) * length / 2
                    big = 10 ** rng.uniform(-0.5, 1.0)
                    rhw = [f32(big), f32(big / 10 ** rng.uniform(0, 7))]
                    if k % 2:
                        rhw.reverse()
                    verts += [Vtx(cx - dx, cy - dy, rhw=rhw[0], attrs=attributes(rng, 4)),
                              Vtx(cx + dx, cy + dy, rhw=rhw[1], attrs=attributes(rng, 4))]
                sc.draw(TOPO_LINES, verts)
        # a strip whose 1/w falls by a decade a segment
        sc.set_state(DrawState(shade_ext=1, attr_count=2, line_mode=1, line_width=32))
        sc.draw(TOPO_LINE_STRIP, [Vtx(4 + 7 * k, 6 + 50 * (k % 2), rhw=f32(10.0 ** -k), attrs=attributes(rng, 2))
                                  for k in range(8)])
        return close(sc)


# 9. A TILE OF SMALL TRIANGLES, WITH AND WITHOUT RANGES

@pyuvm.test()
class test_persp_small_tile(PerspTest):
    # 64 triangles of one or two quads with three attributes and one small 1/w in tile 0, whose records
    # carry no ranges, and as many with two small 1/w in tile 1, where every record carries them
    kill_rate = 0

    def make_scene(self):
        rng = random.Random(3109)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState(shade_ext=1, attr_count=3, msaa4=1, sample_pos=POS4))
        verts = []
        for k in range(64):
            cx, cy = rng.uniform(2, 29), rng.uniform(2, 29)
            pts = [(cx, cy), (cx + rng.uniform(1, 2), cy + rng.uniform(-0.3, 0.3)),
                   (cx + rng.uniform(-0.3, 0.3), cy + rng.uniform(1, 2))]
            rhw = spread_rhw(rng, ((0,), (1,), (2,))[k % 3], rng.uniform(3, 6))
            verts += [Vtx(x, y, rhw=w, attrs=attributes(rng, 3)) for (x, y), w in zip(pts, rhw)]
        sc.draw(TOPO_TRIS, verts)

        more = random.Random(3209)
        verts = []
        for k in range(64):
            cx, cy = more.uniform(34, 61), more.uniform(2, 29)
            pts = [(cx, cy), (cx + more.uniform(1, 2), cy + more.uniform(-0.3, 0.3)),
                   (cx + more.uniform(-0.3, 0.3), cy + more.uniform(1, 2))]
            rhw = spread_rhw(more, ((0, 1), (1, 2), (0, 2))[k % 3], more.uniform(2, 6))
            verts += [Vtx(x, y, rhw=w, attrs=attributes(more, 3)) for (x, y), w in zip(pts, rhw)]
        sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 10. OUTLINE EDGES AND POINTS

@pyuvm.test()
class test_persp_outline_points(PerspTest):
    # each outline edge carries the range of its own two vertices, and points carry none
    def make_scene(self):
        rng = random.Random(3110)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        for mode, width in ((0, 16), (1, 32), (2, 24)):
            sc.set_state(DrawState(shade_ext=1, attr_count=4, fill=2, line_mode=mode, line_width=width))
            verts = spread_triangles(rng, 6, 64, 64, 4, 0, 7, size=(10, 30))
            for v in verts:
                v.edge = int(rng.random() < 0.8)
            sc.draw(TOPO_TRIS, verts)
        for st in states(3, point_size=40):
            sc.set_state(st)
            sc.draw(TOPO_POINTS, [Vtx(rng.uniform(2, 62), rng.uniform(2, 62), rhw=f32(10 ** rng.uniform(-7, 1)),
                                      attrs=attributes(rng, 3)) for _ in range(12)])
        return close(sc)


# 11. SUBNORMAL AND SIGNED-ZERO ATTRIBUTES

@pyuvm.test()
class test_persp_subnormal(PerspTest):
    # range ends at subnormal values and at both zeros, which order as zero
    def make_scene(self):
        rng = random.Random(3111)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        tiny = (1e-40, -1e-40, 1.4e-45, -1.4e-45, 0.0, -0.0, 1.2e-38, -1.2e-38)
        for st in states(4, fill=1) + states(4):
            sc.set_state(st)
            verts = []
            for k in range(6):
                pts = triangle_at(rng, 64, 64, 8, 28)
                rhw = spread_rhw(rng, ((0,), (1, 2), (2,))[k % 3], rng.uniform(0, 7))
                for (x, y), w in zip(pts, rhw):
                    attrs = (rng.choice(tiny), rng.choice(tiny), rng.choice(tiny) + rng.choice((0.0, 0.5)),
                             rng.uniform(-2, 2))
                    verts.append(Vtx(x, y, rhw=w, attrs=attrs))
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 12. TIES OF THE SMALLEST 1/W AND BOTH WINDINGS

@pyuvm.test()
class test_persp_ties(PerspTest):
    # equal 1/w at two or three vertices, the smallest tied or not, clockwise and counter-clockwise, so
    # that the reference vertex is chosen among equals before and after setup swaps v1 and v2
    def make_scene(self):
        rng = random.Random(3112)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        patterns = ((0, 0, 0), (0, 0, 1), (0, 1, 0), (1, 0, 0), (1, 1, 0), (1, 0, 1), (0, 1, 1))
        for st in states(4):
            sc.set_state(st)
            verts = []
            for k in range(28):
                low = f32(10 ** rng.uniform(-6, -1))
                high = f32(10 ** rng.uniform(0, 1))
                rhw = [(low, high)[b] for b in patterns[k % len(patterns)]]
                pts = triangle_at(rng, 64, 64, 8, 26)
                if k % 2:
                    pts = [pts[0], pts[2], pts[1]]
                verts += [Vtx(x, y, rhw=w, attrs=attributes(rng, 4)) for (x, y), w in zip(pts, rhw)]
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 13. 1/W AT THE ENDS OF THE BINARY32 RANGE

@pyuvm.test()
class test_persp_extreme_rhw(PerspTest):
    # the same spreads scaled by 2^-100 to 2^110, since only the ratios of the vertices' 1/w matter, with
    # attributes small enough that no product a_i * rhw leaves the binary32 range
    def make_scene(self):
        rng = random.Random(3113)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        for st in states(4):
            sc.set_state(st)
            verts = []
            for k in range(24):
                scale = 2.0 ** rng.choice((-100, -80, -60, -20, 20, 60, 100, 110))
                pts = triangle_at(rng, 64, 64, 8, 28)
                rhw = [f32(w * scale) for w in spread_rhw(rng, ((0,), (1, 2), (2,), ())[k % 4], rng.uniform(0, 6))]
                verts += [Vtx(x, y, rhw=w, attrs=tuple(rng.uniform(-8, 8) for _ in range(4)))
                          for (x, y), w in zip(pts, rhw)]
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 14. MIXED DRAWS

@pyuvm.test()
class test_persp_mixed(PerspTest):
    # draws of random fill, sample count, centroid, attribute count and line mode, one after the other on a
    # 128x128 target, so that records with and without ranges and of every length meet in the tiles. The two
    # triangles whose pixels the binary32 plane format itself cannot hold to the bound are drawn in
    # test_persp_two_small_limit instead.
    def make_scene(self):
        rng = random.Random(3114)
        sc = one_pass(128, 128, clear_color=0xFF000000)
        for d in range(16):
            n = rng.randrange(9)
            msaa = rng.randrange(2)
            st = DrawState(shade_ext=1, attr_count=n, fill=rng.choice((0, 0, 1)), msaa4=msaa,
                           centroid=msaa and rng.randrange(2), sample_pos=CORNERS if msaa else POS4,
                           line_mode=rng.randrange(3), line_width=rng.choice((16, 24, 40)))
            sc.set_state(st)
            if d % 4 == 3:
                verts = []
                for _ in range(8):
                    cx, cy = rng.uniform(0, 128), rng.uniform(0, 128)
                    rhw = [f32(10 ** rng.uniform(-7, 1)) for _ in range(2)]
                    verts += [Vtx(cx + rng.uniform(-30, 30), cy + rng.uniform(-30, 30), rhw=w,
                                  attrs=attributes(rng, n)) for w in rhw]
                sc.draw(TOPO_LINES, verts)
            else:
                verts = spread_triangles(rng, 10, 128, 128, n, 0, 7, size=(2, 50))
                tris = [verts[k:k + 3] for k in range(0, len(verts), 3)]
                sc.draw(TOPO_TRIS, [v for t in tris if raw_position(t[0]) not in LIMIT_ORIGINS for v in t])
        return close(sc)


# 15. THE LIMIT OF BINARY32 PLANES BETWEEN TWO SMALL 1/W

@pyuvm.test()
class test_persp_two_small_limit(PerspTest):
    # Two triangles of test_persp_mixed with two small 1/w, whose pixels on the edge between the small
    # vertices miss the bound even on binary32 planes about the reference vertex rounded once and
    # evaluated exactly. They are kept apart so that the other tests fail only on faults of the design.
    def make_scene(self):
        sc = one_pass(128, 128, clear_color=0xFF000000)
        sc.set_state(DrawState(shade_ext=1, attr_count=4, line_mode=1, line_width=24, sample_pos=POS4))
        words = (((27952, 4174), 0x4071E0F1, (0x40320FF7, 0x42C70EE0, 0x3F716371, 0xBC278EA6)),
                 ((39930, 18266), 0x3793D6CF, (0xC07E6AC8, 0xC31B75F8, 0x3E366E91, 0xC02AFB76)),
                 ((24740, 7199), 0x3796BFFD, (0x4010476A, 0x4345455B, 0x3F7ABA86, 0x38CC05F6)))
        sc.draw(TOPO_TRIS, [Vtx(0, 0, raw_xy=xy, rhw=from_bits(w), attrs=tuple(from_bits(a) for a in attrs))
                            for xy, w, attrs in words])
        sc.set_state(DrawState(shade_ext=1, attr_count=6, msaa4=1, centroid=1, sample_pos=CORNERS, line_width=40))
        words = (((25099, 38080), 0x3F9A295A, (0xBFFCA729, 0x42AA56D4, 0x3EB63F8C, 0x492C9589, 0xC033D9AC,
                                               0xC2E6929D)),
                 ((22216, 27519), 0x359B5877, (0x404B2F2E, 0xC3543E31, 0x3E98E68A, 0xC3FD9D90, 0x40462AAB,
                                               0x436144F9)),
                 ((29152, 37534), 0x35C27B83, (0x401471CE, 0xC2E1BE2C, 0x3D7C0D32, 0xC335FE61, 0x3FF9FAE8,
                                               0xC1CDA36F)))
        sc.draw(TOPO_TRIS, [Vtx(0, 0, raw_xy=xy, rhw=from_bits(w), attrs=tuple(from_bits(a) for a in attrs))
                            for xy, w, attrs in words])
        return close(sc)


# 16. THE CLAMP ON SLIVERS WITHOUT A SPREAD OF 1/W

def sent_values(quad, n):
    """Attribute values of a sh_out quad per covered pixel: (pixel, [n binary32 values])."""
    out = []
    for p in range(4):
        if quad["cov"] >> (4 * p) & 15:
            out.append((p, [from_bits(quad["attr"] >> (256 * p + 32 * i) & 0xFFFFFFFF) for i in range(n)]))
    return out


def flushed(value):
    """A binary32 value as the range orders it, with subnormals as zero."""
    return 0.0 if abs(value) < 2.0 ** -126 else value


def sliver(rng, width, height):
    """Three vertices in 1/16 pixel of a triangle 20 to 75 pixels long with an area2 of 1 to 200, in random
    order and orientation, whose middle passes through the target."""
    while True:
        angle = rng.uniform(0, 2 * math.pi)
        length = rng.uniform(320, 1200)
        cx, cy = rng.uniform(0, 16 * width), rng.uniform(0, 16 * height)
        dx, dy = math.cos(angle) * length, math.sin(angle) * length
        t = rng.uniform(0.2, 0.8)
        a = (round(cx - t * dx), round(cy - t * dy))
        b = (round(cx + (1 - t) * dx), round(cy + (1 - t) * dy))
        c = (round(cx + rng.uniform(-3, 3)), round(cy + rng.uniform(-3, 3)))
        area2 = (b[0] - a[0]) * (c[1] - a[1]) - (c[0] - a[0]) * (b[1] - a[1])
        if 1 <= abs(area2) <= 200:
            pts = [a, b, c]
            rng.shuffle(pts)
            return pts


class ClampTest(PerspTest):
    """Keeps every sh_out quad and checks each value against the vertex range of its primitive, with no
    tolerance, besides the scoreboard's check against the exact value."""

    kill_rate = 0

    def configure(self, env):
        self.sent = []
        check = env.quads.check

        def keep(quad):
            self.sent.append(quad)
            check(quad)

        env.quads.check = keep

    def check_ranges(self, env):
        records = env.model.passes[-1]["records"]
        outside = {}
        for quad in self.sent:
            rec = records[quad["seq"]]
            n = rec.state.attr_count
            vertex = [[bits_f32(v.attr_bits[i]) for v in rec.verts] for i in range(n)]
            for p, values in sent_values(quad, n):
                for i, got in enumerate(values):
                    lo = min(vertex[i] + [flushed(a) for a in vertex[i]])
                    hi = max(vertex[i] + [flushed(a) for a in vertex[i]])
                    if not lo <= flushed(got) <= hi:
                        key = (quad["seq"], i)
                        x, y = quad["x"] + (p & 1), quad["y"] + (p >> 1)
                        outside.setdefault(key, []).append((x, y, got, lo, hi))
        for (seq, i), pixels in sorted(outside.items()):
            x, y, got, lo, hi = max(pixels, key=lambda e: max(e[3] - e[2], e[2] - e[4]))
            env._fail(f"primitive {seq} attribute {i}: {len(pixels)} covered pixels outside the vertex range "
                      f"[{lo!r}, {hi!r}], worst ({x}, {y}) = {got!r}")
        return outside

    async def scenario(self, env):
        await super().scenario(env)
        outside = self.check_ranges(env)
        env.log.info(f"{len(self.sent)} quads checked against the vertex range, "
                     f"{sum(len(v) for v in outside.values())} pixel values outside it")


@pyuvm.test()
class test_persp_clamp_sliver(ClampTest):
    # A sliver whose gradients are about 20 per subpixel and whose 1/w lie within a factor of two, in
    # conservative fill and 4x, so that centres outside the triangle take clamped values far from the
    # reference vertex. Then random slivers of one to four attributes with 1/w near 1, 1x and 4x.
    def make_scene(self):
        sc = one_pass(64, 32, clear_color=0xFF000000)
        sc.set_state(DrawState(shade_ext=1, attr_count=1, fill=1, msaa4=1))
        points = ((36, -665), (760, 288), (235, -403))
        rhw = (1.82614541, 1.7675029, 1.42837858)
        values = (0.409380972, 0.677589715, 0.0)
        sc.draw(TOPO_TRIS, [Vtx(0, 0, raw_xy=(16 * x, 16 * y), rhw=f32(w), attrs=(a,))
                            for (x, y), w, a in zip(points, rhw, values)])

        rng = random.Random(3116)
        for n in range(1, 5):
            for st in (DrawState(shade_ext=1, attr_count=n, fill=1, msaa4=1),
                       DrawState(shade_ext=1, attr_count=n, fill=1),
                       DrawState(shade_ext=1, attr_count=n, msaa4=1, centroid=1, sample_pos=CORNERS)):
                sc.set_state(st)
                verts = []
                for _ in range(4):
                    for x, y in sliver(rng, 64, 32):
                        attrs = tuple(rng.choice((rng.uniform(0, 1), rng.uniform(-4, 4), 0.0)) for _ in range(n))
                        verts.append(Vtx(0, 0, raw_xy=(16 * x, 16 * y), rhw=f32(10 ** rng.uniform(-0.3, 0.3)),
                                         attrs=attrs))
                sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 17. THE LIMIT OF BINARY32 PLANES FAR FROM THE REFERENCE OF A LONG SLIVER

def round32(q):
    """The binary32 nearest to a rational, ties to even, as a rational (normal range)."""
    if q == 0:
        return Fraction(0)
    sign = -1 if q < 0 else 1
    q = abs(q)
    e = q.numerator.bit_length() - q.denominator.bit_length()
    if q < Fraction(2) ** e:
        e -= 1
    m = q / Fraction(2) ** (e - 23)
    whole = m.numerator // m.denominator
    rest = m - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    return sign * whole * Fraction(2) ** (e - 23)


def exact_value(verts, rhw, values, x, y):
    """Perspective-correct value at a point of a triangle, exactly, clamped to the vertex range."""
    (x0, y0), (x1, y1), (x2, y2) = verts
    area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    l1 = Fraction((x - x0) * (y2 - y0) - (x2 - x0) * (y - y0), area2)
    l2 = Fraction((x1 - x0) * (y - y0) - (x - x0) * (y1 - y0), area2)
    lam = (1 - l1 - l2, l1, l2)
    w = sum(lam[k] * rhw[k] for k in range(3))
    q = sum(lam[k] * rhw[k] * values[k] for k in range(3))
    return min(max(q / w, min(values)), max(values))


def rounded_planes(verts, rhw, values):
    """Binary32 planes of q and rhw about the vertex of smallest rhw, each word rounded once from the exact
    plane: (reference, [(value, d/dX, d/dY)] for rhw and q)."""
    ref = min(range(3), key=lambda k: (rhw[k], k))
    (x0, y0), (x1, y1), (x2, y2) = verts
    area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    planes = []
    for f in (rhw, [rhw[k] * values[k] for k in range(3)]):
        gx = Fraction((f[1] - f[0]) * (y2 - y0) - (f[2] - f[0]) * (y1 - y0), 1) / area2
        gy = Fraction((f[2] - f[0]) * (x1 - x0) - (f[1] - f[0]) * (x2 - x0), 1) / area2
        planes.append((round32(f[ref]), round32(gx), round32(gy)))
    return ref, planes


def plane_value(verts, rhw, values, planes, x, y):
    """Value of the rounded planes at a point, evaluated exactly and clamped to the vertex range."""
    ref, ((w0, wx, wy), (q0, qx, qy)) = planes
    dx, dy = x - verts[ref][0], y - verts[ref][1]
    w = w0 + wx * dx + wy * dy
    q = q0 + qx * dx + qy * dy
    return min(max(q / w, min(values)), max(values))


@pyuvm.test()
class test_persp_long_sliver_limit(ClampTest):
    # A sliver whose reference vertex lies far out in the guard band, with 1/w within a factor of two. The
    # test prints the largest error of the block on covered pixels, and that of binary32 planes rounded once
    # from the exact planes and evaluated exactly, in units of the tolerance, and fails on the first.
    def make_scene(self):
        sc = one_pass(32, 32, clear_color=0xFF000000)
        sc.set_state(DrawState(shade_ext=1, attr_count=2))
        points = ((-16384, -16384), (4.7701, 11.9117), (6.0896, 13.0264))
        rhw = (1.0, 1.8598, 1.0048)
        values = ((0.5, 0.25), (1.0, 0.0), (0.0, 1.0))
        sc.draw(TOPO_TRIS, [Vtx(x, y, rhw=f32(w), attrs=a) for (x, y), w, a in zip(points, rhw, values)])
        return close(sc)

    async def scenario(self, env):
        await super().scenario(env)
        rec = env.model.passes[-1]["records"][0]
        verts = [(v.X, v.Y) for v in rec.verts]
        rhw = [Fraction(v.rhw) for v in rec.verts]
        n = rec.state.attr_count
        block = planes = 0.0
        where = None
        for i in range(n):
            values = [Fraction(bits_f32(v.attr_bits[i])) for v in rec.verts]
            tol = Fraction(2) ** -12 * max(1, max(abs(a) for a in values))
            rounded = rounded_planes(verts, rhw, values)
            for quad in self.sent:
                for p, got in sent_values(quad, n):
                    x, y = 16 * (quad["x"] + (p & 1)) + 8, 16 * (quad["y"] + (p >> 1)) + 8
                    exact = exact_value(verts, rhw, values, x, y)
                    error = float(abs(Fraction(got[i]) - exact) / tol)
                    if error > block:
                        block, where = error, (quad["x"] + (p & 1), quad["y"] + (p >> 1), i)
                    planes = max(planes, float(abs(plane_value(verts, rhw, values, rounded, x, y) - exact) / tol))
        env.figure("block_error", block, "tolerances", 1.0,
                   f"largest error of sh_out on covered pixels, at pixel {where[:2]} attribute {where[2]}"
                   if where else "no covered pixel")
        env.figure("plane_error", planes, "tolerances", 1.0,
                   "binary32 planes rounded once from the exact planes and evaluated exactly, same pixels")


# 18. 1/W AT THE BOTTOM OF THE NORMAL RANGE, TRIANGLES

def fair_rhw(rng, biased, count=3):
    """count binary32 1/w within a factor of two of each other, the smallest in the binade of the biased
    exponent and at its low end for a third of the calls."""
    low = binade(rng, biased, "low" if rng.random() < 1 / 3 else None)
    return [f32(low * rng.uniform(1.0, 2.0 - 2.0 ** -20)) if k else low for k in range(count)]


def product_scale(values, rhw_max):
    """The power of two, at most 1, that keeps every |a| * rhw_max below 2^127."""
    top = max([abs(a) for a in values] + [1.0])
    return 2.0 ** min(0, math.floor(math.log2(2.0 ** 127 / (top * rhw_max))))


class PerspSweepTest(PerspTest):
    """Lists how many covered pixel values of each primitive miss the bound, beside the cases of PerspTest."""

    def describe(self, env):
        super().describe(env)
        if not env.model or not env.model.passes:
            return
        misses = {}
        for msg in env.quads.errors:
            m = ERROR_LINE.search(msg)
            if m:
                misses[int(m.group(1))] = misses.get(int(m.group(1)), 0) + 1
        total = len(env.model.passes[-1]["records"])
        listed = ", ".join(f"{seq}: {count}" for seq, count in sorted(misses.items()))
        env.log.info(f"{len(misses)} of {total} primitives miss the bound (seq: values) {listed}")


@pyuvm.test()
class test_persp_low_rhw_tris(PerspSweepTest):
    # Triangles whose 1/w lie within a factor of two of each other in every binade from 2^-126 to 2^-100,
    # where q_i = a_i * rhw, its differences and the gradients of both planes fall below the normal range
    # at the scale of the vertices' 1/w. First a triangle in 4x with centroid whose pixel (27, 31) takes
    # sample 0 at (5, 13), and one whose exact rhw d/dX (6.27e-39) and q d/dY (1.11e-38) are subnormal at
    # 2^-116, also drawn at 2^-118 and 2^-120. Then 1 to 8 attributes in 1x and 4x with centroid, and the
    # same triangles again with their 1/w scaled into 2^100 to 2^127 and their attributes by a power of two
    # that keeps every product a_i * rhw below 2^127.
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState(shade_ext=1, attr_count=1, msaa4=1, centroid=1,
                               sample_pos=((5, 13), (11, 3), (1, 7), (15, 9))))
        points = ((994, 412), (476, 959), (-88, 600))
        rhw = (1.94652704e-34, 2.87196527e-34, 2.36949608e-34)
        values = (0.762375712, 0.389383644, 0.077174753)
        sc.draw(TOPO_TRIS, [Vtx(0, 0, raw_xy=(16 * x, 16 * y), rhw=f32(w), attrs=(f32(a),))
                            for (x, y), w, a in zip(points, rhw, values)])

        points = ((32, 48), (448, 80), (160, 464))
        values = (0.1, 0.9, 0.5)
        for st in states(1):
            sc.set_state(st)
            sc.draw(TOPO_TRIS, [Vtx(0, 0, raw_xy=(16 * x, 16 * y), rhw=f32(m * 2.0 ** e), attrs=(f32(a),))
                                for e in (-116, -118, -120)
                                for (x, y), m, a in zip(points, (1.25, 1.5, 1.75), values)])

        rng = random.Random(3118)
        draws = []
        for n in range(1, 9):
            for st in states(n):
                tris = []
                for _ in range(2):
                    pts = triangle_at(rng, 64, 64, 8, 28)
                    rhw = fair_rhw(rng, 1 + (len(draws) * 2 + len(tris)) % 27)
                    rng.shuffle(rhw)
                    tris.append([(x, y, w, attributes(rng, n)) for (x, y), w in zip(pts, rhw)])
                draws.append((st, tris))
                sc.set_state(st)
                sc.draw(TOPO_TRIS, [Vtx(x, y, rhw=w, attrs=a) for t in tris for x, y, w, a in t])

        # the same triangles with the largest 1/w in a binade from 2^100 to 2^126
        for st, tris in draws:
            sc.set_state(st)
            verts = []
            for t in tris:
                top = max(w for _, _, w, _ in t)
                shift = rng.randrange(100, 127) - (exponent(top) - 127)
                scales = [product_scale([values[i] for *_, values in t], math.ldexp(top, shift))
                          for i in range(st.attr_count)]
                verts += [Vtx(x, y, rhw=f32(math.ldexp(w, shift)),
                              attrs=tuple(a * c for a, c in zip(values, scales))) for x, y, w, values in t]
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 19. 1/W AT BOTH ENDS OF THE BINARY32 RANGE, LINES AND POINTS

def line_ends(rng, width, height):
    """Two ends in pixels of a line 12 to 50 pixels long through the target."""
    angle = rng.uniform(0, 2 * math.pi)
    length = rng.uniform(12, 50)
    cx, cy = rng.uniform(8, width - 8), rng.uniform(8, height - 8)
    dx, dy = math.cos(angle) * length / 2, math.sin(angle) * length / 2
    return (cx - dx, cy - dy), (cx + dx, cy + dy)


def top_rhw(rng, biased, count):
    """count binary32 1/w within a factor of two of each other, the largest in the binade of the biased
    exponent and at its high end for a third of the calls."""
    high = binade(rng, biased, "high" if rng.random() < 1 / 3 else None)
    return [f32(high / rng.uniform(1.0, 2.0 - 2.0 ** -20)) if k else high for k in range(count)]


def scaled_vertices(rng, pts, rhw, n):
    """Vertices with attributes scaled by a power of two, one for each attribute, so that every a_i * rhw
    stays below 2^127."""
    values = [attributes(rng, n) for _ in pts]
    scales = [product_scale([v[i] for v in values], max(rhw)) for i in range(n)]
    return [Vtx(x, y, rhw=w, attrs=tuple(a * c for a, c in zip(v, scales)))
            for (x, y), w, v in zip(pts, rhw, values)]


@pyuvm.test()
class test_persp_low_rhw_lines(PerspSweepTest):
    # Lines whose ends' 1/w lie within a factor of two of each other near 2^-126, where q_i and the
    # gradients along the line fall below the normal range at the scale of the ends' 1/w, and near 2^127
    # with attributes small enough that every a_i * rhw stays below 2^127. First two wide lines of half
    # width one subpixel with attribute 0 at 0.1 and 0.9, the second with 1/w of exactly 2^-126 at its
    # first end, and the same lines 3 pixels wide. Then aliased, wide (line_width 0 and 48) and
    # anti-aliased lines of four attributes in 1x and 4x with centroid, and points of either 1/w.
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        lines = (((308, 699), (462, 145), 3.76158192e-37, 7.14700556e-37),
                 ((382, 455), (267, 414), 2.0 ** -126, 2.23343924e-38))
        for width in (0, 48):
            sc.set_state(DrawState(shade_ext=1, attr_count=2, line_mode=1, line_width=width))
            verts = []
            for first, second, w0, w1 in lines:
                verts += [Vtx(0, 0, raw_xy=(16 * first[0], 16 * first[1]), rhw=f32(w0), attrs=(f32(0.1), -2.5)),
                          Vtx(0, 0, raw_xy=(16 * second[0], 16 * second[1]), rhw=f32(w1), attrs=(f32(0.9), 40.0))]
            sc.draw(TOPO_LINES, verts)

        rng = random.Random(3119)
        for mode, width in ((0, 16), (1, 0), (1, 48), (2, 24)):
            for st in states(4, line_mode=mode, line_width=width):
                sc.set_state(st)
                verts = []
                for k in range(7):
                    rhw = fair_rhw(rng, rng.randrange(1, 5), 2) if k < 4 else top_rhw(rng, rng.randrange(250, 255), 2)
                    if k % 2:
                        rhw.reverse()
                    verts += scaled_vertices(rng, line_ends(rng, 64, 64), rhw, 4)
                sc.draw(TOPO_LINES, verts)

        for st in states(4, point_size=40):
            sc.set_state(st)
            verts = []
            for k in range(8):
                rhw = fair_rhw(rng, rng.randrange(1, 3), 1) if k % 2 else top_rhw(rng, rng.randrange(250, 255), 1)
                verts += scaled_vertices(rng, [(rng.uniform(2, 62), rng.uniform(2, 62))], rhw, 4)
            sc.draw(TOPO_POINTS, verts)
        return close(sc)


# 20. PRODUCTS a_i * rhw PAST THE BINARY32 RANGE

def large_attributes(rng, n, rhw_min, count):
    """Attribute values of count vertices. Each attribute takes a largest magnitude 2^t and its vertices
    random signs and 1/4 to 1 of it, with t from 20 to 30 for attribute 0 and, for the others, from where
    2^t * rhw_min reaches 2^128 up to 100. Every fourth attribute lies in [0, 1] instead."""
    least = 128 - math.floor(math.log2(rhw_min))
    columns = []
    for i in range(n):
        if i % 4 == 3:
            columns.append([rng.uniform(0, 1) for _ in range(count)])
            continue
        top = rng.uniform(20, 30) if i == 0 else rng.uniform(min(least, 99), 100)
        columns.append([rng.choice((-1, 1)) * 2.0 ** top * rng.uniform(0.25, 1) for _ in range(count)])
    return [tuple(f32(c[k]) for c in columns) for k in range(count)]


@pyuvm.test()
class test_persp_high_products(PerspSweepTest):
    # Triangles and lines whose 1/w lie within a factor of two of each other from 2^96 to 2^127, with
    # attribute 0 up to 2^30 and the others up to 2^100, so that a_i * rhw passes 2^128 at one vertex or
    # more, while the exact values stay finite. Two, four and eight attributes, in 1x and in 4x with
    # centroid, then aliased, wide and anti-aliased lines of two and four attributes.
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        rng = random.Random(3120)
        for n in (2, 4, 8):
            for st in states(n):
                sc.set_state(st)
                verts = []
                for k in range(6):
                    pts = triangle_at(rng, 64, 64, 8, 28)
                    rhw = top_rhw(rng, rng.randrange(224, 255) if k % 2 else rng.randrange(224, 239), 3)
                    rng.shuffle(rhw)
                    values = large_attributes(rng, n, min(rhw), 3)
                    verts += [Vtx(x, y, rhw=w, attrs=a) for (x, y), w, a in zip(pts, rhw, values)]
                sc.draw(TOPO_TRIS, verts)

        for mode, width in ((0, 16), (1, 0), (1, 48), (2, 24)):
            for n in (2, 4):
                sc.set_state(DrawState(shade_ext=1, attr_count=n, line_mode=mode, line_width=width))
                verts = []
                for k in range(4):
                    rhw = top_rhw(rng, rng.randrange(224, 255), 2)
                    if k % 2:
                        rhw.reverse()
                    values = large_attributes(rng, n, min(rhw), 2)
                    verts += [Vtx(x, y, rhw=w, attrs=a) for (x, y), w, a in zip(line_ends(rng, 64, 64), rhw, values)]
                sc.draw(TOPO_LINES, verts)
        return close(sc)


# 21. ONE 1/W FAR BELOW THE OTHERS, EVALUATED ON THE REFERENCE VERTEX

# sample positions with one sample on the pixel centre, as sample 2 and as sample 1
CENTRE_THIRD = ((2, 3), (13, 2), (8, 8), (5, 14))
CENTRE_SECOND = ((12, 12), (8, 8), (3, 10), (10, 2))
LINE_STEPS = ((1, 0), (0, 1), (1, 1), (1, 2), (2, 1))


def pixel_centre(px, py):
    """Raw position in 1/256 pixel of the centre of pixel (px, py), which snaps to (16*px + 8, 16*py + 8)."""
    return 256 * px + 128, 256 * py + 128


def far_rhw(rng, count):
    """count binary32 1/w: the first 2^30 to 2^90 below the smallest of the others, which lie within a factor
    of two of each other anywhere in the normal range, with the largest near 2^128 or the first near 2^-126
    for a quarter of the calls each."""
    ratio = rng.uniform(30.01, 89.99)
    pick = rng.random()
    if pick < 1 / 4:
        top = rng.uniform(127.5, 127.99)
    elif pick < 1 / 2:
        top = rng.uniform(-125 + ratio, -124.5 + ratio)
    else:
        top = rng.uniform(-125 + ratio, 127.99)
    high = f32(2.0 ** top)
    others = [high] + [f32(high / rng.uniform(1.0, 2.0 - 2.0 ** -20)) for _ in range(count - 2)]
    rng.shuffle(others)
    small = f32(min(others) / 2.0 ** ratio)
    assert small >= 2.0 ** -126 and 2.0 ** 30 <= min(others) / small <= 2.0 ** 90
    return [small] + others


def tri_covers(pts, x, y):
    """Whether a triangle of snapped vertices covers the sample (x, y) under the edge rule."""
    a, b, c = pts
    if (b[0] - a[0]) * (c[1] - a[1]) - (c[0] - a[0]) * (b[1] - a[1]) < 0:
        b, c = c, b
    for (xa, ya), (xb, yb) in ((a, b), (b, c), (c, a)):
        ea, eb = ya - yb, xb - xa
        e = ea * (x - xa) + eb * (y - ya)
        if e < 0 or e == 0 and not (ea > 0 or ea == 0 and eb > 0):
            return False
    return True


def evaluated_at(st, pts, px, py):
    """The subpixel point where a draw of st evaluates the attributes of pixel (px, py) of a triangle of snapped
    vertices, or None when no sample of the pixel is covered."""
    positions = st.sample_pos if st.msaa4 else st.sample_pos[:1]
    covered = [tri_covers(pts, 16 * px + sx, 16 * py + sy) for sx, sy in positions]
    if not any(covered):
        return None
    if st.msaa4 and st.centroid and not all(covered):
        sx, sy = positions[covered.index(True)]
        return 16 * px + sx, 16 * py + sy
    return 16 * px + 8, 16 * py + 8


def fair_triangle(rng, st, ref):
    """Three pixels of a triangle 8 to 40 pixels across on a 64x64 target, with no angle much below 20
    degrees, whose vertex ref is where st evaluates the pixel that holds it."""
    while True:
        pixels = [(rng.randrange(64), rng.randrange(64)) for _ in range(3)]
        (x0, y0), (x1, y1), (x2, y2) = pixels
        area2 = abs((x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0))
        longest = max((xa - xb) ** 2 + (ya - yb) ** 2 for (xa, ya), (xb, yb) in zip(pixels, pixels[1:] + pixels[:1]))
        if not 64 <= longest <= 1600 or area2 < 0.3 * longest:
            continue
        snapped = [(16 * x + 8, 16 * y + 8) for x, y in pixels]
        if evaluated_at(st, snapped, *pixels[ref]) == snapped[ref]:
            return pixels


def axis_line(rng, step):
    """Two pixels of a line along step with random signs, 6 to 30 pixels along its major axis, on a 64x64
    target."""
    major = max(step)
    while True:
        sx, sy = rng.choice((-1, 1)), rng.choice((-1, 1))
        k = rng.randint(-(-6 // major), 30 // major)
        x0, y0 = rng.randrange(64), rng.randrange(64)
        x1, y1 = x0 + sx * step[0] * k, y0 + sy * step[1] * k
        if 0 <= x1 < 64 and 0 <= y1 < 64:
            return (x0, y0), (x1, y1)


@pyuvm.test()
class test_persp_vertex_small_rhw(PerspSweepTest):
    # Fair triangles on pixel centres whose reference vertex has a 1/w 2^30 to 2^90 below the two others, so
    # that the gradient terms of both planes lie far above the value at the reference. Every triangle is
    # chosen so that the pixel holding its reference vertex is evaluated exactly on it: at the centre in 1x
    # and in 4x without centroid, and on a sample at the centre in 4x with centroid. One to eight
    # attributes. Then aliased and wide lines (line_width 0 and 96) horizontal, vertical, diagonal and at
    # slopes 2 and 1/2 from such a 1/w on a pixel centre, in 1x and 4x with centroid, whose first pixel and,
    # on wide lines, the cap pixels across the first end are evaluated where the gradient terms sum to zero.
    # Two lines of every ten have the small 1/w at the second end instead.
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        rng = random.Random(3121)
        for n in range(1, 9):
            st = (DrawState(shade_ext=1, attr_count=n),
                  DrawState(shade_ext=1, attr_count=n, msaa4=1, centroid=1, sample_pos=POS4),
                  DrawState(shade_ext=1, attr_count=n, msaa4=1, centroid=1, sample_pos=CENTRE_THIRD),
                  DrawState(shade_ext=1, attr_count=n, msaa4=1, sample_pos=CENTRE_SECOND))[n % 4]
            sc.set_state(st)
            verts = []
            for ref in range(3):
                pixels = fair_triangle(rng, st, ref)
                rhw = far_rhw(rng, 3)
                rhw = rhw[1:ref + 1] + rhw[:1] + rhw[ref + 1:]
                verts += [Vtx(0, 0, raw_xy=pixel_centre(*p), rhw=w, attrs=attributes(rng, n))
                          for p, w in zip(pixels, rhw)]
            sc.draw(TOPO_TRIS, verts)

        line_states = ((DrawState(shade_ext=1, attr_count=3, line_mode=0), 0),
                       (DrawState(shade_ext=1, attr_count=1, line_mode=1, line_width=0), 0),
                       (DrawState(shade_ext=1, attr_count=8, line_mode=1, line_width=96), 0),
                       (DrawState(shade_ext=1, attr_count=6, line_mode=0, msaa4=1, centroid=1, sample_pos=POS4), 1),
                       (DrawState(shade_ext=1, attr_count=4, line_mode=1, line_width=96, msaa4=1, centroid=1,
                                  sample_pos=POS4), 1))
        for st, turn in line_states:
            sc.set_state(st)
            verts = []
            for k in range(10):
                ends = axis_line(rng, LINE_STEPS[k % 5])
                rhw = far_rhw(rng, 2)
                if k % 5 == (turn + k // 5) % 5:
                    rhw.reverse()
                verts += [Vtx(0, 0, raw_xy=pixel_centre(*p), rhw=w, attrs=attributes(rng, st.attr_count))
                          for p, w in zip(ends, rhw)]
            sc.draw(TOPO_LINES, verts)
        return close(sc)


# 22. LEVEL LINES OF THE 1/W PLANE THROUGH THE REFERENCE VERTEX

LEVEL_STEPS = ((5, 3), (7, 2), (3, 5), (2, 7), (-5, 3), (7, -2), (-3, -5), (-2, 7))
LEVEL_SPREADS = (10, 14, 17, 20, 24, 30, 40, 50, 60)


def level_triangle(rng, step, spread):
    """Snapped vertices and 1/w of a flat triangle (reference vertex, then the vertex ahead along step and
    the one behind) whose 1/w plane is level along step through the reference vertex, to binary32 precision.
    The reference 1/w lies about 2^spread below the others, and its vertex sits 0 to 3 times step (in
    subpixels) short of a pixel centre, so that this centre and the centres 16 times step on either side lie
    on the level line just outside the edges that meet there."""
    dx, dy = step
    side = rng.choice((-1, 1))
    nx, ny = -side * dy, side * dx
    while True:
        ahead, rise = rng.randint(40, 60), rng.randint(2, 4)
        behind, drop = rng.randint(30, 45), rng.randint(1, 4)
        if 1 / 4 <= drop / rise <= 2:
            break
    cx, cy = rng.randrange(12, 52), rng.randrange(12, 52)
    back = rng.randrange(4)
    x0, y0 = 16 * cx + 8 - back * dx, 16 * cy + 8 - back * dy
    pts = [(x0, y0), (x0 + ahead * dx + rise * nx, y0 + ahead * dy + rise * ny),
           (x0 - behind * dx + drop * nx, y0 - behind * dy + drop * ny)]

    # the plane is level along step when (rhw2 - rhw0) / (rhw1 - rhw0) = drop / rise
    high = f32(2.0 ** rng.uniform(-4, 4))
    low = f32(high * 2.0 ** -spread * rng.uniform(1.0, 2.0))
    third = float(round32(Fraction(low) + (Fraction(high) - Fraction(low)) * Fraction(drop, rise)))
    return pts, [low, high, third]


def level_values(rng):
    """Six attributes at the three vertices of level_triangle, at spans of 4, 300, 1, 10^-6 to 10^6, 10^5 and 40.
    All but attributes 3 and 5 are equal at the two vertices away from the reference, so that their values on
    the level line stay inside the range instead of clamping. Attribute 5 differs there by one unit in the last
    place."""
    vertices = ([], [], [])
    for span in (4.0, 300.0, 1.0, None, 1e5, 40.0):
        if span is None:
            column = [rng.choice((-1, 1)) * 10 ** rng.uniform(-6, 6) for _ in range(3)]
        else:
            low = 0.0 if span == 1.0 else -span
            column = [rng.uniform(low, span), f32(rng.uniform(low, span))]
            column.append(from_bits(f32_bits(column[1]) + 1) if span == 40.0 else column[1])
        for k in range(3):
            vertices[k].append(f32(column[k]))
    return [tuple(v) for v in vertices]


def level_offset(verts, rhw, x, y):
    """The exact 1/w at a point over that of the reference vertex, and its difference from the reference over
    the sum of the magnitudes of the two gradient terms, which is about 2^-24 on the level line."""
    ref = min(range(3), key=lambda k: (rhw[k], k))
    (x0, y0), (x1, y1), (x2, y2) = verts
    area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    gx = Fraction((rhw[1] - rhw[0]) * (y2 - y0) - (rhw[2] - rhw[0]) * (y1 - y0)) / area2
    gy = Fraction((rhw[2] - rhw[0]) * (x1 - x0) - (rhw[1] - rhw[0]) * (x2 - x0)) / area2
    dx, dy = x - verts[ref][0], y - verts[ref][1]
    terms = abs(gx * dx) + abs(gy * dy)
    w = rhw[ref] + gx * dx + gy * dy
    return w / rhw[ref], (abs(w - rhw[ref]) / terms if terms else Fraction(0))


def evaluation_point(st, quad, p):
    """Subpixel point where a pixel of a sh_out quad is evaluated, from its coverage."""
    x, y = quad["x"] + (p & 1), quad["y"] + (p >> 1)
    mask = quad["cov"] >> (4 * p) & 15
    if st.msaa4 and st.centroid and mask != 15:
        sx, sy = st.sample_pos[(mask & -mask).bit_length() - 1]
        return x, y, 16 * x + sx, 16 * y + sy
    return x, y, 16 * x + 8, 16 * y + 8


@pyuvm.test()
class test_persp_level_line(ClampTest):
    # Flat triangles whose reference 1/w lies 2^10 to 2^60 below the two others, with the level line of the
    # 1/w plane through the reference vertex at slopes 3:5, 2:7 and their mirror images, running just outside
    # the two edges that meet there. Conservative fill in 1x and 4x, and 4x with and without centroid, so that
    # centres on the level line are covered. Every sent value is compared with the exact value, and so are
    # the model's double-precision value and binary32 planes rounded once from the exact planes and evaluated
    # exactly. The test fails when a sent value misses the bound against the exact value, or lies outside
    # the vertex range by more than the read-back of the vertex values allows.
    def make_scene(self):
        sc = one_pass(64, 64, clear_color=0xFF000000)
        rng = random.Random(3122)
        for st in (DrawState(shade_ext=1, attr_count=6, fill=1),
                   DrawState(shade_ext=1, attr_count=6, fill=1, msaa4=1, centroid=1, sample_pos=CORNERS),
                   DrawState(shade_ext=1, attr_count=6, msaa4=1, centroid=1, sample_pos=CORNERS),
                   DrawState(shade_ext=1, attr_count=6, msaa4=1, sample_pos=CORNERS)):
            sc.set_state(st)
            verts = []
            for k in range(18):
                step, spread = LEVEL_STEPS[k % len(LEVEL_STEPS)], LEVEL_SPREADS[k % len(LEVEL_SPREADS)]
                pts, rhw = level_triangle(rng, step, spread)
                values = level_values(rng)

                # the reference at each vertex in turn, in both windings
                order = [(j + k) % 3 for j in range(3)]
                if k // 3 % 2:
                    order = [order[0], order[2], order[1]]
                verts += [Vtx(0, 0, raw_xy=(16 * pts[j][0], 16 * pts[j][1]), rhw=rhw[j], attrs=values[j])
                          for j in order]
            sc.draw(TOPO_TRIS, verts)
        return close(sc)

    def check_ranges(self, env):
        """Checks each value against the vertex range of its primitive. Where the record carries no range, the
        vertex values are read back from the planes, and a value may lie outside by under a quarter of the
        bound."""
        records = env.model.passes[-1]["records"]
        outside = {}
        worst = (0.0, None)
        for quad in self.sent:
            rec = records[quad["seq"]]
            n = rec.state.attr_count
            allowance = 0.0 if env.model.record_ranges(rec) else 0.25
            for p, values in sent_values(quad, n):
                for i, got in enumerate(values):
                    vertex = [flushed(bits_f32(v.attr_bits[i])) for v in rec.verts]
                    tol = 2.0 ** -12 * max(1.0, max(abs(a) for a in vertex))
                    excess = max(min(vertex) - flushed(got), flushed(got) - max(vertex), 0.0) / tol
                    if not excess <= 0:
                        x, y = quad["x"] + (p & 1), quad["y"] + (p >> 1)
                        outside.setdefault((quad["seq"], i), []).append((x, y, got, excess, allowance))
                        if not excess <= worst[0]:
                            worst = (excess, (quad["seq"], x, y, i, allowance))
        over = [e for pixels in outside.values() for e in pixels if not e[3] <= e[4]]
        seq, x, y, i, allowance = worst[1] or (None, None, None, None, 0.0)
        env.figure("range_excess", worst[0], "tolerances", allowance,
                   f"largest distance of a value outside the vertex range, seq {seq} pixel ({x}, {y}) attribute {i}"
                   if worst[1] else "every value inside its range")
        if over:
            x, y, got, excess, allowance = max(over, key=lambda e: e[3] - e[4])
            env._fail(f"{len(over)} covered pixel values outside the vertex range by more than allowed, "
                      f"worst ({x}, {y}) = {got!r}, {excess:.3f} tolerances against {allowance:.3f}")
        return outside

    async def scenario(self, env):
        await super().scenario(env)
        records = env.model.passes[-1]["records"]
        rows = []
        planes = {}
        level = pixels = 0
        for quad in self.sent:
            rec = records[quad["seq"]]
            st = rec.state
            n = st.attr_count
            verts = [(v.X, v.Y) for v in rec.verts]
            rhw = [Fraction(v.rhw) for v in rec.verts]
            for p, got in sent_values(quad, n):
                px, py, x, y = evaluation_point(st, quad, p)
                ratio, off = level_offset(verts, rhw, x, y)
                on_line = off < Fraction(2) ** -16
                level += on_line
                pixels += 1
                model = env.model._attr_ref(rec, np.array([[x]]), np.array([[y]]))
                for i in range(n):
                    values = [Fraction(bits_f32(v.attr_bits[i])) for v in rec.verts]
                    tol = Fraction(2) ** -12 * max(1, max(abs(a) for a in values))
                    if (quad["seq"], i) not in planes:
                        planes[quad["seq"], i] = rounded_planes(verts, rhw, values)
                    exact = exact_value(verts, rhw, values, x, y)
                    sent = float(abs(Fraction(got[i]) - exact) / tol) if math.isfinite(got[i]) else math.inf
                    plane = float(abs(plane_value(verts, rhw, values, planes[quad["seq"], i], x, y) - exact) / tol)
                    double = float(model[i][0, 0])
                    double = float(abs(Fraction(double) - exact) / tol) if math.isfinite(double) else math.inf
                    rows.append((sent, plane, double, quad["seq"], px, py, i, x, y, float(ratio), on_line))

        # per failing value, worst first
        failing = sorted((r for r in rows if max(r[:3]) > 1), reverse=True)
        for sent, plane, double, seq, px, py, i, x, y, ratio, on_line in failing[:30]:
            env.log.info(f"level seq {seq} pixel ({px}, {py}) attribute {i} at ({x}, {y}): sh_out {sent:.3f}, "
                         f"planes {plane:.3f}, model {double:.3f} tolerances; rhw {ratio:.6g} of the reference"
                         + (", on the level line" if on_line else ""))
        missed = [r for r in rows if r[0] > 1]
        env.log.info(f"{len(rows)} values on {pixels} covered pixels, {level} of them on a level line; over "
                     f"the bound: sh_out {len(missed)}, planes {sum(r[1] > 1 for r in rows)}, "
                     f"model {sum(r[2] > 1 for r in rows)}; sh_out over where the planes hold "
                     f"{sum(r[1] <= 1 for r in missed)}")

        worst = max(rows, default=None)
        if worst:
            env.figure("block_error", worst[0], "tolerances", 1.0,
                       f"largest error of sh_out against the exact value, seq {worst[3]} pixel {worst[4:6]} "
                       f"attribute {worst[6]}, where the planes give {worst[1]:.3f}")
            env.figure("plane_error", max(r[1] for r in rows), "tolerances", 1.0,
                       "binary32 planes rounded once from the exact planes and evaluated exactly, same pixels")
            env.figure("model_error", max(r[2] for r in rows), "tolerances", 1.0,
                       "double-precision value of the model against the exact value, same pixels")
        if missed:
            env._fail(f"{len(missed)} covered pixel values miss the bound against the exact value, worst "
                      f"{worst[0]:.3f} tolerances at seq {worst[3]} pixel {worst[4:6]} attribute {worst[6]}")
