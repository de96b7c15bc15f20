import bisect
import os
import random
import sys

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from monitors import MEMORY_LATENCY, TILE  # noqa: E402
from regs import REG_CTRL, REG_TIME_LIMIT  # noqa: E402
from ring import TARGET_BASE, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from stimulus import color  # noqa: E402
from sys_env import IRQ_TIME, PASS_HOST_ABORT, PASS_TIME_LIMIT, SysTest, fill_background  # noqa: E402

POS4 = ((8, 8), (3, 5), (13, 6), (6, 13))
DEPTH = dict(depth_en=1, depth_func=3, depth_write=1)


def ext_vertex(rng, x, y, n, z=0):
    return Vtx(x, y, z=z, rhw=rng.uniform(0.2, 2.0), attrs=tuple(rng.uniform(-4, 4) for _ in range(n)))


def tile_of(x, y, tiles_x):
    return (y // TILE) * tiles_x + x // TILE


def draw_states(info):
    return [DrawState.from_words(w) for w in info["slots"]]


def partial_pixels(cov):
    """Pixels of a quad with one to three of their four samples covered."""
    return sum(1 for p in range(4) if 0 < bin(cov >> (4 * p) & 15).count("1") < 4)


# SHADING-STAGE TRACE

class ShadingTrace:
    """Quads taken on sh_out and back on sh_ret, with the tile windows and interrupts seen meanwhile."""

    def __init__(self, env):
        self.env = env
        self.sent = []          # (cycle, x, y, draw, seq) per quad taken on sh_out
        self.sent_cycles = []
        self.back = []          # cycle at which each quad was taken back, in order
        self.opens = []         # (cycle, tile, quads back, quads sent) per window open
        self.irq_rises = []     # (cycle, quads back, quads sent) per rising edge of irq_o
        forward = env.shader.checker

        def take(quad):
            self.sent.append((quad["cycle"], quad["x"], quad["y"], quad["draw"], quad["seq"]))
            self.sent_cycles.append(quad["cycle"])
            forward(quad)

        env.shader.checker = take
        cocotb.start_soon(self._run())

    async def _run(self):
        dut, shader = self.env.dut, self.env.shader
        irq = 0
        while True:
            await RisingEdge(self.env.clk)
            now = shader.cycle
            self.back += [now] * (shader.returned - len(self.back))
            if sig_int(dut.tile_win_open):
                self.opens.append((now, sig_int(dut.tile_win_open_idx), shader.returned, len(self.sent)))
            level = sig_int(dut.irq_o)
            if level and not irq:
                self.irq_rises.append((now, shader.returned, len(self.sent)))
            irq = level

    def mark(self):
        return len(self.sent), len(self.opens), len(self.irq_rises)

    def returned_before(self, cycle):
        return bisect.bisect_left(self.back, cycle)

    def out_at_accept(self, index):
        """Indices of the quads still at the shading stage when quad index was taken."""
        return range(min(self.returned_before(self.sent[index][0]), index), index)

    def out_at(self, cycle):
        """Indices of the quads taken before cycle and not yet back."""
        sent = bisect.bisect_left(self.sent_cycles, cycle)
        return range(min(self.returned_before(cycle), sent), sent)


def changes_in_flight(trace, first, info, tiles_x):
    """Tiles in which each draw slot followed an earlier draw of the same tile still at the shading stage.

    An externally shaded draw counts when its first quad of the tile is taken while a quad of an earlier
    draw of the tile is out. A Gouraud draw never reaches sh_out, so it counts when the first later
    shaded quad of the tile is taken while a quad of a draw before it is out: the Gouraud quads passed
    in between.
    """
    states = draw_states(info)
    quads = [(i, tile_of(q[1], q[2], tiles_x), q[3]) for i, q in enumerate(trace.sent) if i >= first]
    out = {s: set() for s in range(len(states))}
    for s, st in enumerate(states):
        for t in range(len(info["tile_pq"])):
            if st.shade_ext:
                hits = [i for i, qt, qs in quads if qt == t and qs == s]
            else:
                hits = [i for i, qt, qs in quads if qt == t and qs > s]
            if not hits:
                continue
            i = hits[0]
            earlier = [j for j in trace.out_at_accept(i)
                       if j >= first and tile_of(trace.sent[j][1], trace.sent[j][2], tiles_x) == t
                       and trace.sent[j][3] < s]
            if earlier:
                out[s].add(t)
    return out


class OrderTest(SysTest):
    def configure(self, env):
        self.trace = ShadingTrace(env)
        self.knobs(env)

    def knobs(self, env):
        pass


# 1. DRAW STATE CHANGES WITH QUADS AT THE SHADING STAGE

STATE_SEQUENCE = [
    ("blend on", dict(shade_ext=1, attr_count=2, msaa4=1, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7,
                      blend_src_a=1, blend_dst_a=7)),
    ("blend off", dict(shade_ext=1, attr_count=3, msaa4=1)),
    ("color mask RB", dict(shade_ext=1, attr_count=1, msaa4=1, color_mask=0b0101, blend_en=1, blend_src_rgb=1,
                           blend_dst_rgb=1)),
    ("color mask GA", dict(shade_ext=1, attr_count=1, msaa4=1, color_mask=0b1010)),
    ("logic xor", dict(shade_ext=1, attr_count=2, msaa4=1, logic_en=1, logic_op=6)),
    ("logic and with mask RGB", dict(shade_ext=1, attr_count=2, msaa4=1, logic_en=1, logic_op=8,
                                     color_mask=0b0111)),
    ("late depth on", dict(shade_ext=1, attr_count=4, msaa4=1, late_z=1)),
    ("late depth off", dict(shade_ext=1, attr_count=4, msaa4=1)),
    ("late depth on, 1x", dict(shade_ext=1, attr_count=1, late_z=1, blend_en=1, blend_src_rgb=6,
                               blend_dst_rgb=7)),
    ("Gouraud after shading", dict(msaa4=1, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7)),
    ("shading after Gouraud", dict(shade_ext=1, attr_count=3, msaa4=1, late_z=1)),
    ("logic or", dict(shade_ext=1, attr_count=2, msaa4=1, late_z=1, logic_en=1, logic_op=14)),
    ("Gouraud late depth", dict(msaa4=1, late_z=1)),
]

# The late Gouraud draw comes last and is not required to follow quads at the shading stage. Late
# requests are taken in order, so its quads wait for the shaded quads before them, and a shaded draw
# behind it could not leave on sh_out while those are out.
IN_FLIGHT_EXEMPT = {"Gouraud late depth"}


@pyuvm.test()
class test_order_state_mid_tile(OrderTest):
    kill_rate = 48
    seed = 31

    def make_scene(self):
        rng = random.Random(2101)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF202020))
        # every draw covers the same quads of each tile
        shapes = []
        for t in range(4):
            cx, cy = 32 * (t % 2) + 16, 32 * (t // 2) + 16
            shapes.append([(cx + x + rng.uniform(-3, 3), cy + y + rng.uniform(-3, 3))
                           for x, y in ((-13, -12), (13, -8), (-2, 13))])
        for k, (_, fields) in enumerate(STATE_SEQUENCE):
            st = DrawState(sample_pos=POS4, **DEPTH, **fields)
            sc.set_state(st)
            verts = []
            for shape in shapes:
                # Gouraud draws cover a few of the quads only, so that they fit behind the quads out for
                # shading and the next shaded draw still goes out before those come back
                if not st.shade_ext:
                    mx, my = sum(x for x, _ in shape) / 3, sum(y for _, y in shape) / 3
                    shape = [(mx + 0.3 * (x - mx), my + 0.3 * (y - my)) for x, y in shape]
                for x, y in shape:
                    z = rng.randrange(0x400000, 0xC00000)
                    if st.shade_ext:
                        verts.append(ext_vertex(rng, x, y, st.attr_count, z))
                    else:
                        verts.append(Vtx(x, y, z=z, attrs=color(100 * k + len(verts))))
            sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x2101)
        return sc

    def knobs(self, env):
        env.shader.min_latency, env.shader.max_latency = 30, 150
        env.shader.out_stall = 0.3

    async def scenario(self, env):
        first = self.trace.mark()[0]
        passes = await env.run_frame(self.scene)
        done = changes_in_flight(self.trace, first, passes[0], 2)
        for s, (label, _) in enumerate(STATE_SEQUENCE):
            if s == 0:
                continue
            env.log.info(f"draw {s} ({label}): earlier quads of the tile at the shading stage in tiles "
                         f"{sorted(done[s])}")
            if not done[s] and label not in IN_FLIGHT_EXEMPT:
                env._fail(f"draw {s} ({label}) never followed quads of the draw before it at the shading stage")


# 2. EARLY DEPTH REMOVES WHOLE SHADED QUADS

def square(x, y, size, z, rgba):
    corners = [Vtx(x, y, z=z, attrs=rgba), Vtx(x + size, y, z=z, attrs=rgba), Vtx(x + size, y + size, z=z, attrs=rgba),
               Vtx(x, y + size, z=z, attrs=rgba)]
    return [corners[0], corners[1], corners[2], corners[0], corners[2], corners[3]]


@pyuvm.test()
class test_order_early_cull_attrs(OrderTest):
    kill_rate = 32
    seed = 32

    def make_scene(self):
        rng = random.Random(2102)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))

        # near occluders on whole quads and on single pixels
        occluded, verts = set(), []
        for qy in range(2, 62, 2):
            for qx in range(2, 62, 2):
                pick = rng.random()
                if pick < 0.4:
                    occluded.add((qx, qy))
                    verts += square(qx, qy, 2, 0x100000, color(qx * 64 + qy))
                elif pick < 0.5:
                    verts += square(qx + rng.randrange(2), qy + rng.randrange(2), 1, 0x100000, color(qx + qy))
        sc.set_state(DrawState(depth_en=1, depth_func=7, depth_write=1))
        sc.draw(TOPO_TRIS, verts)

        # shaded rectangles behind them, as two triangles each, 1x then 4x, early depth
        self.rects = []
        for k, (x0, y0, x1, y1) in enumerate(((4, 4, 30, 60), (30, 4, 60, 36), (30, 36, 60, 60), (10, 20, 50, 44))):
            n = [4, 6, 5, 8][k]
            sc.set_state(DrawState(shade_ext=1, attr_count=n, msaa4=k % 2, sample_pos=POS4, depth_en=1,
                                   depth_func=1, depth_write=k == 3))
            corners = [ext_vertex(rng, x, y, n, 0x800000 - 0x10000 * k)
                       for x, y in ((x0, y0), (x1, y0), (x1, y1), (x0, y1))]
            sc.draw(TOPO_TRIS, [corners[0], corners[1], corners[2], corners[0], corners[2], corners[3]])
            self.rects.append((x0, y0, x1, y1))
            if k == 1:
                # Gouraud quads in between, on the same depth test
                sc.set_state(DrawState(depth_en=1, depth_func=1, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7))
                sc.draw(TOPO_TRIS, square(20, 24, 20, 0x700000, (0.2, 0.9, 0.4, 0.5)))
        sc.end_pass()
        sc.fence(0x2102)
        self.occluded = occluded
        return sc

    def knobs(self, env):
        env.shader.min_latency, env.shader.max_latency = 4, 60
        env.shader.out_stall = 0.4

    async def scenario(self, env):
        passes = await env.run_frame(self.scene)
        info = passes[0]
        states = draw_states(info)
        sent = {}
        for q in info["quads"]:
            sent.setdefault(q["draw"], set()).add((q["x"], q["y"]))
        ext = [s for s, st in enumerate(states) if st.shade_ext]
        for s, (x0, y0, x1, y1) in zip(ext, self.rects):
            inside = {(qx, qy) for qx in range(x0, x1, 2) for qy in range(y0, y1, 2)}
            removed = inside & self.occluded
            passing = sent.get(s, set())
            if removed & passing:
                env._fail(f"draw {s}: the model sends occluded quads {sorted(removed & passing)[:4]}")
            env.log.info(f"draw {s}: {len(removed)} quads removed whole by early depth, {len(passing)} sent")
            if len(removed) < 20 or len(passing) < 20:
                env._fail(f"draw {s}: {len(removed)} quads removed and {len(passing)} sent, the case needs both")


# 3. LATE QUADS AT THE SHADING STAGE ACROSS TILES

@pyuvm.test()
class test_order_late_across_tiles(OrderTest):
    kill_rate = 40
    seed = 33

    def make_scene(self):
        rng = random.Random(2103)
        width, height = 96, 64
        sc = Scene()
        sc.begin_pass(PassLayout(width=width, height=height, clear_color=0xFF101010, clear_stencil=1))
        late = DrawState(shade_ext=1, attr_count=2, msaa4=1, sample_pos=POS4, late_z=1, depth_en=1, depth_func=1,
                         depth_write=1, stencil_en=1, stencil_zpass=3, stencil_zfail=7)
        early = DrawState(shade_ext=1, attr_count=3, msaa4=1, sample_pos=POS4, depth_en=1, depth_func=3,
                          depth_write=1, stencil_en=1, stencil_func=4, stencil_ref=1, stencil_zpass=6,
                          blend_en=1, blend_src_rgb=6, blend_dst_rgb=7)

        # late then early on the same quads, across the tile boundaries
        cross = []
        for x, y in ((32, 16), (64, 16), (32, 48), (64, 48), (48, 32)):
            cross += [(x - 10, y - 9), (x + 11, y - 7), (x + 1, y + 10)]
        for st in (late, early):
            sc.set_state(st)
            sc.draw(TOPO_TRIS, [ext_vertex(rng, x, y, st.attr_count, rng.randrange(0x300000, 0xA00000))
                                for x, y in cross])

        # each tile ends with late quads, and the next one starts with early quads on the same tile offsets
        self.region = [(8, 6), (26, 9), (12, 27), (24, 26), (6, 20), (27, 14)]
        tiles_x = width // TILE
        for t in range(tiles_x * height // TILE):
            ox, oy = TILE * (t % tiles_x), TILE * (t // tiles_x)
            for st in (early, late):
                sc.set_state(st)
                sc.draw(TOPO_TRIS, [ext_vertex(rng, ox + x + rng.uniform(-1, 1), oy + y + rng.uniform(-1, 1),
                                               st.attr_count, rng.randrange(0x300000, 0xA00000))
                                    for x, y in self.region])
        sc.end_pass()
        sc.fence(0x2103)
        return sc

    def knobs(self, env):
        env.shader.min_latency, env.shader.max_latency = 100, 200

    async def scenario(self, env):
        trace = self.trace
        first, first_open, _ = trace.mark()
        passes = await env.run_frame(self.scene)
        info = passes[0]
        late = {s for s, st in enumerate(draw_states(info)) if st.late_z}
        opens = trace.opens[first_open:]
        for k, (cycle, tile, back, sent) in enumerate(opens):
            if k == 0:
                continue
            prev = opens[k - 1][1]
            out = [j for j in range(max(back, first), sent)
                   if tile_of(trace.sent[j][1], trace.sent[j][2], 3) == prev and trace.sent[j][3] in late]
            env.log.info(f"tile {tile} opens with {len(out)} late quads of tile {prev} at the shading stage")
            if not out:
                env._fail(f"tile {tile} opened with no late quad of tile {prev} at the shading stage")


# 4. ABORTS WITH LATE QUADS IN FLIGHT

def late_pass(sc, layout, seed):
    rng = random.Random(seed)
    sc.begin_pass(layout)
    for k in range(8):
        sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=k % 2, sample_pos=POS4, late_z=k % 4 != 3,
                               depth_en=1, depth_func=1, depth_write=1, stencil_en=1, stencil_zpass=6,
                               stencil_zfail=3, blend_en=k % 3 == 0, blend_src_rgb=6, blend_dst_rgb=7))
        verts = []
        for _ in range(3):
            cx, cy = rng.uniform(8, 56), rng.uniform(8, 56)
            verts += [ext_vertex(rng, cx + rng.uniform(-22, 22), cy + rng.uniform(-22, 22), 2,
                                 rng.randrange(1 << 24)) for _ in range(3)]
        sc.draw(TOPO_TRIS, verts)
    sc.end_pass()


LATE_OUT_MIN = 8       # late quads at the shading stage
RETURN_WINDOW = 32     # cycles in which a late quad came back, so that one is behind sh_ret


@pyuvm.test()
class test_order_abort_late(OrderTest):
    kill_rate = 48
    seed = 34

    def make_scene(self):
        self.layout = PassLayout(width=64, height=64, clear_color=0xFF000000)
        self.reference = PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x20000, clear_color=0xFF000000)
        sc = Scene()
        fill_background(sc.mem, self.layout, 34)
        late_pass(sc, self.reference, 2104)
        sc.fence(0x2140)
        return sc

    def knobs(self, env):
        env.shader.min_latency = env.shader.max_latency = 100

    def late_in_flight(self, cycle, late, first):
        """Late quads out at cycle, and late quads taken back in the cycles just before it."""
        trace = self.trace
        out = [j for j in trace.out_at(cycle) if j >= first and trace.sent[j][3] in late]
        back = [j for j in range(max(first, trace.returned_before(cycle - RETURN_WINDOW)),
                                 trace.returned_before(cycle + 1)) if trace.sent[j][3] in late]
        return len(out), len(back)

    def good(self, cycle, late, first):
        out, back = self.late_in_flight(cycle, late, first)
        return out >= LATE_OUT_MIN and back > 0

    async def clean_pass(self, env, value):
        sc = self.scene
        late_pass(sc, self.layout, 2104)
        sc.fence(value)
        await env.run_frame(sc)
        size = self.layout.stride * self.layout.height
        a = env.memory.mem[self.layout.target_base:self.layout.target_base + size]
        b = env.memory.mem[self.reference.target_base:self.reference.target_base + size]
        if a != b:
            env._fail(f"pass after the abort (fence {value:#x}) differs from the reference pass")

    async def scenario(self, env):
        sc, trace = self.scene, self.trace
        offset = env.memory.cycle - env.shader.cycle

        # reference pass, and the longest stretch with late quads out and coming back
        first = trace.mark()[0]
        passes = await env.run_frame(sc)
        late = {s for s, st in enumerate(draw_states(passes[0])) if st.late_z}
        doorbell = env.doorbell - offset
        run, best = 0, (0, 0)
        for c in range(doorbell, env.shader.cycle):
            run = run + 1 if self.good(c, late, first) else 0
            best = max(best, (run, c))
        if best[0] < 16:
            env._fail(f"reference pass: late quads never stayed out for 16 cycles (longest {best[0]})")
            return
        ring = [c for c, aid, _, _ in env.memory.log["ar"] if aid == 0 and c >= env.doorbell]
        begin = ring[0] - offset + MEMORY_LATENCY if ring else doorbell
        limit = best[1] - best[0] // 2 - begin
        env.log.info(f"reference pass: late quads out for {best[0]} cycles up to {best[1] - doorbell} after the "
                     f"doorbell, TIME_LIMIT {limit}")

        # render-time limit
        env.model.abort_plan[1] = PASS_TIME_LIMIT
        late_pass(sc, self.layout, 2104)
        fence = (sc.fence_ptr, 0x2141)
        sc.fence(0x2141)
        await env.wr(REG_TIME_LIMIT, limit)
        first, _, first_irq = trace.mark()
        passes = await env.start_frame(sc)
        if await env.wait_fence_or_fail(*fence, 60_000, "time limit"):
            irq = trace.irq_rises[first_irq][0] if len(trace.irq_rises) > first_irq else None
            if irq is None:
                env._fail("irq_o never rose for the time limit")
            else:
                out, back = self.late_in_flight(irq, late, first)
                env.log.info(f"time limit: {out} late quads out, {back} taken back in the {RETURN_WINDOW} cycles "
                             f"before irq_o rose")
                if out < LATE_OUT_MIN or not back:
                    env._fail(f"time limit hit with {out} late quads out and {back} just back, the case needs "
                              f"{LATE_OUT_MIN} and one")
            await env.check_abort(passes[0], fence, PASS_TIME_LIMIT, IRQ_TIME, render=True)
        await env.wr(REG_TIME_LIMIT, 0)
        await self.clean_pass(env, 0x2142)

        # host abort
        env.model.abort_plan[3] = PASS_HOST_ABORT
        late_pass(sc, self.layout, 2104)
        fence = (sc.fence_ptr, 0x2143)
        sc.fence(0x2143)
        first = trace.mark()[0]
        passes = await env.start_frame(sc)
        for _ in range(40_000):
            await RisingEdge(env.clk)
            if self.good(env.shader.cycle, late, first):
                break
        else:
            env._fail("host abort: late quads never out and coming back")
        await env.wr(REG_CTRL, 3)
        out, back = self.late_in_flight(env.shader.cycle, late, first)
        env.log.info(f"host abort: {out} late quads out, {back} taken back in the {RETURN_WINDOW} cycles before "
                     f"the CTRL write ended")
        if out < LATE_OUT_MIN or not back:
            env._fail(f"host abort taken with {out} late quads out and {back} just back")
        if await env.wait_fence_or_fail(*fence, 60_000, "host abort"):
            await env.check_abort(passes[0], fence, PASS_HOST_ABORT, 0, render=True)
        await self.clean_pass(env, 0x2144)


# 5. ONE QUAD A PRIMITIVE, A NEW DRAW STATE EVERY DRAW

ONE_QUAD_STATES = [
    dict(msaa4=0, **DEPTH, stencil_en=1, stencil_zpass=6, stencil_zfail=3),
    dict(shade_ext=1, attr_count=1, msaa4=1, **DEPTH, stencil_en=1, stencil_func=5, stencil_ref=2,
         stencil_read_mask=0x03, stencil_zpass=3, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7),
    dict(msaa4=1, late_z=1, depth_en=1, depth_func=1, stencil_en=1, stencil_zpass=5, stencil_write_mask=0x0F,
         blend_en=1, blend_src_rgb=6, blend_dst_rgb=7, color_mask=0b0111),
    dict(shade_ext=1, attr_count=2, msaa4=0, late_z=1, depth_en=1, depth_func=7, stencil_en=1, stencil_func=1,
         stencil_ref=0x10, stencil_zpass=2, stencil_zfail=7, stencil_sfail=4),
    dict(shade_ext=1, attr_count=3, msaa4=1, **DEPTH, stencil_en=1, stencil_func=6, stencil_ref=0x40,
         stencil_zpass=7, logic_en=1, logic_op=6),
]


def one_quad_triangle(rng, qx, qy, z, **kw):
    """A triangle inside the 2x2 pixels of one quad that covers the centre of one of its corner pixels."""
    a, b, c = rng.uniform(0.05, 0.3), rng.uniform(0.05, 0.3), rng.uniform(0.05, 0.3)
    pts = [(a, b), (2 - c, a), (b, 2 - c)]
    if rng.random() < 0.5:
        pts = [(2 - x, 2 - y) for x, y in pts]
    return [Vtx(qx + x, qy + y, z=z + rng.randrange(0x1000), **kw) for x, y in pts]


@pyuvm.test()
class test_order_one_quad_prims(OrderTest):
    kill_rate = 48
    seed = 35

    def make_scene(self):
        rng = random.Random(2105)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=32, clear_color=0xFF303030, clear_stencil=0x11))
        spots = [(rng.randrange(0, 32, 2) + 32 * t, rng.randrange(0, 32, 2)) for t in range(2) for _ in range(6)]
        prev = None
        self.draws = 230
        for k in range(self.draws):
            pick = rng.choice([s for s in range(len(ONE_QUAD_STATES)) if s != prev])
            prev = pick
            st = DrawState(sample_pos=POS4, **ONE_QUAD_STATES[pick])
            sc.set_state(st)
            verts = []
            for _ in range(rng.choice((1, 1, 2))):
                qx, qy = rng.choice(spots)
                z = rng.randrange(0x200000, 0xE00000)
                if st.shade_ext:
                    n = st.attr_count
                    verts += one_quad_triangle(rng, qx, qy, z, rhw=rng.uniform(0.5, 2),
                                               attrs=tuple(rng.uniform(-2, 2) for _ in range(n)))
                else:
                    verts += one_quad_triangle(rng, qx, qy, z, attrs=color(k))
            sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x2105)
        return sc

    def knobs(self, env):
        env.shader.min_latency, env.shader.max_latency = 1, 40
        env.shader.out_stall = 0.2

    async def scenario(self, env):
        passes = await env.run_frame(self.scene)
        info = passes[0]
        pq = info["tile_pq"]
        env.log.info(f"primitives and quads per tile {pq}, {len(info['slots'])} draw slots")
        if any(p != q for p, q in pq) or len(info["slots"]) != self.draws:
            env._fail(f"the case needs one quad a primitive and a slot a draw: {pq}, {len(info['slots'])} slots")
        switches = sum(1 for a, b in zip(self.trace.sent, self.trace.sent[1:]) if a[3] != b[3])
        env.log.info(f"{len(self.trace.sent)} sh_out quads, draw slot changes between consecutive quads {switches}")


# 6. EIGHT ATTRIBUTES AT THE CENTROID

@pyuvm.test()
class test_order_centroid_eight_attrs(OrderTest):
    kill_rate = 32
    seed = 36

    def make_scene(self):
        rng = random.Random(2106)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))
        for k in range(6):
            sc.set_state(DrawState(shade_ext=1, attr_count=8, msaa4=1, sample_pos=POS4, centroid=1, late_z=k % 3 == 2,
                                   **DEPTH, blend_en=k % 2, blend_src_rgb=6, blend_dst_rgb=7))
            verts = []
            for _ in range(3):
                # long thin triangles, so that many pixels are partly covered
                cx, cy = rng.uniform(8, 56), rng.uniform(8, 56)
                dx, dy = rng.uniform(-24, 24), rng.uniform(-24, 24)
                wx, wy = rng.uniform(-3, 3), rng.uniform(-3, 3)
                verts += [ext_vertex(rng, cx - dx, cy - dy, 8, rng.randrange(1 << 24)),
                          ext_vertex(rng, cx + dx, cy + dy, 8, rng.randrange(1 << 24)),
                          ext_vertex(rng, cx + wx, cy + wy, 8, rng.randrange(1 << 24))]
            sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x2106)
        return sc

    def knobs(self, env):
        env.shader.min_latency, env.shader.max_latency = 8, 90
        env.shader.out_stall = 0.5

    async def scenario(self, env):
        passes = await env.run_frame(self.scene)
        quads = passes[0]["quads"]
        partial = sum(partial_pixels(q["cov"]) for q in quads)
        env.log.info(f"{len(quads)} sh_out quads with {partial} partly covered pixels, {env.shader.stall_cycles} "
                     f"shading stall cycles")
        if partial < 100:
            env._fail(f"only {partial} partly covered pixels at the shading stage")


# 7. BINNED TILES WITHOUT A COVERED QUAD BETWEEN DENSE TILES

@pyuvm.test()
class test_order_empty_tile_between(OrderTest):
    kill_rate = 40
    seed = 37

    def make_scene(self):
        rng = random.Random(2107)
        clip = [(32, 0, 64, 32)] + [(0, 0, 0, 0)] * 7
        sc = Scene()
        sc.begin_pass(PassLayout(width=96, height=64, clear_color=0xFF000000, clip=clip))

        # dense shaded tiles 0, 2, 3 and 5
        for k, (ox, oy) in enumerate(((0, 0), (64, 0), (0, 32), (64, 32))):
            sc.set_state(DrawState(shade_ext=1, attr_count=3, msaa4=k % 2, sample_pos=POS4, late_z=k % 2, **DEPTH))
            verts = []
            for _ in range(3):
                verts += [ext_vertex(rng, ox + rng.uniform(0, 32), oy + rng.uniform(0, 32), 3,
                                     rng.randrange(1 << 24)) for _ in range(3)]
            sc.draw(TOPO_TRIS, verts)

        # across the top row with tile 1 clipped away
        sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=1, sample_pos=POS4, clip_en=1, clip_excl=1, **DEPTH))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, 2, 4, 2, 0x400000), ext_vertex(rng, 94, 6, 2, 0x500000),
                            ext_vertex(rng, 50, 30, 2, 0x600000)])

        # slivers in tile 4 that pass between the sample rows
        sc.set_state(DrawState(shade_ext=1, attr_count=1, msaa4=1, sample_pos=POS4, **DEPTH))
        verts = []
        for row in (36, 41, 50, 58):
            y = 16 * row
            verts += [Vtx(0, 0, z=0x100000, raw_xy=(16 * 34 * 16, (y + 9) * 16)),
                      Vtx(0, 0, z=0x100000, raw_xy=(16 * 61 * 16, (y + 9) * 16)),
                      Vtx(0, 0, z=0x100000, raw_xy=(16 * 40 * 16, (y + 12) * 16), attrs=(0.5,))]
        sc.draw(TOPO_TRIS, verts)

        # more dense shading on tiles 3 and 5
        sc.set_state(DrawState(shade_ext=1, attr_count=4, msaa4=1, sample_pos=POS4, late_z=1, **DEPTH, blend_en=1,
                               blend_src_rgb=6, blend_dst_rgb=7))
        verts = []
        for ox in (0, 64):
            for _ in range(3):
                verts += [ext_vertex(rng, ox + rng.uniform(0, 32), 32 + rng.uniform(0, 32), 4,
                                     rng.randrange(1 << 24)) for _ in range(3)]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x2107)
        return sc

    def knobs(self, env):
        env.shader.min_latency, env.shader.max_latency = 60, 160
        env.shader.out_stall = 0.2

    async def scenario(self, env):
        trace = self.trace
        first, first_open, _ = trace.mark()
        passes = await env.run_frame(self.scene)
        pq = passes[0]["tile_pq"]
        env.log.info(f"primitives and quads per tile {pq}")
        for t in (1, 4):
            if pq[t][0] == 0 or pq[t][1] != 0:
                env._fail(f"tile {t} has {pq[t][0]} primitives and {pq[t][1]} quads, the case needs some and none")
        for cycle, tile, back, sent in trace.opens[first_open:]:
            if tile not in (1, 4):
                continue
            out = [j for j in range(max(back, first), sent) if tile_of(trace.sent[j][1], trace.sent[j][2], 3) < tile]
            env.log.info(f"tile {tile} opens with {len(out)} quads of earlier tiles at the shading stage")
            if not out:
                env._fail(f"tile {tile} opened with no quad of an earlier tile at the shading stage")
