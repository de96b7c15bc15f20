import os
import random
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mdr_model import Model, clip_box, gradient, mul255, polygon_area, recip, unorm8  # noqa: E402
from ring import (TOPO_LINE_STRIP, TOPO_LINES, TOPO_TRI_FAN, TOPO_TRI_STRIP, TOPO_TRIS, DrawState,  # noqa: E402
                  PassLayout, Scene, Vtx, f32_bits, target_image)


def run(scene):
    wptr = scene.finish()
    return Model(scene.mem).run(scene.ring_base, scene.ring_size, 0, wptr)


def records_of(state, topo, verts, size=64, **kw):
    sc = Scene()
    sc.begin_pass(PassLayout(width=size, height=size))
    sc.set_state(state)
    sc.draw(topo, verts, **kw)
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    return m, m.passes[0]


def sample_count(m, info, size=64):
    px = py = np.arange(size)
    total = np.zeros((size, size, 4), dtype=int)
    for rec in info["records"]:
        cov, _ = m.coverage(rec, px, py)
        x0, x1, y0, y1 = rec.box
        box = np.zeros((size, size), dtype=bool)
        box[y0:y1 + 1, x0:x1 + 1] = True
        total += cov & box[:, :, None]
    return total


# RECIPROCAL


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_reciprocal_against_division(seed):
    rng = random.Random(seed)
    values = [1, 2, 3, 5, 255, 256, 257, (1 << 31) - 1, 1 << 31, (1 << 32) + 1, (1 << 44) - 1]
    values += [rng.randrange(1, 1 << rng.randrange(1, 46)) for _ in range(3000)]
    for a in values:
        r, e = recip(a)
        m = a << (31 - e) if e <= 31 else a >> (e - 31)
        exact = (1 << 62) / m
        assert abs(r - exact) <= exact * 2.0 ** -29, (a, r, exact)


def test_gradient_rounding():
    rng = random.Random(7)
    for _ in range(3000):
        a = rng.randrange(1, 1 << 40)
        n = rng.randrange(-(1 << 40), 1 << 40)
        g = gradient(n, recip(a), 64)
        exact = n * 65536 / a
        assert abs(g - exact) <= 1 + abs(exact) * 2.0 ** -28, (a, n, g, exact)


def test_seed_table_range():
    for i in range(128):
        seed = ((1 << 24) // (257 + 2 * i) + 1) >> 1
        assert (1 << 15) < seed << 1 <= 1 << 16 or seed == 1 << 15


# CONVERSIONS


def test_unorm8():
    assert unorm8(f32_bits(0.0)) == 0
    assert unorm8(f32_bits(-1.0)) == 0
    assert unorm8(0x7FC00000) == 0
    assert unorm8(f32_bits(1.0)) == 255
    assert unorm8(f32_bits(2.0)) == 255
    assert unorm8(f32_bits(0.5)) == 128
    assert unorm8(f32_bits(1 / 255)) == 1
    for k in range(256):
        assert unorm8(f32_bits(k / 255)) == k


def test_mul255_is_rounded_division():
    for a in range(256):
        for b in range(256):
            assert mul255(a, b) == (2 * a * b + 255) // 510


# COVERAGE


@pytest.mark.parametrize("seed", range(6))
@pytest.mark.parametrize("msaa", [0, 1])
def test_shared_edge_covers_once(seed, msaa):
    rng = random.Random(seed)
    pos = tuple((rng.randrange(16), rng.randrange(16)) for _ in range(4))
    state = DrawState(msaa4=msaa, sample_pos=pos)
    # a convex quad split along the diagonal, and a fan around an inner point
    cx, cy, rad = rng.uniform(20, 44), rng.uniform(20, 44), rng.uniform(10, 40)
    angles = sorted(rng.uniform(0, 2 * np.pi) for _ in range(4))
    pts = [Vtx(cx + rad * np.cos(a), cy + rad * np.sin(a)) for a in angles]
    m, info = records_of(state, TOPO_TRIS, [pts[0], pts[1], pts[2], pts[0], pts[2], pts[3]])
    total = sample_count(m, info)
    assert total.max() <= 1
    centre = Vtx(32 + rng.uniform(-2, 2), 32 + rng.uniform(-2, 2))
    ring_pts = [Vtx(32 + 60 * np.cos(a), 32 + 60 * np.sin(a)) for a in np.linspace(0, 2 * np.pi, 9)[:-1]]
    fan = [centre] + ring_pts + [ring_pts[0]]
    m, info = records_of(state, TOPO_TRI_FAN, fan)
    total = sample_count(m, info)
    assert (total == 1).all()


def test_vertex_on_sample_is_covered_once():
    # eight triangles meeting at a sample position
    state = DrawState()
    c = Vtx(32.5, 32.5)
    ring_pts = [Vtx(32.5 + dx, 32.5 + dy) for dx, dy in ((10, 0), (10, 10), (0, 10), (-10, 10), (-10, 0),
                                                         (-10, -10), (0, -10), (10, -10))]
    m, info = records_of(state, TOPO_TRI_FAN, [c] + ring_pts + [ring_pts[0]])
    total = sample_count(m, info)
    assert total[32, 32, 0] == 1
    assert total.max() == 1


@pytest.mark.parametrize("seed", range(8))
def test_aliased_line_one_pixel_per_column(seed):
    rng = random.Random(seed)
    a = Vtx(rng.uniform(2, 60), rng.uniform(2, 60))
    b = Vtx(rng.uniform(2, 60), rng.uniform(2, 60))
    m, info = records_of(DrawState(), TOPO_LINES, [a, b])
    if not info["records"]:
        return
    rec = info["records"][0]
    total = sample_count(m, info)[:, :, 0]
    x0, x1 = sorted((rec.verts[0].X, rec.verts[1].X))
    y0, y1 = sorted((rec.verts[0].Y, rec.verts[1].Y))
    if rec.x_major:
        for px in range(64):
            if x0 <= 16 * px + 8 < x1 or (rec.verts[1].X < rec.verts[0].X and x0 < 16 * px + 8 <= x1):
                assert total[:, px].sum() == 1
    else:
        for py in range(64):
            if y0 <= 16 * py + 8 < y1 or (rec.verts[1].Y < rec.verts[0].Y and y0 < 16 * py + 8 <= y1):
                assert total[py, :].sum() == 1


def test_strip_joint_belongs_to_second_segment():
    pts = [Vtx(4.5, 10.5), Vtx(20.5, 10.5), Vtx(40.5, 20.5)]
    m, info = records_of(DrawState(), TOPO_LINE_STRIP, pts)
    first, second = info["records"]
    px, py = np.arange(64), np.arange(64)
    c1, _ = m.coverage(first, px, py)
    c2, _ = m.coverage(second, px, py)
    assert not c1[10, 20, 0] and c2[10, 20, 0]
    assert c1[10, 4, 0]
    assert not (c1 & c2).any()


def test_top_left_rule_on_square():
    # a pixel-aligned square of two triangles covers exactly its pixels
    v = [Vtx(8, 8), Vtx(24, 8), Vtx(24, 24), Vtx(8, 24)]
    state = DrawState(sample_pos=((0, 0),) * 4)
    m, info = records_of(state, TOPO_TRIS, [v[0], v[1], v[2], v[0], v[2], v[3]])
    total = sample_count(m, info)[:, :, 0]
    assert total.sum() == 16 * 16
    assert total[8:24, 8:24].all()


def test_conservative_covers_touched_pixels():
    tri = [Vtx(10.3, 10.2), Vtx(10.6, 10.4), Vtx(10.4, 10.7)]
    m, info = records_of(DrawState(fill=1), TOPO_TRIS, tri)
    total = sample_count(m, info)
    assert total[10, 10].all() and total.sum() == 4
    # a triangle whose vertex lies on a pixel corner touches the pixels around it
    tri = [Vtx(16, 16), Vtx(16.5, 16), Vtx(16, 16.5)]
    m, info = records_of(DrawState(fill=1), TOPO_TRIS, tri)
    total = sample_count(m, info)[:, :, 0]
    assert total[16, 16] == 1 and total[15, 15] == 1 and total[15, 16] == 1 and total[16, 15] == 1


def test_zero_area_and_cull():
    m, info = records_of(DrawState(), TOPO_TRIS, [Vtx(1, 1), Vtx(5, 5), Vtx(9, 9)])
    assert not info["records"] and m.cnt_cull == 1
    cw = [Vtx(1, 1), Vtx(1, 9), Vtx(9, 1)]
    m, info = records_of(DrawState(cull=1), TOPO_TRIS, cw)
    assert not info["records"] and m.cnt_cull == 1
    m, info = records_of(DrawState(cull=2), TOPO_TRIS, cw)
    assert len(info["records"]) == 1 and info["records"][0].front == 0


def test_guard_band_reject():
    m, info = records_of(DrawState(), TOPO_TRIS, [Vtx(1, 1), Vtx(16385, 5), Vtx(9, 20)])
    assert not info["records"] and m.cnt_reject == 1
    m, info = records_of(DrawState(), TOPO_TRIS, [Vtx(1, 1), Vtx(16384, 5), Vtx(9, 20)])
    assert len(info["records"]) == 1


# ASSEMBLY


def test_strip_and_fan_order():
    pts = [Vtx(4 + 8 * (k // 2), 4 + 20 * (k % 2)) for k in range(6)]
    m, info = records_of(DrawState(), TOPO_TRI_STRIP, pts)
    assert len(info["records"]) == 4
    assert all(r.front for r in info["records"]) or not any(r.front for r in info["records"])
    fan = [Vtx(32, 32), Vtx(50, 32), Vtx(50, 50), Vtx(32, 50), Vtx(14, 50)]
    m, info = records_of(DrawState(), TOPO_TRI_FAN, fan)
    assert len(info["records"]) == 3
    assert [r.seq for r in info["records"]] == [0, 1, 2]


def test_restart_splits_strip():
    pts = [Vtx(4 + 8 * (k // 2), 4 + 20 * (k % 2)) for k in range(8)]
    idx = [0, 1, 2, 3, 0xFFFF, 4, 5, 6, 7]
    m, info = records_of(DrawState(), TOPO_TRI_STRIP, pts, indices=idx, restart=0xFFFF)
    assert len(info["records"]) == 4
    idx = [0, 1, 2, 0xFFFF, 3, 4]
    m, info = records_of(DrawState(), TOPO_TRIS, pts, indices=idx, restart=0xFFFF)
    assert len(info["records"]) == 1


# IMAGE


def test_flat_triangle_image():
    sc = Scene()
    layout = PassLayout(width=64, height=64, clear_color=0x11223344)
    sc.begin_pass(layout)
    sc.set_state(DrawState())
    red = (1.0, 0.0, 0.0, 1.0)
    sc.draw(TOPO_TRIS, [Vtx(0, 0, attrs=red), Vtx(64, 0, attrs=red), Vtx(0, 64, attrs=red)])
    sc.end_pass()
    addr = sc.fence(0xABC)
    m = run(sc)
    img = target_image(m.mem, layout)
    assert img[0, 0] == 0xFF0000FF and img[63, 63] == 0x11223344
    assert img[10, 52] == 0xFF0000FF and img[10, 53] == 0x11223344
    assert m.rd32(addr) == 0xABC and m.rd32(addr + 8) == 3 and m.rd32(addr + 12) == 1


def test_gouraud_planes_hit_vertex_colors():
    sc = Scene()
    layout = PassLayout(width=64, height=64)
    sc.begin_pass(layout)
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, [Vtx(0.5, 0.5, attrs=(0, 0, 0, 1)), Vtx(60.5, 0.5, attrs=(1, 0, 0, 1)),
                        Vtx(0.5, 60.5, attrs=(0, 1, 0, 1))])
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    img = target_image(m.mem, layout)
    assert img[0, 0] & 0xFFFF == 0
    assert abs((img[0, 59] & 255) - 251) <= 1
    assert abs((img[59, 0] >> 8 & 255) - 251) <= 1


def test_smooth_area_reference():
    square = [(0, 0), (16, 0), (16, 16), (0, 16)]
    assert polygon_area(clip_box(square, 0, 0, 16, 16)) == 256
    band = [(0, 4), (32, 4), (32, 12), (0, 12)]
    assert polygon_area(clip_box(band, 0, 0, 16, 16)) == 128


def test_smooth_line_box_holds_the_band():
    # x-major, the band's lower corner at the moved cap lies at y = 1017.6 subpixels, in row 63, and the box
    # takes H + 24 below the unmoved end, y = 1016
    state = DrawState(line_mode=2, line_width=40)
    m, info = records_of(state, TOPO_LINES, [Vtx(0, 0, raw_xy=(18565, 19269)), Vtx(0, 0, raw_xy=(15667, 16963))])
    assert [rec.box for rec in info["records"]] == [(60, 63, 63, 63)] and m.cnt_cull == 0

    # y-major, the band's right corner at the moved cap lies at x = -3.6 subpixels, left of the target, and
    # the box takes H + 24 right of the unmoved end, x = 3, so the line is kept
    state = DrawState(line_mode=2, line_width=24)
    m, info = records_of(state, TOPO_LINES, [Vtx(0, 0, raw_xy=(-528, 21136)), Vtx(0, 0, raw_xy=(-1488, 15712))])
    assert [rec.box for rec in info["records"]] == [(0, 0, 60, 63)] and m.cnt_cull == 0