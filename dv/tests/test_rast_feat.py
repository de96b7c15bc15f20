import math
import os
import random
import struct
import sys

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from monitors import BINNER_ID, LOAD_ID, STORE_ID, TILE, rendered_tiles  # noqa: E402
from env import RastTest  # noqa: E402
from regs import (REG_CNT_CULL, REG_CNT_REJECT, REG_CTRL, REG_ERR_ADDR, REG_ERR_INFO, REG_IRQ_ENABLE,  # noqa: E402
                  REG_IRQ_STATUS, REG_PASS_COUNT, REG_RING_RPTR, REG_STATUS, REG_TIME_LIMIT)
from ring import (BIN_BASE, POOL_BASE, TARGET_BASE, TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS,  # noqa: E402
                  TOPO_TRI_FAN, TOPO_TRI_STRIP, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx)
from stimulus import jittered_grid, raw_vertex  # noqa: E402
from sys_env import (IRQ_BUS, IRQ_CMD, IRQ_FENCE, IRQ_PASS, IRQ_TIME, PASS_BUS_ERROR, PASS_CMD_ERROR,  # noqa: E402
                     PASS_HOST_ABORT, PASS_TIME_LIMIT, ST_IDLE, ST_PASS_ACTIVE, ST_RING_HALT, SysTest,
                     command_offset, fill_background)

POS4 = ((8, 8), (3, 5), (13, 6), (6, 13))
CORNERS = ((0, 0), (15, 15), (15, 0), (0, 15))
SAMPLE_SETS = (
    CORNERS,
    ((15, 15), (0, 0), (0, 15), (15, 0)),
    ((8, 8), (0, 0), (15, 15), (3, 12)),
    ((0, 8), (15, 8), (8, 0), (8, 15)),
    ((15, 0), (15, 15), (0, 15), (0, 0)),
)
SRC_ALPHA_OVER = dict(blend_en=1, blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1, blend_dst_a=7)
ADD = dict(blend_en=1, blend_src_rgb=1, blend_dst_rgb=1, blend_src_a=1, blend_dst_a=1)


# STIMULUS

def rgba(rng, alpha=None):
    """A color whose channels are exact in 8 bits."""
    a = rng.randrange(256) / 255 if alpha is None else alpha
    return tuple(rng.randrange(256) / 255 for _ in range(3)) + (a,)


def ext_vertex(rng, x, y, n, z=0):
    return Vtx(x, y, z=z, rhw=rng.uniform(0.2, 2.0), attrs=tuple(rng.uniform(-4, 4) for _ in range(n)))


def extreme_rgba(rng):
    return tuple(float(rng.randrange(2)) for _ in range(4))


def background(sc, rng, width, height, cols=6, rows=4):
    """A mesh of Gouraud triangles over the whole target, so that every destination differs."""
    pts, tris = jittered_grid(rng, cols, rows, -1.3, -1.7, width + 1.1, height + 1.9)
    colors = [rgba(rng) for _ in pts]
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, [Vtx(pts[i][0], pts[i][1], attrs=colors[i]) for t in tris for i in t])


def triangles(rng, count, width, height, lo=6.0, hi=30.0, z=False, palette=rgba):
    verts = []
    for _ in range(count):
        cx, cy = rng.uniform(0, width), rng.uniform(0, height)
        size = rng.uniform(lo, hi)
        verts += [Vtx(cx + rng.uniform(-size, size), cy + rng.uniform(-size, size),
                      z=rng.randrange(1 << 24) if z else 0, attrs=palette(rng)) for _ in range(3)]
    return verts


def inside_triangles(rng, count, width, height, size=10.0):
    """Triangles well inside the target with an area of at least four pixels, so that none is dropped."""
    verts = []
    while len(verts) < 3 * count:
        cx, cy = rng.uniform(size, width - size), rng.uniform(size, height - size)
        pts = [(cx + rng.uniform(-size, size), cy + rng.uniform(-size, size)) for _ in range(3)]
        (x0, y0), (x1, y1), (x2, y2) = pts
        if abs((x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)) >= 8:
            verts += [Vtx(x, y, z=rng.randrange(1 << 24), attrs=rgba(rng)) for x, y in pts]
    return verts


def cover_all(width, height, z=0, attrs=(1.0, 1.0, 1.0, 1.0)):
    """One triangle over the whole target."""
    return [Vtx(-1, -1, z=z, attrs=attrs), Vtx(2 * width + 2, -1, z=z, attrs=attrs),
            Vtx(-1, 2 * height + 2, z=z, attrs=attrs)]


def one_pass(width, height, **layout):
    sc = Scene()
    sc.begin_pass(PassLayout(width=width, height=height, **layout))
    return sc


def close(sc, value=0xFEA7):
    sc.end_pass()
    sc.fence(value)
    return sc


# 1. BLEND FACTORS, EQUATIONS AND LOGIC OPERATIONS

@pyuvm.test()
class test_feat_blend_logic(RastTest):
    # every factor as source and destination of color and alpha, every equation, a random constant
    def make_scene(self):
        rng = random.Random(2101)
        sc = Scene()
        for p, msaa in enumerate((0, 1)):
            sc.begin_pass(PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x20000 * p,
                                     clear_color=0x80402010))
            background(sc, rng, 96, 64)
            for k in range(39):
                sc.set_state(DrawState(msaa4=msaa, sample_pos=SAMPLE_SETS[k % 5], blend_en=1,
                                       blend_src_rgb=k % 13, blend_dst_rgb=(5 * k + 3 + p) % 13,
                                       blend_src_a=(7 * k + 1 + p) % 13, blend_dst_a=(11 * k + 5) % 13,
                                       blend_eq_rgb=k % 5, blend_eq_a=(k + 2 + p) % 5,
                                       blend_const=rng.getrandbits(32),
                                       color_mask=0xF if k % 4 else rng.randrange(16)))
                sc.draw(TOPO_TRIS, triangles(rng, 2, 96, 64))
            sc.end_pass()

        # destination alpha factors over the loaded image of the first pass
        sc.begin_pass(PassLayout(width=96, height=64, color_load=1))
        for k in range(13):
            sc.set_state(DrawState(msaa4=k % 2, sample_pos=POS4, blend_en=1, blend_src_rgb=(8, 9, 12)[k % 3],
                                   blend_dst_rgb=k, blend_src_a=(k + 4) % 13, blend_dst_a=(9, 8, 4, 5)[k % 4],
                                   blend_eq_rgb=k % 5, blend_eq_a=(k + 1) % 5, blend_const=rng.getrandbits(32)))
            sc.draw(TOPO_TRIS, triangles(rng, 1, 96, 64, 4, 14))
        sc.end_pass()

        # all sixteen logic operations under all sixteen channel masks, then again with blending enabled
        sc.begin_pass(PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x60000, clear_color=0x5AA5C33C))
        background(sc, rng, 96, 64)
        masks = list(range(16))
        rng.shuffle(masks)
        for op in range(16):
            sc.set_state(DrawState(msaa4=op % 2, sample_pos=POS4, logic_en=1, logic_op=op, color_mask=masks[op]))
            sc.draw(TOPO_TRIS, triangles(rng, 2, 96, 64))
        for op in rng.sample(range(16), 16):
            sc.set_state(DrawState(msaa4=1 - op % 2, sample_pos=CORNERS, logic_en=1, logic_op=op,
                                   blend_eq_rgb=op % 5, **ADD))
            sc.draw(TOPO_TRIS, triangles(rng, 2, 96, 64))
        sc.set_state(DrawState(color_mask=0, blend_en=1))
        sc.draw(TOPO_TRIS, cover_all(96, 64))
        sc.end_pass()
        sc.fence(0xB1E0)
        return sc


# 2. DEPTH AND STENCIL FUNCTIONS, OPERATIONS AND MASKS

@pyuvm.test()
class test_feat_depth_stencil_ops(RastTest):
    # Layers of random depth and stencil state, then a readout of the stencil bits into red and of the
    # depth against seven levels into green, so that every sample's state reaches the image. The second
    # pass shades externally with kills, early and late.
    kill_rate = 48

    def make_scene(self):
        rng = random.Random(2103)
        sc = Scene()
        for shaded in (0, 1):
            self.layers(sc, rng, shaded)
        sc.fence(0xDE57)
        return sc

    def layers(self, sc, rng, shaded):
        width, height = 64, 64
        sc.begin_pass(PassLayout(width=width, height=height, target_base=TARGET_BASE + 0x20000 * shaded,
                                 clear_color=0xFF000000, clear_depth=0x800000, clear_stencil=0xFD))

        # stencil seeds near both ends of the range
        for ref in (0x00, 0x01, 0x7F, 0x80, 0xFE, 0xFF):
            sc.set_state(DrawState(stencil_en=1, stencil_zpass=2, stencil_ref=ref))
            sc.draw(TOPO_TRIS, triangles(rng, 2, width, height, 8, 24))

        # layers
        read_masks = (0xFF, 0x0F, 0xF0, 0x00, 0x81, 0x3C)
        write_masks = (0xFF, 0xF0, 0x0F, 0x00, 0x5A, 0xC3)
        for k in range(32):
            sc.set_state(DrawState(msaa4=k % 2, sample_pos=SAMPLE_SETS[k % 5], late_z=k % 3 == 0,
                                   depth_en=k % 7 != 6, depth_func=(k + shaded) % 8,
                                   depth_write=(k // 2) % 2 == 0, stencil_en=1, stencil_func=(3 * k + 1) % 8,
                                   stencil_sfail=k % 8, stencil_zfail=(k + 3) % 8, stencil_zpass=(k + 5) % 8,
                                   stencil_ref=rng.randrange(256), stencil_read_mask=read_masks[k % 6],
                                   stencil_write_mask=write_masks[(k // 6) % 6], shade_ext=shaded,
                                   attr_count=1 if shaded else 4))
            if shaded:
                verts = []
                for _ in range(2):
                    cx, cy = rng.uniform(0, width), rng.uniform(0, height)
                    verts += [ext_vertex(rng, cx + rng.uniform(-32, 32), cy + rng.uniform(-32, 32), 1,
                                         z=rng.randrange(1 << 24)) for _ in range(3)]
            else:
                verts = triangles(rng, 2, width, height, 16, 48, z=True)
            sc.draw(TOPO_TRIS, verts)

        # readout
        sc.set_state(DrawState(color_mask=0x3))
        sc.draw(TOPO_TRIS, cover_all(width, height, attrs=(0.0, 0.0, 0.0, 1.0)))
        for b in range(8):
            sc.set_state(DrawState(stencil_en=1, stencil_func=2, stencil_ref=1 << b, stencil_read_mask=1 << b,
                                   color_mask=0x1, **ADD))
            sc.draw(TOPO_TRIS, cover_all(width, height, attrs=((1 << b) / 255, 0.0, 0.0, 1.0)))
        for j in range(7):
            sc.set_state(DrawState(depth_en=1, depth_func=1, color_mask=0x2, **ADD))
            sc.draw(TOPO_TRIS, cover_all(width, height, z=(j + 1) << 21, attrs=(0.0, 36 / 255, 0.0, 1.0)))
        sc.end_pass()


# 3. EIGHT CLIP RECTANGLES

CLIP_A = [(0, 0, 32, 32), (32, 32, 64, 64), (60, 10, 96, 30), (0, 70, 200, 200),     # inclusive
          (16, 16, 48, 48), (31, 0, 33, 80), (50, 50, 50, 60), (70, 40, 65, 45)]     # exclusive
CLIP_B = [(31, 0, 32, 64), (32, 0, 33, 64), (0, 31, 64, 32), (0, 32, 64, 33),
          (0, 0, 1, 1), (63, 63, 64, 64), (63, 0, 64, 1), (0, 63, 1, 64)]


def clip_draws(sc, rng, width, height, enables, excl):
    kinds = ("tri", "line", "wide", "point", "conservative", "smooth", "shaded")
    for k, (en, ex) in enumerate(zip(enables, excl)):
        kind = kinds[k % len(kinds)]
        base = dict(clip_en=en, clip_excl=ex, msaa4=k % 2, sample_pos=SAMPLE_SETS[k % 5])
        if kind == "shaded":
            sc.set_state(DrawState(shade_ext=1, attr_count=2, late_z=k % 3 == 0, depth_en=1, depth_func=3,
                                   depth_write=1, **base))
            verts = []
            for _ in range(2):
                cx, cy = rng.uniform(0, width), rng.uniform(0, height)
                verts += [ext_vertex(rng, cx + rng.uniform(-30, 30), cy + rng.uniform(-30, 30), 2,
                                     z=rng.randrange(1 << 24)) for _ in range(3)]
            sc.draw(TOPO_TRIS, verts)
        elif kind in ("tri", "conservative"):
            sc.set_state(DrawState(fill=int(kind == "conservative"), **base))
            verts = triangles(rng, 2, width, height, 20, 60)
            sc.draw(TOPO_TRIS, verts)
        elif kind == "point":
            sc.set_state(DrawState(point_size=rng.choice((16, 40, 90)), **base))
            sc.draw(TOPO_POINTS, [Vtx(rng.uniform(0, width), rng.uniform(0, height), attrs=rgba(rng))
                                  for _ in range(8)])
        else:
            mode = {"line": 0, "wide": 1, "smooth": 2}[kind]
            blend = SRC_ALPHA_OVER if mode == 2 else {}
            sc.set_state(DrawState(line_mode=mode, line_width=rng.choice((24, 40)), **base, **blend))
            verts = []
            for _ in range(4):
                verts += [Vtx(rng.uniform(-4, width + 4), rng.uniform(-4, height + 4), attrs=rgba(rng, 1.0))
                          for _ in range(2)]
            sc.draw(TOPO_LINES, verts)


@pyuvm.test()
class test_feat_clip_eight(RastTest):
    # inclusive and exclusive rectangles on tile edges, past the target, empty and inverted, in subsets
    kill_rate = 32

    def make_scene(self):
        rng = random.Random(2104)
        sc = Scene()
        sc.begin_pass(PassLayout(width=96, height=80, clear_color=0xFF000000, clip=CLIP_A))
        enables = [0xFF, 0x0F, 0xF0, 0x01, 0x12, 0x24, 0x48, 0x81, 0x3C, 0xC3, 0x00, 0x40, 0x80, 0xFF, 0xA5, 0x5A,
                   0xFF, 0x0F, 0x99, 0x66, 0xF0]
        excl = [0xF0] * 13 + [0x00, 0xFF, 0x0F, 0x55, 0xAA, 0x90, 0x60, 0xF0]
        clip_draws(sc, rng, 96, 80, enables, excl)
        sc.end_pass()
        sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x20000, clear_color=0xFF204060,
                                 clip=CLIP_B))
        enables = [0xFF, 0x0F, 0xF0, 0xFF, 0x33, 0xCC, 0xFF, 0x81, 0x7E, 0xFF, 0x18, 0xE7, 0xFF, 0x3C]
        excl = [0x00, 0x00, 0x00, 0x0F, 0x03, 0xC0, 0xF0, 0x01, 0x42, 0xFF, 0x00, 0x24, 0x80, 0x0C]
        clip_draws(sc, rng, 64, 64, enables, excl)
        return close(sc)


# 4. CENTROID GOURAUD COLOR AT EXTREME SAMPLE POSITIONS

@pyuvm.test()
class test_feat_centroid_samples(RastTest):
    # steep Gouraud ramps, so that the centroid sample's color differs from the centre's
    kill_rate = 32

    def make_scene(self):
        rng = random.Random(2105)
        sc = Scene()
        for p in range(2):
            sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x20000 * p,
                                     clear_color=0xFF000000, clear_depth=0xFFFFFF))
            for k in range(20):
                pos = SAMPLE_SETS[(k + p) % 5]
                fill = 1 if k % 10 == 9 else 0
                sc.set_state(DrawState(msaa4=int(k % 5 != 4), sample_pos=pos, centroid=1, fill=fill, depth_en=1,
                                       depth_func=(1, 4, 3, 6)[k % 4], depth_write=1))
                sc.draw(TOPO_TRIS, triangles(rng, 4, 64, 64, 2, 10, z=True, palette=extreme_rgba))
            for width in (24, 40):
                sc.set_state(DrawState(msaa4=1, sample_pos=SAMPLE_SETS[p], centroid=1, line_mode=1, line_width=width,
                                       point_size=width))
                verts = []
                for _ in range(6):
                    verts += [Vtx(rng.uniform(0, 64), rng.uniform(0, 64), attrs=extreme_rgba(rng)) for _ in range(2)]
                sc.draw(TOPO_LINES, verts)
                sc.draw(TOPO_POINTS, verts[:4])
            sc.end_pass()

        # conservative and solid triangles with two vertices on or inside the guard band
        g = 16384 * 256
        sc.begin_pass(PassLayout(width=96, height=96, target_base=TARGET_BASE + 0x40000, clear_color=0xFF000000,
                                 clear_depth=0xFFFFFF))
        verts = []
        for _ in range(12):
            far = [(rng.choice((-g, g, rng.randrange(-g, g))), rng.choice((-g, g, rng.randrange(-g, g))))
                   for _ in range(2)]
            near = (rng.randrange(0, 96 * 256), rng.randrange(0, 96 * 256))
            verts += [Vtx(0, 0, raw_xy=xy, z=rng.randrange(1 << 24), attrs=rgba(rng)) for xy in far + [near]]
        for fill, msaa in ((1, 0), (1, 1), (0, 1)):
            sc.set_state(DrawState(fill=fill, msaa4=msaa, sample_pos=CORNERS, centroid=1, depth_en=1, depth_func=3,
                                   depth_write=1))
            sc.draw(TOPO_TRIS, verts)

        # external shading, conservative at 4x and solid at 1x, both with centroid set
        for fill, msaa in ((1, 1), (0, 0)):
            sc.set_state(DrawState(shade_ext=1, attr_count=3, fill=fill, msaa4=msaa, sample_pos=CORNERS, centroid=1))
            sc.draw(TOPO_TRIS, [ext_vertex(rng, rng.uniform(0, 96), rng.uniform(0, 96), 3, z=rng.randrange(1 << 24))
                                for _ in range(9)])
        sc.end_pass()
        sc.fence(0xCE47)
        return sc


# 5. OUTLINE MODE WITH STIPPLE, CULLING AND EVERY LINE MODE

@pyuvm.test()
class test_feat_outline_stipple(RastTest):
    # The stipple count runs on through the flagged edges of a draw in outline mode, with factors that
    # are not powers of two.
    def make_scene(self):
        rng = random.Random(2106)
        sc = one_pass(96, 64, clear_color=0xFF000000)
        factors = (0, 2, 4, 6, 1, 9)
        for k in range(12):
            mode = k % 3
            blend = SRC_ALPHA_OVER if mode == 2 else {}
            sc.set_state(DrawState(fill=2, line_mode=mode, line_width=(16, 24, 40, 12)[k % 4], cull=(k // 2) % 3,
                                   front_cw=(k // 6) % 2, stipple_en=k % 4 != 3, stipple_pattern=rng.getrandbits(16),
                                   stipple_factor=factors[k % 6], msaa4=(k // 3) % 2, sample_pos=POS4, **blend))
            verts = []
            for _ in range(4):
                cx, cy = rng.uniform(8, 88), rng.uniform(8, 56)
                verts += [Vtx(cx + rng.uniform(-20, 20), cy + rng.uniform(-20, 20), attrs=rgba(rng, 1.0),
                              edge=rng.randrange(2)) for _ in range(3)]
            sc.draw(TOPO_TRIS, verts)
        sc.end_pass()

        # two outlined triangles, the second starting at a count of 40
        sc.begin_pass(PassLayout(width=64, height=32, target_base=TARGET_BASE + 0x20000, clear_color=0xFF000000))
        sc.set_state(DrawState(fill=2, stipple_en=1, stipple_pattern=0x00FF))
        white = (1.0, 1.0, 1.0, 1.0)
        sc.draw(TOPO_TRIS, [Vtx(x, y, attrs=white) for x, y in ((4.5, 4.5), (20.5, 4.5), (4.5, 12.5),
                                                                (30.5, 4.5), (46.5, 4.5), (30.5, 12.5))])
        return close(sc)


# 6. WIDE AND ANTI-ALIASED LINES THROUGH TILE CORNERS, STIPPLED STRIPS

@pyuvm.test()
class test_feat_lines_tile_corners(RastTest):
    # lines through, from and to tile corners in every octant and along tile edges, and stippled strips
    kill_rate = 32

    def make_scene(self):
        rng = random.Random(2107)
        sc = one_pass(128, 128, clear_color=0xFF000000)
        modes = ((0, 16, 0), (0, 16, 1), (1, 33, 1), (1, 1, 0), (1, 100, 0), (2, 16, 0), (2, 40, 1), (2, 8, 0))
        corners = ((32, 32), (64, 64), (96, 96), (64, 32), (32, 96), (96, 64))
        for m, (mode, width, msaa) in enumerate(modes):
            blend = SRC_ALPHA_OVER if mode == 2 else {}
            sc.set_state(DrawState(line_mode=mode, line_width=width, msaa4=msaa, sample_pos=SAMPLE_SETS[m % 5],
                                   **blend))
            verts = []
            for k in range(16):
                cx, cy = corners[(k + m) % len(corners)]
                a = math.pi / 4 * (k % 8) + (0 if k < 8 else rng.uniform(-0.2, 0.2))
                r = rng.uniform(6, 20)
                dx, dy = r * math.cos(a), r * math.sin(a)
                c = rgba(rng, 1.0)
                end = (k // 2) % 3
                start = (cx - dx, cy - dy) if end != 1 else (cx, cy)
                stop = (cx + dx, cy + dy) if end != 2 else (cx, cy)
                verts += [Vtx(*start, attrs=c), Vtx(*stop, attrs=rgba(rng, 1.0))]
            sc.draw(TOPO_LINES, verts)
            edges = [Vtx(4, 32, attrs=rgba(rng, 1.0)), Vtx(124, 32, attrs=rgba(rng, 1.0)),
                     Vtx(64, 4, attrs=rgba(rng, 1.0)), Vtx(64, 124, attrs=rgba(rng, 1.0)),
                     Vtx(96.5, 10, attrs=rgba(rng, 1.0)), Vtx(95.5, 120, attrs=rgba(rng, 1.0))]
            sc.draw(TOPO_LINES, edges)
        sc.set_state(DrawState(shade_ext=1, attr_count=3, line_mode=2, line_width=24, **SRC_ALPHA_OVER))
        sc.draw(TOPO_LINES, [ext_vertex(rng, *corners[k // 2 % len(corners)], 3) if k % 2 else
                             ext_vertex(rng, rng.uniform(0, 128), rng.uniform(0, 128), 3) for k in range(12)])
        sc.end_pass()

        # stipple through strips up and down, across segments outside the target, and a list
        sc.begin_pass(PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x40000, clear_color=0xFF000000))
        for k, factor in enumerate((2, 4, 0, 6, 2)):
            sc.set_state(DrawState(line_mode=k % 2, line_width=(24, 0)[k // 4], stipple_en=1,
                                   stipple_pattern=rng.getrandbits(16), stipple_factor=factor))
            pts = [Vtx(rng.uniform(2, 94), rng.uniform(2, 62), attrs=rgba(rng, 1.0)) for _ in range(6)]
            sc.draw(TOPO_LINE_STRIP if k != 3 else TOPO_LINES, pts)
        sc.set_state(DrawState(stipple_en=1, stipple_pattern=0x0F0F, stipple_factor=2))
        outside = ((5.5, 5.5), (40.2, 8.7), (110.5, 9.5), (120.0, 40.0), (50.3, 50.6), (10.5, 58.5), (-20.5, 60.5),
                   (-10.5, 20.5), (30.5, 30.5))
        sc.draw(TOPO_LINE_STRIP, [Vtx(x, y, attrs=rgba(rng, 1.0)) for x, y in outside])

        # strips whose count passes 65536 on segments far outside the target
        far = ((-16000.5, -100.5), (16000.5, -100.5), (-16000.5, -200.5), (16000.5, -300.5), (30.5, 30.5), (2.5, 50.5))
        for factor in (2, 3):
            sc.set_state(DrawState(stipple_en=1, stipple_pattern=0x0F33, stipple_factor=factor))
            sc.draw(TOPO_LINE_STRIP, [Vtx(x, y + 8 * factor, attrs=rgba(rng, 1.0)) for x, y in far])
        return close(sc)

# 7. LINES OUT TO THE GUARD BAND

@pyuvm.test()
class test_feat_guard_band_lines(RastTest):
    # long lines with ends on the guard band in every octant, and wide lines far wider than the target
    def make_scene(self):
        rng = random.Random(2113)
        sc = one_pass(96, 96, clear_color=0xFF000000, clear_depth=0xFFFFFF)
        g = 16384 * 256
        modes = ((0, 16, 0), (1, 40, 1), (2, 24, 0), (1, 3000, 0), (0, 16, 1))
        for m, (mode, width, msaa) in enumerate(modes):
            blend = SRC_ALPHA_OVER if mode == 2 else {}
            sc.set_state(DrawState(line_mode=mode, line_width=width, msaa4=msaa, sample_pos=SAMPLE_SETS[m],
                                   depth_en=1, depth_func=3, depth_write=1, **blend))
            verts = []
            for k in range(8):
                a = math.pi / 4 * k + rng.uniform(0.02, 0.7)
                cx, cy = 256 * rng.uniform(8, 88), 256 * rng.uniform(8, 88)
                dx, dy = math.cos(a), math.sin(a)
                reach = min((g - abs(cx)) / max(abs(dx), 1e-9), (g - abs(cy)) / max(abs(dy), 1e-9))
                back = rng.choice((reach, rng.uniform(2000, 40000)))
                ends = [(int(cx + reach * dx), int(cy + reach * dy)), (int(cx - back * dx), int(cy - back * dy))]
                ends = [(max(-g, min(g, x)), max(-g, min(g, y))) for x, y in ends]
                verts += [Vtx(0, 0, raw_xy=end, z=rng.randrange(1 << 24), attrs=extreme_rgba(rng)[:3] + (1.0,))
                          for end in ends]
            sc.draw(TOPO_LINES, verts)
        sc.set_state(DrawState(line_mode=1, line_width=65535, logic_en=1, logic_op=6, color_mask=0x7))
        sc.draw(TOPO_LINES, [Vtx(0, 0, raw_xy=(-g, -g + 5000), attrs=(1.0, 0.5, 0.25, 1.0)),
                             Vtx(0, 0, raw_xy=(g, g - 7000), attrs=(0.0, 0.5, 1.0, 1.0))])

        # an anti-aliased line of 28000 pixels at 36 degrees through the target
        sc.set_state(DrawState(line_mode=2, line_width=24, **SRC_ALPHA_OVER))
        sc.draw(TOPO_LINES, [Vtx(0, 0, raw_xy=(-2880573, -2094258), attrs=(1.0, 1.0, 1.0, 1.0)),
                             Vtx(0, 0, raw_xy=(2918461, 2118987), attrs=(1.0, 1.0, 1.0, 1.0))])
        return close(sc)


# 8. POINTS AT TARGET AND TILE EDGES

@pyuvm.test()
class test_feat_points_edges(RastTest):
    # sizes from 0 to past the target on an odd-sized target, and bypass colors of fewer than four attributes
    kill_rate = 32

    def make_scene(self):
        rng = random.Random(2108)
        sc = one_pass(77, 45, clear_color=0xFF101010)
        xs = (-2.5, -0.5, 0.0, 0.5, 31.5, 32.0, 64.0, 76.5, 77.0, 78.5)
        ys = (-1.0, 0.0, 0.5, 32.0, 44.5, 45.0, 46.5)
        sites = [(x, y) for x in xs for y in ys]
        for k, size in enumerate((0, 1, 2, 3, 15, 16, 17, 31, 33, 64, 255, 1000)):
            blend = SRC_ALPHA_OVER if k % 3 == 2 else {}
            sc.set_state(DrawState(point_size=size, msaa4=k % 2, sample_pos=SAMPLE_SETS[k % 5], attr_count=k % 5,
                                   **blend))
            verts = [Vtx(x, y, attrs=rgba(rng)) for x, y in rng.sample(sites, 12)]
            verts += [raw_vertex(rng.randrange(-64, 77 * 16 + 64), rng.randrange(-64, 45 * 16 + 64), attrs=rgba(rng))
                      for _ in range(6)]
            sc.draw(TOPO_POINTS, verts)
        sc.set_state(DrawState(shade_ext=1, attr_count=3, point_size=37, msaa4=1, sample_pos=SAMPLE_SETS[2],
                               centroid=1))
        sc.draw(TOPO_POINTS, [ext_vertex(rng, x, y, 3) for x, y in rng.sample(sites, 10)])
        sc.set_state(DrawState(point_size=4000, logic_en=1, logic_op=6, color_mask=0x7))
        sc.draw(TOPO_POINTS, [Vtx(38.3, 22.6, attrs=rgba(rng))])
        return close(sc)


# 9. RENDER TARGETS AT THE SIZE LIMIT AND OF ODD SIZES

@pyuvm.test()
class test_feat_target_sizes(RastTest):
    # 4096 wide, 4096 high, 4095 wide, 1x1 and 33x33 targets and the largest stride, with primitives on
    # their far edges and clip rectangles out to 8191, bin tables and pools at other bases, then color loads
    # of partial tiles, and passes with store off
    max_cycles = 400_000

    def make_scene(self):
        rng = random.Random(2109)
        sc = Scene()
        far_clip = [(4000, 0, 8191, 8191), (0, 0, 64, 8191), (4090, 2, 4096, 5), (8191, 8191, 8191, 8191)] + \
            [(0, 0, 0, 0)] * 4
        layouts = [
            PassLayout(width=4096, height=8, target_base=0x300000, clear_color=0xFF203040),
            PassLayout(width=4096, height=8, target_base=0x300000, clear_color=0xFF302010, clip=far_clip),
            PassLayout(width=40, height=5, target_base=0x3B0000, stride=65472, clear_color=0xFF808080),
            PassLayout(width=4096, height=8, target_base=0x300000, store=0, clear_color=0xFF000000),
            PassLayout(width=96, height=64, target_base=0x388000, bin_base=0x108FC0, pool_base=0x200FC0,
                       pool_end=0x240000, clear_color=0xFF204060),
            PassLayout(width=96, height=64, target_base=0x390000, bin_base=0x104000, pool_base=0x2FF000,
                       pool_end=0x300000, clear_color=0xFF604020),
            PassLayout(width=8, height=4096, target_base=0x320000, clear_color=0xFF403020),
            PassLayout(width=1, height=1, target_base=0x360000, clear_color=0xFF000000),
            PassLayout(width=33, height=33, target_base=0x361000, clear_color=0xFF0000FF),
            PassLayout(width=4095, height=5, target_base=0x370000, clear_color=0xFF00FF00),
        ]
        for lay in layouts:
            w, h = lay.width, lay.height
            sc.begin_pass(lay)
            sc.set_state(DrawState(msaa4=1, sample_pos=CORNERS, clip_en=0xF if lay.clip[0][2] else 0, clip_excl=0x4))
            verts = []
            for fx, fy in ((1.0, 1.0), (0.0, 0.0), (1.0, 0.0), (0.0, 1.0), (0.5, 0.5)):
                cx, cy = fx * w, fy * h
                verts += [Vtx(cx + rng.uniform(-12, 12), cy + rng.uniform(-12, 12), attrs=rgba(rng, 1.0))
                          for _ in range(3)]
            sc.draw(TOPO_TRIS, verts)
            sc.set_state(DrawState(fill=1))
            sc.draw(TOPO_TRIS, [Vtx(w - 0.3, h - 2.7, attrs=rgba(rng)), Vtx(w + 0.4, h - 0.2, attrs=rgba(rng)),
                                Vtx(w - 1.6, h + 0.3, attrs=rgba(rng))])
            sc.set_state(DrawState(line_mode=1, line_width=24, point_size=24))
            sc.draw(TOPO_LINES, [Vtx(-5, h / 2, attrs=rgba(rng, 1.0)), Vtx(w + 5, h / 2 + 1.3, attrs=rgba(rng, 1.0)),
                                 Vtx(w / 2, -5, attrs=rgba(rng, 1.0)), Vtx(w / 2 - 0.7, h + 5, attrs=rgba(rng, 1.0)),
                                 Vtx(-3, -2, attrs=rgba(rng, 1.0)), Vtx(w + 3, h + 2, attrs=rgba(rng, 1.0))])
            sc.draw(TOPO_POINTS, [Vtx(w - 0.5, h - 0.5, attrs=rgba(rng)), Vtx(w - 0.1, 0.1, attrs=rgba(rng)),
                                  Vtx(0.2, h - 0.2, attrs=rgba(rng))])
            sc.end_pass()

        # Color-load passes over partial tiles and a padded stride. Each has a primitive in tile 0, because
        # the window monitor starts a new pass at a tile index no higher than the last one.
        padded = PassLayout(width=77, height=45, target_base=0x3A0000, stride=384, color_load=1)
        fill_background(sc.mem, padded, 77)
        loads = [PassLayout(width=33, height=33, target_base=0x361000, color_load=1),
                 PassLayout(width=4095, height=5, target_base=0x370000, color_load=1), padded,
                 PassLayout(width=33, height=33, target_base=0x361000, color_load=1, store=0)]
        for lay in loads:
            w, h = lay.width, lay.height
            sc.begin_pass(lay)
            sc.set_state(DrawState(msaa4=1, sample_pos=CORNERS, **SRC_ALPHA_OVER))
            verts = [Vtx(1, 1, attrs=rgba(rng)), Vtx(6, 1.5, attrs=rgba(rng)), Vtx(1.5, 4, attrs=rgba(rng))]
            for fx, fy in ((1.0, 1.0), (1.0, 0.0), (0.0, 1.0), (0.5, 0.5)):
                cx, cy = fx * w, fy * h
                verts += [Vtx(cx + rng.uniform(-12, 12), cy + rng.uniform(-12, 12), attrs=rgba(rng))
                          for _ in range(3)]
            sc.draw(TOPO_TRIS, verts)
            sc.end_pass()
        sc.fence(0x4096)
        return sc


# 10. STRIPS AND FANS WITH RESTART, 32-BIT INDICES AND CULLING

@pyuvm.test()
class test_feat_assembly_restart_cull(RastTest):
    def make_scene(self):
        rng = random.Random(2110)
        sc = one_pass(96, 64, clear_color=0xFF000000)
        pool = [Vtx(rng.uniform(-4, 100), rng.uniform(-4, 68), attrs=rgba(rng)) for _ in range(24)]
        restart32 = 0xFFFFFFFF

        # culling and facing on strips and fans of both windings
        for k in range(6):
            cull, front_cw = k % 3, k // 3
            sc.set_state(DrawState(cull=cull, front_cw=front_cw, msaa4=k % 2, sample_pos=POS4))
            idx = rng.sample(range(24), 9)
            idx.insert(rng.randrange(1, 8), restart32)
            sc.draw(TOPO_TRI_STRIP, pool, indices=idx, index_size=4, restart=restart32)
            fan = rng.sample(range(24), 8)
            fan.insert(4, restart32)
            sc.draw(TOPO_TRI_FAN, pool, indices=fan, index_size=4, restart=restart32, first=1)

        # restart at the ends, twice in a row, on a small index, and turned off
        sc.set_state(DrawState(msaa4=1, sample_pos=CORNERS))
        sc.draw(TOPO_TRI_STRIP, pool, indices=[restart32, 0, 1, 2, 3, restart32, restart32, 4, 5, 6, restart32],
                index_size=4, restart=restart32)
        sc.draw(TOPO_TRI_FAN, pool, indices=[7, 8, 9, 5, 10, 11, 12, 5, 13, 14, 15, 16], index_size=4, restart=5)
        sc.draw(TOPO_TRI_STRIP, pool, indices=[17, 18, 0, 19, 20, 21], index_size=2)
        sc.draw(TOPO_TRIS, pool, indices=[1, 2, 3, 4, 5, 6, 7, 8, 9], index_size=2, first=3, count=5)

        # restart enable on a draw without indices, and draws too short for a primitive
        sc.set_state(DrawState(cull=1))
        sc.draw(TOPO_TRI_STRIP, pool[:7], restart=2)
        sc.draw(TOPO_TRI_FAN, pool[:2])
        sc.draw(TOPO_TRIS, pool[:3], count=0)
        sc.draw(TOPO_TRIS, pool[:12], first=2, count=7)
        sc.draw(TOPO_LINE_STRIP, pool[:1])
        sc.draw(TOPO_LINES, pool[4:9])

        # lines and points by 32-bit index with restart, and a wide vertex stride across pages
        sc.set_state(DrawState(line_mode=1, line_width=20, point_size=40))
        sc.draw(TOPO_LINE_STRIP, pool, indices=[0, 1, 2, restart32, 3, 4, restart32, 5, restart32, 6, 7],
                index_size=4, restart=restart32)
        sc.draw(TOPO_POINTS, pool, indices=[8, restart32, 9, 10, restart32], index_size=4, restart=restart32)
        sc.draw(TOPO_TRI_STRIP, pool[:10], stride=4092)

        # index and vertex buffers that start inside a beat and cross a 4 KB page
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
        sc.index_ptr = (sc.index_ptr | 0xFFF) - 5
        sc.draw(TOPO_TRI_STRIP, pool, indices=[3, 4, 5, 6, 0xFFFF, 7, 8, 9], index_size=2, restart=0xFFFF)
        sc.index_ptr = (sc.index_ptr | 0xFFF) - 11
        sc.draw(TOPO_TRI_FAN, pool, indices=[10, 11, 12, 13, 14], index_size=4)
        sc.vertex_ptr = (sc.vertex_ptr | 0xFFF) - 27
        sc.draw(TOPO_TRIS, pool[12:21])

        # lines and points of zero length, outside the target and past the guard band
        g = 16384 * 256
        sc.set_state(DrawState(line_mode=1, line_width=24, point_size=24))
        sc.draw(TOPO_LINES, [Vtx(10, 10), Vtx(10, 10), Vtx(-30, -5), Vtx(-2, -20), Vtx(0, 0, raw_xy=(g + 1, 3000)),
                             Vtx(20, 20), Vtx(0, 0, raw_xy=(g, 3000)), Vtx(20, 30)])
        sc.draw(TOPO_POINTS, [Vtx(-5, 20), Vtx(30, 70), Vtx(95.9, 63.9)])
        return close(sc)


# 11. INTERRUPT ENABLES, FENCES, THE TIME LIMIT, RING CONTROL AND THE DRAW-STATE TABLE

async def finish(env, scene, max_cycles=200_000):
    addr, value = scene.fences[-1]
    if not await env.wait_fence_or_fail(addr, value, max_cycles, "frame"):
        return False
    env.frames.append((env.doorbell, env.memory.cycle, []))
    return True


class StatusTrace:
    """STATUS read back to back while a frame runs, kept where it changes."""

    def __init__(self, env):
        self.env, self.values = env, []
        self.task = cocotb.start_soon(self._poll())

    async def _poll(self):
        while True:
            status = await self.env.rd(REG_STATUS) & 0x7F
            if not self.values or self.values[-1] != status:
                self.values.append(status)

    def check(self, phases, what):
        """Fails unless the phases seen with PASS_ACTIVE follow each other in order and include phases."""
        self.task.cancel()
        active = [v >> 4 for v in self.values if v & ST_PASS_ACTIVE]
        if any(v & ST_PASS_ACTIVE and v >> 4 == 0 for v in self.values) or active != sorted(active) \
                or not set(phases) <= set(active) or any(v & ST_IDLE and v & ST_PASS_ACTIVE for v in self.values):
            self.env._fail(f"{what}: STATUS went {[hex(v) for v in self.values]}, expected phases {phases} in order")


async def expect_irq(env, status, level, what):
    await ClockCycles(env.clk, 8)
    got = await env.rd(REG_IRQ_STATUS) & 0x3F
    if got != status or sig_int(env.dut.irq_o) != level:
        env._fail(f"{what}: IRQ_STATUS {got:#x} irq_o {sig_int(env.dut.irq_o)}, expected {status:#x} and {level}")


def records_written(env, pool_base, since, until):
    """Records written by the binner from the pool base in a span of cycles, walked in sequence order."""
    written = {addr for cycle, wid, addr in env.beats if wid == 0 and since <= cycle < until}
    mem, addr, count = env.memory.mem, pool_base, 0
    while True:
        for at in (addr, (addr | 0xFFF) + 1):
            header = int.from_bytes(mem[at:at + 16], "little")
            if at in written and header >> 21 & 0xFFFF == count and header >> 9 & 15:
                break
        else:
            return count
        count += 1
        addr = at + 16 * (header >> 9 & 15)


def state_table_pass(sc, rng, target, extra):
    """A pass of 256 draw states, one draw each, then a draw of a state that extra says."""
    sc.begin_pass(PassLayout(width=64, height=64, target_base=target, clear_color=0xFF000000))
    for k in range(256):
        shaded = k % 4 == 3
        sc.set_state(DrawState(shade_ext=int(shaded), attr_count=1 if shaded else 4, msaa4=k % 2, sample_pos=POS4,
                               blend_const=k, **(ADD if k % 8 == 5 else {})))
        x, y = 4 * (k % 16), 4 * (k // 16)
        corners = ((x + 0.3, y + 0.2), (x + 3.8, y + 0.6), (x + 0.9, y + 3.7))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, cx, cy, 1) if shaded else Vtx(cx, cy, attrs=rgba(rng))
                            for cx, cy in corners])
    if extra is not None:
        sc.set_state(extra)
    failing = len(sc.cmds)
    sc.draw(TOPO_TRIS, [Vtx(1, 1, attrs=rgba(rng)), Vtx(60, 3, attrs=rgba(rng)), Vtx(5, 62, attrs=rgba(rng))])
    sc.end_pass()
    return command_offset(sc, failing)


@pyuvm.test()
class test_feat_command_controls(SysTest):
    kill_rate = 16
    seed = 2111

    def make_scene(self):
        rng = random.Random(2111)
        self.rng = rng
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
        sc.fence(0x11)
        sc.draw(TOPO_TRIS, triangles(rng, 8, 64, 64))
        sc.fence(0x12)
        sc.end_pass()
        sc.fence(0x13)
        return sc

    def frame(self, sc, target, count, cull=0):
        # An aborted pass counts only the primitives it reached, so its triangles are never dropped.
        rng = self.rng
        sc.begin_pass(PassLayout(width=64, height=64, target_base=target, clear_color=0xFF303030))
        sc.set_state(DrawState(cull=cull, depth_en=1, depth_func=1, depth_write=1))
        verts = triangles(rng, count, 64, 64, 3, 12, z=True) if cull else inside_triangles(rng, count, 64, 64)
        sc.draw(TOPO_TRIS, verts)

    async def scenario(self, env):
        sc = self.scene
        trace = StatusTrace(env)
        await env.run_frame(sc)
        trace.check((1, 2), "a pass")

        # masked interrupts, written counters and a limit that is never reached
        await env.wr(REG_IRQ_ENABLE, 0x1E)
        await env.wr(REG_CNT_CULL, 1000)
        await env.wr(REG_CNT_REJECT, 7)
        await env.wr(REG_TIME_LIMIT, 1_000_000)
        env.model.cnt_cull, env.model.cnt_reject = 1000, 7
        self.frame(sc, TARGET_BASE + 0x20000, 30, cull=1)
        sc.draw(TOPO_TRIS, [Vtx(10, 10), Vtx(0, 0, raw_xy=(16384 * 256 + 1, 0)), Vtx(10, 40)])
        sc.end_pass()
        sc.fence(0x21)
        await env.start_frame(sc)
        if await finish(env, sc):
            await env.wait_quiet()
            await env.check_image()
            await expect_irq(env, IRQ_FENCE | IRQ_PASS, 0, "fence and pass end masked")
            await env.wr(REG_IRQ_ENABLE, IRQ_FENCE)
            await expect_irq(env, IRQ_FENCE | IRQ_PASS, 1, "fence enabled")
            await env.wr(REG_IRQ_STATUS, IRQ_FENCE)
            await expect_irq(env, IRQ_PASS, 0, "fence cleared, pass end masked")
            await env.wr(REG_IRQ_ENABLE, IRQ_PASS)
            await expect_irq(env, IRQ_PASS, 1, "pass end enabled")
            await env.wr(REG_IRQ_STATUS, IRQ_PASS)
            await expect_irq(env, 0, 0, "both cleared")
        await env.wr(REG_IRQ_ENABLE, 0x3F)

        # a limit that ends the pass in its geometry phase
        await env.wr(REG_TIME_LIMIT, 300)
        env.model.abort_plan[2] = PASS_TIME_LIMIT
        self.frame(sc, TARGET_BASE + 0x40000, 300)
        sc.end_pass()
        fence = (sc.fence_ptr, 0x31)
        sc.fence(0x31)
        trace = StatusTrace(env)
        passes = await env.start_frame(sc)
        if await env.wait_fence_or_fail(*fence, 100_000, "time limit in the geometry phase"):
            trace.check((1,), "a pass ended by the time limit")
            await env.check_abort(passes[0], fence, PASS_TIME_LIMIT, IRQ_TIME, render=False)

        # a limit written during a pass takes effect only at the next one
        await env.wr(REG_TIME_LIMIT, 0)
        self.frame(sc, TARGET_BASE + 0x60000, 40)
        sc.end_pass()
        sc.fence(0x41)
        await env.start_frame(sc)
        if await env.wait_status(ST_PASS_ACTIVE, ST_PASS_ACTIVE, 5_000) is None:
            env._fail("PASS_ACTIVE not seen after the doorbell")
        await env.wr(REG_TIME_LIMIT, 200)
        if await finish(env, sc):
            await env.check_frame()
        await env.wr(REG_TIME_LIMIT, 0)
        await self.ring_control(env, sc)
        await self.state_table(env, sc)

    async def ring_control(self, env, sc):
        # an abort while idle is ignored
        passes = await env.rd(REG_PASS_COUNT)
        await env.wr(REG_CTRL, 3)
        await ClockCycles(env.clk, 100)
        status, irq = await env.rd(REG_STATUS), await env.rd(REG_IRQ_STATUS)
        if status & 0x7F != ST_IDLE or irq & 0x3F or await env.rd(REG_PASS_COUNT) != passes:
            env._fail(f"abort while idle: STATUS {status:#x} IRQ_STATUS {irq:#x}")

        # RING_RPTR ignores writes while ENABLE is set and the ring is not halted
        rptr = env.wptr
        await env.wr(REG_RING_RPTR, rptr + 0x40)
        got = await env.rd(REG_RING_RPTR)
        if got != rptr:
            env._fail(f"RING_RPTR {got:#x} after a write while enabled, expected {rptr:#x}")

        # with ENABLE clear the doorbell fetches nothing, and RING_RPTR can skip a command
        await env.wr(REG_CTRL, 0)
        sc.nop()
        self.frame(sc, TARGET_BASE + 0x80000, 20)
        sc.end_pass()
        sc.fence(0x51)
        await env.start_frame(sc)
        since = env.doorbell
        await ClockCycles(env.clk, 1500)
        reads = [a for c, aid, a, _ in env.memory.log["ar"] if c >= since and aid == 0]
        if reads or env.fence_seen.get(sc.fences[-1][0]) == 0x51:
            env._fail(f"ring read at {[hex(a) for a in reads[:4]]} with ENABLE clear")
        await env.wr(REG_RING_RPTR, rptr + 16)
        got = await env.rd(REG_RING_RPTR)
        if got != rptr + 16:
            env._fail(f"RING_RPTR {got:#x} after a write with ENABLE clear, expected {rptr + 16:#x}")
        await env.wr(REG_CTRL, 1)
        if await finish(env, sc):
            await env.check_frame()

    async def state_table(self, env, sc):
        rng = self.rng

        # a full table of 256 states, and a draw of the last state once more
        state_table_pass(sc, rng, TARGET_BASE + 0xA0000, None)
        sc.fence(0x61)
        await env.run_frame(sc)

        # a draw of a 257th state is a command error that halts the ring at the draw
        failing = state_table_pass(sc, rng, TARGET_BASE + 0xC0000, DrawState(msaa4=1, sample_pos=CORNERS))
        resume = command_offset(sc, len(sc.cmds))
        sc.fence(0x71)
        self.frame(sc, TARGET_BASE + 0xE0000, 20)
        sc.end_pass()
        sc.fence(0x72)
        await env.start_frame(sc)
        if await env.wait_status(ST_RING_HALT, ST_RING_HALT, 40_000) is None:
            env._fail("RING_HALT never set by a draw of a 257th state")
            return
        got = await env.rd(REG_RING_RPTR)
        if got != failing:
            env._fail(f"RING_RPTR {got:#x} at the halt, the failing draw is at {failing:#x}")
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        if err_addr != failing or err_info & 7 != PASS_CMD_ERROR:
            env._fail(f"ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x} at the halt, expected {failing:#x} and status "
                      f"{PASS_CMD_ERROR}")
        irq = await env.rd(REG_IRQ_STATUS)
        if not irq & IRQ_CMD:
            env._fail(f"IRQ_STATUS {irq:#x} at the halt, expected the command error bit")
        await env.wr(REG_IRQ_STATUS, irq)
        await ClockCycles(env.clk, 2000)
        halted = env.memory.cycle
        await env.resume(sc, resume)
        if await finish(env, sc):
            # Records still in setup at the halt are dropped, so the fence counts at least the records whose
            # header was written and at most every record of the pass.
            addr = sc.fences[-2][0]
            words = env.fence_record(addr)
            records = records_written(env, POOL_BASE, env.doorbell, halted)
            most = env.model.rd32(addr + 12)
            if words[1] != PASS_CMD_ERROR or not records <= words[3] <= most:
                env._fail(f"fence after the halted pass: status {words[1]} and {words[3]} records, expected "
                          f"{PASS_CMD_ERROR} and {records} to {most} records")
            env.log.info(f"halted pass: {records} record headers written, fence counts {words[3]} of {most}")
            env.model.patch_fence(addr, env.model.rd32(addr + 8), words[3])
            await env.check_frame()


# 12. COMMANDS ACROSS THE RING END AND A 4 KB PAGE

class WrapScene(Scene):
    """A ring of 256 bytes that the commands of successive frames wrap around."""

    def finish(self):
        data = self.ring_bytes()
        for k in range(0, len(data), 16):
            addr = self.ring_base + k % self.ring_size
            self.mem[addr:addr + 16] = data[k:k + 16]
        return len(data) % self.ring_size


@pyuvm.test()
class test_feat_ring_wrap(RastTest):
    # Frames of 15 beats on a ring of 16, so that the ring end falls at every beat of a frame in turn.
    frames = 18

    def make_scene(self):
        self.rng = random.Random(2112)
        return WrapScene(ring_base=0x10F80, ring_size=256)

    def frame(self, sc, k):
        # Tile 0 gets bin lists that end at, just before and just after a full block of 15 entries, over the
        # longer lists that earlier passes left in the bin table. An empty tile 0 is left to
        # test_feat_empty_first_tile.
        rng = self.rng
        sc.begin_pass(PassLayout(width=40, height=36, clear_color=0xFF000000 | rng.getrandbits(24)))
        count = (45, 14, 15, 16, 29, 30, 31, 1, 2)[k % 9]
        small = triangles(rng, count, 26, 26, 1, 3)
        right = [Vtx(rng.uniform(33, 40), rng.uniform(0, 36), attrs=rgba(rng)) for _ in range(6)]
        if k % 3 == 0:
            sc.set_state(DrawState(msaa4=k % 2, sample_pos=SAMPLE_SETS[k % 5], blend_en=k % 2,
                                   blend_src_rgb=6, blend_dst_rgb=7))
            sc.draw(TOPO_TRIS, small + right)
        else:
            sc.draw(TOPO_TRIS, small + right[:3])
            sc.draw(TOPO_TRI_STRIP, right)
        sc.end_pass()
        sc.fence(0x3000 + k)

    async def scenario(self, env):
        sc = self.scene
        for k in range(self.frames):
            self.frame(sc, k)
            await env.run_frame(sc)
        end = sc.ring_base + sc.ring_size
        bursts = [(addr, length + 1) for _, aid, addr, length in env.memory.log["ar"] if aid == 0]
        wrong = [hex(a) for a, n in bursts if not sc.ring_base <= a < a + 16 * n <= end]
        if wrong:
            env._fail(f"ring fetches at {wrong[:4]} leave the ring or cross its end")
        if not any(a + 16 * n == end for a, n in bursts):
            env._fail("no ring fetch reached the ring end")


# 13. READ ERRORS ON INDEX, BIN LIST AND TILE LOAD READS

@pyuvm.test()
class test_feat_bus_errors(SysTest):
    # An error response on an index read in the geometry phase, and on a bin-list read and a tile-load
    # read in the render phase, each followed by a clean frame.
    kill_rate = 24
    seed = 2115
    load = PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x40000, color_load=1)

    def make_scene(self):
        self.rng = random.Random(2115)
        sc = Scene()
        fill_background(sc.mem, self.load, 2115)
        return sc

    def frame(self, sc, layout, indexed=False):
        rng = self.rng
        sc.begin_pass(layout)
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=3, depth_write=1, **SRC_ALPHA_OVER))
        sc.draw(TOPO_TRIS, cover_all(layout.width, layout.height, z=0x400000, attrs=rgba(rng)))
        base = sc.index_ptr
        verts = triangles(rng, 40, layout.width, layout.height, 4, 16, z=True)
        if indexed:
            sc.draw(TOPO_TRIS, verts, indices=list(range(len(verts))), index_size=4)
        else:
            sc.draw(TOPO_TRIS, verts)
        sc.set_state(DrawState(shade_ext=1, attr_count=2, late_z=1, depth_en=1, depth_func=3, depth_write=1))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, rng.uniform(0, layout.width), rng.uniform(0, layout.height), 2,
                                       z=rng.randrange(1 << 24)) for _ in range(18)])
        sc.end_pass()
        return base

    async def faulted(self, env, sc, fault, layout, indexed, render):
        npass = env.model.begin_count
        env.model.abort_plan[npass] = PASS_BUS_ERROR
        base = self.frame(sc, layout, indexed)
        fault = dict(fault, addr=fault["addr"] if "addr" in fault else base + 0x60, left=1)
        fence = (sc.fence_ptr, 0x7000 + npass)
        sc.fence(fence[1])
        env.memory.read_faults.append(fault)
        passes = await env.start_frame(sc)
        if await env.wait_fence_or_fail(*fence, 100_000, f"read error of ID {fault['id']}"):
            hit = env.memory.faults_hit[-1] if env.memory.faults_hit else None
            err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
            await env.check_abort(passes[0], fence, PASS_BUS_ERROR, IRQ_BUS, render=render)
            if hit is None or hit[1] != fault["id"]:
                env._fail(f"the read of ID {fault['id']} at {fault['addr']:#x} was never issued")
            elif err_addr != hit[2] or err_info & 0x7F != PASS_BUS_ERROR | fault["id"] << 4:
                env._fail(f"ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {hit[2]:#x} and "
                          f"{PASS_BUS_ERROR | fault['id'] << 4:#x}")
        env.memory.read_faults.remove(fault)

        # the next frame renders correctly
        self.frame(sc, PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x80000,
                                  clear_color=0xFF000000 | self.rng.getrandbits(24)))
        sc.fence(0x7100 + npass)
        await env.run_frame(sc)

    async def scenario(self, env):
        sc = self.scene
        plain = PassLayout(width=96, height=64, clear_color=0xFF102030)
        await self.faulted(env, sc, dict(id=1), plain, True, False)
        await self.faulted(env, sc, dict(id=3, addr=BIN_BASE + 64 * 4), plain, False, True)
        await self.faulted(env, sc, dict(id=5, addr=self.load.target_base + 32 * self.load.stride + 4 * 64),
                           self.load, False, True)


# 14. A PASS WHOSE FIRST TILE IS EMPTY

@pyuvm.test()
class test_feat_empty_first_tile(RastTest):
    # The first window of a pass opens within T_hand of the last binner write response when tile 0 has no
    # primitive, whatever the other tiles hold.
    kill_rate = 16

    def make_scene(self):
        rng = random.Random(2116)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))
        sc.set_state(DrawState())
        sc.draw(TOPO_TRIS, [Vtx(40, 40, attrs=rgba(rng)), Vtx(50, 42, attrs=rgba(rng)), Vtx(43, 52, attrs=rgba(rng))])
        sc.end_pass()
        sc.begin_pass(PassLayout(width=4096, height=8, target_base=TARGET_BASE + 0x20000, clear_color=0xFF203040))
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
        verts = []
        for x in (rng.uniform(64, 2000), rng.uniform(2000, 4000), 4090):
            verts += [Vtx(x, 1, attrs=rgba(rng)), Vtx(x + 5, 2, attrs=rgba(rng)), Vtx(x + 2, 7, attrs=rgba(rng))]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.begin_pass(PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x60000, clear_color=0xFF000000))
        sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=1, sample_pos=POS4))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, rng.uniform(40, 96), rng.uniform(0, 64), 2) for _ in range(9)])
        return close(sc)


class StampProbe:
    """Binner and store write responses and tile-load read beats, each numbered by the clock edge of its
    handshake, counted from the m_axi signals between rising edges."""

    KINDS = (("binner", "b", BINNER_ID), ("store", "b", STORE_ID), ("load", "r", LOAD_ID))

    def __init__(self, env):
        self.env = env
        self.cycles = {name: [] for name, _, _ in self.KINDS}
        self.epoch = self.start = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut, bound = self.env.dut, self.env.bound

        # Signals are read at the falling edge, half a period before the edge that samples them.
        await FallingEdge(self.env.clk)
        self.epoch, self.start = bound.epoch, bound.cycle
        cycle = self.start
        while True:
            cycle += 1
            if sig_int(dut.m_axi_bvalid) and sig_int(dut.m_axi_bready):
                bid = sig_int(dut.m_axi_bid)
                for name, channel, aid in self.KINDS:
                    if channel == "b" and aid == bid:
                        self.cycles[name].append(cycle)
            if sig_int(dut.m_axi_rvalid) and sig_int(dut.m_axi_rready, 1) and sig_int(dut.m_axi_rid) == LOAD_ID:
                self.cycles["load"].append(cycle)
            await FallingEdge(self.env.clk)

    async def check(self, kinds):
        """Fails on a stamp of the tile-bound monitor that differs from the edge counted here, and on a kind
        in kinds that never occurred."""
        env, bound = self.env, self.env.bound
        await FallingEdge(env.clk)
        self.task.cancel()
        if self.start is None or bound.epoch != self.epoch:
            env._fail("stamp probe: not started, or a reset fell inside its span")
            return
        last = bound.cycle
        stamped = dict(
            binner=[c for e, c in bound.binner_responses if e == self.epoch],
            store=[c for key, cycles in bound.store_responses.items() if key[0] == self.epoch for c in cycles],
            load=[c for e, c, _ in bound.load_beats if e == self.epoch])
        for name, _, _ in self.KINDS:
            want = [c for c in self.cycles[name] if c <= last]
            got = sorted(c for c in stamped[name] if self.start < c <= last)
            if name in kinds and not want:
                env._fail(f"stamp probe: no {name} handshake seen, its stamps were not checked")
            elif got != want:
                wrong = next((f"{g} against {w}" for g, w in zip(got, want) if g != w), f"{len(got)} against "
                             f"{len(want)} events")
                env._fail(f"stamp probe: {name} stamps differ from the handshake edges, first {wrong}")
            else:
                env.log.info(f"stamp probe: {len(want)} {name} stamps on their handshake edges")


class GapTest(SysTest):
    """Frames whose first tile is empty, with the monitor's event stamps checked against the ports."""

    stamp_kinds = ("binner", "store")
    max_cycles = 100_000

    async def scenario(self, env):
        probe = StampProbe(env)
        await self.frames(env)
        await probe.check(self.stamp_kinds)

        # Every window must have had its gap checked, the first of each pass included.
        bound = env.bound
        bound.finish()
        checked = {(key, tile) for key, tile, _, _ in bound.gaps}
        missed = [(w["pass_index"], w["tile"]) for w in bound.windows
                  if ((w["epoch"], w["pass_index"]), w["tile"]) not in checked]
        if missed:
            env._fail(f"gaps before the windows of (pass, tile) {missed[:6]} were not checked")

    async def frames(self, env):
        await env.run_frame(self.scene, max_cycles=self.max_cycles)


def tile_triangle(rng, tx, ty, span=26.0):
    """A Gouraud triangle inside tile (tx, ty), clear of its edges, within a square of span pixels."""
    x0, y0 = 32 * tx + rng.uniform(3, 29 - span), 32 * ty + rng.uniform(3, 29 - span)
    verts = [Vtx(x0 + rng.uniform(0, span), y0 + rng.uniform(0, span), z=rng.randrange(1 << 24), attrs=rgba(rng))
             for _ in range(3)]
    (ax, ay), (bx, by), (cx, cy) = ((v.x, v.y) for v in verts)
    if abs((bx - ax) * (cy - ay) - (cx - ax) * (by - ay)) < span * span / 8:
        return tile_triangle(rng, tx, ty, span)
    return verts


def tiles_pass(sc, rng, layout, tiles, msaa=0, shaded=False, span=26.0):
    """One pass with two triangles in each listed tile and none elsewhere."""
    tiles_x = -(-layout.width // 32)
    sc.begin_pass(layout)
    if shaded:
        sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=msaa, sample_pos=POS4))
    else:
        sc.set_state(DrawState(msaa4=msaa, sample_pos=POS4, depth_en=1, depth_func=1, depth_write=1))
    verts = []
    for t in tiles:
        for _ in range(2):
            tri = tile_triangle(rng, t % tiles_x, t // tiles_x, span)
            verts += [ext_vertex(rng, v.x, v.y, 2, z=v.z) for v in tri] if shaded else tri
    sc.draw(TOPO_TRIS, verts)
    sc.end_pass()


def corner_miss(rng):
    """A triangle past the top-left corner of the target whose clipped box still meets tile 0. It takes a
    sequence number and its record is written, but it is binned to no tile."""
    return [Vtx(-20 - rng.uniform(0, 4), 10, attrs=rgba(rng)), Vtx(10, -20 - rng.uniform(0, 4), attrs=rgba(rng)),
            Vtx(-20, -20, attrs=rgba(rng))]


@pyuvm.test()
class test_feat_empty_first_tile_store_off(GapTest):
    # Tile 0 empty with store off, where the render phase ends at the last window close.
    stamp_kinds = ("binner",)

    def make_scene(self):
        self.rng = random.Random(2118)
        return Scene()

    async def frames(self, env):
        sc, rng = self.scene, self.rng
        for tiles, msaa in (((3,), 0), ((1, 2), 1), ((1, 2, 3), 0)):
            tiles_pass(sc, rng, PassLayout(width=64, height=64, store=0, clear_color=0xFF000000), tiles, msaa)
            sc.fence(0x4100 + len(tiles))
            await env.run_frame(sc, max_cycles=self.max_cycles)


@pyuvm.test()
class test_feat_empty_first_tile_msaa(GapTest):
    # Tile 0 empty in 1x, 4x and mixed passes, with Gouraud bypass and external shading.
    kill_rate = 16

    def make_scene(self):
        self.rng = random.Random(2119)
        return Scene()

    async def frames(self, env):
        sc, rng = self.scene, self.rng
        cases = (((3,), 0, False), ((3,), 1, False), ((1, 4, 5), 1, True), ((2, 3, 4), 0, True))
        for k, (tiles, msaa, shaded) in enumerate(cases):
            tiles_pass(sc, rng, PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x20000 * k,
                                           clear_color=0xFF000000 | rng.getrandbits(24)), tiles, msaa, shaded)
            sc.fence(0x4200 + k)
            await env.run_frame(sc, max_cycles=self.max_cycles)
        sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE + 0xA0000, clear_color=0xFF000000))
        for msaa in (0, 1, 0):
            sc.set_state(DrawState(msaa4=msaa, sample_pos=POS4))
            sc.draw(TOPO_TRIS, tile_triangle(rng, 1, 1) + tile_triangle(rng, 1, 0))
        sc.end_pass()
        sc.fence(0x4210)
        await env.run_frame(sc, max_cycles=self.max_cycles)


@pyuvm.test()
class test_feat_empty_first_tile_color_load(GapTest):
    # Color-load passes with tile 0 empty. Empty tiles are neither loaded nor stored, so the first window is
    # of the first binned tile, and its gap is counted from the later of the last bin write response and
    # its own load.
    stamp_kinds = ("binner", "store", "load")

    seed_base = 2120
    span = 26.0
    cases = ((PassLayout(width=96, height=64, target_base=TARGET_BASE, color_load=1), (1, 5)),
             (PassLayout(width=77, height=45, target_base=TARGET_BASE + 0x40000, stride=384, color_load=1), (2,)))

    def make_scene(self):
        self.rng = random.Random(self.seed_base)
        sc = Scene()
        for k, (layout, _) in enumerate(self.cases):
            fill_background(sc.mem, layout, self.seed_base + k)
        return sc

    async def frames(self, env):
        # Each pass after the first renders a tile no higher than the last tile of the one before, so that the
        # monitor sees the start of a new pass.
        sc, rng = self.scene, self.rng
        for k, (layout, tiles) in enumerate(self.cases):
            tiles_pass(sc, rng, layout, tiles, msaa=k % 2, span=self.span)
            sc.fence(0x4300 + k)
            await env.run_frame(sc, max_cycles=self.max_cycles)


@pyuvm.test()
class test_feat_empty_first_tile_color_load_store_off(test_feat_empty_first_tile_color_load):
    # Color-load passes with store off and tile 0 empty. Small triangles keep the windows short, so that the
    # loads of whole tiles set the length of the render phase.
    stamp_kinds = ("binner", "load")
    seed_base = 2125
    span = 6.0
    cases = ((PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x80000, color_load=1, store=0),
              (1, 2, 4, 5)),
             (PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x80000, color_load=1, store=0), (0, 2)))


@pyuvm.test()
class test_feat_empty_first_two_tiles(GapTest):
    # Tiles 0 and 1 both empty, so that two gaps of T_hand follow the last bin write response.
    def make_scene(self):
        self.rng = random.Random(2121)
        return Scene()

    async def frames(self, env):
        sc, rng = self.scene, self.rng
        cases = ((PassLayout(width=96, height=64, clear_color=0xFF000000), (2, 4), 0),
                 (PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x20000, clear_color=0xFF102030), (5,), 1),
                 (PassLayout(width=128, height=32, target_base=TARGET_BASE + 0x40000, store=0), (2, 3), 1))
        for k, (layout, tiles, msaa) in enumerate(cases):
            tiles_pass(sc, rng, layout, tiles, msaa)
            sc.fence(0x4400 + k)
            await env.run_frame(sc, max_cycles=self.max_cycles)


@pyuvm.test()
class test_feat_empty_pass(GapTest):
    # Passes whose records are binned to no tile, so that every tile is empty and every gap is T_hand.
    def make_scene(self):
        self.rng = random.Random(2122)
        return Scene()

    async def frames(self, env):
        sc, rng = self.scene, self.rng
        for k, layout in enumerate((PassLayout(width=64, height=64, clear_color=0xFF204060),
                                    PassLayout(width=128, height=64, target_base=TARGET_BASE + 0x20000,
                                               clear_color=0xFF000000),
                                    PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x40000, store=0))):
            sc.begin_pass(layout)
            sc.set_state(DrawState(msaa4=k % 2, sample_pos=POS4))
            sc.draw(TOPO_TRIS, corner_miss(rng) + corner_miss(rng))
            sc.end_pass()
            sc.fence(0x4500 + k)
            await env.run_frame(sc, max_cycles=self.max_cycles)
            info = env.model.passes[-1]
            if any(p for p, _ in info["tile_pq"]) or not info["records"]:
                env._fail(f"pass {k}: the model bins {[p for p, _ in info['tile_pq']]} primitives to its tiles "
                          f"from {len(info['records'])} records, expected records binned to no tile")


@pyuvm.test()
class test_feat_empty_first_tile_after_stores(GapTest):
    # A pass of whole 4x tiles and, right behind it in the ring, a pass whose tile 0 is empty and whose
    # geometry is short, so that it is ready while the stores of the first pass are still in flight.
    def make_scene(self):
        rng = random.Random(2123)
        sc = Scene()
        for k in range(3):
            sc.begin_pass(PassLayout(width=128, height=64, target_base=TARGET_BASE + 0x40000 * k,
                                     clear_color=0xFF000000))
            sc.set_state(DrawState(msaa4=1, sample_pos=POS4, **SRC_ALPHA_OVER))
            sc.draw(TOPO_TRIS, cover_all(128, 64, attrs=rgba(rng)) + cover_all(128, 64, attrs=rgba(rng)))
            sc.end_pass()
            tiles_pass(sc, rng, PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x40000 * k + 0x20000,
                                           clear_color=0xFF000000 | rng.getrandbits(24)), ((3,), (1, 2), (2,))[k],
                       msaa=k % 2)
        return close(sc)


@pyuvm.test()
class test_feat_empty_first_tile_abort(GapTest):
    # Host aborts in the cycles around the start of the render phase of a pass whose tile 0 is empty. Each
    # aborted pass must end with its fence reporting the abort, and a clean pass follows each.
    offsets = (-16, -6, -2, 0, 2, 4, 8, 12, 16, 20, 24, 28, 32, 40, 56)
    max_cycles = 400_000

    def make_scene(self):
        self.rng = random.Random(2124)
        return Scene()

    def pass_of(self, sc, k, clean):
        layout = PassLayout(width=128, height=64, target_base=TARGET_BASE + 0x20000 * (k % 8),
                            clear_color=0xFF000000 | (0x10101 * k) & 0xFFFFFF)
        tiles_pass(sc, random.Random(2124), layout, (3, 6))
        value = 0x4700 + k + (0x100 if clean else 0)
        fence = (sc.fence_ptr, value)
        sc.fence(value)
        return fence

    async def frames(self, env):
        sc = self.scene
        responses = []
        env.memory.event_hooks.append(
            lambda channel, aid, addr: responses.append(env.memory.cycle) if channel == "b" and aid == BINNER_ID
            else None)

        # the same pass without an abort gives the bin write responses and the first window open
        offset = env.memory.cycle - env.bound.cycle
        self.pass_of(sc, 0, True)
        await env.run_frame(sc)
        start = env.doorbell
        writes = [c for c in responses if c > start]
        opens = [w["open"] + offset for w in env.bound.windows if w["open"] + offset > start]
        if not writes or not opens:
            env._fail("no bin write response or window in the pass without an abort")
            return
        last_write, first_open = max(writes) - start, min(opens) - start
        env.log.info(f"pass without an abort: {len(writes)} bin write responses, the last {last_write} cycles "
                     f"after the doorbell, first window {first_open - last_write} cycles later")

        for k, delta in enumerate(self.offsets, start=1):
            env.model.abort_plan[env.model.begin_count] = PASS_HOST_ABORT
            fence = self.pass_of(sc, k, False)
            passes = await env.start_frame(sc)
            start = env.doorbell
            while env.memory.cycle < start + last_write + delta:
                await RisingEdge(env.clk)
            issued = env.memory.cycle
            done = sum(1 for c in responses if c > start) == len(writes)
            await env.wr(REG_CTRL, 3)
            env.log.info(f"abort {delta:+d}: written from cycle {issued - start - last_write:+d} after the last "
                         f"bin write response of the pass without an abort, geometry {'done' if done else 'running'}")
            if not await env.wait_fence_or_fail(*fence, 20_000, f"abort at {delta:+d}"):
                return
            await env.check_abort(passes[0], fence, PASS_HOST_ABORT, 0, render=done)

            # the next pass runs to its end
            self.pass_of(sc, k, True)
            await env.run_frame(sc)


# 15. PERSPECTIVE CORRECTION OVER A WIDE RANGE OF 1/W

@pyuvm.test()
class test_feat_perspective_range(RastTest):
    # Shaded triangles whose vertices' 1/w differ by up to 10^4 and 10^6, as in terrain that runs out to
    # the horizon. Each attribute must stay within the vertex range and the error bound.
    kill_rate = 16

    def make_scene(self):
        rng = random.Random(2117)
        sc = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState(shade_ext=1, attr_count=4, msaa4=1, sample_pos=POS4))
        corners = (((271, 15103), 85.69412231445312,
                    (3.9921584129333496, -1.8931975364685059, -2.4040908813476562, -3.562096118927002)),
                   ((2169, 5286), 14.13930892944336,
                    (-1.0746424198150635, 2.5244932174682617, 2.085376262664795, -1.205405354499817)),
                   ((1892, 8599), 0.001519746147096157,
                    (1.186607003211975, -2.4816739559173584, -2.810137987136841, 3.107225179672241)))
        sc.draw(TOPO_TRIS, [Vtx(0, 0, raw_xy=xy, rhw=rhw, attrs=attrs) for xy, rhw, attrs in corners])
        for span, centroid in ((2, 0), (2, 1), (3, 0), (3, 1)):
            sc.set_state(DrawState(shade_ext=1, attr_count=4, msaa4=1, sample_pos=POS4, centroid=centroid))
            verts = []
            for _ in range(8):
                cx, cy = rng.uniform(0, 64), rng.uniform(0, 64)
                verts += [Vtx(cx + rng.uniform(-20, 20), cy + rng.uniform(-20, 20), rhw=10 ** rng.uniform(-span, span),
                              attrs=tuple(rng.uniform(-4, 4) for _ in range(4))) for _ in range(3)]
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


# 16. A PASS BEHIND A HOST ABORT THAT DRAINS

RECORD_BASE = 0x8000
BEHIND_REGIONS = [(0, 0, 96, 64), (10, 5, 50, 40), (31, 31, 33, 33), (60, 20, 200, 100)]
BEHIND_BINS = dict(bin_base=0x108000, pool_base=0x280000, pool_end=0x2C0000)   # bin table and pool of pass B


def shaded_triangles(rng, count, width, height, size):
    verts = []
    for _ in range(count):
        cx, cy = rng.uniform(0, width), rng.uniform(0, height)
        verts += [ext_vertex(rng, cx + rng.uniform(-size, size), cy + rng.uniform(-size, size), 2,
                             z=rng.randrange(1 << 24)) for _ in range(3)]
    return verts


def dense_pass(sc, rng, layout, layers=3, state_last=False):
    """Layers of shaded 4x triangles over the whole target, blended, so that every tile holds many quads."""
    width, height = layout.width, layout.height
    sc.begin_pass(layout)
    for k in range(layers):
        sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=1, sample_pos=SAMPLE_SETS[k % 5], **SRC_ALPHA_OVER))
        cover = [ext_vertex(rng, x, y, 2) for x, y in ((-1, -1), (2 * width + 2, -1), (-1, 2 * height + 2))]
        sc.draw(TOPO_TRIS, cover + shaded_triangles(rng, 4, width, height, 16))
    if state_last:
        sc.set_state(DrawState(msaa4=1, sample_pos=CORNERS, logic_en=1, logic_op=6))
    sc.end_pass()


def long_geometry_pass(sc, rng, layout, draws=12):
    """Many draws of small triangles, more than primitive assembly takes at once, so that the command
    processor still waits at a DRAW long into the geometry phase."""
    sc.begin_pass(layout)
    sc.set_state(DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1, depth_write=1))
    for _ in range(draws):
        sc.draw(TOPO_TRIS, inside_triangles(rng, 12, layout.width, layout.height, 6.0))
    sc.end_pass()


def light_pass(sc, rng, layout):
    width, height = layout.width, layout.height
    sc.begin_pass(layout)
    sc.set_state(DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1, depth_write=1))
    sc.draw(TOPO_TRIS, inside_triangles(rng, 12, width, height))
    sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1))
    sc.draw(TOPO_TRIS, shaded_triangles(rng, 4, width, height, 8))
    sc.end_pass()


class BehindWatch:
    """Memory traffic of a frame that holds an aborted pass A and a pass B behind it.

    B has a bin table and pool of its own, so that its binner writes are told from A's. The quads that A
    never sent are dropped from the scoreboard at B's first binner write, which comes before any quad of B.
    """

    def __init__(self, env, fence_addr, layout_b):
        self.env, self.fence_addr = env, fence_addr
        tiles = -(-layout_b.width // TILE) * -(-layout_b.height // TILE)
        self.ranges_b = ((layout_b.bin_base, layout_b.bin_base + 64 * tiles), (layout_b.pool_base, layout_b.pool_end))
        self.fence = None          # cycle of A's fence write
        self.first_b = None        # cycle of B's first binner write
        self.beats_a = 0           # binner write beats of A
        self.bursts_a = 0          # binner bursts of A
        self.responses = 0         # binner write responses
        self.open_at_b = None      # bursts of A without their response at B's first binner write
        env.memory.write_hooks.append(self._on_write)
        env.memory.event_hooks.append(self._on_event)

    def _of_b(self, addr):
        return any(lo <= addr < hi for lo, hi in self.ranges_b)

    def _on_event(self, channel, aid, addr):
        if aid == BINNER_ID and channel == "aw" and not self._of_b(addr):
            self.bursts_a += 1
        elif aid == BINNER_ID and channel == "b":
            self.responses += 1

    def _on_write(self, wid, addr, raw, strb):
        if wid == 1 and addr == self.fence_addr and self.fence is None:
            self.fence = self.env.memory.cycle
        elif wid == BINNER_ID and not self._of_b(addr):
            self.beats_a += 1
        elif wid == BINNER_ID and self.first_b is None:
            self.first_b = self.env.memory.cycle
            self.open_at_b = self.bursts_a - self.responses
            self.env.quads.drop_partial()

    def check_order(self, tag, fenced, after=None, what=""):
        """Fails unless B's first binner write follows A's fence, every binner response of A and after."""
        env = self.env
        if self.first_b is None:
            env._fail(f"{tag}: no binner write of the pass behind")
            return
        if self.open_at_b:
            env._fail(f"{tag}: the pass behind began with {self.open_at_b} binner writes of the aborted pass still "
                      f"without a response")
        if fenced and (self.fence is None or self.fence > self.first_b):
            env._fail(f"{tag}: fence of the aborted pass at cycle {self.fence}, the pass behind began at "
                      f"{self.first_b}")
        if after is not None and self.first_b <= after:
            env._fail(f"{tag}: the pass behind began {after - self.first_b} cycles before {what}")

    def close(self):
        self.env.memory.write_hooks.remove(self._on_write)
        self.env.memory.event_hooks.remove(self._on_event)


async def wait_behind(env, behind, tag, max_reads=4000):
    """Reads RING_RPTR, then STATUS, while the aborted pass drains, and fails where the command behind
    its END_PASS runs or halts the ring in the drain."""
    seen = []
    for _ in range(max_reads):
        rptr = await env.rd(REG_RING_RPTR)
        status = await env.rd(REG_STATUS)
        if not status & ST_PASS_ACTIVE or status >> 4 & 7 != 3:
            env.log.info(f"{tag}: RING_RPTR {[hex(v) for v in sorted(set(seen))]} in {len(seen)} reads while the "
                         f"pass drained")
            return
        seen.append(rptr)
        if rptr > behind or status & ST_RING_HALT:
            env._fail(f"{tag}: RING_RPTR {rptr:#x} and STATUS {status:#x} while the aborted pass drained, the "
                      f"command behind its END_PASS is at {behind:#x}")
            return
    env._fail(f"{tag}: the aborted pass still drains after {max_reads} reads of STATUS")


async def quads_back(env):
    """Cycle at which every quad sent on sh_out has come back."""
    while env.shader.returned < env.shader.accepted or env.shader.queue:
        await RisingEdge(env.clk)
    return env.memory.cycle


async def check_behind(env, info, fences, last_tile, since, status, cause, tag, render=True, partial=True):
    """Checks aborted pass A and pass B behind it in one frame, then settles the model on A's outcome.

    fences holds A's fence, or None where B stands right behind A's END_PASS, and B's fence.
    """
    fence_a, fence_b = fences
    await env.wait_quiet()
    stored = env.stored_tiles(info, since)
    walk = rendered_tiles(info)
    last = max(stored) if stored else last_tile
    binned = info["binned"]
    if fence_a is not None:
        words = list(env.fence_record(fence_a[0]))
        if not render:
            binned = min(words[3], binned)
        want = [fence_a[1], status, last, binned]
        if words != want:
            env._fail(f"{tag}: fence of the aborted pass {[hex(w) for w in words]}, expected "
                      f"{[hex(w) for w in want]}" + ("" if render else f" with at most {info['binned']} binned"))
    if not render and stored:
        env._fail(f"{tag}: tiles {sorted(stored)} stored by a pass aborted in its geometry phase")
    if stored != set(walk[:len(stored)]):
        env._fail(f"{tag}: stored tiles {sorted(stored)} are not a prefix of the tile walk")
    if render and partial and len(stored) == len(walk):
        env._fail(f"{tag}: every tile stored, the abort came too late")
    words = env.fence_record(fence_b[0])
    if words[0] != fence_b[1] or words[1] != 0:
        env._fail(f"{tag}: fence of the pass behind {[hex(w) for w in words]}, expected value {fence_b[1]:#x} "
                  f"status 0")

    # The model keeps B's LAST_TILE and fence count. After an abort in the geometry phase A's counts lie
    # between those before and after it, and B's follow.
    model = env.model
    kept = model.last_tile, model.last_binned
    model.settle_abort(info, sorted(stored), last, binned)
    model.last_tile, model.last_binned = kept
    if fence_a is not None:
        model.patch_fence(fence_a[0], last, binned)
    if not render:
        for k, (reg, name, attr) in enumerate(((REG_CNT_CULL, "CNT_CULL", "cnt_cull"),
                                                (REG_CNT_REJECT, "CNT_REJECT", "cnt_reject"))):
            final = getattr(model, attr)
            low = info["counts_before"][k] + final - info["counts_after"][k]
            got = await env.rd(reg)
            if not low <= got <= final:
                env._fail(f"{tag}: {name} {got}, expected {low} to {final}")
            setattr(model, attr, got)
    await env.check_image()

    reg = await env.rd(REG_STATUS)
    if reg & 0x7F != ST_IDLE:
        env._fail(f"{tag}: STATUS {reg:#x} after the frame, expected idle with RING_HALT clear")
    rptr = await env.rd(REG_RING_RPTR)
    if rptr != env.wptr:
        env._fail(f"{tag}: RING_RPTR {rptr:#x}, the ring was written to {env.wptr:#x}")
    await env.check_irq(IRQ_FENCE | IRQ_PASS | cause)
    env.bound.resync()


@pyuvm.test()
class test_feat_begin_behind_abort(SysTest):
    # A host abort lands while a dense pass of shaded 4x quads with slow returns still drains, and the next
    # pass already stands in the ring behind its END_PASS: behind the pass's fence, behind NOPs and the
    # fence, with regions enabled, and right behind the END_PASS. The abort comes with a given share of
    # the pass's quads sent, or in the geometry phase with a slow memory once the command processor
    # waits at the last DRAW, so that the skip runs over the END_PASS while the units still drain. The
    # command behind waits until the pass has drained, and the next pass runs with no command error and
    # renders in full. A SIGNATURE behind the skipped END_PASS applies to the next pass, and a SET_STATE
    # there is a command error once the pass has ended, after which the host resumes the ring behind it.
    kill_rate = 16
    seed = 2126
    cases = (("fence", "render", 8), ("nop", "render", 8), ("regions", "render", 8), ("begin", "render", 8),
             ("fence", "render", 1), ("begin", "render", 19), ("fence", "geometry", None), ("begin", "geometry", None),
             ("signature", "geometry", None), ("set_state", "geometry", None))

    def make_scene(self):
        self.rng = random.Random(2126)
        sc = Scene()
        for k in range(len(self.cases)):
            fill_background(sc.mem, self.layout_a(k), 2126 + k)
        return sc

    def configure(self, env):
        env.host.driver.irq_enable = 0x7F
        env.shader.min_latency, env.shader.max_latency = 120, 240

    @staticmethod
    def layout_a(k):
        return PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x10000 * k, clear_color=0xFF102030)

    @staticmethod
    def layout_b(k):
        return PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000 * k + 0x8000,
                          clear_color=0xFF000000 | 0x30201 * (k + 1), **BEHIND_BINS)

    async def scenario(self, env):
        for k, (case, phase, share) in enumerate(self.cases):
            if not await self.aborted_frame(env, k, case, phase == "render", share):
                return

    async def aborted_frame(self, env, k, case, render, share):
        sc, rng = self.scene, self.rng
        tag = f"abort at {share}/20 of the render phase" if render else "abort at the last DRAW"
        tag += f" with {case} behind"

        # A of the nop case ends in a SET_STATE that is skipped, and B sets its own state first.
        if case == "regions":
            sc.signature(RECORD_BASE, 2, 0x0F, rects=BEHIND_REGIONS)
        env.model.abort_plan[env.model.begin_count] = PASS_HOST_ABORT
        if render:
            dense_pass(sc, rng, self.layout_a(k), state_last=case == "nop")
        else:
            long_geometry_pass(sc, rng, self.layout_a(k))
        end_pass = command_offset(sc, len(sc.cmds) - 1)
        last_draw = end_pass - 48
        fence_a = None
        if case == "nop":
            sc.nop()
            sc.nop()
        elif case == "signature":
            sc.signature(RECORD_BASE + 0x400, 1, 0x03, rects=[(0, 0, 64, 64), (8, 8, 40, 24)])
        elif case == "set_state":
            sc.set_state(DrawState(msaa4=1, sample_pos=CORNERS))
        resume = command_offset(sc, len(sc.cmds))
        if case != "begin":
            fence_a = (sc.fence_ptr, 0x4800 + k)
            sc.fence(fence_a[1])
        if case == "nop":
            sc.nop()
        light_pass(sc, rng, self.layout_b(k))
        fence_b = (sc.fence_ptr, 0x4880 + k)
        sc.fence(fence_b[1])

        # Memory is slow until the abort in the geometry phase, so that reads are in flight at the abort.
        watch = BehindWatch(env, fence_a[0] if fence_a else None, self.layout_b(k))
        last_tile = env.model.last_tile
        latency = env.memory.latency
        if not render:
            env.memory.latency = 6 * latency
        passes = await env.start_frame(sc)
        since, info = env.doorbell, passes[0]

        # a share of A's quads sent, or RING_RPTR at A's last DRAW
        rptr = 0
        if render:
            goal = env.shader.accepted + len(info["quads"]) * share // 20
            while env.shader.accepted < goal and env.memory.cycle - since < 100_000:
                await RisingEdge(env.clk)
            reached = env.shader.accepted >= goal
            rptr = await env.rd(REG_RING_RPTR)
        else:
            while rptr < last_draw and env.memory.cycle - since < 100_000:
                rptr = await env.rd(REG_RING_RPTR)
            reached = rptr >= last_draw
        if not reached:
            env._fail(f"{tag}: the point of the abort was never reached")
            watch.close()
            env.memory.latency = latency
            return False
        in_flight = env.shader.accepted - env.shader.returned
        stored = len(env.stored_tiles(info, since))
        aborted = env.memory.cycle
        await env.wr(REG_CTRL, 3)
        status = await env.rd(REG_STATUS)
        env.memory.latency = latency
        returned = cocotb.start_soon(quads_back(env))
        begun = watch.first_b is not None or watch.fence is not None
        env.log.info(f"{tag}: abort {aborted - since} cycles after the doorbell with {in_flight} quads in flight, "
                     f"{watch.beats_a} binner beats, {stored} of {len(info['tile_pq'])} tiles stored and RING_RPTR "
                     f"{rptr:#x} (END_PASS at {end_pass:#x}), STATUS {status:#x} right after")
        if render and in_flight < 16:
            env._fail(f"{tag}: only {in_flight} quads in flight at the abort")
        if not render and rptr > end_pass:
            env._fail(f"{tag}: RING_RPTR {rptr:#x} right before the abort is past the END_PASS at {end_pass:#x}, so "
                      f"nothing was skipped")
        if begun or not status & ST_PASS_ACTIVE or status >> 4 & 7 != 3:
            env._fail(f"{tag}: STATUS {status:#x} right after the abort write, expected PASS_ACTIVE and phase 3"
                      + (" (the pass behind had already begun)" if begun else ""))

        # the command behind END_PASS waits while the pass drains
        await wait_behind(env, end_pass + 16, tag)
        if case == "set_state" and not await self.halt_behind(env, sc, end_pass + 16, resume, tag):
            watch.close()
            return False

        done = await env.wait_fence_or_fail(*fence_b, 60_000, f"{tag}: pass behind the abort")
        watch.close()
        if not done:
            return False
        back = await returned
        env.log.info(f"{tag}: every quad back {back - aborted} cycles after the abort, fence of the aborted pass "
                     f"{watch.fence - aborted if watch.fence else None}, first binner write behind "
                     f"{watch.first_b - aborted if watch.first_b else None}")
        watch.check_order(tag, fence_a is not None, back, "the last quad of the aborted pass came back")
        await check_behind(env, info, (fence_a, fence_b), last_tile, since, PASS_HOST_ABORT, 0, tag, render=render)
        return True

    async def halt_behind(self, env, sc, failing, resume, tag):
        """The command error of a SET_STATE behind the skipped END_PASS, then the host's restart behind it."""
        count = env.model.pass_count
        status = await env.wait_status(ST_RING_HALT, ST_RING_HALT, 20_000)
        if status is None:
            env._fail(f"{tag}: RING_HALT never set by the SET_STATE behind the END_PASS")
            return False
        rptr, passes = await env.rd(REG_RING_RPTR), await env.rd(REG_PASS_COUNT)
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        irq = await env.rd(REG_IRQ_STATUS)
        env.log.info(f"{tag}: halt with STATUS {status:#x} RING_RPTR {rptr:#x} ERR_ADDR {err_addr:#x} ERR_INFO "
                     f"{err_info:#x} IRQ_STATUS {irq:#x}")
        if status & ST_PASS_ACTIVE or passes != count or rptr != failing:
            env._fail(f"{tag}: STATUS {status:#x} PASS_COUNT {passes} RING_RPTR {rptr:#x} at the halt, expected the "
                      f"pass ended, {count} passes and the SET_STATE at {failing:#x}")
        if err_addr != failing or err_info & 7 != PASS_CMD_ERROR or not irq & IRQ_CMD:
            env._fail(f"{tag}: ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x} IRQ_STATUS {irq:#x} at the halt, "
                      f"expected {failing:#x}, status {PASS_CMD_ERROR} and the command error bit")
        await env.wr(REG_IRQ_STATUS, IRQ_CMD)
        await env.resume(sc, resume)
        return True


# 17. ERROR RESPONSE ON THE LAST TILE STORE

STORE_REGIONS = [(0, 0, 96, 64), (70, 40, 96, 64), (64, 32, 65, 33), (5, 50, 300, 300)]


class WriteErrors:
    """Answers chosen write bursts of the memory model with SLVERR, once each."""

    def __init__(self, memory):
        self.faults = []       # dict(id, addr, left)
        self.hits = []         # (cycle, id, burst address)
        take_beat, step = memory._w_beat, memory.step

        def beat(now):
            burst = memory.writes[0] if memory.writes else None
            queued = len(memory.bq)
            take_beat(now)
            if burst is None or len(memory.bq) == queued:
                return
            for fault in self.faults:
                if fault["left"] and fault["id"] == burst["id"] and fault["addr"] == burst["addr"]:
                    fault["left"] -= 1
                    memory.bq[-1]["slverr"] = True
                    self.hits.append((now, burst["id"], burst["addr"]))

        # the response is driven after the model's own OKAY, so that the last value wins
        def step_with_errors():
            step()
            if memory.b_cur is not None and memory.b_cur.get("slverr"):
                memory._drive("bresp", 2)

        memory._w_beat = beat
        memory.step = step_with_errors


def store_pass(sc, rng, layout):
    width, height = layout.width, layout.height
    sc.begin_pass(layout)
    sc.set_state(DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1, depth_write=1))
    sc.draw(TOPO_TRIS, inside_triangles(rng, 16, width, height, 14.0))
    sc.set_state(DrawState(shade_ext=1, attr_count=2, sample_pos=CORNERS))
    sc.draw(TOPO_TRIS, shaded_triangles(rng, 3, width, height, 10))
    sc.end_pass()


@pyuvm.test()
class test_feat_last_store_error(SysTest):
    # SLVERR on the last store burst of a pass, on the burst before it, and on the last burst of a signature
    # pass, with the pass's fence and the next pass already in the ring, and once with the next pass right
    # behind the END_PASS. The error ends the pass with a bus error even where it comes with the last
    # store response, the pass behind renders in full, and a frame written after the last case runs clean.
    kill_rate = 16
    seed = 2127
    cases = ((0, False, True), (1, False, True), (0, True, True), (0, False, False))   # bursts after, regions, fence

    def make_scene(self):
        self.rng = random.Random(2127)
        sc = Scene()
        for k in range(len(self.cases)):
            fill_background(sc.mem, self.layout(k), 2127 + k)
        return sc

    def configure(self, env):
        env.host.driver.irq_enable = 0x7F
        self.errors = WriteErrors(env.memory)

    @staticmethod
    def layout(k):
        return PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x20000 * k,
                          clear_color=0xFF000000 | 0x203040 + k)

    @staticmethod
    def next_layout(k):
        return PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x20000 * k + 0x10000,
                          clear_color=0xFF000000 | 0x405060 + k, **BEHIND_BINS)

    async def scenario(self, env):
        for k, (after, regions, fenced) in enumerate(self.cases):
            if not await self.faulted(env, k, after, regions, fenced):
                return
        store_pass(self.scene, self.rng, self.next_layout(len(self.cases)))
        self.scene.fence(0x49FF)
        await env.run_frame(self.scene)

    async def faulted(self, env, k, after, regions, fenced):
        sc = self.scene
        layout = self.layout(k)
        where = ("last", "second-last")[after]
        tag = f"error on the {where} store burst{' with regions' if regions else ''}{'' if fenced else ', no fence'}"
        if regions:
            sc.signature(RECORD_BASE, 2, 0x0F, rects=STORE_REGIONS)

        # Rows of 128 bytes at a stride of 384 never cross a 4 KB page, so each is one burst of 8 beats.
        tiles_x = -(-layout.width // TILE)
        burst = layout.target_base + (layout.height - 1 - after) * layout.stride + 4 * TILE * (tiles_x - 1)
        fault = dict(id=STORE_ID, addr=burst, left=1)
        self.errors.faults.append(fault)
        hits = len(self.errors.hits)
        env.model.abort_plan[env.model.begin_count] = PASS_BUS_ERROR
        store_pass(sc, self.rng, layout)
        fence_a = None
        if fenced:
            fence_a = (sc.fence_ptr, 0x4900 + k)
            sc.fence(fence_a[1])
        store_pass(sc, self.rng, self.next_layout(k))
        fence_b = (sc.fence_ptr, 0x4980 + k)
        sc.fence(fence_b[1])

        watch = BehindWatch(env, fence_a[0] if fenced else None, self.next_layout(k))
        last_tile = env.model.last_tile
        passes = await env.start_frame(sc)
        since = env.doorbell
        done = await env.wait_fence_or_fail(*fence_b, 100_000, tag)
        watch.close()
        self.errors.faults.remove(fault)
        if not done:
            return False

        # the faulted burst and its place among the pass's store bursts
        end = layout.target_base + layout.stride * layout.height
        bursts = [addr for cycle, aid, addr, _ in env.memory.log["aw"]
                  if cycle >= since and aid == STORE_ID and layout.target_base <= addr < end]
        hit = self.errors.hits[hits:]
        if len(hit) != 1:
            env._fail(f"{tag}: the burst at {burst:#x} was answered with an error {len(hit)} times, expected once")
        watch.check_order(tag, fenced, hit[0][0] if hit else None, "the faulted burst was written")
        if burst not in bursts or len(bursts) - 1 - bursts.index(burst) != after:
            place = len(bursts) - bursts.index(burst) if burst in bursts else None
            env._fail(f"{tag}: the burst at {burst:#x} is number {place} from the end of {len(bursts)} store "
                      f"bursts, expected {after + 1}")

        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        want_info = PASS_BUS_ERROR | 8 | STORE_ID << 4
        if err_addr != burst or err_info & 0x7F != want_info:
            env._fail(f"{tag}: ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {burst:#x} and {want_info:#x}")
        if regions:
            number = await env.rd(REG_PASS_COUNT) - 1
            record = struct.unpack_from("<16I", env.memory.mem, RECORD_BASE)
            word = record[1]
            if word >> 31 or word >> 24 & 7 != PASS_BUS_ERROR or record[0] != number or record[15] != number:
                env._fail(f"{tag}: record words 0, 1 and 15 {record[0]}, {word:#x}, {record[15]}, expected pass "
                          f"{number} with valid clear and status {PASS_BUS_ERROR}")
        await check_behind(env, passes[0], (fence_a, fence_b), last_tile, since, PASS_BUS_ERROR, IRQ_BUS, tag,
                           partial=False)
        return True
