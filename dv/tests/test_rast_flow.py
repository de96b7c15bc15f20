import os
import random
import sys

from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from env import RastTest  # noqa: E402
from mdr_model import Model  # noqa: E402
from phase_bound import MEMORY_LATENCY  # noqa: E402
from regs import (REG_CNT_CULL, REG_ID, REG_IRQ_ENABLE, REG_LAST_TILE, REG_PASS_COUNT, REG_RING_BASE,  # noqa: E402
                  REG_STATUS, REG_TIME_LIMIT, REG_VERSION, VERSION)
from ring import TOPO_LINES, TOPO_POINTS, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx
from stimulus import color, random_triangle

POS4 = ((8, 8), (3, 5), (13, 6), (6, 13))
SHADING_LATENCY = 16


def ext_vertex(rng, x, y, n, z=0):
    attrs = tuple(rng.uniform(-4, 4) for _ in range(n))
    return Vtx(x, y, z=z, rhw=rng.uniform(0.2, 2.0), attrs=attrs)


def shaded_scene(seed, width=96, height=96, count=30, lines=False):
    rng = random.Random(seed)
    sc = Scene()
    sc.begin_pass(PassLayout(width=width, height=height, clear_color=0xFF101010, clear_depth=0xFFFFFF))
    for k in range(count):
        kind = k % 4
        if kind == 3:
            sc.set_state(DrawState(msaa4=k % 2, sample_pos=POS4, depth_en=1, depth_func=3, depth_write=1))
            sc.draw(TOPO_TRIS, random_triangle(rng, 0, 0, width, height, 4, 30, z=rng.randrange(1 << 24),
                                               attrs=color(k)))
            continue
        n = [1, 3, 8][kind]
        sc.set_state(DrawState(shade_ext=1, attr_count=n, msaa4=(k // 4) % 2, sample_pos=POS4,
                               centroid=k % 3 == 0, late_z=k % 5 < 2, depth_en=1, depth_func=3,
                               depth_write=1, blend_en=k % 2, blend_src_rgb=6, blend_dst_rgb=7))
        cx, cy = rng.uniform(0, width), rng.uniform(0, height)
        verts = [ext_vertex(rng, cx + rng.uniform(-25, 25), cy + rng.uniform(-25, 25), n,
                            z=rng.randrange(1 << 24)) for _ in range(3)]
        sc.draw(TOPO_TRIS, verts)
    if lines:
        sc.set_state(DrawState(shade_ext=1, attr_count=2, line_mode=1, line_width=40, point_size=40))
        sc.draw(TOPO_LINES, [ext_vertex(rng, rng.uniform(0, width), rng.uniform(0, height), 2) for _ in range(6)])
        sc.set_state(DrawState(shade_ext=1, attr_count=3, msaa4=1, sample_pos=POS4))
        sc.draw(TOPO_LINES, [ext_vertex(rng, rng.uniform(0, width), rng.uniform(0, height), 3) for _ in range(6)])
        sc.set_state(DrawState(shade_ext=1, attr_count=2, point_size=40))
        sc.draw(TOPO_POINTS, [ext_vertex(rng, rng.uniform(0, width), rng.uniform(0, height), 2) for _ in range(5)])
    sc.end_pass()
    sc.fence(0x5A5A)
    return sc


@pyuvm.test()
class test_shading_nominal(RastTest):
    kill_rate = 48

    def make_scene(self):
        return shaded_scene(801)


@pyuvm.test()
class test_shading_lines_points(RastTest):
    kill_rate = 48

    def make_scene(self):
        return shaded_scene(809, count=8, lines=True)


@pyuvm.test()
class test_shading_latency_backpressure(RastTest):
    kill_rate = 64
    seed = 7

    def make_scene(self):
        return shaded_scene(802)

    def configure(self, env):
        env.shader.min_latency, env.shader.max_latency = 1, 70
        env.shader.out_stall = 0.35


@pyuvm.test()
class test_memory_backpressure(RastTest):
    seed = 11

    def make_scene(self):
        rng = random.Random(803)
        sc = Scene()
        layout = PassLayout(width=100, height=70, clear_color=0xFF000000)
        # second pass loads the first pass's image into the tiles it touches
        sc.begin_pass(layout)
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
        verts = []
        for k in range(30):
            verts += random_triangle(rng, 0, 0, 100, 70, 3, 25, attrs=color(k))
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(1)
        sc.begin_pass(PassLayout(width=100, height=70, color_load=1, clear_color=0xFFFFFFFF))
        sc.set_state(DrawState(blend_en=1, blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1, blend_dst_a=7))
        sc.draw(TOPO_TRIS, [Vtx(5, 5, attrs=(1, 1, 0, 0.5)), Vtx(30, 8, attrs=(1, 1, 0, 0.5)),
                            Vtx(8, 28, attrs=(1, 1, 0, 0.5)), Vtx(70, 40, attrs=(0, 1, 1, 0.25)),
                            Vtx(99, 45, attrs=(0, 1, 1, 0.25)), Vtx(80, 69, attrs=(0, 1, 1, 0.25))])
        sc.end_pass()
        sc.fence(2)
        return sc

    def configure(self, env):
        env.memory.reorder = True
        env.memory.extra_latency = 60
        env.memory.ar_stall = env.memory.aw_stall = env.memory.w_stall = 0.3


class StallProbe:
    """Stall edges of the memory and the shading stage and the shading backlog, each numbered by the clock
    edge it belongs to and counted from the m_axi, sh_out and sh_ret signals between rising edges.

    A memory stall edge holds off an AR, AW or W handshake, or has no read beat while a burst accepted
    MEMORY_LATENCY + 1 or more edges before is still due. A shading stall edge holds off sh_out, or has no
    quad on sh_ret while the oldest quad not yet returned was accepted SHADING_LATENCY + 1 or more edges
    before. The backlog counts the quads a nominal stage, returning each SHADING_LATENCY edges after it was
    accepted on the next edge with sh_ret_ready, would have returned and the stage has not.
    """

    def __init__(self, env):
        self.env = env
        self.memory, self.shading, self.backlog = [], [], {}
        self.epoch = self.start = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut, bound = self.env.dut, self.env.bound
        reads = []          # [id, edge] of every read burst without its last beat
        writes = deque()    # beats still to come of every accepted write address
        quads = deque()     # accept edges of the quads not yet returned
        nominal = deque()   # accept edges of the quads a nominal stage has not yet returned
        returned = nominal_returned = 0

        # Signals are read at the falling edge, half a period before the edge that samples them.
        await FallingEdge(self.env.clk)
        self.epoch, self.start = bound.epoch, bound.cycle
        edge = self.start
        while True:
            edge += 1
            ar = (sig_int(dut.m_axi_arvalid), sig_int(dut.m_axi_arready))
            aw = (sig_int(dut.m_axi_awvalid), sig_int(dut.m_axi_awready))
            w = (sig_int(dut.m_axi_wvalid), sig_int(dut.m_axi_wready))
            r = (sig_int(dut.m_axi_rvalid), sig_int(dut.m_axi_rready, 1))
            out = (sig_int(dut.sh_out_valid), sig_int(dut.sh_out_ready))
            ret = (sig_int(dut.sh_ret_valid), sig_int(dut.sh_ret_ready))

            # stall edges
            held = (ar[0] and not ar[1]) or (aw[0] and not aw[1])
            held = held or (w[0] and not w[1] and (writes or (aw[0] and aw[1])))
            late = not r[0] and any(accepted <= edge - MEMORY_LATENCY - 1 for _, accepted in reads)
            if held or late:
                self.memory.append(edge)
            if (out[0] and not out[1]) or (not ret[0] and quads and quads[0] <= edge - SHADING_LATENCY - 1):
                self.shading.append(edge)

            # handshakes
            if ar[0] and ar[1]:
                reads.append((sig_int(dut.m_axi_arid), edge))
            if r[0] and r[1] and sig_int(dut.m_axi_rlast):
                rid = sig_int(dut.m_axi_rid)
                done = [b for b in reads if b[0] == rid]
                if done:
                    reads.remove(done[0])
            if aw[0] and aw[1]:
                writes.append(sig_int(dut.m_axi_awlen) + 1)
            if w[0] and w[1] and writes:
                writes[0] -= 1
                if writes[0] == 0 or sig_int(dut.m_axi_wlast):
                    writes.popleft()
            if ret[0] and ret[1]:
                quads.popleft()
                returned += 1
            if nominal and nominal[0] + SHADING_LATENCY < edge and ret[1]:
                nominal.popleft()
                nominal_returned += 1
            if out[0] and out[1]:
                quads.append(edge)
                nominal.append(edge)
            self.backlog[edge] = max(0, nominal_returned - returned)
            await FallingEdge(self.env.clk)

    @staticmethod
    def _count(edges, start, end):
        return sum(1 for e in edges if start < e <= end)

    async def check(self):
        """Fails where the tile-bound monitor's stall edges or its credit of a window, gap or render phase
        differ from the counts here, or where the run had no memory or shading stall inside a window."""
        env, bound = self.env, self.env.bound
        await FallingEdge(env.clk)
        self.task.cancel()
        if self.start is None or bound.epoch != self.epoch:
            env._fail("stall probe: not started, or a reset fell inside its span")
            return
        bound.finish()
        first, last = self.start, bound.cycle
        for name, mine, theirs in (("memory", self.memory, bound.memory_stall_edges),
                                   ("shading", self.shading, bound.shading_stall_edges)):
            want = [e for e in mine if first < e <= last]
            got = [e for e in theirs if first < e <= last]
            if got != want:
                wrong = next((f"{g} against {w}" for g, w in zip(got, want) if g != w),
                             f"{len(got)} against {len(want)} edges")
                env._fail(f"stall probe: the monitor's {name} stall edges differ from the ports, first {wrong}")
            else:
                env.log.info(f"stall probe: {len(want)} {name} stall edges, as stamped by the monitor")

        windows = [w for w in bound.windows if w["epoch"] == self.epoch and w["open"] > first]
        gaps = [g for g in bound.gap_credits if g[0][0] == self.epoch and g[2] > first]
        phases = [r for r in bound.phase_credits if r[0][0] == self.epoch and r[1] > first]
        wrong = []
        for w in windows:
            memory = self._count(self.memory, w["open"], w["close"])
            shading = self._count(self.shading, w["open"], w["close"]) + self.backlog.get(w["open"], 0)
            if (w["memory"], w["shading"]) != (memory, shading):
                wrong.append(f"window of tile {w['tile']} pass {w['pass_index']} ({w['open']}..{w['close']}): "
                             f"memory {w['memory']}, shading {w['shading']}, counted {memory} and {shading}")
        for key, tile, base, start, stall in gaps:
            counted = self._count(self.memory, base, start)
            if stall != counted:
                wrong.append(f"gap before tile {tile} pass {key[1]} ({base}..{start}): memory {stall}, "
                             f"counted {counted}")
        for key, start, end, stall in phases:
            counted = self._count(self.memory, start, end)
            if stall != counted:
                wrong.append(f"render phase of pass {key[1]} ({start}..{end}): memory {stall}, counted {counted}")
        for text in wrong[:6]:
            env._fail(f"stall probe: {text}")
        if not windows or not gaps or not phases:
            env._fail(f"stall probe: {len(windows)} windows, {len(gaps)} gaps and {len(phases)} render phases "
                      f"checked, the case needs each")
        if not any(w["memory"] for w in windows) or not any(w["shading"] for w in windows) \
                or not any(g[4] for g in gaps):
            env._fail("stall probe: no window with both kinds of stall or no gap with a memory stall, the credit "
                      "was not exercised")
        env.log.info(f"stall probe: {len(windows)} windows, {len(gaps)} gaps and {len(phases)} render phases, "
                     f"{len(wrong)} credited otherwise than counted")


@pyuvm.test()
class test_stall_credit(RastTest):
    # Memory and shading-stage backpressure together, with every stall credit of the tile-bound monitor
    # checked against the stall edges counted at the ports.
    kill_rate = 32
    seed = 13
    max_cycles = 400_000

    def make_scene(self):
        rng = random.Random(811)
        sc = Scene()
        layout = PassLayout(width=96, height=96, clear_color=0xFF101010, clear_depth=0xFFFFFF)
        sc.begin_pass(layout)
        for k in range(24):
            n = 1 + k % 3
            sc.set_state(DrawState(shade_ext=1, attr_count=n, msaa4=k % 2, sample_pos=POS4, depth_en=1,
                                   depth_func=3, depth_write=1))
            cx, cy = rng.uniform(0, 96), rng.uniform(0, 96)
            sc.draw(TOPO_TRIS, [ext_vertex(rng, cx + rng.uniform(-30, 30), cy + rng.uniform(-30, 30), n,
                                           z=rng.randrange(1 << 24)) for _ in range(3)])
        sc.end_pass()
        sc.fence(1)
        sc.begin_pass(PassLayout(width=96, height=96, color_load=1, clear_color=0xFFFFFFFF))
        sc.set_state(DrawState(shade_ext=1, attr_count=2, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7,
                               blend_src_a=1, blend_dst_a=7))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, rng.uniform(0, 96), rng.uniform(0, 96), 2) for _ in range(18)])
        sc.end_pass()
        sc.fence(2)
        return sc

    def configure(self, env):
        env.memory.reorder = True
        env.memory.extra_latency = 60
        env.memory.ar_stall = env.memory.aw_stall = env.memory.w_stall = 0.3
        env.shader.min_latency, env.shader.max_latency = 1, 70
        env.shader.out_stall = 0.35

    async def scenario(self, env):
        probe = StallProbe(env)
        await env.run_frame(self.scene, max_cycles=self.max_cycles)
        await probe.check()


@pyuvm.test()
class test_msaa_mix_depth_stencil(RastTest):
    def make_scene(self):
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000, clear_depth=0xFFFFFF, clear_stencil=3))
        # 4x layer writes depth and replaces stencil
        sc.set_state(DrawState(msaa4=1, sample_pos=((8, 8), (1, 3), (14, 6), (5, 15)), depth_en=1, depth_func=7,
                               depth_write=1, stencil_en=1, stencil_func=7, stencil_zpass=2, stencil_ref=0x5A))
        sc.draw(TOPO_TRIS, [Vtx(3, 3, z=0x100000, attrs=(1, 0, 0, 1)), Vtx(60, 10, z=0xF00000, attrs=(1, 0, 0, 1)),
                            Vtx(10, 60, z=0x800000, attrs=(1, 0, 0, 1))])
        # 1x layer tests against it per stored sample, and increments stencil where depth fails
        sc.set_state(DrawState(msaa4=0, sample_pos=((8, 8),) * 4, depth_en=1, depth_func=1, depth_write=1,
                               stencil_en=1, stencil_func=5, stencil_ref=0x77, stencil_read_mask=0xF0,
                               stencil_zfail=3, stencil_zpass=6, stencil_sfail=5, stencil_write_mask=0x3F))
        sc.draw(TOPO_TRIS, [Vtx(62, 2, z=0x700000, attrs=(0, 1, 0, 1)), Vtx(62, 62, z=0x700000, attrs=(0, 1, 0, 1)),
                            Vtx(2, 40, z=0x300000, attrs=(0, 1, 0, 1))])
        # 4x late layer reads the stencil that both wrote
        sc.set_state(DrawState(msaa4=1, sample_pos=((8, 8), (2, 2), (14, 2), (8, 14)), late_z=1, stencil_en=1,
                               stencil_func=2, stencil_ref=0x5B, stencil_read_mask=0xFF, stencil_zpass=4,
                               blend_en=1, blend_src_rgb=1, blend_dst_rgb=1))
        sc.draw(TOPO_TRIS, [Vtx(0, 0, attrs=(0, 0, 1, 1)), Vtx(64, 0, attrs=(0, 0, 1, 1)),
                            Vtx(0, 64, attrs=(0, 0, 1, 1)),
                            Vtx(64, 0, attrs=(0, 0, 0.5, 1)), Vtx(64, 64, attrs=(0, 0, 0.5, 1)),
                            Vtx(0, 64, attrs=(0, 0, 0.5, 1))])
        # 1x equal test after the stencil updates, with logic op and a channel mask
        sc.set_state(DrawState(msaa4=0, depth_en=1, depth_func=2, stencil_en=1, stencil_func=4, stencil_ref=0x40,
                               logic_en=1, logic_op=6, color_mask=0b1011))
        sc.draw(TOPO_TRIS, [Vtx(0, 0, z=0x700000, attrs=(1, 1, 1, 1)), Vtx(64, 0, z=0x700000, attrs=(1, 1, 1, 1)),
                            Vtx(64, 64, z=0x700000, attrs=(1, 1, 1, 1))])
        sc.end_pass()
        sc.fence(3)
        return sc


@pyuvm.test()
class test_reset_mid_traffic(RastTest):
    kill_rate = 32

    def make_scene(self):
        return shaded_scene(804, 64, 64, 16)

    async def scenario(self, env):
        dut = env.dut
        sc = self.scene
        await env.start_frame(sc)
        await ClockCycles(env.clk, 1500)

        # reset while the pass is running, checking that every valid and ready output falls
        env.rst.value = 0
        await ClockCycles(env.clk, 2)
        outputs = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                   "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
                   "sh_out_valid", "sh_ret_ready"]
        for _ in range(6):
            await RisingEdge(env.clk)
            high = [n for n in outputs if sig_int(getattr(dut, n))]
            if high:
                env._fail(f"outputs high in reset: {high}")
                break

        # release reset with a read already waiting, so it is taken in the first cycle the block is out of reset
        read = cocotb.start_soon(env.lite.read_dword(REG_ID))
        env.rst.value = 1
        waited = 0
        first_valid = None
        while True:
            await RisingEdge(env.clk)
            waited += 1
            if first_valid is None and sig_int(dut.s_axil_arvalid):
                first_valid = waited
            if sig_int(dut.s_axil_arvalid) and sig_int(dut.s_axil_arready):
                break
            if waited > 12:
                env._fail("AXI4-Lite read not accepted within 12 cycles of reset release")
                break
        value = await read
        dut._log.info(f"first AXI4-Lite read presented at edge {first_valid} and accepted at edge {waited} after "
                      f"rst_ni rose, data {value:#x}")
        if waited > max(3, first_valid or 0) + 2:
            env._fail(f"first AXI4-Lite read accepted at edge {waited}, presented at edge {first_valid}")
        if value != 0x4D445231:
            env._fail(f"ID read after reset gave {value:#x}")
        if await env.lite.read_dword(REG_VERSION) != VERSION:
            env._fail("VERSION wrong after reset")

        # a correct frame after the reset
        env.model = Model(env.memory.mem, env.shade_seed, env.kill_rate)
        env.wptr = 0
        env.started = False
        env.quads.passes = []
        env.quads.last = None
        env.quads.seen = {}
        env.bound.passes = []
        env.bound.results = []
        env.bound.reset_state()
        await env.run_frame(sc)


@pyuvm.test()
class test_two_frames_state_survives(RastTest):
    # draw state survives passes; fences outside a pass report the last pass
    def make_scene(self):
        rng = random.Random(805)
        sc = Scene()
        sc.fence(0x1111)
        sc.begin_pass(PassLayout(width=64, height=48, clear_color=0xFF00FF00))
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
        verts = []
        for k in range(10):
            verts += random_triangle(rng, 0, 0, 64, 48, 3, 20, attrs=color(k))
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x1112)
        self.verts = verts
        return sc

    async def scenario(self, env):
        sc = self.scene
        verts = self.verts
        await env.run_frame(sc)
        sc.begin_pass(PassLayout(width=64, height=48, target_base=0x340000, clear_color=0xFF0000FF))
        sc.draw(TOPO_TRIS, verts[:12])
        sc.end_pass()
        sc.nop()
        sc.fence(0x2222)
        sc.fence(0x3333)
        await env.run_frame(sc)


@pyuvm.test()
class test_dense_msaa_blend(RastTest):
    def make_scene(self):
        rng = random.Random(806)
        sc = Scene()
        sc.begin_pass(PassLayout(width=128, height=128, clear_color=0xFF000000, clear_depth=0xFFFFFF))
        sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1,
                               depth_write=1, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1,
                               blend_dst_a=7))
        verts = []
        for k in range(120):
            cx, cy = rng.uniform(0, 128), rng.uniform(0, 128)
            verts += [ext_vertex(rng, cx + rng.uniform(-20, 20), cy + rng.uniform(-20, 20), 2,
                                 z=rng.randrange(1 << 24)) for _ in range(3)]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0xD0)
        return sc


@pyuvm.test()
class test_setup_rate(RastTest):
    def make_scene(self):
        # many small triangles of one tile each, Gouraud bypass with constant color
        rng = random.Random(807)
        sc = Scene()
        sc.begin_pass(PassLayout(width=128, height=128, clear_color=0xFF000000))
        sc.set_state(DrawState())
        verts = []
        for k in range(256):
            tx, ty = k % 4, (k // 4) % 4
            x, y = 32 * tx + rng.uniform(4, 26), 32 * ty + rng.uniform(4, 26)
            c = color(k)
            verts += [Vtx(x, y, attrs=c), Vtx(x + 3, y + 0.5, attrs=c), Vtx(x + 1, y + 3, attrs=c)]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0xE0)
        return sc


# RENDER-TIME BOUND OF LONG RECORDS AND EMPTY BLOCKS

class WindowFigureTest(RastTest):
    """Runs the scene and logs its worst tile window against the plain and the stated bound. Where a test sets
    primitives, tile 0 must hold that many and no quad, each with at least min_beats record beats and exactly
    empty_blocks blocks, none of them with a covered sample."""

    primitives = None
    min_beats = 0
    empty_blocks = None

    async def scenario(self, env):
        await env.run_frame(self.scene, max_cycles=self.max_cycles)
        info = env.model.passes[0]
        (p, q), costs = info["tile_pq"][0], info["tile_costs"][0]
        if self.primitives is not None:
            shapes = sorted(set(costs))
            beats_ok = all(beats >= self.min_beats for beats, _, _ in costs)
            blocks_ok = all(blocks == empty == self.empty_blocks for _, blocks, empty in costs)
            if (p, q) != (self.primitives, 0) or not beats_ok or not blocks_ok:
                env._fail(f"tile 0 has p {p} q {q} and (record beats, blocks, empty blocks) {shapes}, the case "
                          f"needs p {self.primitives}, q 0, {self.min_beats} beats or more and "
                          f"{self.empty_blocks} empty blocks")
        env.bound.finish()
        w, over = env.bound.worst_over_plain()
        if w is None:
            env._fail("no tile window measured")
            return
        stall = w["memory"] + w["shading"]
        side = f"{over} cycles over" if over > 0 else f"{-over} cycles within"
        env.figure("worst_window", w["close"] - w["open"], "cycles", w["stated"] + stall,
                   f"tile {w['tile']}, p {w['p']} q {w['q']}, plain bound {w['plain'] + stall} ({side} it), stated "
                   f"bound {w['stated'] + stall}")


def sliver_scene(count, attr_count, points=False):
    """One 32x32 tile of externally shaded triangles 0.2 pixel wide, or points of size 1, between pixel
    centres, each inside one 8x8 block."""
    rng = random.Random(812 + attr_count)
    sc = Scene()
    sc.begin_pass(PassLayout(width=32, height=32, clear_color=0xFF101010))
    sc.set_state(DrawState(shade_ext=1, attr_count=attr_count, point_size=1))
    verts = []
    for k in range(count):
        x, y = rng.randrange(32) + 0.6, 8 * rng.randrange(4) + rng.uniform(1, 3)
        if points:
            pts = [(x + 0.15, y + 0.15)]
        else:
            pts = [(x, y), (x + 0.2, y), (x, y + rng.uniform(1, 4))]
        verts += [Vtx(px, py, attrs=tuple(rng.uniform(-4, 4) for _ in range(attr_count))) for px, py in pts]
    sc.draw(TOPO_POINTS if points else TOPO_TRIS, verts)
    sc.end_pass()
    sc.fence(0xF1)
    return sc


@pyuvm.test()
class test_attr_eight_small(WindowFigureTest):
    def make_scene(self):
        # small triangles with eight attributes, records of 10 beats
        rng = random.Random(808)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64))
        sc.set_state(DrawState(shade_ext=1, attr_count=8))
        verts = []
        for k in range(40):
            x, y = rng.uniform(2, 60), rng.uniform(2, 60)
            verts += [ext_vertex(rng, x, y, 8), ext_vertex(rng, x + 2, y, 8), ext_vertex(rng, x, y + 2, 8)]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0xF0)
        return sc


@pyuvm.test()
class test_bound_slivers_four_attrs(WindowFigureTest):
    primitives, min_beats, empty_blocks = 300, 7, 1

    def make_scene(self):
        return sliver_scene(300, 4)


@pyuvm.test()
class test_bound_points_four_attrs(WindowFigureTest):
    primitives, min_beats, empty_blocks = 300, 7, 1

    def make_scene(self):
        return sliver_scene(300, 4, points=True)


@pyuvm.test()
class test_bound_slivers_three_attrs(WindowFigureTest):
    primitives, min_beats, empty_blocks = 300, 6, 1

    def make_scene(self):
        return sliver_scene(300, 3)


@pyuvm.test()
class test_bound_diagonal_blocks(WindowFigureTest):
    # slivers along the tile's diagonal between y - x = 1 and 15 subpixels, over seven blocks and no sample
    primitives, min_beats, empty_blocks = 100, 3, 7

    def make_scene(self):
        rng = random.Random(813)
        sc = Scene()
        sc.begin_pass(PassLayout(width=32, height=32, clear_color=0xFF101010))
        sc.set_state(DrawState())
        verts = []
        for k in range(100):
            low, high = rng.randint(1, 6), rng.randint(10, 15)
            verts += [Vtx(0, 0, raw_xy=(16 * x, 16 * y), attrs=color(k))
                      for x, y in ((0, low), (512, 512 + low), (0, high))]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0xF2)
        return sc


@pyuvm.test()
class test_registers(RastTest):
    async def scenario(self, env):
        dut = env.dut
        lite = env.lite
        expect = {REG_ID: 0x4D445231, REG_VERSION: VERSION, REG_STATUS: 0x1, REG_PASS_COUNT: 0, REG_LAST_TILE: 0}
        for reg, want in expect.items():
            got = await lite.read_dword(reg)
            if got != want:
                env._fail(f"register {reg:#x} reads {got:#x} after reset, expected {want:#x}")

        # RW fields, reserved bits and byte strobes
        for reg, value, want in ((REG_RING_BASE, 0x12345678, 0x12345670), (REG_IRQ_ENABLE, 0xFFFFFFFF, 0x7F),
                                 (REG_TIME_LIMIT, 0x11223344, 0x11223344), (REG_CNT_CULL, 77, 77)):
            await lite.write_dword(reg, value)
            got = await lite.read_dword(reg)
            if got != want:
                env._fail(f"register {reg:#x} reads {got:#x} after writing {value:#x}, expected {want:#x}")
        await lite.write(REG_TIME_LIMIT + 1, b"\xAA")
        got = await lite.read_dword(REG_TIME_LIMIT)
        if got != 0x1122AA44:
            env._fail(f"byte write gave TIME_LIMIT {got:#x}, expected 0x1122aa44")

        # unmapped addresses answer SLVERR, read-only registers keep their value
        resp = await lite.read(0x800, 4)
        if int(resp.resp) != 2:
            env._fail(f"read of an unmapped address answered {resp.resp}, expected SLVERR")
        resp = await lite.write(0x804, b"\x01\x00\x00\x00")
        if int(resp.resp) != 2:
            env._fail(f"write to an unmapped address answered {resp.resp}, expected SLVERR")
        await lite.write_dword(REG_ID, 0)
        if await lite.read_dword(REG_ID) != 0x4D445231:
            env._fail("ID changed by a write")
        if sig_int(dut.irq_o):
            env._fail("irq_o set with no event")
