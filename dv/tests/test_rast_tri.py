import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from env import RastTest  # noqa: E402
from ring import TARGET_BASE, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx
from stimulus import EDGE_CASES, color, edge_case_triangle, jittered_grid, random_triangle, raw_vertex

RED = (1.0, 0.0, 0.0, 1.0)


def one_pass(width, height, **layout):
    sc = Scene()
    lay = PassLayout(width=width, height=height, **layout)
    sc.begin_pass(lay)
    return sc, lay


def close(sc, value=0x600D):
    sc.end_pass()
    sc.fence(value)
    return sc


@pyuvm.test()
class test_one_triangle(RastTest):
    def make_scene(self):
        sc, _ = one_pass(64, 64, clear_color=0xFF202020)
        sc.set_state(DrawState())
        sc.draw(TOPO_TRIS, [Vtx(5.3, 4.1, attrs=RED), Vtx(58.7, 12.6, attrs=RED), Vtx(20.2, 55.9, attrs=RED)])
        return close(sc)


@pyuvm.test()
class test_screen_and_tile_edges(RastTest):
    def make_scene(self):
        # 10.3.5.1 screen position: every screen and tile edge, corners and combinations
        rng = random.Random(101)
        sc, _ = one_pass(80, 72, clear_color=0xFF000000)
        sc.set_state(DrawState(msaa4=1, sample_pos=((8, 8), (2, 14), (14, 2), (0, 0))))
        verts = []
        lines_x = [0, 32, 64, 80]
        lines_y = [0, 32, 64, 72]
        n = 0
        for x in lines_x:
            for y in lines_y:
                for _ in range(2):
                    verts += random_triangle(rng, x - 6, y - 6, x + 6, y + 6, 3, 24, attrs=color(n))
                    n += 1
        # screen-straddling triangles across each pair of edges
        for k in range(8):
            verts += [Vtx(rng.uniform(-40, 120), rng.uniform(-40, -5), attrs=color(100 + k)),
                      Vtx(rng.uniform(-40, 120), rng.uniform(77, 110), attrs=color(100 + k)),
                      Vtx(rng.choice([-30, 110]), rng.uniform(0, 72), attrs=color(100 + k))]
        sc.draw(TOPO_TRIS, verts)
        return close(sc)


def edge_case_scene(octants, seed):
    rng = random.Random(seed)
    sc = Scene()
    for msaa, pos in ((0, ((8, 8),) * 4), (1, ((8, 8), (0, 0), (15, 3), (3, 15)))):
        sc.begin_pass(PassLayout(width=128, height=128, clear_color=0xFF000000, target_base=TARGET_BASE + 0x20000 * msaa))
        sc.set_state(DrawState(msaa4=msaa, sample_pos=pos))
        verts = []
        for k, oct_ in enumerate(octants):
            for c, case in enumerate(EDGE_CASES):
                cell = k * len(EDGE_CASES) + c
                cx, cy = cell % 8, cell // 8
                sample = (256 * cx + 128 + 8, 256 * cy + 128 + 8)
                jitter = 0 if msaa == 0 else 12
                verts += edge_case_triangle(case, oct_, sample, rng, jitter, attrs=color(cell + 50 * msaa))
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
    sc.fence(0x600D)
    return sc


@pyuvm.test()
class test_edge_approach_octants_0_3(RastTest):
    # 10.3.5.2 size and orientation, twelve edge approaches in octants 0 to 3
    def make_scene(self):
        return edge_case_scene([0, 1, 2, 3], 202)


@pyuvm.test()
class test_edge_approach_octants_4_7(RastTest):
    def make_scene(self):
        return edge_case_scene([4, 5, 6, 7], 203)


@pyuvm.test()
class test_screen_sized(RastTest):
    def make_scene(self):
        sc, _ = one_pass(96, 96, clear_color=0)
        sc.set_state(DrawState(msaa4=1, sample_pos=((8, 8), (4, 4), (12, 4), (4, 12))))
        sc.draw(TOPO_TRIS, [Vtx(-2000, -2000, attrs=(0, 0, 1, 1)), Vtx(3000, -10, attrs=(1, 0, 0, 1)),
                            Vtx(-10, 3000, attrs=(0, 1, 0, 0.5)),
                            Vtx(0, 0, attrs=(1, 1, 0, 1)), Vtx(96, 0, attrs=(0, 1, 1, 1)),
                            Vtx(96, 96, attrs=(1, 0, 1, 1)),
                            Vtx(-16384, -16384, attrs=RED), Vtx(16384, -16384, attrs=RED), Vtx(0, 16384, attrs=RED)])
        return close(sc)


@pyuvm.test()
class test_subpixel_conservative(RastTest):
    def make_scene(self):
        rng = random.Random(404)
        sc, _ = one_pass(64, 64, clear_color=0xFF000000)
        verts = []
        for k in range(48):
            x, y = 8 * (k % 8) + 2, 8 * (k // 8) + 2
            if k % 3 == 0:
                ox, oy = 0, 0          # on a pixel corner
            elif k % 3 == 1:
                ox, oy = rng.randrange(16), 0
            else:
                ox, oy = rng.randrange(16), rng.randrange(16)
            base = (16 * x + ox, 16 * y + oy)
            pts = [base, (base[0] + rng.randint(1, 12), base[1] + rng.randint(-3, 3)),
                   (base[0] + rng.randint(-3, 3), base[1] + rng.randint(1, 12))]
            verts += [raw_vertex(px, py, attrs=color(k)) for px, py in pts]
        sc.set_state(DrawState(fill=1, msaa4=1, sample_pos=((8, 8), (1, 1), (14, 14), (1, 14))))
        sc.draw(TOPO_TRIS, verts)
        sc.set_state(DrawState(fill=0, msaa4=1, sample_pos=((8, 8), (1, 1), (14, 14), (1, 14))))
        sc.draw(TOPO_TRIS, verts[:24])
        return close(sc)


@pyuvm.test()
class test_tile_corner_sample(RastTest):
    def make_scene(self):
        # only the sample at the corner of four tiles is covered
        sc, _ = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState(sample_pos=((0, 0),) * 4))
        sc.draw(TOPO_TRIS, [raw_vertex(508, 508, attrs=RED), raw_vertex(520, 509, attrs=RED),
                            raw_vertex(509, 520, attrs=RED)])
        sc.set_state(DrawState(msaa4=1, sample_pos=((0, 0), (15, 15), (15, 0), (0, 15))))
        sc.draw(TOPO_TRIS, [raw_vertex(511, 495, attrs=(0, 1, 0, 1)), raw_vertex(513, 495, attrs=(0, 1, 0, 1)),
                            raw_vertex(512, 497, attrs=(0, 1, 0, 1))])
        return close(sc)


@pyuvm.test()
class test_zero_area_and_guard_band(RastTest):
    def make_scene(self):
        sc, _ = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState())
        g = 16384 * 256
        verts = [
            Vtx(1, 1, attrs=RED), Vtx(30, 30, attrs=RED), Vtx(60, 60, attrs=RED),               # collinear
            Vtx(10, 10, attrs=RED), Vtx(10, 10, attrs=RED), Vtx(40, 50, attrs=RED),             # repeated vertex
            raw_vertex(100, 100, attrs=RED), Vtx(0, 0, raw_xy=(1600 + 3, 1600 + 2), attrs=RED),
            Vtx(0, 0, raw_xy=(3200 + 5, 3200 - 3), attrs=RED),                                  # collinear after snap
            Vtx(0, 0, raw_xy=(g, 100), attrs=(0, 1, 0, 1)), Vtx(10, 60, attrs=(0, 1, 0, 1)),
            Vtx(0, 0, raw_xy=(-g, -g), attrs=(0, 1, 0, 1)),                                     # on the guard band
            Vtx(0, 0, raw_xy=(g + 1, 100), attrs=(0, 0, 1, 1)), Vtx(10, 60, attrs=(0, 0, 1, 1)),
            Vtx(20, 5, attrs=(0, 0, 1, 1)),                                                     # just outside
            Vtx(5, 5, attrs=(1, 1, 0, 1)), Vtx(50, 8, attrs=(1, 1, 0, 1)),
            Vtx(0, 0, raw_xy=(300, -g - 256), attrs=(1, 1, 0, 1)),                              # straddling
            Vtx(100, 100, attrs=RED), Vtx(120, 100, attrs=RED), Vtx(100, 120, attrs=RED),        # outside the target
        ]
        sc.draw(TOPO_TRIS, verts)
        return close(sc)


@pyuvm.test()
class test_shared_edges_cover_once(RastTest):
    def make_scene(self):
        # additive blend of a jittered mesh: a sample covered twice or never changes the value
        rng = random.Random(505)
        sc, _ = one_pass(96, 80, clear_color=0)
        quarter = (64 / 255, 64 / 255, 64 / 255, 64 / 255)
        for msaa, pos in ((0, ((8, 8),) * 4), (1, ((3, 5), (11, 2), (13, 12), (6, 14)))):
            sc.set_state(DrawState(msaa4=msaa, sample_pos=pos, blend_en=1, blend_src_rgb=1, blend_dst_rgb=1,
                                   blend_src_a=1, blend_dst_a=1))
            pts, tris = jittered_grid(rng, 7, 6, -5.3, -3.7, 101.1, 86.2)
            verts = [Vtx(pts[i][0], pts[i][1], attrs=quarter) for t in tris for i in t]
            sc.draw(TOPO_TRIS, verts)
        return close(sc)


@pyuvm.test()
class test_overlap_order(RastTest):
    def make_scene(self):
        rng = random.Random(606)
        sc, _ = one_pass(64, 64, clear_color=0xFF000000)
        sc.set_state(DrawState(msaa4=1, sample_pos=((8, 8), (4, 4), (12, 4), (4, 12))))
        verts = []
        for k in range(40):
            verts += random_triangle(rng, 0, 0, 64, 64, 6, 30, attrs=color(k))
        sc.draw(TOPO_TRIS, verts)
        return close(sc)
