import os
import random
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mdr_model import Model, Vertex, clip_box, gradient, mul255, polygon_area, recip, unorm8  # noqa: E402
from ring import (TARGET_BASE, TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_TRI_FAN, TOPO_TRI_STRIP, TOPO_TRIS,  # noqa: E402
                  DrawState, PassLayout, Scene, Vtx, f32_bits, target_image)
from sig import region_bytes, region_signatures  # noqa: E402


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
    # lines and points outside the guard band count in CNT_REJECT too
    m, info = records_of(DrawState(), TOPO_LINES, [Vtx(1, 1), Vtx(-16385, 5)])
    assert not info["records"] and m.cnt_reject == 1
    m, info = records_of(DrawState(), TOPO_POINTS, [Vtx(5, 16385), Vtx(5, 5)])
    assert len(info["records"]) == 1 and m.cnt_reject == 1


def test_counters_wrap():
    sc = Scene()
    sc.begin_pass(PassLayout(width=64, height=64))
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, [Vtx(1, 1), Vtx(5, 5), Vtx(9, 9), Vtx(1, 1), Vtx(16385, 5), Vtx(9, 20)])
    sc.end_pass()
    wptr = sc.finish()
    m = Model(sc.mem)
    m.cnt_cull = m.cnt_reject = 0xFFFFFFFF
    m.run(sc.ring_base, sc.ring_size, 0, wptr)
    assert m.cnt_cull == 0 and m.cnt_reject == 0


def test_half_width_and_size_limits():
    m, info = records_of(DrawState(line_mode=1, line_width=0xFFFF), TOPO_LINES, [Vtx(4, 4), Vtx(40, 8)])
    assert info["records"][0].half == 4095
    m, info = records_of(DrawState(point_size=0xFFFF), TOPO_POINTS, [Vtx(32, 32)])
    assert info["records"][0].half == 4095
    m, info = records_of(DrawState(line_mode=1, line_width=1, point_size=1), TOPO_POINTS, [Vtx(32, 32)])
    assert info["records"][0].half == 1


def test_outline_stipple_count_skips_clear_edges():
    st = DrawState(fill=2, stipple_en=1)
    tri = [Vtx(4.5, 4.5, edge=0), Vtx(40.5, 4.5), Vtx(4.5, 30.5)]
    m, info = records_of(st, TOPO_TRIS, tri)
    s0 = [(rec.s0, rec.x_major) for rec in info["records"]]
    # the edge (v0, v1) is skipped, then (v1, v2) counts its 36 columns before (v2, v0)
    assert s0 == [(0, True), (36, False)]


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

# REGION SIGNATURES


def crc32_serial(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def pixel_bytes(value):
    return bytes([value & 255, value >> 8 & 255, value >> 16 & 255, value >> 24 & 255])


def patterned(layout, seed=1):
    """Memory with a distinct word at every pixel of the target and in the stride padding."""
    mem = bytearray(layout.target_base + layout.stride * (layout.height + 1))
    for y in range(layout.height + 1):
        for x in range(layout.stride // 4):
            value = (seed * 0x9E3779B1 + y * 0x01000193 + x * 0x00010F01 + 0x5A) & 0xFFFFFFFF
            a = layout.target_base + y * layout.stride + 4 * x
            mem[a:a + 4] = pixel_bytes(value)
    return mem


def word_at(mem, layout, x, y):
    a = layout.target_base + y * layout.stride + 4 * x
    return int.from_bytes(mem[a:a + 4], "little")


def all_tiles(layout):
    return range(-(-layout.width // 32) * -(-layout.height // 32))


def test_serial_crc_check_value():
    assert crc32_serial(b"123456789") == 0xCBF43926
    assert crc32_serial(b"") == 0


def test_sig_one_pixel_by_hand():
    # pixel (5, 3) is the second pixel of beat 1 of row 3, so the sequence is one beat with three zero pixels
    layout = PassLayout(width=64, height=64)
    mem = patterned(layout)
    value = word_at(mem, layout, 5, 3)
    data = bytes(4) + pixel_bytes(value) + bytes(8)
    assert region_signatures(mem, layout, all_tiles(layout), [(5, 3, 6, 4)]) == [crc32_serial(data)]


def test_sig_byte_order_and_walk():
    # pixels 30 to 33 of rows 1 and 2 hold little-endian words; tile 0 gives beat 7 of both rows, then tile 1
    # gives beat 0 of both rows
    layout = PassLayout(width=64, height=64)
    mem = patterned(layout, 2)
    a = layout.target_base + layout.stride + 4 * 30
    mem[a:a + 4] = (0x11223344).to_bytes(4, "little")
    px = {(x, y): pixel_bytes(word_at(mem, layout, x, y)) for x in range(28, 36) for y in (1, 2)}
    assert px[(30, 1)] == bytes([0x44, 0x33, 0x22, 0x11])
    data = b""
    for y in (1, 2):
        data += bytes(8) + px[(30, y)] + px[(31, y)]
    for y in (1, 2):
        data += px[(32, y)] + px[(33, y)] + bytes(8)
    rect = (30, 1, 34, 3)
    assert region_bytes(mem, layout, all_tiles(layout), rect) == data
    assert region_signatures(mem, layout, all_tiles(layout), [rect]) == [crc32_serial(data)]
    # only the stored tiles count, in walk order whatever order they are given in
    assert region_bytes(mem, layout, [1], rect) == data[32:]
    assert region_bytes(mem, layout, [3, 1, 0], rect) == data


def test_sig_zero_bytes_past_the_target():
    # width 70: tile 2 stores beats 0 and 1 of each row, and pixels 70 and 71 of beat 1 lie past the target, so
    # they give zero bytes although the memory there holds a pattern
    layout = PassLayout(width=70, height=40)
    mem = patterned(layout, 3)
    assert word_at(mem, layout, 70, 35) and word_at(mem, layout, 71, 35)
    data = b""
    for y in range(35, 40):
        data += bytes(8) + pixel_bytes(word_at(mem, layout, 62, y)) + pixel_bytes(word_at(mem, layout, 63, y))
    for y in range(35, 40):
        data += b"".join(pixel_bytes(word_at(mem, layout, x, y)) for x in range(64, 70)) + bytes(8)
    got = region_bytes(mem, layout, all_tiles(layout), (62, 35, 200, 300))
    assert got == data
    assert region_signatures(mem, layout, all_tiles(layout), [(62, 35, 200, 300)]) == [crc32_serial(data)]


def test_sig_region_outside_target():
    layout = PassLayout(width=70, height=40)
    mem = patterned(layout, 4)
    regions = [(70, 0, 90, 10), (0, 40, 10, 50), (10, 10, 10, 20), (12, 5, 8, 9), None, (8191, 8191, 8191, 8191),
               (69, 39, 70, 40), (0, 0, 0, 0)]
    got = region_signatures(mem, layout, all_tiles(layout), regions)
    assert got[:6] == [0] * 6 and got[7] == 0
    assert got[6] == crc32_serial(bytes(4) + pixel_bytes(word_at(mem, layout, 69, 39)) + bytes(8))


def sig_scene(width=64, height=64, **layout):
    sc = Scene()
    sc.begin_pass(PassLayout(width=width, height=height, **layout))
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, [Vtx(3.2, 2.1, attrs=(1, 0.5, 0, 1)), Vtx(60.7, 9.4, attrs=(0, 1, 0.25, 1)),
                        Vtx(12.5, 58.3, attrs=(0.2, 0, 1, 1))])
    sc.end_pass()
    return sc


def record(m, addr):
    return [m.rd32(addr + 4 * k) for k in range(16)]


RECORDS = 0x2000


def test_sig_record_and_registers():
    sc = Scene()
    rects = [(4, 4, 20, 20), (30, 30, 34, 34), (60, 0, 100, 100), (64, 0, 70, 10)]
    sc.signature(RECORDS, 4, 0x0F, compare=0x13, rects=rects, expected=[0, 0, 0, 0, 0x1234])
    layout = PassLayout(width=64, height=64, clear_color=0x10203040)
    sc.begin_pass(layout)
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, [Vtx(3.2, 2.1, attrs=(1, 0.5, 0, 1)), Vtx(60.7, 9.4, attrs=(0, 1, 0.25, 1)),
                        Vtx(12.5, 58.3, attrs=(0.2, 0, 1, 1))])
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    words = record(m, RECORDS)
    values = region_signatures(m.mem, layout, all_tiles(layout), rects)
    assert words[0] == words[15] == 1 and words[10:15] == [0] * 5
    assert words[2:6] == values and values[3] == 0 and all(values[:3]) and words[6:10] == [0] * 4
    # compare bit 4 has no region, so compare used is 0x03 and both mismatch
    assert words[1] == 0x03 | 0x0F << 8 | 0x03 << 16 | 1 << 31
    regs = m.sig_registers()
    assert regs["status"] == words[1] and regs["pass_number"] == 1 and regs["values"] == words[2:10]
    assert regs["mismatch"] == 3 and regs["first"] == 1 and regs["irq"]
    m.clear_sig_mismatch(1)
    m.clear_sig_irq()
    regs = m.sig_registers()
    assert regs["mismatch"] == 2 and regs["first"] == 1 and not regs["irq"]


def test_sig_compare_match_and_slots():
    sc = Scene()
    rects = [(0, 0, 64, 64), (10, 20, 30, 40)]
    sc.signature(RECORDS, 2, 0x03, compare=0x03, rects=rects)
    for _ in range(3):
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0x01020304))
        sc.end_pass()
    sc.fence(1)
    m = run(sc)
    assert [e["address"] for e in m.sig_records] == [RECORDS, RECORDS + 64, RECORDS]
    assert record(m, RECORDS)[0] == 3 and record(m, RECORDS + 64)[0] == 2
    # a clear colour image, then its signatures expected: no mismatch
    expected = m.sig_records[0]["values"][:2]
    sc.signature(RECORDS + 0x400, 1, 0x03, compare=0x03, rects=rects, expected=expected)
    sc.begin_pass(PassLayout(width=64, height=64, clear_color=0x01020304))
    sc.end_pass()
    sc.fence(2)
    m = run(sc)
    assert m.sig_records[-1]["mismatch"] == 0 and m.sig_records[-1]["valid"]
    assert m.sig_records[-1]["address"] == RECORDS + 0x400 and m.sig_records[-1]["pass_number"] == 4
    assert m.sig_registers()["mismatch"] == 3 and m.sig_registers()["first"] == 1


def test_sig_store_off_and_disabled():
    sc = Scene()
    sc.signature(RECORDS, 1, 0x01, compare=0x01, rects=[(0, 0, 8, 8)], expected=[5])
    sc.begin_pass(PassLayout(width=64, height=64, store=0))
    sc.end_pass()
    sc.signature(RECORDS + 64, 1, 0, rects=[(0, 0, 8, 8)])
    sc.begin_pass(PassLayout(width=64, height=64))
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    assert len(m.sig_records) == 1
    assert record(m, RECORDS) == [1, 0x01 << 8 | 0x01 << 16] + [0] * 13 + [1]
    assert record(m, RECORDS + 64) == [0] * 16
    regs = m.sig_registers()
    assert regs["pass_number"] == 1 and regs["mismatch"] == 0 and not regs["irq"]


@pytest.mark.parametrize("base, slots", [(RECORDS + 16, 1), (RECORDS, 3), (RECORDS, 0), (RECORDS, 512)])
def test_sig_command_error(base, slots):
    sc = Scene()
    sc.signature(RECORDS, 1, 0x01, rects=[(0, 0, 8, 8)])
    sc.signature(base, slots, 0x01, rects=[(0, 0, 8, 8)])
    sc.begin_pass(PassLayout(width=64, height=64))
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    assert m.ring_halt and len(m.cmd_errors) == 1 and not m.sig_records and m.pass_count == 0


def test_sig_inside_pass_aborts_it():
    sc = Scene()
    sc.signature(RECORDS, 1, 0x01, rects=[(0, 0, 8, 8)])
    sc.begin_pass(PassLayout(width=64, height=64))
    sc.signature(RECORDS + 64, 1, 0x01, rects=[(0, 0, 8, 8)])
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    assert m.ring_halt and m.pass_count == 1 and m.last_status == 1
    assert record(m, RECORDS)[:2] == [1, 0x01 << 8 | 1 << 24] and record(m, RECORDS + 64) == [0] * 16


def test_sig_load_pass_stores_region_tiles():
    # color load with one triangle in tile 0: tiles 5 and 6 meet the region and are loaded and stored, and
    # tile 7 meets only a region that is not enabled
    layout = PassLayout(width=128, height=64, color_load=1)
    sc = Scene()
    sc.signature(RECORDS, 1, 0x01, rects=[(40, 40, 80, 50), (100, 40, 110, 50)])
    sc.begin_pass(layout)
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, [Vtx(2, 2), Vtx(20, 3), Vtx(4, 22)])
    sc.end_pass()
    sc.fence(1)
    mem = patterned(layout, 5)
    sc.mem[layout.target_base:layout.target_base + len(mem) - layout.target_base] = mem[layout.target_base:]
    m = run(sc)
    info = m.passes[0]
    assert info["rendered"] == [0, 5, 6] and m.last_tile == 6
    assert m.sig_records[0]["values"][0] == region_signatures(sc.mem, layout, [5, 6], [(40, 40, 80, 50)])[0]
    assert target_image(m.mem, layout)[40:50, 40:80].tolist() == target_image(sc.mem, layout)[40:50, 40:80].tolist()


def test_sig_behind_end_pass_keeps_the_first_configuration():
    sc = Scene()
    sc.signature(RECORDS, 1, 0x01, compare=0x01, rects=[(0, 0, 64, 64)], expected=[1])
    sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE))
    sc.end_pass()
    sc.signature(RECORDS + 0x100, 1, 0x02, rects=[(0, 0, 0, 0), (0, 0, 64, 64)])
    sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000))
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    first, second = m.sig_records
    assert first["address"] == RECORDS and first["mismatch"] == 1 and first["enable"] == 1
    assert second["address"] == RECORDS + 0x100 and second["enable"] == 2 and second["mismatch"] == 0
    assert first["values"][0] == second["values"][1]


# HIERARCHICAL DEPTH

NEVER, LESS, EQUAL, LESS_EQUAL, GREATER, NOT_EQUAL, GREATER_EQUAL, ALWAYS = range(8)
HALF_UP = [(0, 0), (8, 0), (8, 8)]      # pixels of block (0, 0) above its diagonal, in pixel units
HALF_DOWN = [(0, 0), (8, 8), (0, 8)]


def depth_state(func, write=True, **kw):
    return DrawState(depth_en=1, depth_func=func, depth_write=int(write), **kw)


def hiz_run(draws, hiz, clear_depth=0xFFFFFF, size=64):
    """Renders triangles (state, pixel points, z) with distinct colors in one pass."""
    sc = Scene()
    layout = PassLayout(width=size, height=size, clear_depth=clear_depth)
    sc.begin_pass(layout, hiz=hiz)
    for k, (state, pts, z) in enumerate(draws):
        sc.set_state(state)
        rgb = ((37 * k + 20) % 256 / 255, (91 * k + 60) % 256 / 255, (53 * k + 5) % 256 / 255, 1.0)
        sc.draw(TOPO_TRIS, [Vtx(x, y, z=z, attrs=rgb) for x, y in pts])
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    return m.passes[0], target_image(m.mem, layout)


def dropped(draws, **kw):
    """Blocks dropped with the flag set, after checking that the flag changes no pixel and no q."""
    on, image_on = hiz_run(draws, True, **kw)
    off, image_off = hiz_run(draws, False, **kw)
    assert (image_on == image_off).all()
    assert off["hiz_dropped"] == 0 and on["tile_pq"] == off["tile_pq"]
    return on["hiz_dropped"]


def drop_expected(func, z, zlo, zhi):
    """The drop table of the specification for a flat primitive at z."""
    return {NEVER: True, LESS: z >= zhi, EQUAL: z < zlo or z > zhi, LESS_EQUAL: z > zhi, GREATER: z <= zlo,
            NOT_EQUAL: False, GREATER_EQUAL: z < zlo, ALWAYS: False}[func]


@pytest.mark.parametrize("func", range(8))
def test_hiz_functions_at_the_clear_depth(func):
    for z in (999, 1000, 1001):
        want = drop_expected(func, z, 1000, 1000)
        assert dropped([(depth_state(func, write=False), HALF_UP, z)], clear_depth=1000) == want, (func, z)


@pytest.mark.parametrize("func", range(8))
def test_hiz_functions_at_a_widened_range(func):
    # an always draw with depth write widens [1000, 1000] to [1000, 3000] over half the block
    for z in (999, 1000, 1001, 2999, 3000, 3001):
        draws = [(depth_state(ALWAYS), HALF_UP, 3000), (depth_state(func, write=False), HALF_DOWN, z)]
        want = drop_expected(func, z, 1000, 3000)
        assert dropped(draws, clear_depth=1000) == want, (func, z)


def test_hiz_layer_completed_by_two_triangles():
    halves = [(depth_state(LESS), HALF_UP, 100), (depth_state(LESS), HALF_DOWN, 200)]
    probe = depth_state(LESS, write=False)
    # the two halves narrow zhi to the larger of their bounds, 200
    assert dropped(halves + [(probe, HALF_UP, 200)]) == 1
    assert dropped(halves + [(probe, HALF_UP, 199)]) == 0
    # one half leaves the layer open
    assert dropped(halves[:1] + [(probe, HALF_UP, 200)]) == 0
    # greater builds an up layer that raises zlo to the smaller bound
    ups = [(depth_state(GREATER), HALF_UP, 5000), (depth_state(GREATER_EQUAL), HALF_DOWN, 4000)]
    assert dropped(ups + [(depth_state(GREATER, write=False), HALF_DOWN, 4000)], clear_depth=0) == 1
    assert dropped(ups + [(depth_state(GREATER, write=False), HALF_DOWN, 4001)], clear_depth=0) == 0


def test_hiz_raising_draw_between_two_halves():
    # the greater draw raises samples of the first half above 100, so the layer must start again
    first = (depth_state(LESS), HALF_UP, 100)
    raising = (depth_state(GREATER), [(1, 0), (7, 0), (7, 6)], 0x800000)
    second = (depth_state(LESS), HALF_DOWN, 100)
    probe = (depth_state(LESS, write=False), HALF_UP, 0x700000)
    assert dropped([first, second, probe]) == 1
    assert dropped([first, raising, second, probe]) == 0
    assert dropped([first, raising, second, (probe[0], HALF_UP, 0xFFFFFF)]) == 1


def test_hiz_stencil_and_late_draws():
    # a stencil fail operation other than keep leaves the block untested
    keep = depth_state(LESS, write=False, stencil_en=1, stencil_func=NEVER)
    replace = depth_state(LESS, write=False, stencil_en=1, stencil_func=NEVER, stencil_sfail=2)
    assert dropped([(keep, HALF_UP, 100)], clear_depth=0) == 1
    assert dropped([(replace, HALF_UP, 100)], clear_depth=0) == 0
    # late draws are tested, but do not join a layer
    late = depth_state(LESS, late_z=1)
    assert dropped([(late, HALF_UP, 100)], clear_depth=0) == 1
    probe = (depth_state(LESS, write=False), HALF_UP, 100)
    assert dropped([(late, HALF_UP, 100), (late, HALF_DOWN, 100), probe]) == 0
    assert dropped([(depth_state(LESS), HALF_UP, 100), (depth_state(LESS), HALF_DOWN, 100), probe]) == 1


def smooth_drops(u0, v0, u1, v1, width, x_major=True):
    """Blocks that a horizontal or vertical anti-aliased line takes part in, all dropped against depth 0."""
    sc = Scene()
    sc.begin_pass(PassLayout(width=64, height=64, clear_depth=0), hiz=True)
    sc.set_state(DrawState(line_mode=2, line_width=width, depth_en=1, depth_func=LESS))
    ends = [(u0, v0), (u1, v1)] if x_major else [(v0, u0), (v1, u1)]
    sc.draw(TOPO_LINES, [Vtx(0, 0, z=5, raw_xy=(16 * x, 16 * y)) for x, y in ends])
    sc.end_pass()
    sc.fence(1)
    return run(sc).passes[0]["hiz_dropped"]


def test_hiz_smooth_line_fine_mask():
    # The band (136 - w/2, 136 + w/2) meets pixel row 7, whose open square ends at 128, only when w > 16.
    assert smooth_drops(32, 136, 96, 136, 16) == 1
    assert smooth_drops(32, 136, 96, 136, 18) == 2
    # The span between the ends reaches pixel column 7, in block column 0, only when it starts below 128.
    assert smooth_drops(128, 200, 200, 200, 16) == 1
    assert smooth_drops(127, 200, 200, 200, 16) == 2
    assert smooth_drops(127, 200, 200, 200, 16, x_major=False) == 2


@pytest.mark.parametrize("seed", [21, 22])
def test_hiz_smooth_line_mask_holds_its_coverage(seed):
    # every pixel with a coverage value lies in the fine mask of the block test
    rng = random.Random(seed)
    m = Model(bytearray(16))
    px, py = np.arange(64), np.arange(64)
    checked = 0
    for _ in range(60):
        x, y = rng.randrange(-256, 1280), rng.randrange(-256, 1280)
        a = Vertex(16 * x, 16 * y, 0, 0, 1.0, [])
        b = Vertex(16 * (x + rng.randrange(-400, 400)), 16 * (y + rng.randrange(-400, 400)), 0, 0, 1.0, [])
        if (a.X, a.Y) == (b.X, b.Y):
            continue
        state = DrawState(line_mode=2, line_width=rng.randrange(1, 64))
        m._s0 = 0
        rec = m._line(a, b, state, 0, dict(layout=PassLayout(width=64, height=64)))
        if rec is None:
            continue
        _, smooth = m.coverage(rec, px, py)
        mask = m._band_mask(rec, px, py)[:, :, 0]
        assert not (smooth > 0)[~mask].any()
        checked += int((smooth > 0).any())
    assert checked >= 10


def test_hiz_block_range_corners():
    # a sloped plane takes its minimum and maximum at opposite corners of the sample square
    sc = Scene()
    sc.begin_pass(PassLayout(width=64, height=64), hiz=True)
    sc.set_state(depth_state(LESS))
    sc.draw(TOPO_TRIS, [Vtx(0, 0, z=0), Vtx(64, 0, z=64 << 12), Vtx(0, 64, z=128 << 12)])
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    rec = m.passes[0]["records"][0]
    pmin, pmax = Model.block_range(rec, 128, 256)
    zs = [m._eval_plane(rec.z_plane, rec, np.array(x), np.array(y), (1 << 24) - 1)
          for x in (128, 255) for y in (256, 383)]
    assert pmin == min(zs) and pmax == max(zs) and pmin < pmax


def random_depth_scene(seed, hiz):
    rng = random.Random(seed)
    sc = Scene(hiz=hiz)
    layout = PassLayout(width=96, height=64, clear_depth=rng.choice([0, 0x800000, 0xFFFFFF]))
    sc.begin_pass(layout)
    funcs = [LESS, LESS, LESS_EQUAL, GREATER, GREATER_EQUAL, EQUAL, NOT_EQUAL, ALWAYS, NEVER]
    for k in range(40):
        state = DrawState(depth_en=int(rng.random() < 0.9), depth_func=rng.choice(funcs),
                          depth_write=int(rng.random() < 0.7), late_z=int(rng.random() < 0.2),
                          msaa4=int(rng.random() < 0.4), shade_ext=int(rng.random() < 0.3), attr_count=1,
                          sample_pos=tuple((rng.randrange(16), rng.randrange(16)) for _ in range(4)))
        if rng.random() < 0.15:
            state.stencil_en, state.stencil_func = 1, rng.randrange(8)
            state.stencil_sfail, state.stencil_zfail = rng.choice([(0, 0), (0, 1), (3, 0)])
            state.stencil_zpass = rng.randrange(8)
        if rng.random() < 0.2:
            state.line_mode, state.line_width = rng.randrange(3), rng.randrange(8, 48)
        sc.set_state(state)
        rgb = (rng.random(), rng.random(), rng.random(), 1.0)
        zs = [rng.randrange(1 << 24) for _ in range(4)]
        if rng.random() < 0.5:
            zs = [zs[0]] * 4
        if rng.random() < 0.75:
            # a rectangle of two triangles, often on block edges
            x0, y0 = rng.randrange(0, 80, rng.choice([1, 8])), rng.randrange(0, 56, rng.choice([1, 8]))
            x1, y1 = x0 + rng.randrange(4, 48), y0 + rng.randrange(4, 40)
            pts = [(x0, y0), (x1, y0), (x1, y1), (x0, y1)]
            verts = [Vtx(x, y, z=z, attrs=rgb) for (x, y), z in zip(pts, zs)]
            sc.draw(TOPO_TRIS, verts, indices=[0, 1, 2, 0, 2, 3])
        else:
            verts = [Vtx(rng.uniform(-4, 100), rng.uniform(-4, 68), z=z, attrs=rgb) for z in zs[:3]]
            sc.draw(rng.choice([TOPO_TRIS, TOPO_LINE_STRIP]), verts)
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    return m, layout


@pytest.mark.parametrize("seed", [11, 12, 13, 14])
def test_hiz_random_scene_same_image(seed):
    m_on, layout = random_depth_scene(seed, True)
    m_off, _ = random_depth_scene(seed, False)
    on, off = m_on.passes[0], m_off.passes[0]
    assert (target_image(m_on.mem, layout) == target_image(m_off.mem, layout)).all()
    assert on["tile_pq"] == off["tile_pq"] and off["hiz_dropped"] == 0 and on["hiz_dropped"] > 0

    # the flag only removes sh_out quads, and only of late draws
    quads_on = {(q["seq"], q["x"], q["y"]): q["cov"] for q in on["quads"]}
    quads_off = {(q["seq"], q["x"], q["y"]): q["cov"] for q in off["quads"]}
    assert all(quads_off.get(key) == cov for key, cov in quads_on.items())
    for seq, _, _ in set(quads_off) - set(quads_on):
        assert on["records"][seq].state.late_z


def test_hiz_flag_draw():
    def scene(**kw):
        sc = Scene(**kw)
        for k in range(12):
            sc.begin_pass(PassLayout(width=64, height=64, clear_color=k))
            sc.end_pass()
        sc.begin_pass(PassLayout(width=64, height=64), hiz=True)
        sc.end_pass()
        sc.begin_pass(PassLayout(width=64, height=64, hiz=False))
        sc.end_pass()
        sc.finish()
        return sc

    first, second = scene(), scene()
    assert first.pass_hiz == second.pass_hiz and first.cmds == second.cmds
    assert 0 < sum(first.pass_hiz[:12]) < 12 and first.pass_hiz[12:] == [True, False]
    assert scene(hiz=False).pass_hiz == [False] * 12 + [True, False]
    m = Model(first.mem).run(first.ring_base, first.ring_size, 0, first.finish())
    assert [info["hiz"] for info in m.passes] == first.pass_hiz


# SKIPPED COMMANDS OF AN ABORTED PASS


def skipped_scene(tail):
    """Pass A, aborted by the host from the command after its first DRAW, then pass B without SET_STATE."""
    sc = Scene()
    first = DrawState(line_width=40)
    sc.begin_pass(PassLayout(width=64, height=64))
    sc.set_state(first)
    sc.draw(TOPO_TRIS, [Vtx(2, 2), Vtx(30, 2), Vtx(2, 30)])
    skip = 4 * sum(len(w) for w in sc.cmds)
    tail(sc)
    sc.end_pass()
    sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000))
    sc.draw(TOPO_TRIS, [Vtx(2, 2), Vtx(30, 2), Vtx(2, 30)])
    sc.end_pass()
    sc.fence(1)
    wptr = sc.finish()
    m = Model(sc.mem)
    m.abort_plan[0], m.skip_plan[0] = 3, skip
    return m.run(sc.ring_base, sc.ring_size, 0, wptr), first


def test_skip_takes_no_state_signature_or_draw():
    def tail(sc):
        sc.set_state(DrawState(msaa4=1, cull=2))
        sc.signature(RECORDS, 1, 0x01, rects=[(0, 0, 8, 8)])
        sc.draw(TOPO_TRIS, [Vtx(40, 40), Vtx(60, 40), Vtx(40, 60)])

    m, first = skipped_scene(tail)
    assert not m.ring_halt and not m.cmd_errors and m.pass_count == 2 and m.last_status == 0
    assert [e["status"] for e in m.pass_ends] == [3, 0] and not m.sig_records and not m.sig.enable
    assert len(m.passes[0]["records"]) == 1 and m.passes[1]["records"][0].state == first


def test_skip_checks_framing():
    def tail(sc):
        sc.raw([1 | 2 << 8] + [0] * 7)      # SET_STATE of two beats

    m, _ = skipped_scene(tail)
    assert m.ring_halt and len(m.cmd_errors) == 1 and m.pass_count == 1 and m.last_status == 3


def test_failed_record_slot_not_compared():
    sc = Scene()
    sc.signature(RECORDS, 2, 0x01, rects=[(0, 0, 8, 8)])
    for k in range(3):
        sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000 * k))
        sc.end_pass()
    sc.fence(1)
    m = run(sc)
    m.mark_record_failed(1)
    m.mark_record_failed(2)
    # the slot of pass 1 holds the record of pass 3, written after it
    assert (RECORDS + 64, RECORDS + 128) in m.compare_regions()
    assert not any(lo <= RECORDS < hi for lo, hi in m.compare_regions())


# RECORD LENGTH AND COARSE BLOCKS

def test_record_beats_follow_the_record_layout():
    tri = [(4, 4), (20, 6), (8, 22)]
    cases = [(DrawState(), [(1, 0, 0, 1)] * 3, 3), (DrawState(), [(1, 0, 0, 1), (0, 1, 0, 1), (0, 0, 1, 1)], 5)]
    cases += [(DrawState(shade_ext=1, attr_count=n), [(0.5,) * n] * 3, beats)
              for n, beats in ((0, 4), (1, 5), (3, 6), (4, 7), (8, 10))]
    for state, attrs, beats in cases:
        m, info = records_of(state, TOPO_TRIS, [Vtx(x, y, attrs=a) for (x, y), a in zip(tri, attrs)])
        assert m.record_beats(info["records"][0]) == beats

    # a spread rhw on a thin triangle sets ranges
    sliver = [(0, 0), (31, 1), (0, 0.5)]
    for n, beats in ((1, 5), (3, 8), (8, 14)):
        verts = [Vtx(x, y, rhw=w, attrs=(0.5,) * n) for (x, y), w in zip(sliver, (64.0, 1.0, 1.0))]
        m, info = records_of(DrawState(shade_ext=1, attr_count=n), TOPO_TRIS, verts)
        assert m.record_ranges(info["records"][0]) and m.record_beats(info["records"][0]) == beats

    # a zero rhw leaves the flag open, and the record counts with ranges
    verts = [Vtx(x, y, rhw=w, attrs=(0.5,) * 3) for (x, y), w in zip(tri, (1.0, 0.0, 1.0))]
    m, info = records_of(DrawState(shade_ext=1, attr_count=3), TOPO_TRIS, verts)
    assert m.record_ranges(info["records"][0]) is None and m.record_beats(info["records"][0]) == 8


def test_coarse_blocks_of_a_sliver_and_a_covering_triangle():
    sliver = [Vtx(0, 0, raw_xy=(16 * x, 16 * y)) for x, y in ((0, 3), (512, 515), (0, 12))]
    m, info = records_of(DrawState(), TOPO_TRIS, sliver, size=32)
    assert m.coarse_blocks(info, info["records"][0], 0, 0) == (7, 7)
    assert info["tile_costs"][0] == [(3, 7, 7)] and info["tile_pq"][0] == [1, 0]

    cover = [Vtx(-1, -1), Vtx(70, -1), Vtx(-1, 70)]
    m, info = records_of(DrawState(), TOPO_TRIS, cover, size=32)
    assert info["tile_costs"][0] == [(3, 16, 0)]

    # blocks inside an exclusive clip rectangle are not issued
    layout = PassLayout(width=32, height=32, clip=[(0, 0, 16, 32)] + [(0, 0, 0, 0)] * 7)
    sc = Scene()
    sc.begin_pass(layout)
    sc.set_state(DrawState(clip_en=1, clip_excl=1))
    sc.draw(TOPO_TRIS, cover)
    sc.end_pass()
    sc.fence(1)
    m = run(sc)
    assert m.passes[0]["tile_costs"][0] == [(3, 8, 0)]
