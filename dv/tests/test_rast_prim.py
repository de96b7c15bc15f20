import math
import os
import random
import sys

import numpy as np
import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from env import RastTest  # noqa: E402
from ring import (TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_TRI_FAN, TOPO_TRI_STRIP, TOPO_TRIS, DrawState,
                  PassLayout, Scene, Vtx)
from stimulus import color, raw_vertex

WHITE = (1.0, 1.0, 1.0, 1.0)


def one_pass(width, height, clip=None, **layout):
    sc = Scene()
    lay = PassLayout(width=width, height=height, **layout)
    if clip:
        lay.clip = clip + [(0, 0, 0, 0)] * (8 - len(clip))
    sc.begin_pass(lay)
    return sc, lay


def close(sc, value=0x600D):
    sc.end_pass()
    sc.fence(value)
    return sc


@pyuvm.test()
class test_assembly(RastTest):
    def make_scene(self):
        rng = random.Random(701)
        sc, _ = one_pass(96, 64, clear_color=0xFF000000)
        sc.set_state(DrawState())
        strip = [Vtx(4 + 6 * (k // 2) + rng.uniform(-1, 1), 4 + 14 * (k % 2), attrs=color(k)) for k in range(12)]
        sc.draw(TOPO_TRI_STRIP, strip)
        fan = [Vtx(70, 16, attrs=color(40))] + [Vtx(70 + 14 * math.cos(a), 16 + 14 * math.sin(a), attrs=color(41 + k))
                                               for k, a in enumerate(np.linspace(0.2, 5.8, 7))]
        sc.draw(TOPO_TRI_FAN, fan)
        # 16-bit indices with restart, a first offset and a padded stride
        pool = [Vtx(rng.uniform(0, 96), rng.uniform(24, 64), attrs=color(60 + k)) for k in range(16)]
        idx = [0, 1, 2, 3, 4, 0xFFFF, 5, 6, 7, 8, 9, 10, 0xFFFF, 11, 12]
        sc.draw(TOPO_TRI_STRIP, pool, indices=idx, restart=0xFFFF, stride=48)
        sc.draw(TOPO_TRI_FAN, pool, indices=[3, 0xFFFF, 4, 5, 6, 7, 0xFFFF, 8, 9, 10], restart=0xFFFF)
        # 32-bit indices, triangle list with restart and an incomplete triangle
        idx32 = [12, 13, 14, 15, 0xFFFFFFFF, 1, 5, 9, 2]
        sc.draw(TOPO_TRIS, pool, indices=idx32, index_size=4, restart=0xFFFFFFFF, first=1)
        # a plain index list whose last triangle is incomplete
        sc.draw(TOPO_TRIS, pool, indices=[0, 5, 10, 1, 6, 11, 2, 7])
        # lines and points by index
        sc.set_state(DrawState(point_size=48))
        sc.draw(TOPO_LINE_STRIP, pool, indices=[0, 1, 2, 0xFFFF, 3, 4], restart=0xFFFF)
        sc.draw(TOPO_LINES, pool, indices=[5, 6, 7, 8, 9])
        sc.draw(TOPO_POINTS, pool, indices=[10, 11, 12, 13, 14, 15])
        return close(sc)


@pyuvm.test()
class test_lines_points_octants(RastTest):
    def make_scene(self):
        # aliased lines in every octant, wide lines and points, with clip rectangles
        rng = random.Random(702)
        clip = [(20, 20, 108, 108), (60, 60, 68, 68)]
        sc, _ = one_pass(128, 128, clip=clip, clear_color=0xFF000000)
        for mode, msaa, width in ((0, 0, 16), (0, 1, 16), (1, 1, 40)):
            pos = ((8, 8), (2, 5), (13, 9), (6, 14)) if msaa else ((8, 8),) * 4
            sc.set_state(DrawState(line_mode=mode, msaa4=msaa, sample_pos=pos, line_width=width))
            verts = []
            for k in range(24):
                a = 2 * math.pi * k / 24 + rng.uniform(-0.05, 0.05)
                r = rng.uniform(20, 60)
                c = (64 + rng.uniform(-2, 2), 64 + rng.uniform(-2, 2))
                verts += [Vtx(*c, attrs=color(k + 30 * mode)),
                          Vtx(c[0] + r * math.cos(a), c[1] + r * math.sin(a), attrs=color(k + 1 + 30 * mode))]
            sc.draw(TOPO_LINES, verts)
        # lines starting just inside the inclusive rectangle and ending just outside it
        sc.set_state(DrawState(clip_en=1))
        verts = []
        for k, (a, b) in enumerate((((20.1, 30.5), (19.6, 90.5)), ((30.5, 20.2), (90.5, 19.7)),
                                    ((107.9, 40.5), (108.2, 45.5)), ((50.5, 107.8), (10.5, 108.3)),
                                    ((20.0, 20.0), (10.0, 10.0)), ((107.5, 107.5), (120.5, 120.5)))):
            verts += [Vtx(*a, attrs=color(200 + k)), Vtx(*b, attrs=color(200 + k))]
        sc.draw(TOPO_LINES, verts)
        sc.set_state(DrawState(clip_en=3, clip_excl=2, msaa4=1, sample_pos=((8, 8), (2, 2), (14, 2), (8, 14))))
        verts = []
        for k in range(40):
            verts.append(Vtx(rng.uniform(10, 118), rng.uniform(10, 118), attrs=color(300 + k)))
        for size in (1, 16, 24, 40):
            sc.set_state(DrawState(clip_en=3, clip_excl=2, point_size=size, msaa4=1,
                                   sample_pos=((8, 8), (2, 2), (14, 2), (8, 14))))
            sc.draw(TOPO_POINTS, verts[size % 7:size % 7 + 10])
        return close(sc)


@pyuvm.test()
class test_stipple_and_strips(RastTest):
    def make_scene(self):
        # endpoints on pixel centres, where the stipple count of a strip is unambiguous
        sc, _ = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState(stipple_en=1, stipple_pattern=0x33CF, stipple_factor=1))
        pts = [(2, 2), (40, 9), (45, 50), (10, 30), (12, 60)]
        sc.draw(TOPO_LINE_STRIP, [Vtx(x + 0.5, y + 0.5, attrs=color(k)) for k, (x, y) in enumerate(pts)])
        sc.set_state(DrawState(stipple_en=1, stipple_pattern=0xF0F1, stipple_factor=0, line_mode=1, line_width=48))
        sc.draw(TOPO_LINES, [Vtx(60.5, 3.5, attrs=WHITE), Vtx(20.5, 20.5, attrs=WHITE),
                             Vtx(5.5, 60.5, attrs=WHITE), Vtx(60.5, 40.5, attrs=WHITE)])
        return close(sc)


@pyuvm.test()
class test_outline_edge_flags(RastTest):
    def make_scene(self):
        # 10.3.5.8 edge status: all eight flag combinations, both windings, aliased and wide
        sc, _ = one_pass(128, 64, clear_color=0xFF000000)
        for mode, y in ((0, 2), (1, 34)):
            sc.set_state(DrawState(fill=2, line_mode=mode, line_width=24))
            verts = []
            for flags in range(8):
                x = 16 * flags + 2
                tri = [(x + 1.3, y + 1.6), (x + 13.2, y + 4.1), (x + 4.4, y + 13.7)]
                if flags % 2:
                    tri = [tri[0], tri[2], tri[1]]
                for k, (px, py) in enumerate(tri):
                    verts.append(Vtx(px, py, attrs=color(8 * mode + flags), edge=flags >> k & 1))
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


@pyuvm.test()
class test_attr_overflow(RastTest):
    kill_rate = 20

    def make_scene(self):
        # 10.3.5.6 one minimum and two maximum vertices, then the reverse
        sc, _ = one_pass(64, 64, clear_color=0xFF404040, clear_depth=0x800000)
        lo = (0.0, 0.0, 0.0, 0.0)
        hi = (1.0, 1.0, 1.0, 1.0)
        over = (7.5, -3.0, float("inf"), 1.5)
        under = (-1e30, 2.0, float("nan"), -0.25)
        sc.set_state(DrawState(fill=1, depth_en=1, depth_func=7, depth_write=1))
        sc.draw(TOPO_TRIS, [Vtx(2.2, 2.7, z=0, attrs=lo), Vtx(29.6, 3.1, z=0xFFFFFF, attrs=hi),
                            Vtx(4.3, 29.8, z=0xFFFFFF, attrs=hi),
                            Vtx(34.2, 2.7, z=0xFFFFFF, attrs=hi), Vtx(61.6, 3.1, z=0, attrs=lo),
                            Vtx(36.3, 29.8, z=0, attrs=lo),
                            Vtx(2.5, 34.5, z=0xFFFFFF, attrs=over), Vtx(29.5, 36.5, z=0, attrs=under),
                            Vtx(8.5, 61.5, z=0x7FFFFF, attrs=lo)])
        # a constant-depth layer shows which side of mid-range each sample's depth fell on
        sc.set_state(DrawState(depth_en=1, depth_func=1, depth_write=0))
        grey = (0.5, 0.5, 0.5, 1.0)
        sc.draw(TOPO_TRIS, [Vtx(0, 0, z=0x7FFFFF, attrs=grey), Vtx(64, 0, z=0x7FFFFF, attrs=grey),
                            Vtx(0, 64, z=0x7FFFFF, attrs=grey)])
        # steep Gouraud ramps whose gradients saturate
        sc.set_state(DrawState(msaa4=1, sample_pos=((8, 8), (0, 0), (15, 15), (15, 0))))
        sc.draw(TOPO_TRIS, [Vtx(40.0, 40.0, attrs=lo), Vtx(40.0625, 40.0, attrs=hi), Vtx(63.0, 63.0, attrs=hi),
                            Vtx(62.0, 34.0, attrs=hi), Vtx(62.0, 34.0625, attrs=lo), Vtx(34.0, 62.0, attrs=lo)])
        # external attributes at the ends of a wide range, conservative so that centres extrapolate
        sc.set_state(DrawState(shade_ext=1, attr_count=4, fill=1))
        big, small = (1e6, -1e6, 3.0e-6, 65504.0), (-1e6, 1e6, -3.0e-6, -65504.0)
        sc.draw(TOPO_TRIS, [Vtx(40.3, 2.2, rhw=0.25, attrs=small), Vtx(62.8, 2.9, rhw=2.0, attrs=big),
                            Vtx(44.1, 27.6, rhw=1.5, attrs=big),
                            Vtx(2.4, 40.3, rhw=2.0, attrs=big), Vtx(27.7, 44.1, rhw=0.5, attrs=small),
                            Vtx(5.9, 62.2, rhw=0.75, attrs=small)])
        return close(sc)


@pyuvm.test()
class test_smooth_lines(RastTest):
    def make_scene(self):
        # anti-aliased coverage against the exact band area, within 1/16
        rng = random.Random(703)
        sc, _ = one_pass(64, 64, clear_color=0x00000000)
        for width in (16, 32):
            sc.set_state(DrawState(line_mode=2, line_width=width, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7,
                                   blend_src_a=1, blend_dst_a=0))
            verts = []
            for k in range(8):
                a = 2 * math.pi * k / 8 + rng.uniform(0, 0.3)
                c = (8 + 16 * (k % 4) + rng.uniform(-1, 1), 8 + 16 * (k // 4) + (32 if width == 32 else 0))
                verts += [Vtx(c[0] - 5 * math.cos(a), c[1] - 5 * math.sin(a), attrs=WHITE),
                          Vtx(c[0] + 5 * math.cos(a), c[1] + 5 * math.sin(a), attrs=WHITE)]
            sc.draw(TOPO_LINES, verts)
        return close(sc)


@pyuvm.test()
class test_vertex_on_sample_lines(RastTest):
    def make_scene(self):
        # line ends exactly on samples and on pixel edges, both directions
        sc, _ = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState())
        verts = []
        k = 0
        for y in range(4, 60, 8):
            for x0, x1 in ((8 * 16 + 8, 30 * 16 + 8), (30 * 16 + 8, 8 * 16 + 8), (8 * 16, 30 * 16), (30 * 16, 8 * 16)):
                ys = 16 * y + 8 + (k % 3) * 5
                verts += [raw_vertex(x0 + (k % 2) * 16 * 24, ys, attrs=color(k)),
                          raw_vertex(x1 + (k % 2) * 16 * 24, ys + (k % 5) * 3, attrs=color(k))]
                k += 1
        sc.draw(TOPO_LINES, verts)
        return close(sc)


@pyuvm.test()
class test_line_seven_blocks(RastTest):
    # one-pixel lines across a tile, x-major at 1x and y-major at 4x, each touching seven 8x8 blocks
    lines = (((0.0, 2.5), (32.0, 26.5), 0), ((34.5, 32.0), (58.5, 64.0), 3))

    def make_scene(self):
        sc, _ = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState())
        (a, b, _), (c, d, _) = self.lines
        sc.draw(TOPO_LINES, [Vtx(*a, attrs=color(1)), Vtx(*b, attrs=color(2))])
        sc.set_state(DrawState(msaa4=1, sample_pos=((8, 8), (3, 5), (13, 6), (6, 13))))
        sc.draw(TOPO_LINES, [Vtx(*c, attrs=color(3)), Vtx(*d, attrs=color(4))])
        return close(sc)

    async def scenario(self, env):
        await env.run_frame(self.scene)
        info = env.model.passes[0]
        for rec, (_, _, tile) in zip(info["records"], self.lines):
            tx, ty = tile % info["tiles_x"], tile // info["tiles_x"]
            px, py = np.arange(32 * tx, 32 * tx + 32), np.arange(32 * ty, 32 * ty + 32)
            cov, _ = env.model.coverage(rec, px, py)
            pixels = cov.any(axis=2)
            blocks = int(pixels.reshape(4, 8, 4, 8).any(axis=(1, 3)).sum())
            p, q = info["tile_pq"][tile]
            windows = [r for r in env.bound.results if r[1] == tile]
            if blocks != 7 or p != 1:
                env._fail(f"tile {tile}: the line touches {blocks} blocks with {p} primitives, the case needs 7 and 1")
            if not windows:
                env._fail(f"tile {tile}: no render window measured")
                continue
            cycles, allowance = windows[0][2], windows[0][3]
            env.log.info(f"tile {tile}: line over {blocks} blocks and {q} quads, window {cycles} of {allowance} cycles")
            if cycles > allowance:
                env._fail(f"tile {tile}: window {cycles} cycles over the allowance of {allowance}")
