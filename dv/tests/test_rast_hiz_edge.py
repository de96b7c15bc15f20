import os
import random
import sys

import numpy as np
import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from mdr_model import gradient, recip  # noqa: E402
from ring import TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_TRIS, DrawState, Vtx  # noqa: E402
from stimulus import color  # noqa: E402
from test_rast_hiz import (ALWAYS, CORNERS, EQUAL, FUNC_NAMES, GEQUAL, GREATER, INCR, INVERT, KEEP,  # noqa: E402
                           LEQUAL, LESS, NEVER, NOTEQUAL, POS4, Z_MAX, HizTest, block_range,
                           rect, state)

HALF = 1 << 15
MID = 1 << 23
FAR = 16380 * 16           # subpixels, inside the guard band
PMIN, PMAX = 0, 1
LOW_HIGH = ((0, 0), (1, 0), (0, 1), (1, 1))


# PLANES OF THE SPECIFICATION

def at(x, y, z, attrs=(1.0, 1.0, 1.0, 1.0)):
    """A vertex at subpixel (x, y)."""
    return Vtx(0, 0, z=z, attrs=attrs, raw_xy=(16 * x, 16 * y))


def tri_plane(points):
    """(Z0, gx, gy, X0, Y0) of a triangle of subpixel points (X, Y, z), as setup forms it."""
    (x0, y0, z0), p1, p2 = points
    area2 = (p1[0] - x0) * (p2[1] - y0) - (p2[0] - x0) * (p1[1] - y0)
    if area2 < 0:
        p1, p2, area2 = p2, p1, -area2
    rcp = recip(area2)
    d1, d2 = p1[2] - z0, p2[2] - z0
    nx = d1 * (p2[1] - y0) - d2 * (p1[1] - y0)
    ny = d2 * (p1[0] - x0) - d1 * (p2[0] - x0)
    return z0, gradient(nx, rcp, 40), gradient(ny, rcp, 40), x0, y0


def plane_value(plane, x, y):
    z0, gx, gy, x0, y0 = plane
    return z0 * 65536 + gx * (x - x0) + gy * (y - y0)


def plane_z(plane, x, y):
    return min(max((plane_value(plane, x, y) + HALF) >> 16, 0), Z_MAX)


def corner_of(plane, xb, yb, which):
    _, gx, gy, _, _ = plane
    low_x, low_y = gx >= 0, gy >= 0
    if which == PMAX:
        low_x, low_y = not low_x, not low_y
    return (xb if low_x else xb + 127), (yb if low_y else yb + 127)


def plane_range(plane, xb, yb):
    return tuple(plane_z(plane, *corner_of(plane, xb, yb, which)) for which in (PMIN, PMAX))


def solve(shape, xb, yb, which, target):
    """Points of shape(z0) with z0 chosen so that the block's pmin or pmax is exactly target."""
    value = plane_range(tri_plane(shape(MID)), xb, yb)[which]
    points = shape(MID + target - value)
    got = plane_range(tri_plane(points), xb, yb)[which]
    if got != target or any(not 0 <= z <= Z_MAX for _, _, z in points):
        raise ValueError(f"no plane with {'pmax' if which else 'pmin'} {target:#x} in block ({xb}, {yb}): "
                         f"{points}, reaches {got:#x}")
    return points


def corner_shape(xb, yb, corner, which, slope, outward=(0, 0), leg=64):
    """A right triangle with its right angle at a corner of the block's sample square, moved outward by
    `outward` subpixels, legs pointing into the block and depth rising into the block for pmin (falling for
    pmax), so that corner is the block's pmin or pmax corner."""
    cx, cy = corner
    sx, sy = (1 if cx == 0 else -1), (1 if cy == 0 else -1)
    x, y = xb + 127 * cx - sx * outward[0], yb + 127 * cy - sy * outward[1]
    dz = slope if which == PMIN else -slope

    def shape(z0):
        return [(x, y, z0), (x + sx * leg, y, z0 + dz), (x, y + sy * leg, z0 + dz)]
    return shape


def far_shape(xb, yb, side, dz=(-0x10000, 0x30000)):
    """A wedge whose first vertex lies near the guard band on one side and whose other two end in the block."""
    cx, cy = xb + 64, yb + 64
    if side == "left":
        points = ((-FAR, cy), (cx + 36, cy - 44), (cx + 36, cy + 44))
    elif side == "right":
        points = ((FAR, cy), (cx - 36, cy + 44), (cx - 36, cy - 44))
    elif side == "top":
        points = ((cx, -FAR), (cx + 44, cy + 36), (cx - 44, cy + 36))
    else:
        points = ((cx, FAR), (cx - 44, cy - 36), (cx + 44, cy - 36))

    def shape(z0):
        return [(points[0][0], points[0][1], z0), (points[1][0], points[1][1], z0 + dz[0]),
                (points[2][0], points[2][1], z0 + dz[1])]
    return shape


def half_fraction(points, xb, yb, which):
    """Whether the plane sits exactly halfway between two depths at the block's chosen corner."""
    plane = tri_plane(points)
    return plane_value(plane, *corner_of(plane, xb, yb, which)) % 65536 == HALF


# PROBE PASSES

class Probes:
    """The draws of one pass, with the block value each probe was solved for."""

    def __init__(self, sc):
        self.sc = sc
        self.records = 0
        self.intents = []
        self.slot = None

    def set_state(self, st):
        if st != self.slot:
            self.sc.set_state(st)
            self.slot = st

    def draw(self, topology, verts):
        self.sc.draw(topology, verts)
        per = {TOPO_TRIS: 3, TOPO_LINES: 2, TOPO_POINTS: 1}.get(topology)
        self.records += len(verts) // per if per else len(verts) - 1

    def probe(self, st, points, xb, yb, which, target, half=False, k=0):
        self.set_state(st)
        self.intents.append((self.records, xb, yb, which, target, half, FUNC_NAMES[st.depth_func]))
        self.draw(TOPO_TRIS, [at(x, y, z, color(k)) for x, y, z in points])

    def check(self, env, info, tag):
        records = info["records"]
        if len(records) != self.records:
            env._fail(f"{tag}: the model formed {len(records)} records, the scene drew {self.records}")
            return
        for index, xb, yb, which, target, half, name in self.intents:
            value = block_range(records[index], xb, yb)[which]
            if value != target:
                env._fail(f"{tag}: {name} probe {index} has {'pmax' if which else 'pmin'} {value:#x} in the block at "
                          f"({xb}, {yb}), the scene was solved for {target:#x}")
        if self.intents:
            env.log.info(f"{tag}: {len(self.intents)} probes on their block values, "
                         f"{sum(1 for i in self.intents if i[5])} of them exactly halfway")


class EdgeTest(HizTest):
    width, height = 64, 32

    async def probe_pass(self, env, build, layout, tag, expect=True):
        holder = {}

        def body(sc):
            holder["probes"] = probes = Probes(sc)
            build(probes)
        passes = await self.run_pass(env, body, expect=expect, layout=layout, tag=tag)
        if passes:
            holder["probes"].check(env, passes[-1], tag)
        return passes

    def blocks(self):
        """Sample-square origins of the target's blocks, row by row."""
        return [(128 * bx, 128 * by) for by in range(self.height // 8) for bx in range(self.width // 8)]


def probe_state(func, k):
    return state(func, write=0, msaa4=k % 2, sample_pos=CORNERS)


# 1. THE ROUNDING BOUNDARY

@pyuvm.test()
class test_hiz_edge_rounding(EdgeTest):
    # Each probe is a small triangle in a block of its own with pmin or pmax solved to equal the block's
    # zlo or zhi, one above or one below, with the corner either on a vertex or exactly halfway between two
    # depths. The corners cycle through all four, so every sign of gx and gy is taken.
    seed = 51

    def place(self, probes, rows, ranges):
        blocks = self.blocks()
        for k, (func, which, edge, delta, outward, slope) in enumerate(rows):
            xb, yb = blocks[k]
            zlo, zhi = ranges(xb, yb)
            target = (zlo if edge == "lo" else zhi) + delta
            corner = LOW_HIGH[k % 4]
            points = solve(corner_shape(xb, yb, corner, which, slope, outward), xb, yb, which, target)
            half = half_fraction(points, xb, yb, which)
            if outward[0] in (32, -32) and slope % 2 and not half:
                raise ValueError(f"probe {k} is not halfway at its corner")
            probes.probe(probe_state(func, k), points, xb, yb, which, target, half, k)

    async def scenario(self, env):
        # against the clear depth at the top of the range
        top = [(LESS, PMIN, "hi", 0, (32, 0), 1), (LESS, PMIN, "hi", -1, (31, 0), 1),
               (LESS, PMIN, "hi", -1, (0, 0), 1), (NEVER, PMIN, "hi", -1, (31, 0), 1),
               (GEQUAL, PMAX, "lo", 0, (0, 0), 3), (GEQUAL, PMAX, "lo", -1, (0, 0), 3),
               (GEQUAL, PMAX, "lo", 0, (32, 0), 1), (GEQUAL, PMAX, "lo", -1, (33, 0), 1),
               (GEQUAL, PMAX, "lo", 0, (-32, 0), 4097), (GEQUAL, PMAX, "lo", -1, (-32, 0), 4097),
               (EQUAL, PMAX, "lo", 0, (0, 0), 5), (EQUAL, PMAX, "lo", -1, (0, 0), 5),
               (EQUAL, PMAX, "lo", 0, (32, 0), 1), (EQUAL, PMAX, "lo", -1, (33, 0), 1),
               (GREATER, PMAX, "lo", 0, (0, 0), 7), (LEQUAL, PMIN, "hi", -1, (0, 0), 1)]
        # against the clear depth at the bottom
        bottom = [(GREATER, PMAX, "lo", 0, (33, 0), 1), (GREATER, PMAX, "lo", 1, (32, 0), 1),
                  (GREATER, PMAX, "lo", 1, (0, 0), 1), (NEVER, PMAX, "lo", 1, (32, 0), 1),
                  (LEQUAL, PMIN, "hi", 0, (0, 0), 3), (LEQUAL, PMIN, "hi", 1, (0, 0), 3),
                  (LEQUAL, PMIN, "hi", 0, (31, 0), 1), (LEQUAL, PMIN, "hi", 1, (32, 0), 1),
                  (LEQUAL, PMIN, "hi", 0, (-32, 0), 4097), (LEQUAL, PMIN, "hi", 1, (-32, 0), 4097),
                  (EQUAL, PMIN, "hi", 0, (0, 0), 5), (EQUAL, PMIN, "hi", 1, (0, 0), 5),
                  (EQUAL, PMIN, "hi", 0, (31, 0), 1), (EQUAL, PMIN, "hi", 1, (32, 0), 1),
                  (LESS, PMIN, "hi", 0, (0, 0), 7), (GEQUAL, PMAX, "lo", 1, (0, 0), 1)]
        # against a layer, on both sides of zlo and zhi
        layered = [(LESS, PMIN, "hi", 0, (0, 0), 9), (LESS, PMIN, "hi", -1, (0, 0), 9),
                   (LESS, PMIN, "hi", 0, (32, 0), 4097), (LESS, PMIN, "hi", -1, (31, 0), 1),
                   (LEQUAL, PMIN, "hi", 0, (0, 0), 9), (LEQUAL, PMIN, "hi", 1, (0, 0), 9),
                   (LEQUAL, PMIN, "hi", 1, (32, 0), 1), (LEQUAL, PMIN, "hi", 0, (-32, 0), 4097),
                   (GREATER, PMAX, "lo", 0, (0, 0), 9), (GREATER, PMAX, "lo", 1, (0, 0), 9),
                   (GREATER, PMAX, "lo", 0, (33, 0), 1), (GREATER, PMAX, "lo", 1, (32, 0), 4097),
                   (GEQUAL, PMAX, "lo", 0, (0, 0), 9), (GEQUAL, PMAX, "lo", -1, (0, 0), 9),
                   (GEQUAL, PMAX, "lo", 0, (32, 0), 1), (GEQUAL, PMAX, "lo", -1, (-32, 0), 4097),
                   (EQUAL, PMAX, "lo", -1, (0, 0), 9), (EQUAL, PMAX, "lo", 0, (0, 0), 9),
                   (EQUAL, PMIN, "hi", 0, (0, 0), 9), (EQUAL, PMIN, "hi", 1, (0, 0), 9),
                   (EQUAL, PMAX, "lo", 0, (32, 0), 1), (EQUAL, PMIN, "hi", 1, (32, 0), 1),
                   (EQUAL, PMAX, "lo", -1, (-32, 0), 4097), (EQUAL, PMIN, "hi", 0, (-32, 0), 4097)]

        def clear(depth):
            return lambda xb, yb: (depth, depth)

        for depth, rows, tag in ((Z_MAX, top, "clear top"), (0, bottom, "clear bottom")):
            await self.probe_pass(env, lambda p, rows=rows, depth=depth: self.place(p, rows, clear(depth)),
                                  self.layout(clear_depth=depth), tag)

        # a flat layer
        level = 0x5A5A5A

        def flat(probes):
            probes.set_state(state(LESS))
            probes.draw(TOPO_TRIS, rect(0, 0, 64, 32, level, color(40)))
            self.place(probes, layered, clear(level))
        await self.probe_pass(env, flat, self.layout(), "flat layer")

        # a sloped layer of one triangle over the whole target, down toward the far depth and up toward the
        # near one, so that each block has its own zlo and zhi
        for func, depth, points, tag in (
                (LESS, Z_MAX, [(0, 0, 0x600000), (2048, 0, 0xA00000), (0, 2048, 0x400000)], "sloped down layer"),
                (GREATER, 0, [(0, 0, 0x700000), (2048, 0, 0x300000), (0, 2048, 0x900000)], "sloped up layer")):
            plane = tri_plane(points)

            def sloped(probes, func=func, points=points, plane=plane):
                probes.set_state(state(func))
                probes.draw(TOPO_TRIS, [at(x, y, z, color(41)) for x, y, z in points])
                self.place(probes, layered, lambda xb, yb: plane_range(plane, xb, yb))
            await self.probe_pass(env, sloped, self.layout(clear_depth=depth), tag)


# 2. STEEP PLANES THAT CLAMP, AND FIRST VERTICES FAR AWAY

@pyuvm.test()
class test_hiz_edge_clamp(EdgeTest):
    # Probes whose corner values run far past 0 and 2^24 - 1: ramps over two pixels, slivers one subpixel
    # wide whose gradient saturates its 40-bit field, wedges and lines from a first vertex 16000 pixels
    # away. Correct clamping keeps every such block against both clear depths, and the functions that can
    # pass draw visible samples.
    seed = 52

    def steep_shapes(self):
        shapes = []
        # ramps over two pixels in each direction
        for k, (dx, dy) in enumerate(((1, 0), (-1, 0), (0, 1), (0, -1), (1, -1), (-1, 1))):
            x, y = 128 * (k % 4) + 48, 128 * (k // 4) + 48
            shapes.append((TOPO_TRIS, [(x, y, 0), (x + 32 * dx, y + 32 * dy, Z_MAX), (x - 32 * dy, y + 32 * dx, 0)]))
        # slivers one subpixel wide with saturated gradients, up and down
        for k, (low, high) in enumerate(((0, Z_MAX), (Z_MAX, 0))):
            x = 128 * (4 + k) + 16 * 3 + 8
            shapes.append((TOPO_TRIS, [(x, 0, low), (x + 1, 0, high), (x, 512, low)]))
            y = 128 * (2 + k) + 16 * 5 + 8
            shapes.append((TOPO_TRIS, [(512, y, low), (1024, y, low), (512, y + 1, high)]))
        # slivers from a first vertex near the guard band on each side
        for k, side in enumerate(("left", "right", "top", "bottom")):
            if side in ("left", "right"):
                y = 16 * (2 + 8 * k) + 8
                x_near, x_far = (640, -FAR) if side == "left" else (384, FAR)
                shapes.append((TOPO_TRIS, [(x_far, y, MID), (x_near, y, 0), (x_near, y + 1, Z_MAX)]))
            else:
                x = 16 * (4 + 9 * k) + 8
                y_near, y_far = (384, -FAR) if side == "top" else (128, FAR)
                shapes.append((TOPO_TRIS, [(x, y_far, MID), (x, y_near, Z_MAX), (x + 1, y_near, 0)]))
        # diagonal slivers from a far corner saturate both gradients, so that their two products, each
        # near 2^57, cancel to a corner value that still clamps
        for k, (sx, sy) in enumerate(((-1, -1), (1, -1), (-1, 1), (1, 1))):
            x, y = 16 * (10 + 12 * k) + 8, 16 * (6 + 6 * k) + 8
            shapes.append((TOPO_TRIS, [(sx * FAR, sy * FAR, MID), (x, y, 0), (x + 1, y, Z_MAX)]))
        # steep lines and lines from far away
        shapes.append((TOPO_LINES, [(16 * 20 + 8, 16 * 4 + 8, Z_MAX), (16 * 22 + 8, 16 * 4 + 8, 0)]))
        shapes.append((TOPO_LINES, [(16 * 44 + 8, 16 * 20 + 8, 0), (16 * 44 + 8, 16 * 22 + 8, Z_MAX)]))
        shapes.append((TOPO_LINES, [(-FAR, 16 * 27 + 8, Z_MAX), (16 * 60, 16 * 27 + 8, 0)]))
        shapes.append((TOPO_LINES, [(FAR, 16 * 13 + 8, 0), (16 * 6, 16 * 13 + 4, Z_MAX)]))
        shapes.append((TOPO_LINES, [(16 * 52 + 8, -FAR, 0x300000), (16 * 52 + 8, 16 * 30, 0xF00000)]))
        return shapes

    def draw_shapes(self, probes, funcs, shapes):
        for func in funcs:
            for k, (topology, points) in enumerate(shapes):
                wide = topology == TOPO_LINES and k % 2
                probes.set_state(state(func, write=0, msaa4=k % 2, sample_pos=POS4, line_mode=1 if wide else 0,
                                       line_width=40))
                probes.draw(topology, [at(x, y, z, color(10 * func + k)) for x, y, z in points])

    async def scenario(self, env):
        shapes = self.steep_shapes()
        for depth, funcs in ((Z_MAX, (GEQUAL, EQUAL, LESS)), (0, (LEQUAL, EQUAL, GREATER))):
            await self.probe_pass(env, lambda p, funcs=funcs: self.draw_shapes(p, funcs, shapes),
                                  self.layout(clear_depth=depth), f"steep against clear {depth:#x}", expect=None)

        # steep strips that write depth leave the range wide, so a draw between the clamped ends is kept
        for func, depth, front in ((LESS, Z_MAX, 0x800000), (GREATER, 0, 0x800000)):
            def strips(probes, func=func, front=front):
                probes.set_state(state(func))
                verts = []
                for k in range(16):
                    x0, x1 = 64 * k, 64 * k + 64
                    near, far = (0, Z_MAX) if k % 2 else (Z_MAX, 0)
                    verts += [at(x, y, z, color(50 + func)) for x, y, z in (
                        (x0, 0, near), (x1, 0, far), (x0, 512, near), (x1, 0, far), (x1, 512, far), (x0, 512, near))]
                probes.draw(TOPO_TRIS, verts)
                probes.draw(TOPO_TRIS, rect(0, 0, 64, 32, front, color(51 + func)))
                # a far wedge over the whole target, writing between the two
                probes.set_state(state(func, msaa4=1, sample_pos=POS4))
                probes.draw(TOPO_TRIS, [at(-FAR, 256, 0x800000, color(52)), at(1100, -200, 0x780000, color(53)),
                                        at(1100, 700, 0x880000, color(54))])
                probes.set_state(state(LEQUAL if func == LESS else GEQUAL, write=0))
                probes.draw(TOPO_TRIS, rect(0, 0, 64, 32, front, color(55)))
            await self.probe_pass(env, strips, self.layout(clear_depth=depth), f"steep strips, {FUNC_NAMES[func]}",
                                  expect=None)

        # wedges from far away solved to a layer's depth, on both sides of it
        level = 0x3C3C3C

        def wedges(probes):
            probes.set_state(state(LESS))
            probes.draw(TOPO_TRIS, rect(0, 0, 64, 32, level, color(60)))
            blocks = self.blocks()
            rows = [(LESS, PMIN, 0), (LESS, PMIN, -1), (LEQUAL, PMIN, 0), (LEQUAL, PMIN, 1),
                    (GREATER, PMAX, 0), (GREATER, PMAX, 1), (GEQUAL, PMAX, 0), (GEQUAL, PMAX, -1)]
            for k, side in enumerate(("left", "right", "top", "bottom") * 4):
                func, which, delta = rows[k % 8]
                xb, yb = blocks[(5 * k + 3) % len(blocks)]
                dz = (-0x10000, 0x30000) if k < 8 else (0x20000, -0x8000)
                points = solve(far_shape(xb, yb, side, dz), xb, yb, which, level + delta)
                probes.probe(probe_state(func, k), points, xb, yb, which, level + delta, k=k)
        await self.probe_pass(env, wedges, self.layout(), "far wedges")


# 3. NEGATIVE GRADIENTS AND POINTS

@pyuvm.test()
class test_hiz_edge_signs_points(EdgeTest):
    # Sloped triangles over many blocks with every sign of gx and gy, crossing a flat layer, then points:
    # one fills each block with its own depth, probes sit exactly on that depth and one step off it, and
    # larger points straddle blocks, tiles and the top-left screen corner.
    width, height = 64, 64
    seed = 53

    async def scenario(self, env):
        level = 0x808080

        def signs(probes):
            probes.set_state(state(LESS))
            probes.draw(TOPO_TRIS, rect(0, 0, 64, 64, level, color(70)))
            funcs = (LESS, LEQUAL, GREATER, GEQUAL, EQUAL, LESS, GEQUAL, LEQUAL)
            k = 0
            for sx in (-1, 0, 1):
                for sy in (-1, 0, 1):
                    if not sx and not sy:
                        continue
                    cx, cy = 16 * (8 + 24 * (k % 3)) + 8, 16 * (8 + 24 * (k // 3)) + 8
                    span = 0x30000

                    def depth(x, y, cx=cx, cy=cy, sx=sx, sy=sy):
                        return level + (sx * (x - cx) + sy * (y - cy)) * span // 256
                    pts = [(cx - 300, cy - 260), (cx + 280, cy - 240), (cx - 20, cy + 310)]
                    probes.set_state(state(funcs[k], write=0, msaa4=k % 2, sample_pos=CORNERS))
                    probes.draw(TOPO_TRIS, [at(x, y, depth(x, y), color(71 + k)) for x, y in pts])
                    k += 1
            # the same slopes writing depth, then a flat draw just behind the layer
            for k, (gx, gy) in enumerate(((-1, -1), (1, -1), (-1, 1), (1, 1))):
                x0, y0 = 512 * (k % 2), 512 * (k // 2)
                probes.set_state(state(LESS))
                probes.draw(TOPO_TRIS, [at(x0 + (0 if gx > 0 else 511), y0 + (0 if gy > 0 else 511), level - 0x8000,
                                           color(80 + k)),
                                        at(x0 + (1023 if gx > 0 else -512), y0 + (0 if gy > 0 else 511),
                                           level + 0x40000, color(80 + k)),
                                        at(x0 + (0 if gx > 0 else 511), y0 + (1023 if gy > 0 else -512),
                                           level + 0x40000, color(80 + k))])
            probes.set_state(state(LESS, write=0))
            probes.draw(TOPO_TRIS, rect(0, 0, 64, 64, level - 0x4000, color(85)))
        await self.probe_pass(env, signs, self.layout(), "signs")

        def points(probes):
            base = {}
            probes.set_state(state(LESS, point_size=128))
            verts = []
            for by in range(8):
                for bx in range(8):
                    base[bx, by] = 0x400000 + 0x11111 * (bx + 8 * by)
                    verts.append(at(128 * bx + 64, 128 * by + 64, base[bx, by], color(bx + by)))
            probes.draw(TOPO_POINTS, verts)
            rows = [(LESS, 0), (LESS, -1), (LEQUAL, 0), (LEQUAL, 1), (GREATER, 0), (GREATER, 1),
                    (GEQUAL, 0), (GEQUAL, -1), (EQUAL, 0), (EQUAL, 1), (EQUAL, -1), (NEVER, 0)]
            for k, (func, delta) in enumerate(rows * 2):
                bx, by = (3 * k) % 8, (5 * k + k // 8) % 8
                probes.set_state(state(func, write=0, point_size=48 + 16 * (k % 3), msaa4=k % 2, sample_pos=POS4))
                probes.draw(TOPO_POINTS, [at(128 * bx + 62 + k % 5, 128 * by + 66 - k % 3, base[bx, by] + delta,
                                             color(90 + k))])
            # straddling four blocks, a tile corner and the screen corner
            for k, (x, y) in enumerate(((128, 128), (512, 512), (384, 640), (0, 0), (16, 1000))):
                z = min(base[max(x - 1, 0) // 128, max(y - 1, 0) // 128], base[x // 128, y // 128])
                for func, delta in ((LESS, 0), (LEQUAL, 0), (GREATER, 0x11111 * 9), (LESS, -1)):
                    probes.set_state(state(func, write=0, point_size=128 + 32 * k, msaa4=1, sample_pos=CORNERS))
                    probes.draw(TOPO_POINTS, [at(x, y, z + delta, color(110 + k))])
            # one point over the whole target writes a depth in front, then draws behind it drop
            probes.set_state(state(LESS, point_size=2048))
            probes.draw(TOPO_POINTS, [at(500, 520, 0x200000, color(120))])
            probes.set_state(state(LEQUAL, write=0, point_size=64))
            probes.draw(TOPO_POINTS, [at(100 + 120 * k, 900 - 110 * k, 0x200001, color(121)) for k in range(8)])
        await self.probe_pass(env, points, self.layout(), "points")


# 4. BLOCKS CUT BY THE SCREEN EDGE AND BY CLIP RECTANGLES

@pyuvm.test()
class test_hiz_edge_screen(EdgeTest):
    # A 52x44 target, so the right tiles end in the third block column (pixels 48 to 51) and the bottom
    # tiles in the second block row (pixels 40 to 43). Samples off the screen are never covered, so a layer
    # never fills those blocks, while their sample squares still reach past the edge for pmin and pmax.
    width, height = 52, 44
    seed = 54

    async def scenario(self, env):
        level = 0x600000

        def edge(probes):
            probes.set_state(state(LESS))
            probes.draw(TOPO_TRIS, rect(-8, -8, 60, 52, level, color(130)))
            probes.set_state(state(LESS, write=0))
            probes.draw(TOPO_TRIS, rect(-4, -4, 56, 48, level + 0x10000, color(131)))
            # partly off-screen blocks: zlo is the layer, zhi still the clear depth, pmax past the edge
            x_edge, y_edge = 128 * 6, 128 * 5
            for k, (xb, yb) in enumerate(((x_edge, 0), (x_edge, 128 * 2), (0, y_edge), (128 * 3, y_edge),
                                          (x_edge, y_edge))):
                for delta, which in ((0, PMAX), (1, PMAX)):
                    corner = (1, 1)
                    points = solve(corner_shape(xb, yb, corner, which, 2049, (-40, -40), leg=48), xb, yb, which,
                                   level + delta)
                    probes.probe(probe_state(GREATER, k), points, xb, yb, which, level + delta, k=k)
                points = solve(corner_shape(xb, yb, (0, 0), PMIN, 2049, (0, 0), leg=48), xb, yb, PMIN, level + 0x100)
                probes.probe(probe_state(LESS, k), points, xb, yb, PMIN, level + 0x100, k=k)
            # steep ramps whose clamped corner lies off the screen
            probes.set_state(state(GEQUAL, write=0, msaa4=1, sample_pos=CORNERS))
            probes.draw(TOPO_TRIS, [at(784, 100, level - 0x100000), at(800, 100, level + 0x300000),
                                    at(784, 400, level - 0x100000)])
            probes.draw(TOPO_TRIS, [at(300, 660, level - 0x100000), at(500, 660, level - 0x100000),
                                    at(300, 676, level + 0x300000)])
            # never draws that reach blocks without covering a sample there
            probes.set_state(state(NEVER))
            probes.draw(TOPO_TRIS, [at(0, 138, 0), at(830, 138, 0), at(0, 150, 0)])
            probes.draw(TOPO_TRIS, [at(728, 800, 0), at(960, 568, 0), at(960, 800, 0)])
            probes.draw(TOPO_TRIS, [at(826, 0, 0), at(836, 0, 0), at(826, 704, 0)])
            probes.draw(TOPO_TRIS, [at(200, 200, 0), at(300, 200, 0), at(200, 300, 0)])
        await self.probe_pass(env, edge, self.layout(), "screen edge")

        clip = [(0, 0, 45, 41), (3, 5, 50, 43), (10, 10, 20, 20)] + [(0, 0, 0, 0)] * 5

        def clipped(probes):
            # two draws split by a clip rectangle join one layer: inside at the level, outside behind it
            probes.set_state(state(LESS, clip_en=0x1))
            probes.draw(TOPO_TRIS, rect(-8, -8, 60, 52, level, color(140)))
            probes.set_state(state(LESS, clip_en=0x1, clip_excl=0x1))
            probes.draw(TOPO_TRIS, rect(-8, -8, 60, 52, level + 0x20000, color(141)))
            for k, z in enumerate((level + 0x10000, level + 0x20000, level + 0x20001, level - 1)):
                probes.set_state(state(LESS, write=0, msaa4=k % 2, sample_pos=POS4))
                probes.draw(TOPO_TRIS, rect(-2, -2, 54, 46, z, color(142 + k)))
            # a layer clipped to a rectangle that ends inside blocks leaves them open
            probes.set_state(state(LESS, clip_en=0x2))
            probes.draw(TOPO_TRIS, rect(-8, -8, 60, 52, level - 0x100000, color(146)))
            probes.set_state(state(LESS, clip_en=0x4, clip_excl=0x4))
            probes.draw(TOPO_TRIS, rect(-8, -8, 60, 52, level - 0x80000, color(147)))
            probes.set_state(state(LESS, write=0))
            probes.draw(TOPO_TRIS, rect(-2, -2, 54, 46, level - 0x90000, color(148)))
            probes.set_state(state(GREATER, write=0, clip_en=0x1))
            probes.draw(TOPO_TRIS, rect(-2, -2, 54, 46, level + 0x20000, color(149)))
        await self.probe_pass(env, clipped, self.layout(clip=clip), "clip rectangles")


# 5. RANDOM SOAK

@pyuvm.test()
class test_hiz_edge_soak(EdgeTest):
    # Passes of random overlapping triangles, lines and points under random depth functions, write masks,
    # early and late tests, stencil, 1x and 4x, with the flag set.
    width, height = 64, 64
    seed = 55
    kill_rate = 20
    passes = 8
    prims = 28

    def random_state(self, rng):
        func = rng.choice((LESS, LESS, LEQUAL, GREATER, GEQUAL, EQUAL, NOTEQUAL, ALWAYS, NEVER))
        stencil = rng.random() < 0.3
        shaded = rng.random() < 0.3
        kw = dict(depth_en=int(rng.random() < 0.9), depth_func=func, depth_write=int(rng.random() < 0.7),
                  late_z=int(rng.random() < 0.3), msaa4=int(rng.random() < 0.5),
                  sample_pos=tuple((rng.randrange(16), rng.randrange(16)) for _ in range(4)),
                  color_mask=rng.choice((0xF, 0xF, 0xF, 0x7, 0x9, 0x0)),
                  shade_ext=int(shaded), attr_count=2 if shaded else 4,
                  line_mode=rng.choice((0, 0, 1, 2)), line_width=rng.choice((16, 24, 40, 72)),
                  point_size=rng.choice((16, 40, 96, 128)))
        if stencil:
            kw.update(stencil_en=1, stencil_func=rng.randrange(8), stencil_ref=rng.randrange(256),
                      stencil_read_mask=rng.choice((0xFF, 0x0F, 0xF0)),
                      stencil_write_mask=rng.choice((0xFF, 0x3C, 0x00)),
                      stencil_sfail=rng.choice((KEEP, KEEP, INCR, INVERT)),
                      stencil_zfail=rng.choice((KEEP, KEEP, INCR)),
                      stencil_zpass=rng.choice((KEEP, 2, INCR)))
        return DrawState(**kw)

    def depth(self, rng, levels):
        pick = rng.random()
        if pick < 0.1:
            return rng.choice((0, Z_MAX))
        if pick < 0.7:
            return min(max(rng.choice(levels) + rng.randrange(-2, 3) * rng.choice((1, 0x100, 0x8000)), 0), Z_MAX)
        return rng.randrange(1 << 24)

    def vertex(self, rng, x, y, z, st):
        if st.shade_ext:
            return Vtx(x, y, z=z, rhw=rng.uniform(0.5, 2.0), attrs=(rng.uniform(-2, 2), rng.uniform(-2, 2)))
        return Vtx(x, y, z=z, attrs=tuple(rng.randrange(256) / 255 for _ in range(3)) + (1.0,))

    def body(self, sc, rng):
        levels = [rng.randrange(1 << 24) for _ in range(4)]
        for _ in range(self.prims):
            st = self.random_state(rng)
            sc.set_state(st)
            kind = rng.random()
            if kind < 0.2:
                # an occluder over a whole tile or more
                x, y = rng.choice((-4, 28, 32)), rng.choice((-4, 28, 32))
                z = rng.choice(levels)
                slope = rng.choice((0, 0, 0x1000, 0x40000))
                zs = [min(max(z + slope * rng.randrange(-1, 2), 0), Z_MAX) for _ in range(3)]
                sc.draw(TOPO_TRIS, [self.vertex(rng, x, y, zs[0], st), self.vertex(rng, x + 72, y, zs[1], st),
                                    self.vertex(rng, x, y + 72, zs[2], st)])
            elif kind < 0.6:
                verts = []
                for _ in range(rng.randrange(1, 4)):
                    cx, cy, size = rng.uniform(-8, 72), rng.uniform(-8, 72), rng.uniform(2, 30)
                    steep = rng.random() < 0.2
                    for _ in range(3):
                        z = rng.choice((0, Z_MAX)) if steep else self.depth(rng, levels)
                        verts.append(self.vertex(rng, cx + rng.uniform(-size, size), cy + rng.uniform(-size, size),
                                                 z, st))
                sc.draw(TOPO_TRIS, verts)
            elif kind < 0.9:
                verts = []
                for _ in range(2 * rng.randrange(1, 4)):
                    verts.append(self.vertex(rng, rng.uniform(-6, 70), rng.uniform(-6, 70), self.depth(rng, levels),
                                             st))
                sc.draw(rng.choice((TOPO_LINES, TOPO_LINE_STRIP)), verts)
            else:
                sc.draw(TOPO_POINTS, [self.vertex(rng, rng.uniform(-2, 66), rng.uniform(-2, 66),
                                                  self.depth(rng, levels), st) for _ in range(rng.randrange(1, 5))])

    async def scenario(self, env):
        rng = random.Random(5501)
        for k in range(self.passes):
            depth = rng.choice((0, Z_MAX, rng.randrange(1 << 24)))
            layout = self.layout(clear_depth=depth, clear_stencil=rng.randrange(256))
            await self.run_pass(env, lambda sc: self.body(sc, rng), expect=None, layout=layout,
                                tag=f"soak {k}, clear depth {depth:#x}")
