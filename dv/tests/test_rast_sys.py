import os
import random
import struct
import sys

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from mdr_model import Model, unorm8  # noqa: E402
from regs import (REG_CTRL, REG_ERR_ADDR, REG_ERR_INFO, REG_ID, REG_IRQ_STATUS, REG_POOL_EXT_ARM,  # noqa: E402
                  REG_POOL_EXT_BASE, REG_POOL_EXT_END, REG_RING_RPTR, REG_TIME_LIMIT)
from ring import (FENCE_BASE, POOL_BASE, RING_BASE, TARGET_BASE, TOPO_LINES, TOPO_POINTS, TOPO_TRI_STRIP,  # noqa: E402
                  TOPO_TRIS, DrawState, PassLayout, Scene, Vtx)
from stimulus import color, random_triangle  # noqa: E402
from sys_env import (IRQ_BUS, IRQ_CMD, IRQ_POOL, IRQ_TIME, PASS_BUS_ERROR, PASS_CMD_ERROR,  # noqa: E402
                     PASS_HOST_ABORT, PASS_RING_ERROR, PASS_TIME_LIMIT, ST_POOL_STALL, ST_RING_HALT, SysTest,
                     command_offset, fill_background)

POS4 = ((8, 8), (3, 5), (13, 6), (6, 13))
EXT_BASE, EXT_END = 0x200000, 0x240000


def ext_vertex(rng, x, y, n, z=0):
    return Vtx(x, y, z=z, rhw=rng.uniform(0.2, 2.0), attrs=tuple(rng.uniform(-4, 4) for _ in range(n)))


def ext_tris(rng, count, width, height, n, size=20):
    verts = []
    for _ in range(count):
        cx, cy = rng.uniform(0, width), rng.uniform(0, height)
        verts += [ext_vertex(rng, cx + rng.uniform(-size, size), cy + rng.uniform(-size, size), n,
                             z=rng.randrange(1 << 24)) for _ in range(3)]
    return verts


def gouraud_tris(rng, count, width, height, size=12, z=True):
    verts = []
    for _ in range(count):
        verts += random_triangle(rng, 2, 2, width - 2, height - 2, 2, size,
                                 z=rng.randrange(1 << 24) if z else 0, attrs=color(rng.randrange(1 << 16)))
    for k in range(0, len(verts), 6):
        verts[k].attrs = color(k + 1)          # every other triangle with varying color
    return verts


def mixed_state(k, **kw):
    return DrawState(shade_ext=k % 3 != 0, attr_count=[0, 3, 8, 4, 1][k % 5] if k % 3 else 4, msaa4=k % 2,
                     sample_pos=POS4, late_z=k % 4 == 1, depth_en=1, depth_func=3, depth_write=1,
                     blend_en=k % 2, blend_src_rgb=6, blend_dst_rgb=7, **kw)


def pool_scene(seed, layout, count=160):
    rng = random.Random(seed)
    sc = Scene()
    fill_background(sc.mem, layout, seed)
    sc.begin_pass(layout)
    sc.set_state(DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1, depth_write=1))
    sc.draw(TOPO_TRIS, gouraud_tris(rng, count, layout.width, layout.height))
    sc.end_pass()
    return sc


async def finish_frame(env, scene, max_cycles=300_000):
    addr, value = scene.fences[-1]
    if await env.wait_fence_or_fail(addr, value, max_cycles, "frame"):
        env.frames.append((env.doorbell, env.memory.cycle, []))
        await env.check_frame()


# 1. PAGE CROSSING

@pyuvm.test()
class test_sys_page_crossing(SysTest):
    # odd width and a 448-byte stride put tile rows and records across 4 KB pages
    kill_rate = 32
    seed = 1

    def make_scene(self):
        rng = random.Random(1001)
        layout = PassLayout(width=100, height=72, stride=448, clear_color=0xFF302010)
        sc = Scene()
        sc.begin_pass(layout)
        for k in range(10):
            sc.set_state(mixed_state(k))
            n = sc.state.attr_count if sc.state.shade_ext else 4
            verts = ext_tris(rng, 30, 100, 72, n, 10) if sc.state.shade_ext else gouraud_tris(rng, 30, 100, 72, 10)
            sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x1001)
        return sc

    async def scenario(self, env):
        sc = self.scene
        passes = await env.run_frame(sc)
        records = len(passes[0]["records"])
        env.log.info(f"{records} records, {sum(len(b) for b in passes[0]['bins'])} bin entries")
        if records < 250:
            env._fail(f"only {records} records in the pass")
        env.check_bins(passes[0])


# 2, 3. POOL EXHAUSTION

async def pool_stall(env, sc):
    """Rings the doorbell and waits for the binner to stall on the pool."""
    await env.start_frame(sc)
    status = await env.wait_status(ST_POOL_STALL, ST_POOL_STALL, 60_000)
    if status is None:
        env._fail("POOL_STALL never set with a 4 KB pool")
        return False
    irq = await env.rd(REG_IRQ_STATUS)
    if not irq & IRQ_POOL or not sig_int(env.dut.irq_o):
        env._fail(f"pool stall without the pool interrupt: IRQ_STATUS {irq:#x} irq_o {sig_int(env.dut.irq_o)}")
    env.log.info(f"pool stall seen {env.memory.cycle - env.doorbell} cycles after the doorbell, STATUS {status:#x}")
    return True


@pyuvm.test()
class test_sys_pool_extend(SysTest):
    seed = 2

    def make_scene(self):
        layout = PassLayout(width=96, height=96, pool_end=POOL_BASE + 0x1000, clear_color=0xFF000000)
        sc = pool_scene(1002, layout)
        sc.fence(0x2001)
        return sc

    async def scenario(self, env):
        sc = self.scene
        env.model.scratch.append((EXT_BASE, EXT_END))
        if await pool_stall(env, sc):
            await env.wr(REG_POOL_EXT_BASE, EXT_BASE)
            await env.wr(REG_POOL_EXT_END, EXT_END)
            await env.wr(REG_POOL_EXT_ARM, 1)
            await env.wr(REG_IRQ_STATUS, IRQ_POOL)
            if await env.wait_status(ST_POOL_STALL, 0, 200) is None:
                env._fail("POOL_STALL still set after POOL_EXT_ARM")
            await finish_frame(env, sc)
            env.check_bins(env.model.passes[0])
            ext = sum(1 for _, wid, a in env.beats if wid == 0 and EXT_BASE <= a < EXT_END)
            env.log.info(f"{ext} binner beats written to the extension region")
            if not ext:
                env._fail("nothing allocated in the pool extension")


@pyuvm.test()
class test_sys_pool_abort(SysTest):
    seed = 3

    def make_scene(self):
        layout = PassLayout(width=96, height=96, pool_end=POOL_BASE + 0x1000, clear_color=0xFF000000)
        sc = pool_scene(1003, layout)
        self.fence = (sc.fence_ptr, 0x3001)
        sc.fence(0x3001)
        return sc

    async def scenario(self, env):
        sc, fence = self.scene, self.fence
        env.model.abort_plan[0] = PASS_HOST_ABORT
        if await pool_stall(env, sc):
            await env.wr(REG_CTRL, 3)
            if await env.wait_fence_or_fail(*fence, 20_000, "abort"):
                await env.check_abort(env.model.passes[0], fence, PASS_HOST_ABORT, IRQ_POOL, render=False)

        # the same primitives over the same target with a pool that holds them
        rng = random.Random(1003)
        sc.begin_pass(PassLayout(width=96, height=96, clear_color=0xFF000000))
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1, depth_write=1))
        sc.draw(TOPO_TRIS, gouraud_tris(rng, 160, 96, 96))
        sc.end_pass()
        sc.fence(0x3002)
        await env.run_frame(sc)


@pyuvm.test()
class test_sys_pool_abort_and_arm(SysTest):
    # ABORT and POOL_EXT_ARM back to back: the abort must win
    seed = 4

    def make_scene(self):
        layout = PassLayout(width=96, height=96, pool_end=POOL_BASE + 0x1000, clear_color=0xFF000000)
        sc = pool_scene(1004, layout)
        self.fence = (sc.fence_ptr, 0x4001)
        sc.fence(0x4001)
        return sc

    async def scenario(self, env):
        dut = env.dut
        sc, fence = self.scene, self.fence
        env.model.abort_plan[0] = PASS_HOST_ABORT
        env.model.scratch.append((EXT_BASE, EXT_END))
        if await pool_stall(env, sc):
            await env.wr(REG_POOL_EXT_BASE, EXT_BASE)
            await env.wr(REG_POOL_EXT_END, EXT_END)
            abort = cocotb.start_soon(env.wr(REG_CTRL, 3))
            arm = cocotb.start_soon(env.wr(REG_POOL_EXT_ARM, 1))
            aw_cycles = []
            for _ in range(40):
                await RisingEdge(env.clk)
                if sig_int(dut.s_axil_awvalid) and sig_int(dut.s_axil_awready):
                    aw_cycles.append(env.memory.cycle)
            await abort
            await arm
            env.log.info(f"ABORT and POOL_EXT_ARM addresses taken at cycles {aw_cycles}")
            if await env.wait_fence_or_fail(*fence, 20_000, "abort with arm"):
                await env.check_abort(env.model.passes[0], fence, PASS_HOST_ABORT, IRQ_POOL, render=False)
            ext = sum(1 for _, wid, a in env.beats if wid == 0 and EXT_BASE <= a < EXT_END)
            if ext:
                env._fail(f"{ext} binner beats written to the extension region after the abort")
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF0000FF))
        sc.set_state(DrawState())
        sc.draw(TOPO_TRIS, gouraud_tris(random.Random(14), 20, 64, 64))
        sc.end_pass()
        sc.fence(0x4002)
        await env.run_frame(sc)


# 4. RENDER-TIME LIMIT

def shaded_pass(sc, rng_seed, layout, count=36):
    rng = random.Random(rng_seed)
    sc.begin_pass(layout)
    for k in range(count // 6):
        sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=k % 2, sample_pos=POS4, late_z=k % 2 == 0,
                               depth_en=1, depth_func=3, depth_write=1, blend_en=k % 3 == 0, blend_src_rgb=6,
                               blend_dst_rgb=7))
        sc.draw(TOPO_TRIS, ext_tris(rng, 6, layout.width, layout.height, 2, 24))
    sc.end_pass()


@pyuvm.test()
class test_sys_time_limit(SysTest):
    kill_rate = 40
    seed = 5

    def make_scene(self):
        width = height = 96
        calib = PassLayout(width=width, height=height, target_base=TARGET_BASE + 0x40000, clear_color=0xFF000000)
        layout = PassLayout(width=width, height=height, clear_color=0xFF000000)
        sc = Scene()
        fill_background(sc.mem, layout, 5)
        shaded_pass(sc, 1005, calib)
        sc.fence(0x5001)
        self.layout = layout
        return sc

    def configure(self, env):
        env.shader.min_latency, env.shader.max_latency = 8, 60

    async def scenario(self, env):
        sc = self.scene
        layout = self.layout

        # timing of the same pass without a limit
        await env.run_frame(sc)
        offset = env.memory.cycle - env.bound.cycle
        windows = [r for r in env.bound.results if r[0] == 0]
        first_open = min(r[7] for r in windows) + offset
        last_close = max(r[7] + r[2] for r in windows) + offset
        start = env.doorbell
        limit = first_open - start + (last_close - first_open) * 2 // 5
        env.log.info(f"calibration: render from {first_open - start} to {last_close - start} cycles after the "
                     f"doorbell, TIME_LIMIT {limit}")

        # the limit ends the pass in the middle of rendering
        env.model.abort_plan[1] = PASS_TIME_LIMIT
        shaded_pass(sc, 1005, layout)
        fence = (sc.fence_ptr, 0x5002)
        sc.fence(0x5002)
        await env.wr(REG_TIME_LIMIT, limit)
        passes = await env.start_frame(sc)
        if await env.wait_fence_or_fail(*fence, 100_000, "time limit"):
            await env.check_abort(passes[0], fence, PASS_TIME_LIMIT, IRQ_TIME, render=True)
            stored = env.stored_tiles(passes[0], env.doorbell)
            if len(stored) in (0, len(passes[0]["tile_pq"])):
                env._fail(f"time limit {limit} stored {len(stored)} tiles, expected part of the target")

        # the same pass again with no limit
        await env.wr(REG_TIME_LIMIT, 0)
        shaded_pass(sc, 1005, layout)
        sc.fence(0x5003)
        await env.run_frame(sc)


# 5. BUS ERRORS

class BusErrorTest(SysTest):
    """SLVERR on one chosen read aborts the pass, and the next frame renders correctly."""

    kill_rate = 32
    cause_client = 0
    render = False

    def fault(self, env):
        raise NotImplementedError

    def make_scene(self):
        self.layout = PassLayout(width=96, height=64, clear_color=0xFF101030)
        sc = Scene()
        fill_background(sc.mem, self.layout, self.seed)
        shaded_pass(sc, self.seed, self.layout, 30)
        self.fence = (sc.fence_ptr, 0x6001)
        sc.fence(0x6001)
        return sc

    async def scenario(self, env):
        sc, fence, cause_client = self.scene, self.fence, self.cause_client
        env.model.abort_plan[0] = PASS_BUS_ERROR
        env.memory.read_faults.append(self.fault(env))
        passes = await env.start_frame(sc)
        if await env.wait_fence_or_fail(*fence, 100_000, "bus error"):
            await env.check_abort(passes[0], fence, PASS_BUS_ERROR, IRQ_BUS, render=self.render)
            hit = env.memory.faults_hit
            err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
            env.log.info(f"faults answered {hit}; ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}")
            if not hit:
                env._fail("the chosen read was never issued")
            elif err_addr != hit[0][2] or err_info & 0x7F != PASS_BUS_ERROR | cause_client << 4:
                env._fail(f"ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {hit[0][2]:#x} and "
                          f"{PASS_BUS_ERROR | cause_client << 4:#x}")

        # the next frame renders correctly
        shaded_pass(sc, self.seed, self.layout, 30)
        sc.fence(0x6002)
        await env.run_frame(sc)


@pyuvm.test()
class test_sys_bus_error_vertex(BusErrorTest):
    # SLVERR on a vertex read of the fourth draw
    seed = 1006
    cause_client = 2

    def fault(self, env):
        return dict(addr=0x40000 + 3 * 18 * 24 + 16 * 5, id=2, left=1)


@pyuvm.test()
class test_sys_bus_error_record(BusErrorTest):
    # SLVERR on a setup-record read in the render phase
    seed = 1007
    cause_client = 4
    render = True

    def fault(self, env):
        return dict(addr=POOL_BASE + 0x300, id=4, left=1)


# 6. RING HALT AND RESUME

def halt_scene(seed, bad):
    """Pass 1 holds a failing command after its state, pass 2 is clean."""
    rng = random.Random(seed)
    layout = PassLayout(width=64, height=64, clear_color=0xFF204060)
    sc = Scene()
    fill_background(sc.mem, layout, seed)
    sc.begin_pass(layout)
    sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
    where = len(sc.cmds)
    if bad:
        sc.raw([0x3F | 1 << 8, 0, 0, 0])
    sc.draw(TOPO_TRIS, gouraud_tris(rng, 12, 64, 64))
    sc.end_pass()
    resume = len(sc.cmds)
    sc.fence(0x7001)
    sc.begin_pass(layout)
    sc.set_state(DrawState(msaa4=1, sample_pos=POS4, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7))
    sc.draw(TOPO_TRIS, gouraud_tris(rng, 12, 64, 64))
    sc.end_pass()
    sc.fence(0x7002)
    return sc, command_offset(sc, where), command_offset(sc, resume)


async def halt_and_resume(env, sc, failing, resume, status, err_addrs, irq_bits):
    await env.start_frame(sc)
    st = await env.wait_status(ST_RING_HALT, ST_RING_HALT, 20_000)
    if st is None:
        env._fail("RING_HALT never set")
        return
    rptr = await env.rd(REG_RING_RPTR)
    err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
    irq = await env.rd(REG_IRQ_STATUS)
    env.log.info(f"halt: STATUS {st:#x} RING_RPTR {rptr:#x} ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x} "
                 f"IRQ_STATUS {irq:#x}")
    if rptr != failing:
        env._fail(f"RING_RPTR {rptr:#x} at the halt, failing command at {failing:#x}")
    if err_addr not in err_addrs or err_info & 7 != status:
        env._fail(f"ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected one of "
                  f"{[hex(a) for a in err_addrs]} and status {status}")
    if not irq & irq_bits or not sig_int(env.dut.irq_o):
        env._fail(f"IRQ_STATUS {irq:#x} at the halt, expected one of {irq_bits:#x} set")
    await env.wr(REG_IRQ_STATUS, irq)

    # skip the aborted pass and run on
    await env.resume(sc, resume)
    if await env.wait_status(ST_RING_HALT, 0, 200) is None:
        env._fail("RING_HALT still set after the RING_RPTR write")
    if await env.wait_fence_or_fail(*sc.fences[-1], 100_000, "resume"):
        words = env.fence_record(sc.fences[0][0])
        if words[1] != status:
            env._fail(f"fence after the halted pass reports status {words[1]}, expected {status}")
        await env.check_frame()


@pyuvm.test()
class test_sys_bad_opcode(SysTest):
    seed = 8

    def make_scene(self):
        sc, self.failing, self.resume = halt_scene(1008, bad=True)
        return sc

    async def scenario(self, env):
        sc, failing, resume = self.scene, self.failing, self.resume
        await halt_and_resume(env, sc, failing, resume, PASS_CMD_ERROR, (failing,), IRQ_CMD)


@pyuvm.test()
class test_sys_ring_read_error(SysTest):
    seed = 9

    def make_scene(self):
        sc, self.failing, self.resume = halt_scene(1009, bad=False)
        return sc

    async def scenario(self, env):
        sc, failing, resume = self.scene, self.failing, self.resume
        env.model.ring_faults.add(failing)
        env.memory.read_faults.append(dict(addr=RING_BASE + failing, id=0, whole=False, left=1))
        await halt_and_resume(env, sc, failing, resume, PASS_RING_ERROR, (failing, RING_BASE + failing),
                              IRQ_CMD | IRQ_BUS)


# 7. COLOR LOAD

@pyuvm.test()
class test_sys_color_load(SysTest):
    kill_rate = 48
    seed = 10

    def make_scene(self):
        rng = random.Random(1010)
        layout = PassLayout(width=128, height=96, color_load=1, clear_color=0xFFFFFFFF)
        sc = Scene()
        fill_background(sc.mem, layout, 10)
        sc.begin_pass(layout)
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1,
                               blend_dst_a=7))
        # tiles 0 and 5, one primitive over tiles 6 and 7, and one in the middle of tile 9
        verts = []
        for cx, cy, size in ((10, 12, 8), (48, 44, 10), (83, 50, 6), (100, 40, 6), (48, 80, 7)):
            verts += random_triangle(rng, cx - 2, cy - 2, cx + 2, cy + 2, 3, size, attrs=(0.9, 0.3, 0.1, 0.5))
        verts += [Vtx(80, 36, attrs=(0, 1, 0, 0.7)), Vtx(126, 38, attrs=(0, 0, 1, 0.7)),
                  Vtx(90, 60, attrs=(1, 0, 1, 0.7))]
        sc.draw(TOPO_TRIS, verts)
        sc.set_state(DrawState(shade_ext=1, attr_count=1, late_z=1, depth_en=1, depth_func=1, depth_write=1))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, 40, 36, 1, 100), ext_vertex(rng, 60, 38, 1, 100),
                            ext_vertex(rng, 44, 58, 1, 100)])
        sc.end_pass()
        sc.fence(0xA001)
        return sc

    async def scenario(self, env):
        sc = self.scene
        passes = await env.run_frame(sc)
        empty = [t for t, pq in enumerate(passes[0]["tile_pq"]) if pq[0] == 0]
        stored = env.stored_tiles(passes[0], env.doorbell)
        loads = env.target_tiles(passes[0], env.doorbell, "ar", 5)
        env.log.info(f"tiles without primitives {empty}, stored {sorted(stored)}, loaded {sorted(loads)}")
        if set(empty) & (stored | loads):
            env._fail(f"empty tiles {sorted(set(empty) & (stored | loads))} loaded or stored in a color-load pass")


@pyuvm.test()
class test_sys_color_load_turnover(SysTest):
    # a sparse color-load pass: one small primitive in each of 12 tiles, so that every tile is loaded and stored
    seed = 13

    def make_scene(self):
        rng = random.Random(1013)
        layout = PassLayout(width=128, height=96, color_load=1)
        sc = Scene()
        fill_background(sc.mem, layout, 13)
        sc.begin_pass(layout)
        sc.set_state(DrawState(blend_en=1, blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1, blend_dst_a=7))
        verts = []
        for t in range(12):
            cx, cy = 32 * (t % 4) + rng.uniform(12, 20), 32 * (t // 4) + rng.uniform(12, 20)
            verts += random_triangle(rng, cx - 1, cy - 1, cx + 1, cy + 1, 3, 6, attrs=(0.2, 0.9, 0.4, 0.6))
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0xA101)
        return sc

    async def scenario(self, env):
        sc = self.scene
        passes = await env.run_frame(sc)
        info = passes[0]
        tiles = [t for t, pq in enumerate(info["tile_pq"]) if pq[0]]
        if len(tiles) != 12:
            env._fail(f"{len(tiles)} tiles with primitives, the case needs all 12")
            return

        # first load read and last store address of each tile
        layout, since = info["layout"], env.doorbell
        first_load, last_store = {}, {}
        for kind, aid, table, pick in (("ar", 5, first_load, min), ("aw", 2, last_store, max)):
            for cycle, burst_id, addr, _ in env.memory.log[kind]:
                off = addr - layout.target_base
                if cycle >= since and burst_id == aid and 0 <= off < layout.stride * layout.height:
                    y, x = off // layout.stride, (off % layout.stride) // 4
                    t = (y // 32) * info["tiles_x"] + x // 32
                    table[t] = pick(table.get(t, cycle), cycle)

        # Each load runs while the tile before is stored, and tiles follow each other faster than a store and
        # a load of 256 beats each would in series.
        for k, t in enumerate(tiles):
            if t not in first_load or t not in last_store:
                env._fail(f"tile {t} not loaded and stored")
            elif k and tiles[k - 1] in last_store and first_load[t] >= last_store[tiles[k - 1]]:
                env._fail(f"tile {t} loads at cycle {first_load[t]}, after the last store burst of tile "
                          f"{tiles[k - 1]} at {last_store[tiles[k - 1]]}")
        opens = sorted(r[7] for r in env.bound.results)
        gaps = [b - a for a, b in zip(opens, opens[1:])]
        if len(gaps) != len(tiles) - 1:
            env._fail(f"{len(opens)} tile windows measured for {len(tiles)} tiles")
            return
        turnover = sum(gaps) / len(gaps)
        env.log.info(f"tile turnover: {turnover:.0f} cycles on average, at most {max(gaps)}")
        if turnover >= 2 * 256:
            env._fail(f"tile turnover of {turnover:.0f} cycles, no faster than a store and a load in series")


# 8. RETURN AND WRITE BACKPRESSURE

@pyuvm.test()
class test_sys_store_backpressure(SysTest):
    kill_rate = 48
    seed = 11

    def make_scene(self):
        rng = random.Random(1011)
        sc = Scene()
        sc.begin_pass(PassLayout(width=128, height=96, clear_color=0xFF000000))
        for k in range(4):
            sc.set_state(DrawState(shade_ext=1, attr_count=2, msaa4=k % 2, sample_pos=POS4, late_z=k % 2,
                                   depth_en=1, depth_func=3, depth_write=1, blend_en=1, blend_src_rgb=6,
                                   blend_dst_rgb=7))
            sc.draw(TOPO_TRIS, ext_tris(rng, 12, 128, 96, 2, 30))
        sc.end_pass()
        sc.fence(0xB001)
        return sc

    def configure(self, env):
        env.shader.min_latency, env.shader.max_latency = 1, 120
        env.shader.out_stall = 0.4
        env.memory.aw_stall, env.memory.w_stall = 0.5, 0.75
        env.memory.extra_latency = 40

    async def scenario(self, env):
        sc = self.scene
        await env.run_frame(sc, max_cycles=400_000)
        env.log.info(f"sh_ret held by the block for {env.shader.ret_waits} cycles, "
                     f"{env.memory.stall_cycles} memory stall cycles")
        if not env.shader.ret_waits:
            env._fail("the block never held sh_ret_ready low, so the case did not exercise return backpressure")


# 9. LATE AND EARLY DEPTH WITH RANDOM LATENCY

def late_early_pass(sc, layout, seed):
    rng = random.Random(seed)
    sc.begin_pass(layout)
    for k in range(10):
        sc.set_state(DrawState(shade_ext=1, attr_count=1, msaa4=1, sample_pos=POS4, late_z=k % 2 == 0,
                               depth_en=1, depth_func=1, depth_write=1, stencil_en=1, stencil_zpass=6,
                               blend_en=k % 3 == 0, blend_src_rgb=6, blend_dst_rgb=7))
        verts = []
        for _ in range(3):
            verts += [ext_vertex(rng, 32 + rng.uniform(-28, 28), 32 + rng.uniform(-28, 28), 1,
                                 z=rng.randrange(1 << 24)) for _ in range(3)]
        sc.draw(TOPO_TRIS, verts)
    sc.end_pass()


@pyuvm.test()
class test_sys_late_early_latency(SysTest):
    kill_rate = 64
    seed = 12

    def make_scene(self):
        first = PassLayout(width=64, height=64, clear_color=0xFF000000)
        second = PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x20000, clear_color=0xFF000000)
        sc = Scene()
        late_early_pass(sc, first, 1012)
        sc.fence(0xC001)
        self.first = first
        self.second = second
        return sc

    def configure(self, env):
        env.shader.min_latency, env.shader.max_latency = 1, 90

    async def scenario(self, env):
        sc = self.scene
        first = self.first
        second = self.second
        await env.run_frame(sc)

        env.shader.rng = random.Random(777)
        late_early_pass(sc, second, 1012)
        sc.fence(0xC002)
        await env.run_frame(sc)
        size = first.stride * first.height
        a = env.memory.mem[first.target_base:first.target_base + size]
        b = env.memory.mem[second.target_base:second.target_base + size]
        if a != b:
            env._fail("images of the two latency seeds differ")


# 10. FULL SHADING WINDOW

@pyuvm.test()
class test_sys_shading_window_full(SysTest):
    kill_rate = 64
    seed = 13

    def make_scene(self):
        rng = random.Random(1013)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))
        sc.set_state(DrawState(shade_ext=1, attr_count=2, late_z=1, depth_en=1, depth_func=1, depth_write=1))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, 0, 0, 2, 0x400000), ext_vertex(rng, 16, 0, 2, 0x400000),
                            ext_vertex(rng, 0, 32, 2, 0x400000), ext_vertex(rng, 16, 0, 2, 0x400000),
                            ext_vertex(rng, 16, 32, 2, 0x400000), ext_vertex(rng, 0, 32, 2, 0x400000)])
        sc.set_state(DrawState(shade_ext=1, attr_count=2, depth_en=1, depth_func=1, depth_write=1))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, 16, 0, 2, 0x300000), ext_vertex(rng, 32, 0, 2, 0x300000),
                            ext_vertex(rng, 16, 32, 2, 0x300000), ext_vertex(rng, 32, 0, 2, 0x300000),
                            ext_vertex(rng, 32, 32, 2, 0x300000), ext_vertex(rng, 16, 32, 2, 0x300000)])
        sc.end_pass()
        sc.fence(0xD001)
        return sc

    def configure(self, env):
        env.shader.min_latency = env.shader.max_latency = 400

    async def scenario(self, env):
        sc = self.scene
        await env.run_frame(sc, max_cycles=60_000)
        env.log.info(f"largest sh_out backlog {env.shader.max_outstanding} quads")
        if env.shader.max_outstanding < 64:
            env._fail(f"at most {env.shader.max_outstanding} quads outstanding, the case did not fill the window")
        elif env.shader.max_outstanding > 64:
            env._fail(f"{env.shader.max_outstanding} quads outstanding on sh_out, the limit is 64")


# 11. EXCLUSIVE CLIP OVER A WHOLE TILE

@pyuvm.test()
class test_sys_excl_clip_bound(SysTest):
    seed = 14

    def make_scene(self):
        rng = random.Random(1014)
        clip = [(0, 0, 32, 32)] + [(0, 0, 0, 0)] * 7
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000, clip=clip))
        sc.set_state(DrawState(clip_en=1, clip_excl=1, depth_en=1, depth_func=1, depth_write=1))
        verts = []
        for k in range(20):
            c = color(k)
            verts += [Vtx(-4, -4, z=rng.randrange(1 << 24), attrs=c), Vtx(150, -2, z=rng.randrange(1 << 24), attrs=c),
                      Vtx(-2, 150, z=rng.randrange(1 << 24), attrs=c)]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0xE001)
        return sc

    async def scenario(self, env):
        sc = self.scene
        passes = await env.run_frame(sc)
        if passes[0]["tile_pq"][0] != [20, 0]:
            env._fail(f"tile 0 expected 20 primitives and no quads, model has {passes[0]['tile_pq'][0]}")
        for r in env.bound.results:
            if r[1] == 0:
                env.log.info(f"clipped tile 0: window {r[2]} cycles, bound {r[3]}")


# 12. DRAW STATE ACROSS PASSES

@pyuvm.test()
class test_sys_state_across_passes(SysTest):
    kill_rate = 32
    seed = 15

    def make_scene(self):
        rng = random.Random(1015)
        states = [DrawState(shade_ext=k % 2, attr_count=k % 2 + 1 if k % 2 else 4, msaa4=k % 2, sample_pos=POS4,
                            color_mask=[0xF, 0x5, 0xB, 0xF, 0x3, 0xE][k], blend_en=k % 3 == 1, blend_src_rgb=6,
                            blend_dst_rgb=7, logic_en=k == 4, logic_op=6) for k in range(6)]
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))
        for k in range(5):
            sc.set_state(states[k])
            sc.draw(TOPO_TRIS, ext_tris(rng, 3, 64, 64, 2, 16))
        sc.end_pass()
        sc.fence(0xF001)
        # pass 2 starts with the state left by pass 1
        sc.begin_pass(PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x20000, clear_color=0xFF202020))
        sc.draw(TOPO_TRIS, ext_tris(rng, 4, 64, 64, 2, 20))
        for k in (5, 0, 2, 1, 3):
            sc.set_state(states[k])
            sc.draw(TOPO_TRIS, ext_tris(rng, 3, 64, 64, 2, 16))
        sc.end_pass()
        sc.fence(0xF002)
        return sc

    async def scenario(self, env):
        sc = self.scene
        await env.run_frame(sc)


# 13. RESET BETWEEN FRAMES

@pyuvm.test()
class test_sys_reset_between_frames(SysTest):
    kill_rate = 32
    seed = 16

    def make_scene(self):
        sc = Scene()
        shaded_pass(sc, 1016, PassLayout(width=64, height=64, clear_color=0xFF000000), 24)
        sc.fence(0x1601)
        return sc

    async def scenario(self, env):
        dut = env.dut
        sc = self.scene
        await env.run_frame(sc)

        # second frame, reset once tiles are being rendered
        shaded_pass(sc, 1017, PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x20000), 24)
        sc.fence(0x1602)
        await env.start_frame(sc)
        for _ in range(5000):
            await RisingEdge(env.clk)
            if sig_int(dut.sh_out_valid) and env.shader.accepted > env.shader.returned + 4:
                break
        env.log.info(f"reset {env.memory.cycle - env.doorbell} cycles after the doorbell, "
                     f"{env.shader.accepted - env.shader.returned} quads in flight")
        env.rst.value = 0
        await ClockCycles(env.clk, 4)

        # the read is waiting when rst_ni rises, so it is presented in the first cycle after reset ends
        read = cocotb.start_soon(env.lite.read_dword(REG_ID))
        env.rst.value = 1
        edge, released, taken = 0, None, None
        while taken is None and edge < 16:
            await RisingEdge(env.clk)
            edge += 1
            if released is None and sig_int(dut.rst_n):
                released = edge
            if sig_int(dut.s_axil_arvalid) and sig_int(dut.s_axil_arready):
                taken = edge
        value = await read
        env.log.info(f"internal reset released at edge {released}, ID read taken at edge {taken}, data {value:#x}")
        if taken is None or value != 0x4D445231:
            env._fail(f"ID read after reset: taken at edge {taken}, data {value:#x}")
        elif released is not None and taken > released + 1:
            env._fail(f"ID read presented in the first cycle after reset taken {taken - released} edges later")

        # a fresh frame on the reset block
        env.model = Model(env.memory.mem, env.shade_seed, env.kill_rate)
        env.wptr, env.started = 0, False
        env.quads.passes, env.bound.passes = [], []
        env.quads.drop_partial()
        fresh = Scene()
        fresh.mem[:] = env.memory.mem
        shaded_pass(fresh, 1018, PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x40000,
                                            clear_color=0xFF0000FF), 24)
        fresh.fence_ptr = FENCE_BASE + 0x80
        fresh.fence(0x1603)
        await env.run_frame(fresh)


# 14. RECORD LENGTHS

def spec_record(rec):
    """Kind code, plane count, flat flag, length in beats, ranges bit and perspective reference of a record,
    from the record layout of the spec."""
    st = rec.state
    kind = {"tri": 0, "line": 1, "point": 1, "smooth": 2}[rec.kind]
    if st.shade_ext:
        rhw = [v.rhw for v in rec.verts]
        ref = rhw.index(min(rhw))
        ranges = Model.record_ranges(rec)
        if ranges is None:
            return None
        return kind, st.attr_count + 1, 0, Model.record_beats(rec), int(ranges), ref
    flat = len({tuple(unorm8(b) for b in v.attr_bits[:4]) for v in rec.verts}) == 1
    return kind, 0, int(flat), 3 if flat else 5, 0, 0


@pyuvm.test()
class test_sys_record_lengths(SysTest):
    # triangles, aliased, wide and anti-aliased lines and points, each flat, with varying color and with
    # external shading of 0 to 8 attributes, triangles also with attribute ranges
    seed = 14
    kinds = (("tri", TOPO_TRIS, {}), ("line", TOPO_LINES, {}), ("wide", TOPO_LINES, dict(line_mode=1, line_width=40)),
             ("smooth", TOPO_LINES, dict(line_mode=2, line_width=24)), ("point", TOPO_POINTS, dict(point_size=40)))

    def make_scene(self):
        rng = random.Random(1014)
        sc = Scene()
        sc.begin_pass(PassLayout(width=64, height=64, clear_color=0xFF000000))
        for name, topo, extra in self.kinds:
            nverts = {TOPO_TRIS: 3, TOPO_LINES: 2, TOPO_POINTS: 1}[topo]
            modes = [(0, 4, True), (0, 4, False)] + [(1, n, False) for n in range(9)]
            for shade_ext, attr_count, flat in modes:
                if topo == TOPO_POINTS and not shade_ext and not flat:
                    continue
                sc.set_state(DrawState(shade_ext=shade_ext, attr_count=attr_count, depth_en=1, depth_func=7,
                                       depth_write=1, **extra))
                verts = []
                for prim in range(2):
                    cx, cy = rng.uniform(6, 58), rng.uniform(6, 58)
                    for k in range(nverts):
                        x, y = cx + rng.uniform(-5, 5), cy + rng.uniform(-5, 5)
                        if shade_ext:
                            verts.append(ext_vertex(rng, x, y, attr_count, z=rng.randrange(1 << 24)))
                            # the second triangle has two small 1/w, so its record carries ranges
                            if topo == TOPO_TRIS and prim == 1 and k > 0:
                                verts[-1].rhw /= 4096.0
                        else:
                            verts.append(Vtx(x, y, z=rng.randrange(1 << 24), attrs=color(1 if flat else 10 * k + 2)))
                sc.draw(topo, verts)
        sc.end_pass()
        sc.fence(0xD101)
        return sc

    async def scenario(self, env):
        sc = self.scene
        passes = await env.run_frame(sc)
        info = passes[0]
        layout, mem = info["layout"], env.memory.mem
        env.check_bins(info)

        # every record through its bin entries
        placed = {}
        for t, recs in enumerate(info["bins"]):
            block = layout.bin_base + 64 * t
            for k, rec in enumerate(recs):
                if k and k % 15 == 0:
                    block = 64 * struct.unpack_from("<I", mem, block + 60)[0]
                entry = struct.unpack_from("<I", mem, block + 4 * (k % 15))[0]
                placed[rec.seq] = (16 * (entry & 0x0FFFFFFF), entry >> 28)
        records = info["records"]
        if len(placed) != len(records):
            env._fail(f"{len(placed)} of {len(records)} records reached through the bin lists")
            return

        seen = set()
        for rec in records:
            addr, length = placed[rec.seq]
            header = int.from_bytes(mem[addr:addr + 16], "little")
            got = (header & 3, header >> 5 & 15, header >> 4 & 1, header >> 9 & 15, header >> 3 & 1, header >> 85 & 3)
            want = spec_record(rec)
            if want is None:
                continue
            if length != want[3] or got != want:
                env._fail(f"{rec.kind} record {rec.seq} ({'external, ' if rec.state.shade_ext else ''}"
                          f"{rec.state.attr_count} attributes): entry length {length}, header kind, planes, "
                          f"flat, length, ranges and reference {got}, expected {want}")
            seen.add((rec.kind, rec.state.shade_ext, rec.state.attr_count, want[2]))
        env.log.info(f"{len(records)} records in {len(seen)} kinds and formats")

        # Records follow each other in sequence order, each at its length, and skip to the next page
        # only where they would straddle one. The binner writes exactly those beats in the record region.
        order = [placed[rec.seq] for rec in records]
        for (a0, n0), (a1, n1) in zip(order, order[1:]):
            nxt = a0 + 16 * n0
            if nxt % 4096 + 16 * n1 > 4096:
                nxt = (nxt // 4096 + 1) * 4096
            if a1 != nxt:
                env._fail(f"record at {a1:#x} of {n1} beats follows the record at {a0:#x} of {n0} beats, "
                          f"expected at {nxt:#x}")
                break
        top = order[-1][0] + 16 * order[-1][1]
        spans = {a + 16 * k for a, n in order for k in range(n)}
        beats = [addr for _, aid, addr in env.beats if aid == 0 and layout.pool_base <= addr < top]
        if sorted(beats) != sorted(spans):
            extra, missing = set(beats) - spans, spans - set(beats)
            env._fail(f"binner beats in the record region: {len(beats)} written, {len(spans)} expected, "
                      f"{len(extra)} outside every record, {len(missing)} missing")


# 15. SETUP RATE

@pyuvm.test()
class test_sys_setup_rate_strip(SysTest):
    # a strip of constant-color, depth-tested triangles inside tile 0
    seed = 19
    record_beats = 3

    def vertex_color(self, k):
        return (0.2, 0.6, 1.0, 1.0)

    def make_scene(self):
        rng = random.Random(1019)
        count = 400
        verts = [Vtx(0, 0, z=rng.randrange(1 << 24), attrs=self.vertex_color(k),
                     raw_xy=(16 * (32 + k), 16 * (4 * 16 if k % 2 == 0 else 28 * 16))) for k in range(count + 2)]
        layout = PassLayout(width=64, height=64, clear_color=0xFF000000)
        sc = Scene()
        sc.begin_pass(layout)
        sc.set_state(DrawState(depth_en=1, depth_func=1, depth_write=1))
        sc.draw(TOPO_TRI_STRIP, verts)
        sc.end_pass()
        sc.fence(0x1901)
        self.layout = layout
        return sc

    async def scenario(self, env):
        sc = self.scene
        layout = self.layout
        passes = await env.run_frame(sc)
        n = len(passes[0]["records"])
        mid = (layout.pool_base + layout.pool_end) // 2
        beats = sorted((c, a) for c, wid, a in env.beats if wid == 0 and layout.pool_base <= a < mid)
        starts = sorted({a for _, a in beats})
        firsts = {}
        for c, a in beats:
            firsts.setdefault(a, c)
        rec_starts = [firsts[a] for a in starts[::self.record_beats]]
        if n < 2 or len(rec_starts) < n:
            env._fail(f"{len(starts)} record beats written for {n} records")
        else:
            span = rec_starts[n - 1] - rec_starts[0]
            env.figure("setup_cycles_per_record", span / (n - 1), "cycles/record", 4,
                       f"{n} triangles of {self.record_beats}-beat records in a strip inside one tile, "
                       f"first record beats {span} cycles apart")
            # a few cycles of slack for write arbitration over the whole strip
            if span > 4 * (n - 1) + 8:
                env._fail(f"setup rate {span / (n - 1):.2f} cycles per triangle, the spec gives 4")
        env.check_bins(passes[0])


@pyuvm.test()
class test_sys_setup_rate_gouraud(test_sys_setup_rate_strip):
    # the same strip with a color that varies at every vertex, so every record has its 5 beats
    seed = 23
    record_beats = 5

    def vertex_color(self, k):
        return ((k % 7) / 7.0, (k % 5) / 5.0, (k % 3) / 3.0, 1.0)


@pyuvm.test()
class test_sys_setup_rate_scattered(SysTest):
    # indexed strips of three constant-color triangles, each strip on a tile that the 15 strips before it
    # left alone, so that the first record of every strip misses the binner's open blocks
    seed = 24
    strips = 64
    restart = 0xFFFF

    def make_scene(self):
        rng = random.Random(1024)
        layout = PassLayout(width=128, height=128, clear_color=0xFF000000)
        order = list(range(16))
        rng.shuffle(order)
        verts, indices = [], []
        for k in range(self.strips):
            tile = order[k % 16]
            x0, y0 = 32 * (tile % 4) + rng.uniform(4, 8), 32 * (tile // 4) + rng.uniform(4, 8)
            c = color(k)
            z = rng.randrange(1 << 24)
            strip = [(0, 0), (4, 14), (8, 1), (12, 16), (18, 3)]
            if indices:
                indices.append(self.restart)
            indices += [len(verts) + n for n in range(len(strip))]
            verts += [Vtx(x0 + dx, y0 + dy, z=z, attrs=c) for dx, dy in strip]
        sc = Scene()
        sc.begin_pass(layout)
        sc.set_state(DrawState(depth_en=1, depth_func=1, depth_write=1))
        sc.draw(TOPO_TRI_STRIP, verts, indices=indices, restart=self.restart)
        sc.end_pass()
        sc.fence(0x1B01)
        self.layout = layout
        return sc

    async def scenario(self, env):
        layout = self.layout
        passes = await env.run_frame(self.scene)
        records = passes[0]["records"]
        n = len(records)
        if n != 3 * self.strips or any(len(r.tiles) != 1 for r in records):
            env._fail(f"{n} records, expected {3 * self.strips} of one tile each")
        mid = (layout.pool_base + layout.pool_end) // 2
        beats = sorted((c, a) for c, wid, a in env.beats if wid == 0 and layout.pool_base <= a < mid)
        firsts = {}
        for c, a in beats:
            firsts.setdefault(a, c)
        starts = sorted(firsts)
        if n < 2 or len(starts) != 3 * n:
            env._fail(f"{len(starts)} record beats written for {n} records of 3 beats")
            return
        times = [firsts[a] for a in starts[::3]]
        span = times[-1] - times[0]
        reads = sum(length + 1 for c, aid, _, length in env.memory.log["ar"] if aid in (1, 2))
        bin_beats = sum(1 for _, wid, a in env.beats if wid == 0 and not layout.pool_base <= a < mid)
        env.figure("setup_cycles_per_record", span / (n - 1), "cycles/record", 4,
                   f"{n} records on scattered tiles, first beats {span} cycles apart; {reads / n:.2f} index and "
                   f"vertex beats and {bin_beats / n:.2f} bin-list beats a record")
        if span > 4 * (n - 1) + 8:
            env._fail(f"setup rate {span / (n - 1):.2f} cycles per record on scattered tiles, the spec gives 4")
        env.check_bins(passes[0])


# 16. QUADS PER CLOCK

class QuadRateTest(SysTest):
    """Full-coverage layers over a 128x128 target, 4x with depth test and blending.

    The rate is counted from the first tile's window open to the last tile's last color write, so it
    holds the tile turnover, the stores and the gaps between windows.
    """

    layers = 3
    shaded = False

    def make_scene(self):
        rng = random.Random(1020 + self.layers + 10 * self.shaded)
        sc = Scene()
        sc.begin_pass(PassLayout(width=128, height=128, clear_color=0xFF000000))
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=3, depth_write=1, blend_en=1,
                               blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1, blend_dst_a=7,
                               shade_ext=int(self.shaded), attr_count=2 if self.shaded else 4))
        verts = []
        for k in range(self.layers):
            z = 0xC00000 - 0x100000 * k
            corners = ((0, 0), (128, 0), (0, 128), (128, 0), (128, 128), (0, 128))
            if self.shaded:
                verts += [ext_vertex(rng, x, y, 2, z) for x, y in corners]
            else:
                c = color(k)[:3] + (0.5,)
                verts += [Vtx(x, y, z=z, attrs=c) for x, y in corners]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x1A01)
        return sc

    async def scenario(self, env):
        await env.run_frame(self.scene)
        rate = env.sustained_rate()
        if rate is None:
            env._fail("no tile windows seen")
            return
        quads, span = rate
        shading = "external shading" if self.shaded else "Gouraud bypass"
        env.figure("quads_per_clock", quads / span, "quads/clock", 0.9,
                   f"{quads} quads in {span} cycles from the first window open to the last color write, "
                   f"depth complexity {self.layers}, {shading}")
        if quads < 0.9 * span:
            env._fail(f"{quads / span:.3f} quads per clock from the first window open to the last color write, "
                      f"target 0.9")


@pyuvm.test()
class test_sys_quads_per_clock(QuadRateTest):
    seed = 20


@pyuvm.test()
class test_sys_quads_per_clock_depth1(QuadRateTest):
    seed = 21
    layers = 1


@pyuvm.test()
class test_sys_quads_per_clock_shaded(QuadRateTest):
    seed = 22
    shaded = True


@pyuvm.test()
class test_sys_quads_per_clock_shaded_depth1(QuadRateTest):
    seed = 23
    layers = 1
    shaded = True
