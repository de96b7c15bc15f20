import os
import random
import sys

import pyuvm
from cocotb.triggers import RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from env import RastTest  # noqa: E402
from monitors import BINNER_ID  # noqa: E402
from regs import REG_CTRL  # noqa: E402
from ring import (TARGET_BASE, TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_TRI_FAN, TOPO_TRI_STRIP,  # noqa: E402
                  TOPO_TRIS, DrawState, PassLayout, Scene, Vtx)
from sys_env import PASS_HOST_ABORT, SysTest, fill_background  # noqa: E402

TILE = 32
RESTART16 = 0xFFFF
TRIANGLE_KINDS = ("tris", "strip", "fan")
LINE_KINDS = ("lines", "line_strip", "points")
ALL_KINDS = TRIANGLE_KINDS + LINE_KINDS


# STIMULUS

def rgba(rng, alpha=None):
    """A color whose channels are exact in 8 bits."""
    a = rng.randrange(256) / 255 if alpha is None else alpha
    return tuple(rng.randrange(256) / 255 for _ in range(3)) + (a,)


def sample_positions(rng):
    return tuple((rng.randrange(16), rng.randrange(16)) for _ in range(4))


def attribute_values(rng, n):
    out = []
    for i in range(n):
        pick = rng.randrange(4)
        if pick == 0:
            out.append(rng.uniform(-4, 4))
        elif pick == 1:
            out.append(rng.uniform(-300, 300))
        elif pick == 2:
            out.append(rng.uniform(0, 1))
        else:
            out.append(rng.choice((-1, 1)) * 10 ** rng.uniform(-5, 5))
    return tuple(out)


def spread_rhw(rng, count, decades):
    """Vertex 1/w with at most one vertex up to 10^decades below the others.

    Two small vertices are kept within a factor of two of the largest, because the planes of a triangle
    cannot hold the bound near a second vertex whose 1/w lies far below the largest.
    """
    big = 10 ** rng.uniform(-0.3, 0.3)
    rhw = [big * rng.uniform(0.6, 1.0) for _ in range(count)]
    if count > 1 and decades > 0:
        rhw[rng.randrange(count)] = big / 10 ** rng.uniform(0, decades)
    return rhw


def random_state(rng, kind, clip_rects=False, shade=None, decades=0, late=None):
    """Draw state for one draw of the kind, with every mode picked at random."""
    msaa = rng.random() < 0.5
    shaded = rng.random() < 0.45 if shade is None else shade
    st = DrawState(msaa4=int(msaa), sample_pos=sample_positions(rng), centroid=int(msaa and rng.random() < 0.5),
                   shade_ext=int(shaded), attr_count=rng.randrange(9) if shaded else rng.choice((4, 4, 4, 3, 0)))

    # coverage modes
    if kind in TRIANGLE_KINDS:
        st.fill = rng.choice((0, 0, 1, 2))
        st.cull = rng.choice((0, 0, 1, 2))
        st.front_cw = rng.randrange(2)
    if kind in LINE_KINDS or st.fill == 2:
        st.line_mode = rng.randrange(3)
        st.line_width = rng.choice((1, 8, 16, 24, 40, 64))
        if rng.random() < 0.5:
            st.stipple_en = 1
            st.stipple_pattern = rng.getrandbits(16)
            st.stipple_factor = rng.choice((0, 1, 2, 3, 6))
    st.point_size = rng.choice((1, 16, 24, 40, 90))

    # depth and stencil
    if rng.random() < 0.6:
        st.depth_en = 1
        st.depth_func = rng.randrange(8)
        st.depth_write = int(rng.random() < 0.7)
    st.late_z = int(rng.random() < 0.35) if late is None else late
    if rng.random() < 0.35:
        st.stencil_en = 1
        st.stencil_func = rng.randrange(8)
        st.stencil_sfail, st.stencil_zfail, st.stencil_zpass = (rng.randrange(8) for _ in range(3))
        st.stencil_ref = rng.randrange(256)
        st.stencil_read_mask = rng.choice((0xFF, 0x0F, 0xF0, 0x81))
        st.stencil_write_mask = rng.choice((0xFF, 0x3C, 0xF0, 0x00))

    # color
    pick = rng.randrange(4)
    if pick == 1 or st.line_mode == 2 and pick != 2:
        st.blend_en = 1
        st.blend_src_rgb, st.blend_dst_rgb = rng.randrange(13), rng.randrange(13)
        st.blend_src_a, st.blend_dst_a = rng.randrange(13), rng.randrange(13)
        st.blend_eq_rgb, st.blend_eq_a = rng.randrange(5), rng.randrange(5)
        st.blend_const = rng.getrandbits(32)
    elif pick == 2:
        st.logic_en = 1
        st.logic_op = rng.randrange(16)
    if rng.random() < 0.2:
        st.color_mask = rng.randrange(16)

    if clip_rects and rng.random() < 0.4:
        st.clip_en = rng.getrandbits(8)
        st.clip_excl = rng.getrandbits(8)
    return st


class Area:
    """Where a pass places its primitives: anywhere around the target, or inside listed tiles only."""

    def __init__(self, width, height, tiles=None):
        self.width, self.height = width, height
        self.tiles = tiles
        self.tiles_x = -(-width // TILE)

    def centre(self, rng, reach):
        if self.tiles is None:
            return rng.uniform(-4, self.width + 4), rng.uniform(-4, self.height + 4), reach
        tile = rng.choice(self.tiles)
        x0, y0 = TILE * (tile % self.tiles_x), TILE * (tile // self.tiles_x)
        return x0 + rng.uniform(10, 22), y0 + rng.uniform(10, 22), min(reach, 6.0)

    def point(self, rng, cx, cy, reach):
        return cx + rng.uniform(-reach, reach), cy + rng.uniform(-reach, reach)


def make_vertices(rng, st, points, decades):
    """Vertices at the points with depth, edge flags, 1/w and attributes for the draw state."""
    verts = []
    if st.shade_ext:
        rhw = spread_rhw(rng, len(points), decades)
    for k, (x, y) in enumerate(points):
        if st.shade_ext:
            attrs, w = attribute_values(rng, st.attr_count), rhw[k]
        else:
            attrs, w = rgba(rng, 1.0 if st.line_mode == 2 and rng.random() < 0.5 else None), 1.0
        verts.append(Vtx(x, y, z=rng.randrange(1 << 24), rhw=w, attrs=attrs, edge=rng.randrange(2)))
    return verts


def add_draw(sc, rng, area, kind, st, decades=0, count=None):
    """One draw of the kind under st, placed in the area."""
    sc.set_state(st)
    big = 40.0 if area.tiles is None else 6.0

    if kind == "tris":
        verts = []
        for _ in range(count or rng.randint(1, 5)):
            cx, cy, reach = area.centre(rng, rng.uniform(2, big))
            verts += make_vertices(rng, st, [area.point(rng, cx, cy, reach) for _ in range(3)], decades)
        sc.draw(TOPO_TRIS, verts)
        return

    if kind in ("strip", "fan", "line_strip"):
        # indexed, with a restart somewhere inside and the 1/w of a shared vertex kept near the others
        cx, cy, reach = area.centre(rng, rng.uniform(6, big))
        pool = make_vertices(rng, st, [area.point(rng, cx, cy, reach) for _ in range(8)], 0)
        indices = [rng.randrange(8) for _ in range(count or rng.randint(5, 9))]
        indices.insert(rng.randrange(2, len(indices) - 1), RESTART16)
        topology = {"strip": TOPO_TRI_STRIP, "fan": TOPO_TRI_FAN, "line_strip": TOPO_LINE_STRIP}[kind]
        sc.draw(topology, pool, indices=indices, index_size=2, restart=RESTART16)
        return

    if kind == "lines":
        verts = []
        for _ in range(count or rng.randint(1, 6)):
            cx, cy, reach = area.centre(rng, rng.uniform(2, big))
            verts += make_vertices(rng, st, [area.point(rng, cx, cy, reach) for _ in range(2)], decades)
        sc.draw(TOPO_LINES, verts)
        return

    verts = []
    for _ in range(count or rng.randint(2, 8)):
        cx, cy, _ = area.centre(rng, 0)
        verts += make_vertices(rng, st, [(cx, cy)], 0)
    sc.draw(TOPO_POINTS, verts)


def random_clips(rng, width, height):
    rects = []
    for _ in range(8):
        x0, y0 = rng.randrange(-8, width), rng.randrange(-8, height)
        rects.append((max(0, x0), max(0, y0), min(width + 8, x0 + rng.randrange(4, 64)),
                      min(height + 8, y0 + rng.randrange(4, 64))))
    return rects


def mixed_pass(sc, rng, layout, draws, kinds=ALL_KINDS, tiles=None, decades=0, shade=None, late=None):
    """A pass of random draws of the kinds, each with its own random state."""
    clip = any(rect != (0, 0, 0, 0) for rect in layout.clip)
    sc.begin_pass(layout)
    area = Area(layout.width, layout.height, tiles)
    for _ in range(draws):
        kind = rng.choice(kinds)
        st = random_state(rng, kind, clip_rects=clip, shade=shade, decades=decades, late=late)
        if tiles is not None:
            st.line_width = min(st.line_width, 40)
            st.point_size = min(st.point_size, 40)
        add_draw(sc, rng, area, kind, st, decades=decades)
    sc.end_pass()


def layout_at(slot, width, height, rng, **kw):
    return PassLayout(width=width, height=height, target_base=TARGET_BASE + 0x20000 * slot,
                      clear_color=rng.getrandbits(32), clear_depth=rng.randrange(1 << 24),
                      clear_stencil=rng.randrange(256), **kw)


# BASE TEST

class MixTest(RastTest):
    """Random scenes on fixed seeds, with the shading stage's latency and kills and the memory's stalls
    picked by the test."""

    kill_rate = 24
    max_cycles = 400_000
    latency = (1, 40)
    out_stall = 0.0
    memory_stall = 0.0

    def configure(self, env):
        env.shader.min_latency, env.shader.max_latency = self.latency
        env.shader.out_stall = self.out_stall
        if self.memory_stall:
            env.memory.reorder = True
            env.memory.extra_latency = 40
            env.memory.ar_stall = env.memory.aw_stall = env.memory.w_stall = self.memory_stall


# 1. TRIANGLES, STRIPS AND FANS IN EVERY COVERAGE MODE

@pyuvm.test()
class test_mix_triangles(MixTest):
    # fill, conservative and outline draws with edge flags and stipple, 1x and 4x, depth, stencil,
    # blending, logic operations and clip rectangles, three passes of different sizes
    def make_scene(self):
        rng = random.Random(4101)
        sc = Scene()
        for slot, (width, height) in enumerate(((96, 96), (64, 128), (128, 64))):
            clip = random_clips(rng, width, height) if slot != 1 else [(0, 0, 0, 0)] * 8
            mixed_pass(sc, rng, layout_at(slot, width, height, rng, clip=clip), 22, kinds=TRIANGLE_KINDS)
        sc.fence(0x4101)
        return sc


# 2. LINES AND POINTS AMONG TRIANGLES

@pyuvm.test()
class test_mix_lines_points(MixTest):
    # aliased, wide and anti-aliased lines, strips with restart and points, with and without stipple
    # and external shading, between triangles of the same passes
    kill_rate = 40

    def make_scene(self):
        rng = random.Random(4102)
        sc = Scene()
        mixed_pass(sc, rng, layout_at(0, 128, 128, rng, clip=random_clips(rng, 128, 128)), 26, decades=6)
        mixed_pass(sc, rng, layout_at(1, 64, 96, rng), 20, kinds=LINE_KINDS + ("tris",), decades=6)
        sc.fence(0x4102)
        return sc


# 3. EXTERNAL SHADING WITH EVERY ATTRIBUTE COUNT AND SPREAD 1/W

@pyuvm.test()
class test_mix_attributes(MixTest):
    # 0 to 8 attributes with vertex 1/w spread up to 10^6, centroid, early and late depth with stencil,
    # between Gouraud draws, under long and varying shading latency with kills
    kill_rate = 64
    latency = (1, 90)
    out_stall = 0.2

    def make_scene(self):
        rng = random.Random(4103)
        sc = Scene()
        sc.begin_pass(layout_at(0, 96, 96, rng))
        area = Area(96, 96)
        for k in range(27):
            kind = rng.choice(ALL_KINDS)
            st = random_state(rng, kind, shade=k % 3 != 2, decades=6)
            if st.shade_ext:
                st.attr_count = k % 9
            add_draw(sc, rng, area, kind, st, decades=6)
        sc.end_pass()
        mixed_pass(sc, rng, layout_at(1, 64, 64, rng), 14, decades=6, shade=True, late=1)
        sc.fence(0x4103)
        return sc


# 4. EMPTY TILES, EMPTY PASSES, COLOR LOAD AND STORE OFF

@pyuvm.test()
class test_mix_empty_tiles(MixTest):
    # Passes with the first tile empty, runs of empty tiles, no draw at all, draws binned to no tile,
    # color-load passes over the image of an earlier pass and over a background, and store off. Each
    # pass is its own frame, so that a pass starts both behind the stores of another and from idle.
    def make_scene(self):
        self.rng = random.Random(4104)
        return Scene()

    async def scenario(self, env):
        sc, rng = self.scene, self.rng
        plans = (
            ("tiles", layout_at(0, 128, 128, rng), (5, 6, 10, 15)),
            ("none", layout_at(1, 64, 64, rng), None),
            ("tiles", layout_at(2, 128, 96, rng, color_load=1), (1, 2, 7, 11)),
            ("all", layout_at(3, 96, 96, rng), None),
            ("miss", layout_at(4, 64, 128, rng), None),
            ("tiles", layout_at(0, 128, 128, rng, color_load=1), (0, 3, 4, 12)),
            ("tiles", layout_at(5, 96, 64, rng, store=0), (2, 3)),
            ("tiles", layout_at(6, 64, 64, rng, color_load=1, store=0), (1,)),
            ("tiles", layout_at(7, 128, 64, rng), (7,)),
        )
        for k, (what, layout, tiles) in enumerate(plans):
            if layout.color_load and layout.target_base != TARGET_BASE:
                fill_background(sc.mem, layout, 4104 + k)
            if what == "none":
                sc.begin_pass(layout)
                sc.end_pass()
            elif what == "miss":
                sc.begin_pass(layout)
                sc.set_state(DrawState(msaa4=1, sample_pos=sample_positions(rng)))
                sc.draw(TOPO_TRIS, [Vtx(-24, 10, attrs=rgba(rng)), Vtx(10, -24, attrs=rgba(rng)),
                                    Vtx(-20, -20, attrs=rgba(rng))])
                sc.end_pass()
            else:
                mixed_pass(sc, rng, layout, 12 if tiles else 18, tiles=tiles, decades=4)
            sc.fence(0x4140 + k)
            await env.run_frame(sc, max_cycles=self.max_cycles)


# 5. MEMORY AND SHADING BACKPRESSURE

@pyuvm.test()
class test_mix_backpressure(MixTest):
    # every kind and mode, a color-load pass and a pass with store off, all in one frame, with the memory
    # reordering and stalling every channel and the shading stage stalling and killing
    kill_rate = 32
    latency = (1, 70)
    out_stall = 0.35
    memory_stall = 0.3

    def make_scene(self):
        rng = random.Random(4105)
        sc = Scene()
        mixed_pass(sc, rng, layout_at(0, 96, 64, rng, clip=random_clips(rng, 96, 64)), 16, decades=5)
        mixed_pass(sc, rng, layout_at(0, 96, 64, rng, color_load=1), 10, tiles=(1, 3, 4))
        mixed_pass(sc, rng, layout_at(1, 64, 64, rng, store=0), 8)
        mixed_pass(sc, rng, layout_at(2, 128, 128, rng), 18, decades=6)
        sc.fence(0x4105)
        return sc


# 6. HOST ABORT AT A RANDOM CYCLE

@pyuvm.test()
class test_mix_abort(SysTest):
    # A mixed pass runs once to its end, then again with a host abort at a random cycle between its
    # doorbell and its end, and a clean pass follows each abort.
    kill_rate = 32
    max_cycles = 400_000
    rounds = 4

    def make_scene(self):
        self.rng = random.Random(4106)
        return Scene()

    def configure(self, env):
        env.shader.min_latency, env.shader.max_latency = 1, 60
        env.shader.out_stall = 0.2

    def scene_pass(self, sc, slot, seed, value, color_load=0):
        rng = random.Random(seed)
        layout = layout_at(slot, 128, 96, rng, color_load=color_load)
        if color_load:
            fill_background(sc.mem, layout, seed)
        mixed_pass(sc, rng, layout, 16, decades=5)
        fence = (sc.fence_ptr, value)
        sc.fence(value)
        return fence

    async def scenario(self, env):
        sc, rng = self.scene, self.rng
        responses, fences = [], []
        env.memory.write_hooks.append(lambda wid, addr, raw, strb: fences.append(env.memory.cycle) if wid == 1
                                      else None)
        env.memory.event_hooks.append(
            lambda channel, aid, addr: responses.append(env.memory.cycle) if channel == "b" and aid == BINNER_ID
            else None)

        for k in range(self.rounds):
            seed = 4106 + 10 * k
            color_load = k % 2

            # the pass to its end gives its duration and its binner write responses
            self.scene_pass(sc, 0, seed, 0x4600 + k, color_load)
            await env.run_frame(sc, max_cycles=self.max_cycles)
            start = env.doorbell
            writes = sum(1 for c in responses if c > start)
            length = fences[-1] - start

            # the same pass aborted, early enough that the abort lands inside the pass
            delay = rng.randrange(8, max(9, length - 80))
            env.model.abort_plan[env.model.begin_count] = PASS_HOST_ABORT
            fence = self.scene_pass(sc, 1 + k % 3, seed, 0x4680 + k, color_load)
            bound = env.bound
            before = bound.cycle
            passes = await env.start_frame(sc)
            start = env.doorbell
            while env.memory.cycle < start + delay:
                await RisingEdge(env.clk)

            # The render phase has begun once a window of this pass has opened. Binner write responses do
            # not tell, since their count can differ between two runs of the same pass.
            rendering = any(cycle > before for cycle, _ in bound.open.values()) or \
                any(w["open"] > before for w in bound.windows + bound.closed)
            binned = sum(1 for c in responses if c > start)
            await env.wr(REG_CTRL, 3)
            env.log.info(f"round {k}: abort {delay} cycles after the doorbell of a pass of {length} cycles, "
                         f"{'render phase' if rendering else 'before the first window'}, {binned} of {writes} "
                         f"binner write responses of the pass without an abort")
            if not await env.wait_fence_or_fail(*fence, 40_000, f"abort in round {k}"):
                return
            await env.check_abort(passes[0], fence, PASS_HOST_ABORT, 0, render=rendering)

            # a different pass after it
            self.scene_pass(sc, 4 + k % 3, seed + 5, 0x46C0 + k)
            await env.run_frame(sc, max_cycles=self.max_cycles)


# 7. ONE SMALL 1/W AWAY FROM V0, SAMPLE OFF THE PIXEL CENTRE

@pyuvm.test()
class test_mix_small_rhw_at_v1(MixTest):
    # The triangle of test_mix_abort that fails alone: eight attributes, 1/w of v1 10^5 below the others,
    # a 1x sample near the pixel's lower left, so that covered pixels along the edge v1-v2 have their
    # centres outside and take the clamped value
    kill_rate = 0

    def make_scene(self):
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))
        sc.set_state(DrawState(shade_ext=1, attr_count=8, sample_pos=((1, 14), (8, 8), (8, 8), (8, 8))))
        corners = ((1467, 4060, 1.4545977115631104), (4266, -743, 2.1489360733539797e-05),
                   (8545, 5108, 1.8628398180007935))
        values = ((143.29857, -1.5957491, 0.6246487, 0.5472860, 249.56383, 0.4847767, 0.1707868, 5.1154137e-05),
                  (138.73613, 0.7194322, 165.47073, -9.779334, 0.6790401, 150.48276, -45037.258, 0.0048533487),
                  (0.5190306, -3.6488309, 0.6329697, 0.2565167, 2.8401644, -12.682361, -261.15283, -3.7899146))
        sc.draw(TOPO_TRIS, [Vtx(0, 0, raw_xy=(x, y), rhw=w, attrs=a) for (x, y, w), a in zip(corners, values)])
        sc.end_pass()
        sc.fence(0x4107)
        return sc


# 8. ANTI-ALIASED LINES UNDER LOGIC OPERATIONS

@pyuvm.test()
class test_mix_smooth_logic(MixTest):
    # Anti-aliased lines under every logic operation over a Gouraud background, 1x and 4x, shaded and in
    # bypass, then a blend that reads the destination alpha over the whole target. Each line's alpha is only
    # bound to 1/16 of the exact area, so the image holds any alpha on its pixels and any color where the
    # last blend read it.
    kill_rate = 16

    def make_scene(self):
        rng = random.Random(4108)
        sc = Scene()
        sc.begin_pass(layout_at(0, 96, 64, rng))
        area = Area(96, 64)
        for k in range(6):
            add_draw(sc, rng, area, "tris", DrawState(), count=6)
        for op in range(16):
            st = DrawState(line_mode=2, line_width=rng.choice((8, 16, 24, 40)), msaa4=op % 2,
                           sample_pos=sample_positions(rng), shade_ext=op % 3 == 0, attr_count=4, logic_en=1,
                           logic_op=op, color_mask=rng.choice((0xF, 0xF, 0x8, 0x7)))
            add_draw(sc, rng, area, "lines" if op % 4 else "line_strip", st)
        sc.set_state(DrawState(blend_en=1, blend_src_rgb=8, blend_dst_rgb=9, blend_src_a=1, blend_dst_a=8))
        sc.draw(TOPO_TRIS, [Vtx(-1, -1, attrs=(0.2, 0.6, 0.9, 0.5)), Vtx(200, -1, attrs=(0.2, 0.6, 0.9, 0.5)),
                            Vtx(-1, 200, attrs=(0.2, 0.6, 0.9, 0.5))])
        sc.end_pass()
        sc.fence(0x4108)
        return sc


# 9. AN ANTI-ALIASED LINE WHOSE WIDENED BAND ENDS IN THE LAST ROW

@pyuvm.test()
class test_mix_smooth_line_last_row(MixTest):
    # An x-major anti-aliased line below a 64-row target. Its band of half width H + 16 reaches row 63 only
    # past the lower cap, where the cap is extended by 8 subpixels and the band moves up with the slope
    # (lowest corner at y = 1017.6 subpixels), so its box holds row 63 and the line takes a sequence number.
    # No pixel gets coverage. Taken from test_mix_smooth_logic on seed 5108.
    kill_rate = 0

    def make_scene(self):
        sc = Scene()
        sc.begin_pass(PassLayout(width=96, height=64, clear_color=0xFF000000))
        sc.set_state(DrawState(line_mode=2, line_width=40))
        sc.draw(TOPO_LINES, [Vtx(0, 0, raw_xy=(18565, 19269), attrs=(0.5, 0.25, 0.75, 1.0)),
                             Vtx(0, 0, raw_xy=(15667, 16963), attrs=(0.5, 0.25, 0.75, 1.0))])
        sc.end_pass()
        sc.fence(0x4109)
        return sc


# 10. HOST ABORT WHILE A LINE RECORD WAITS AT THE BINNER

@pyuvm.test()
class test_mix_abort_line_waiting(SysTest):
    # A pass of wide lines with every memory write held off, so that the binner stops taking records and a
    # line record waits at its port. A host abort then starts while the record waits, the writes are let go,
    # and a clean pass follows.
    kill_rate = 0
    max_cycles = 200_000
    held_cycles = 16

    def make_scene(self):
        return Scene()

    def line_pass(self, sc, rng, slot, value):
        layout = layout_at(slot, 96, 64, rng)
        sc.begin_pass(layout)
        sc.set_state(DrawState(line_width=24))
        verts = []
        for _ in range(32):
            verts += [Vtx(rng.uniform(2, 94), rng.uniform(2, 62), attrs=rgba(rng, 1.0)) for _ in range(2)]
        sc.draw(TOPO_LINES, verts)
        sc.end_pass()
        fence = (sc.fence_ptr, value)
        sc.fence(value)
        return fence

    async def scenario(self, env):
        sc, rng = self.scene, random.Random(4110)
        route = env.dut.u_setup_route

        env.model.abort_plan[env.model.begin_count] = PASS_HOST_ABORT
        fence = self.line_pass(sc, rng, 1, 0x46E0)
        env.memory.aw_stall = 1.0
        passes = await env.start_frame(sc)
        held = 0
        for _ in range(20_000):
            await RisingEdge(env.clk)
            waiting = int(route.rec_valid_o.value) and not int(route.rec_ready_i.value) and \
                int(route.order_out_line.value)
            held = held + 1 if waiting else 0
            if held == self.held_cycles:
                break
        else:
            env.memory.aw_stall = 0.0
            env._fail("no line record waited at the binner with the memory writes held off")
            return
        await env.wr(REG_CTRL, 3)
        env.memory.aw_stall = 0.0
        env.log.info(f"abort {env.memory.cycle - env.doorbell} cycles after the doorbell, a line record waiting")
        if not await env.wait_fence_or_fail(*fence, 40_000, "abort with a line record waiting"):
            return
        await env.check_abort(passes[0], fence, PASS_HOST_ABORT, 0, render=False)

        self.line_pass(sc, rng, 2, 0x46E1)
        await env.run_frame(sc, max_cycles=self.max_cycles)
