import functools
import os
import random
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mdr_model import Model, Record, Vertex, hiz_tile  # noqa: E402
from ring import (RING_BASE, RING_SIZE, TARGET_BASE, TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS,  # noqa: E402
                  TOPO_TRI_FAN, TOPO_TRI_STRIP, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx, target_image)

NEVER, LESS, EQUAL, LESS_EQUAL, GREATER, NOT_EQUAL, GREATER_EQUAL, ALWAYS = range(8)
KEEP = 0
Z_MAX = (1 << 24) - 1
FULL_MASK = (1 << 256) - 1

# BLOCK RANGE


def depth_at(plane, origin, x, y):
    z0, gx, gy = plane
    v = z0 * 2 ** 16 + gx * (x - origin[0]) + gy * (y - origin[1])
    return min(max((v + 2 ** 15) >> 16, 0), Z_MAX)


def primitive_range(plane, origin, xb, yb):
    _, gx, gy = plane
    near = (xb if gx >= 0 else xb + 127, yb if gy >= 0 else yb + 127)
    far = (xb + 127 if gx >= 0 else xb, yb + 127 if gy >= 0 else yb)
    return depth_at(plane, origin, *near), depth_at(plane, origin, *far)


def square_origin(tx, ty, bx, by):
    return 512 * tx + 128 * bx, 512 * ty + 128 * by


# DROP TABLE, WIDENING AND LAYERS

DROP = {
    NEVER: lambda pmin, pmax, zlo, zhi: True,
    LESS: lambda pmin, pmax, zlo, zhi: pmin >= zhi,
    LESS_EQUAL: lambda pmin, pmax, zlo, zhi: pmin > zhi,
    GREATER: lambda pmin, pmax, zlo, zhi: pmax <= zlo,
    GREATER_EQUAL: lambda pmin, pmax, zlo, zhi: pmax < zlo,
    EQUAL: lambda pmin, pmax, zlo, zhi: pmax < zlo or pmin > zhi,
    NOT_EQUAL: lambda pmin, pmax, zlo, zhi: False,
    ALWAYS: lambda pmin, pmax, zlo, zhi: False,
}
RAISES = {GREATER, GREATER_EQUAL, NOT_EQUAL, ALWAYS}
LOWERS = {LESS, LESS_EQUAL, NOT_EQUAL, ALWAYS}


class SpecBlock:
    def __init__(self, clear_depth):
        self.zlo = self.zhi = clear_depth
        self.direction = None          # layer empty
        self.bound = 0
        self.mask = 0                  # 256 sample bits

    def step(self, state, smooth, pmin, pmax, mask):
        """Returns None for a block without samples, else whether the block is dropped."""
        if not mask:
            return None
        func = state.depth_func
        stencil_keeps = not state.stencil_en or (state.stencil_sfail == KEEP and state.stencil_zfail == KEEP)
        if state.depth_en and stencil_keeps and DROP[func](pmin, pmax, self.zlo, self.zhi):
            return True
        if not (state.depth_en and state.depth_write):
            return False

        # widening
        if func in RAISES:
            self.zhi = max(self.zhi, pmax)
            if self.direction == "down":
                self.direction = None
        if func in LOWERS:
            self.zlo = min(self.zlo, pmin)
            if self.direction == "up":
                self.direction = None

        # layer
        if state.late_z or state.stencil_en or smooth or func in (NEVER, EQUAL):
            return False
        direction = "up" if func in (GREATER, GREATER_EQUAL) else "down"
        if self.direction is None:
            self.direction, self.mask = direction, 0
            self.bound = pmax if direction == "down" else pmin
        elif direction == "down":
            self.bound = max(self.bound, pmax)
        else:
            self.bound = min(self.bound, pmin)
        self.mask |= mask
        if self.mask == FULL_MASK:
            if direction == "down":
                self.zhi = min(self.zhi, self.bound)
            else:
                self.zlo = max(self.zlo, self.bound)
            self.direction = None
        return False


def block_mask(fine, bx, by):
    bits = np.packbits(np.ascontiguousarray(fine[8 * by:8 * by + 8, 8 * bx:8 * bx + 8, :]).reshape(-1))
    return int.from_bytes(bits.tobytes(), "big")


# FINE MASK OF A RECORD IN A TILE


def clip_pass(state, layout, px, py):
    if not state.clip_en:
        return np.ones((py.shape[0], px.shape[1], 1), dtype=bool)
    inclusive = np.zeros((py.shape[0], px.shape[1], 1), dtype=bool)
    exclusive = inclusive.copy()
    any_inclusive = False
    for r in range(8):
        if not state.clip_en >> r & 1:
            continue
        x0, y0, x1, y1 = layout.clip[r]
        inside = (x0 <= px) & (px < x1) & (y0 <= py) & (py < y1)
        if state.clip_excl >> r & 1:
            exclusive = exclusive | inside
        else:
            any_inclusive = True
            inclusive = inclusive | inside
    return (inclusive | (not any_inclusive)) & ~exclusive


def stipple_pass(rec, px, py):
    state = rec.state
    if not state.stipple_en:
        return True
    (xa, ya), (xb, yb) = [(v.X, v.Y) for v in rec.verts]
    if abs(xb - xa) >= abs(yb - ya):
        k = (px - (xa >> 4)) * (1 if xb > xa else -1)
    else:
        k = (py - (ya >> 4)) * (1 if yb > ya else -1)
    bit = ((rec.s0 + k) // (state.stipple_factor + 1)) % 16
    return (state.stipple_pattern >> bit & 1).astype(bool)


def triangle_cover(rec, X, Y):
    v = [(p.X, p.Y) for p in rec.verts]
    out = True
    for (xa, ya), (xb, yb) in ((v[0], v[1]), (v[1], v[2]), (v[2], v[0])):
        a, b = ya - yb, xb - xa
        e = a * (X - xa) + b * (Y - ya)
        out = out & ((e > 0) | ((e == 0) & (a > 0 or (a == 0 and b > 0))))
    return out


def conservative_cover(rec, px, py):
    v = [(p.X, p.Y) for p in rec.verts]
    out = True
    for (xa, ya), (xb, yb) in ((v[0], v[1]), (v[1], v[2]), (v[2], v[0])):
        a, b = ya - yb, xb - xa
        xc = 16 * px + (16 if a > 0 else 0)
        yc = 16 * py + (16 if b > 0 else 0)
        out = out & (a * (xc - xa) + b * (yc - ya) >= 0)
    return out


def line_cover(rec, X, Y):
    state = rec.state
    (x0, y0), (x1, y1) = [(v.X, v.Y) for v in rec.verts]
    half = 8 if state.line_mode == 0 else min(max(1, state.line_width >> 1), 4095)
    dx, dy = x1 - x0, y1 - y0
    if abs(dx) < abs(dy):
        x0, y0, x1, y1, dx, dy, X, Y = y0, x0, y1, x1, dy, dx, Y, X
    sign = 1 if dx > 0 else -1
    d = sign * (dx * (Y - y0) - dy * (X - x0))
    cap = ((x0 <= X) & (X < x1)) if dx > 0 else ((x1 < X) & (X <= x0))
    return (-half * abs(dx) <= d) & (d < half * abs(dx)) & cap


def point_cover(rec, X, Y):
    x0, y0 = rec.verts[0].X, rec.verts[0].Y
    s = min(max(1, rec.state.point_size >> 1), 4095)
    return (x0 - s <= X) & (X < x0 + s) & (y0 - s <= Y) & (Y < y0 + s)


def band_cover(rec, px, py):
    w = rec.state.line_width
    (xa, ya), (xb, yb) = [(v.X, v.Y) for v in rec.verts]
    if abs(xb - xa) >= abs(yb - ya):
        u0, v0, u1, v1, su, sv = xa, ya, xb, yb, 16 * px, 16 * py
    else:
        u0, v0, u1, v1, su, sv = ya, xa, yb, xb, 16 * py, 16 * px
    du, dv = u1 - u0, v1 - v0
    sign = 1 if du > 0 else -1
    span = (su < max(u0, u1)) & (su + 16 > min(u0, u1))
    minor = (2 * sv < 2 * max(v0, v1) + w) & (2 * (sv + 16) > 2 * min(v0, v1) - w)
    t = [sign * (du * (sv + j - v0) - dv * (su + i - u0)) for i in (0, 16) for j in (0, 16)]
    tmax, tmin = np.maximum.reduce(t), np.minimum.reduce(t)
    sides = (2 * tmax + w * abs(du) > 0) & (w * abs(du) - 2 * tmin > 0)
    return span & minor & sides


def fine_mask(rec, layout, tx, ty):
    """Sample coverage (32, 32, 4) of the record in tile (tx, ty) as the block test takes it."""
    state = rec.state
    px = (32 * tx + np.arange(32, dtype=np.int64))[None, :, None]
    py = (32 * ty + np.arange(32, dtype=np.int64))[:, None, None]
    xmin, xmax, ymin, ymax = rec.box
    keep = (xmin <= px) & (px <= xmax) & (ymin <= py) & (py <= ymax) & clip_pass(state, layout, px, py)
    if rec.kind == "smooth":
        cover = band_cover(rec, px, py) & stipple_pass(rec, px, py)
    elif rec.kind == "tri" and state.fill == 1:
        cover = conservative_cover(rec, px, py)
    else:
        if state.msaa4:
            positions = state.sample_pos
        else:
            positions = (state.sample_pos[0],) * 4
        X = 16 * px + np.array([p[0] for p in positions], dtype=np.int64)[None, None, :]
        Y = 16 * py + np.array([p[1] for p in positions], dtype=np.int64)[None, None, :]
        if rec.kind == "tri":
            cover = triangle_cover(rec, X, Y)
        elif rec.kind == "point":
            cover = point_cover(rec, X, Y)
        else:
            cover = line_cover(rec, X, Y) & stipple_pass(rec, px, py)
    return np.broadcast_to(cover & keep, (32, 32, 4))


def spec_pass_drops(info):
    """Blocks dropped per tile by the rules of the specification, from the pass's records and bin lists."""
    layout = info["layout"]
    drops = {}
    for t, records in enumerate(info["bins"]):
        tx, ty = t % info["tiles_x"], t // info["tiles_x"]
        blocks = [SpecBlock(layout.clear_depth) for _ in range(16)]
        for rec in records:
            fine = fine_mask(rec, layout, tx, ty)
            origin = (rec.verts[0].X, rec.verts[0].Y)
            for by in range(4):
                for bx in range(4):
                    pmin, pmax = primitive_range(rec.z_plane, origin, *square_origin(tx, ty, bx, by))
                    if blocks[4 * by + bx].step(rec.state, rec.kind == "smooth", pmin, pmax,
                                                block_mask(fine, bx, by)):
                        drops[t] = drops.get(t, 0) + 1
    return drops


# RANDOM SCENES

FUNCS = [NEVER, LESS, LESS, LESS_EQUAL, LESS_EQUAL, GREATER, GREATER_EQUAL, EQUAL, NOT_EQUAL, ALWAYS]
FAIL_OPS = [(KEEP, KEEP), (KEEP, KEEP), (1, KEEP), (KEEP, 2), (3, 4), (6, 7), (5, KEEP)]
CLEAR_DEPTHS = [0, 1, 0x400000, 0x800000, 0xFFFFFE, 0xFFFFFF]


def random_state(rng):
    shade_ext = rng.random() < 0.3
    state = DrawState(depth_en=int(rng.random() < 0.9), depth_func=rng.choice(FUNCS),
                      depth_write=int(rng.random() < 0.65), late_z=int(rng.random() < 0.3),
                      msaa4=int(rng.random() < 0.5), shade_ext=int(shade_ext), attr_count=1 if shade_ext else 4,
                      sample_pos=tuple((rng.randrange(16), rng.randrange(16)) for _ in range(4)))
    if rng.random() < 0.3:
        state.stencil_en, state.stencil_func = 1, rng.randrange(8)
        state.stencil_sfail, state.stencil_zfail = rng.choice(FAIL_OPS)
        state.stencil_zpass = rng.randrange(8)
        state.stencil_ref, state.stencil_read_mask = rng.randrange(256), rng.choice([0xFF, 0x0F, 0x81])
        state.stencil_write_mask = rng.choice([0xFF, 0x3C])
    if rng.random() < 0.15:
        state.blend_en, state.blend_src_rgb, state.blend_dst_rgb = 1, 6, 7
    if rng.random() < 0.1:
        state.clip_en, state.clip_excl = rng.randrange(1, 4), rng.randrange(4)
    return state


def depth_levels(rng, clear_depth):
    levels = [clear_depth, clear_depth + 1, clear_depth - 1]
    for _ in range(2):
        base = rng.randrange(64, Z_MAX - 64)
        levels += [base, base + 1, base - 1, base + rng.randrange(2, 60)]
    return [min(max(z, 0), Z_MAX) for z in levels]


def scene_depth(rng, levels):
    z = rng.choice(levels)
    if rng.random() < 0.4:
        reach = rng.choice([2, 2, 50, 50, 3000])
        z += rng.randrange(-reach, reach + 1)
    return min(max(z, 0), Z_MAX)


def random_geometry(sc, rng, state, levels, width, height):
    def vertex(x, y):
        return Vtx(x, y, z=scene_depth(rng, levels), attrs=color, edge=int(rng.random() < 0.7))

    color = (rng.random(), rng.random(), rng.random(), rng.random())
    kind = rng.random()
    if kind < 0.5:
        # rectangle of two triangles, mostly on block edges
        step = rng.choice([1, 8, 8])
        x0, y0 = rng.randrange(-8, width, step), rng.randrange(-8, height, step)
        x1, y1 = x0 + rng.randrange(8, 72, step), y0 + rng.randrange(8, 56, step)
        if rng.random() < 0.3:
            state.fill = rng.choice([1, 2])
            state.line_mode, state.line_width = rng.choice([0, 0, 1, 1, 2]), rng.randrange(4, 40)
        sc.set_state(state)
        verts = [vertex(x, y) for x, y in ((x0, y0), (x1, y0), (x1, y1), (x0, y1))]
        if rng.random() < 0.6:
            verts[2].z = verts[1].z = verts[3].z = verts[0].z
        sc.draw(TOPO_TRIS, verts, indices=[0, 1, 2, 0, 2, 3])
    elif kind < 0.7:
        if rng.random() < 0.2:
            state.fill = 1
        sc.set_state(state)
        verts = [vertex(rng.uniform(-6, width + 6), rng.uniform(-6, height + 6)) for _ in range(rng.randrange(3, 6))]
        sc.draw(rng.choice([TOPO_TRIS, TOPO_TRI_STRIP, TOPO_TRI_FAN]), verts)
    elif kind < 0.87:
        smooth = rng.random() < 0.3
        state.line_mode = 2 if smooth else rng.choice([0, 1])
        state.line_width = rng.randrange(2, 40)
        if rng.random() < 0.3:
            state.stipple_en, state.stipple_pattern = 1, rng.randrange(1, 0x10000)
            state.stipple_factor = rng.randrange(3)
        sc.set_state(state)
        x, y = rng.uniform(0, width), rng.uniform(0, height)
        reach = 20 if smooth else 50
        verts = [vertex(x, y)]
        for _ in range(rng.randrange(1, 3)):
            verts.append(vertex(verts[-1].x + rng.uniform(-reach, reach), verts[-1].y + rng.uniform(-reach, reach)))
        sc.draw(TOPO_LINE_STRIP if len(verts) > 2 or rng.random() < 0.5 else TOPO_LINES, verts)
    else:
        state.point_size = rng.randrange(2, 64)
        sc.set_state(state)
        sc.draw(TOPO_POINTS, [vertex(rng.uniform(-2, width + 2), rng.uniform(-2, height + 2))
                              for _ in range(rng.randrange(1, 6))])


def probe_draws(sc, rng, levels, width, height):
    """Full-target rectangles without depth write whose blended sum shows the stored depths."""
    for k in range(6):
        state = DrawState(depth_en=1, depth_func=rng.choice([LESS, LESS_EQUAL, GREATER, GREATER_EQUAL, EQUAL]),
                          msaa4=1, blend_en=1, blend_src_rgb=1, blend_dst_rgb=1, blend_src_a=1, blend_dst_a=1,
                          sample_pos=((2, 3), (11, 1), (6, 13), (15, 9)))
        sc.set_state(state)
        color = tuple(0.2 if c == k % 4 else 0.0 for c in range(4))
        z = scene_depth(rng, levels)
        corners = ((0, 0), (width, 0), (width, height), (0, height))
        sc.draw(TOPO_TRIS, [Vtx(x, y, z=z, attrs=color) for x, y in corners], indices=[0, 1, 2, 0, 2, 3])


PASS_SHAPES = [(96, 64), (72, 40)]


def hidden_scene(seed, hiz):
    rng = random.Random(seed)
    sc = Scene()
    layouts = []
    for number, (width, height) in enumerate(PASS_SHAPES):
        clip = [(rng.randrange(0, 40), rng.randrange(0, 30), rng.randrange(40, 97), rng.randrange(30, 65))
                for _ in range(8)]
        layout = PassLayout(width=width, height=height, target_base=TARGET_BASE + 0x40000 * number,
                            clear_depth=rng.choice(CLEAR_DEPTHS), clear_color=rng.randrange(1 << 32), clip=clip)
        layouts.append(layout)
        sc.begin_pass(layout, hiz=hiz)
        levels = depth_levels(rng, layout.clear_depth)
        for _ in range(24):
            random_geometry(sc, rng, random_state(rng), levels, width, height)
        probe_draws(sc, rng, levels, width, height)
        sc.end_pass()
        sc.fence(number + 1)
    wptr = sc.finish()
    model = Model(sc.mem, shade_seed=seed, kill_rate=64).run(sc.ring_base, sc.ring_size, 0, wptr)
    return model, layouts


@functools.lru_cache(maxsize=None)
def scene_pair(seed):
    return hidden_scene(seed, True), hidden_scene(seed, False)


SCENE_SEEDS = [101, 102, 103, 104, 105, 106, 107, 108]


def outside_ring(mem):
    return bytes(mem[:RING_BASE]) + bytes(mem[RING_BASE + RING_SIZE:])


# SOUNDNESS


@pytest.mark.parametrize("seed", SCENE_SEEDS)
def test_hiz_flag_keeps_memory_image(seed):
    (on, layouts), (off, _) = scene_pair(seed)
    for number, layout in enumerate(layouts):
        image_on, image_off = target_image(on.mem, layout), target_image(off.mem, layout)
        wrong = np.argwhere(image_on != image_off)
        assert not len(wrong), (number, [(int(x), int(y)) for y, x in wrong[:8]])
    assert outside_ring(on.mem) == outside_ring(off.mem)
    assert all(on.pass_result(n + 1)[0] for n in range(len(layouts)))
    assert all(off.pass_result(n + 1) == (True, 0) for n in range(len(layouts)))


def test_hiz_scenes_drop_blocks():
    # the scenes must drop blocks in every pass, or the image compare above proves nothing
    for seed in SCENE_SEEDS:
        (on, layouts), _ = scene_pair(seed)
        for n in range(len(layouts)):
            assert on.pass_result(n + 1)[1] > 0, (seed, n)


HAZARDS = {
    # killed samples of a late draw keep the clear depth under a layer that would otherwise close
    "late_kills": DrawState(depth_en=1, depth_func=LESS, depth_write=1, late_z=1, shade_ext=1, attr_count=1),
    # samples that fail the stencil test keep the clear depth
    "stencil_fails": DrawState(depth_en=1, depth_func=LESS, depth_write=1, stencil_en=1, stencil_func=EQUAL,
                               stencil_ref=1, stencil_zpass=2),
    # an up layer under early kills is still complete, since kills only remove color
    "early_kills": DrawState(depth_en=1, depth_func=GREATER, depth_write=1, shade_ext=1, attr_count=1),
}


def hazard_scene(name, hiz):
    sc = Scene()
    clear_depth = 0 if name == "early_kills" else Z_MAX
    layout = PassLayout(width=64, height=32, clear_depth=clear_depth)
    sc.begin_pass(layout, hiz=hiz)
    sc.set_state(HAZARDS[name])
    quad = ((0, 0), (40, 0), (40, 32), (0, 32))
    sc.draw(TOPO_TRIS, [Vtx(x, y, z=100 if clear_depth else 0x900000) for x, y in quad], indices=[0, 1, 2, 0, 2, 3])
    if name == "stencil_fails":
        # stencil 1 left of x = 20 only, so blocks from column 2 on hold failing samples
        sc.set_state(DrawState(stencil_en=1, stencil_func=ALWAYS, stencil_ref=1, stencil_zpass=2, color_mask=0))
        sc.draw(TOPO_TRIS, [Vtx(x, y) for x, y in ((0, 0), (20, 0), (20, 32), (0, 32))], indices=[0, 1, 2, 0, 2, 3])
        sc.set_state(HAZARDS[name])
        sc.draw(TOPO_TRIS, [Vtx(x, y, z=100) for x, y in quad], indices=[0, 1, 2, 0, 2, 3])
    probe = DrawState(depth_en=1, depth_func=GREATER if name == "early_kills" else LESS, color_mask=0xF)
    sc.set_state(probe)
    sc.draw(TOPO_TRIS, [Vtx(x, y, z=0x800000, attrs=(0.0, 1.0, 0.5, 1.0)) for x, y in quad],
            indices=[0, 1, 2, 0, 2, 3])
    sc.end_pass()
    sc.fence(1)
    wptr = sc.finish()
    model = Model(sc.mem, shade_seed=3, kill_rate=96).run(sc.ring_base, sc.ring_size, 0, wptr)
    return model, layout


@pytest.mark.parametrize("name", sorted(HAZARDS))
def test_hiz_layer_hazard_keeps_memory_image(name):
    on, layout = hazard_scene(name, True)
    off, _ = hazard_scene(name, False)
    assert (target_image(on.mem, layout) == target_image(off.mem, layout)).all()
    assert outside_ring(on.mem) == outside_ring(off.mem)
    assert on.pass_result(1) == (True, sum(spec_pass_drops(on.passes[0]).values()))
    if name == "early_kills":
        assert on.pass_result(1)[1] > 0


# EXACT RULES ON SCENES


@pytest.mark.parametrize("seed", SCENE_SEEDS)
def test_hiz_dropped_count_matches_spec_rules(seed):
    (on, layouts), _ = scene_pair(seed)
    for number, info in enumerate(on.passes):
        expected = spec_pass_drops(info)
        assert info["hiz_tiles"] == expected, (number, info["hiz_tiles"], expected)
        assert on.pass_result(number + 1) == (True, sum(expected.values()))


# EXACT RULES ON BLOCK STREAMS


def test_block_range_formula():
    rng = random.Random(5)
    for _ in range(20000):
        tx, ty, bx, by = rng.randrange(-1, 130), rng.randrange(-1, 130), rng.randrange(4), rng.randrange(4)
        xb, yb = square_origin(tx, ty, bx, by)
        scale = 1 << rng.choice([0, 4, 10, 17, 24, 32, 39])
        plane = (rng.randrange(1 << 24), rng.randrange(-scale, scale), rng.randrange(-scale, scale))
        if rng.random() < 0.2:
            plane = (plane[0], 0, plane[2])
        origin = (xb + rng.randrange(-3000, 3000), yb + rng.randrange(-3000, 3000))
        rec = Record("tri", [Vertex(16 * origin[0], 16 * origin[1], 0, 0, 1.0, [])], 1, DrawState(), 0, (0, 0, 0, 0))
        rec.z_plane = plane
        assert Model.block_range(rec, xb, yb) == primitive_range(plane, origin, xb, yb), (plane, origin, xb, yb)


@pytest.mark.parametrize("seed", [1, 2])
def test_block_range_holds_every_sample_depth(seed):
    rng = random.Random(seed)
    x = np.arange(128, dtype=np.int64)
    for _ in range(300):
        xb, yb = 128 * rng.randrange(64), 128 * rng.randrange(64)
        scale = 1 << rng.choice([0, 6, 12, 20, 30])
        plane = (rng.randrange(1 << 24), rng.randrange(-scale, scale), rng.randrange(-scale, scale))
        origin = (rng.randrange(8192), rng.randrange(8192))
        z0, gx, gy = plane
        v = z0 * 65536 + gx * (xb + x[None, :] - origin[0]) + gy * (yb + x[:, None] - origin[1])
        z = np.clip((v + 32768) >> 16, 0, Z_MAX)
        assert (int(z.min()), int(z.max())) == primitive_range(plane, origin, xb, yb)


MASK_SHAPES = ["empty", "full", "full", "left", "right", "top", "bottom", "lower", "upper", "sparse", "one"]


def random_block_fine(rng, msaa4):
    """Fine mask (8, 8, 4) of one block, often one half of a pair that covers the block together."""
    shape = rng.choice(MASK_SHAPES)
    i, j = np.meshgrid(np.arange(8), np.arange(8))
    pixels = {"empty": np.zeros((8, 8), dtype=bool), "full": np.ones((8, 8), dtype=bool),
              "left": i < 4, "right": i >= 4, "top": j < 4, "bottom": j >= 4,
              "lower": i + j < 8, "upper": i + j >= 8,
              "sparse": np.array([[rng.random() < 0.3 for _ in range(8)] for _ in range(8)]),
              "one": (i == rng.randrange(8)) & (j == rng.randrange(8))}[shape]
    fine = np.repeat(pixels[:, :, None], 4, axis=2)
    if msaa4 and shape not in ("empty", "full"):
        fine &= np.array([rng.random() < 0.8 for _ in range(4)])[None, None, :]
    return fine


def random_block_draw(rng):
    state = DrawState(depth_en=int(rng.random() < 0.9), depth_func=rng.randrange(8),
                      depth_write=int(rng.random() < 0.7), late_z=int(rng.random() < 0.2), msaa4=rng.randrange(2))
    if rng.random() < 0.25:
        state.stencil_en = 1
        state.stencil_sfail, state.stencil_zfail = rng.choice(FAIL_OPS)
    kind = rng.choice(["tri", "tri", "tri", "line", "point", "smooth"])
    return state, kind


def random_plane(rng, levels, kind):
    z0 = rng.choice(levels)
    if kind == "point":
        return z0, 0, 0
    scale = rng.choice([0, 0, 1 << 8, 1 << 10, 1 << 14, 1 << 22, 1 << 39])
    return z0, rng.randrange(-scale, scale + 1), rng.randrange(-scale, scale + 1)


@pytest.mark.parametrize("seed", range(6))
def test_block_stream_decisions_match_spec_rules(seed):
    rng = random.Random(1000 + seed)
    model = Model(bytearray(16))
    info = dict(hiz_dropped=0, hiz_tiles={})
    drops = 0
    for _ in range(12):
        tx, ty = rng.randrange(4), rng.randrange(3)
        clear = rng.choice(CLEAR_DEPTHS)
        levels = [clear, clear + 1, clear - 1, 0, Z_MAX] + [rng.randrange(1 << 24) for _ in range(3)]
        levels = [min(max(z, 0), Z_MAX) for z in levels]
        state_model = hiz_tile(clear)
        blocks = [SpecBlock(clear) for _ in range(16)]
        for prim in range(40):
            state, kind = random_block_draw(rng)
            plane = random_plane(rng, levels, kind)
            origin = (512 * tx + rng.randrange(-600, 1100), 512 * ty + rng.randrange(-600, 1100))
            vertex = Vertex(16 * origin[0], 16 * origin[1], plane[0], 0, 1.0, [])
            rec = Record(kind, [vertex, vertex], 1, state, 0, (0, 0, 0, 0))
            rec.z_plane = plane

            # a quad-aligned window of the tile, as the primitive's box gives it
            x0, y0 = 2 * rng.randrange(8), 2 * rng.randrange(8)
            x1, y1 = 2 * rng.randrange(x0 // 2 + 1, 17), 2 * rng.randrange(y0 // 2 + 1, 17)
            fine = np.concatenate([np.concatenate([random_block_fine(rng, state.msaa4) for _ in range(4)], axis=1)
                                   for _ in range(4)], axis=0)
            window = np.zeros((32, 32, 1), dtype=bool)
            window[y0:y1, x0:x1] = True
            fine &= window
            px, py = 32 * tx + np.arange(x0, x1), 32 * ty + np.arange(y0, y1)
            dropped = model._hiz_blocks(info, rec, 0, tx, ty, px, py, fine[y0:y1, x0:x1].copy(), state_model)
            full = np.zeros((32, 32), dtype=bool)
            full[y0:y1, x0:x1] = dropped

            for by in range(4):
                for bx in range(4):
                    pmin, pmax = primitive_range(plane, origin, *square_origin(tx, ty, bx, by))
                    block = blocks[4 * by + bx]
                    want = block.step(state, kind == "smooth", pmin, pmax, block_mask(fine, bx, by))
                    got = bool(full[8 * by:8 * by + 8, 8 * bx:8 * bx + 8].any())
                    where = (seed, prim, bx, by, state.depth_func, kind, pmin, pmax)
                    assert got == bool(want), where
                    kept = state_model[4 * by + bx]
                    assert (kept["zlo"], kept["zhi"]) == (block.zlo, block.zhi), where
                    drops += int(bool(want))
        assert info["hiz_dropped"] == drops, seed
    assert drops > 0
