import logging
import os
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge, with_timeout
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import AxiMemory, sig_int  # noqa: E402
from mdr_model import Model  # noqa: E402
from monitors import TileBoundMonitor  # noqa: E402
from ring import BIN_BASE, RING_BASE, RING_SIZE, VERTEX_BASE  # noqa: E402
from scoreboard import QuadScoreboard, compare_memory  # noqa: E402
from shader import ShadingStage  # noqa: E402

# REGISTERS
REG_ID, REG_VERSION, REG_CTRL, REG_STATUS = 0x000, 0x004, 0x008, 0x00C
REG_IRQ_STATUS, REG_IRQ_ENABLE = 0x010, 0x014
REG_RING_BASE, REG_RING_SIZE, REG_RING_RPTR, REG_RING_WPTR = 0x018, 0x01C, 0x020, 0x024
REG_TIME_LIMIT, REG_ERR_ADDR, REG_ERR_INFO = 0x028, 0x02C, 0x030
REG_CNT_REJECT, REG_CNT_CULL, REG_LAST_TILE, REG_PASS_COUNT = 0x040, 0x044, 0x048, 0x04C

CLOCK_NS = 10


class TestFailure(AssertionError):
    pass


class Env:
    """Clock, reset, the port models and the checkers around one mdr_rast instance."""

    def __init__(self, dut, scene, shade_seed=1, kill_rate=0, seed=0, name=""):
        self.dut = dut
        self.log = dut._log
        self.clk, self.rst = dut.clk_i, dut.rst_ni
        self.scene = scene
        self.shade_seed, self.kill_rate = shade_seed, kill_rate
        Clock(self.clk, CLOCK_NS, unit="ns").start()
        self.rst.value = 0
        self.lite = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), self.clk, self.rst,
                                  reset_active_level=False)
        logging.getLogger(f"{dut._log.name}.s_axil").setLevel(logging.WARNING)
        self.memory = AxiMemory(dut, self.clk, self.rst, bytearray(scene.mem), seed=seed + 1, autostart=False)
        self.shader = ShadingStage(dut, self.clk, self.rst, seed=shade_seed, kill_rate=kill_rate, rng_seed=seed + 2,
                                   autostart=False)
        self.quads = QuadScoreboard(self.log)
        self.shader.checker = self.quads.check
        self.bound = TileBoundMonitor(dut, self.clk, self.rst, self.memory, self.shader, self.log, autostart=False)
        cocotb.start_soon(self._ports())
        self.bound.test_name = name
        self.errors = []
        self.model = None
        self.wptr = 0
        self.started = False
        self.fence_seen = {}
        self.memory.write_hooks.append(self._on_write)
        self.frames = []

    async def _ports(self):
        # one coroutine steps every port model, which halves the cost of a simulated cycle
        steps = [self.memory.step, self.shader.step] + ([self.bound.step] if self.bound.available else [])
        while True:
            await RisingEdge(self.clk)
            for step in steps:
                step()

    # RESET

    async def reset(self, cycles=8):
        self.rst.value = 0
        await ClockCycles(self.clk, cycles)
        self.rst.value = 1
        await ClockCycles(self.clk, 3)
        self.model = Model(self.memory.mem, self.shade_seed, self.kill_rate)
        self.wptr = 0
        self.started = False

    def _on_write(self, wid, addr, raw, strb):
        if wid == 1:
            self.fence_seen[addr] = int.from_bytes(raw[:4], "little")

    # FRAMES

    def load_inputs(self, scene, whole=False):
        """Copies the ring, vertices and indices of a scene into both memories."""
        spans = [(0, len(scene.mem))] if whole else [(RING_BASE, RING_BASE + RING_SIZE), (VERTEX_BASE, BIN_BASE)]
        for lo, hi in spans:
            self.memory.mem[lo:hi] = scene.mem[lo:hi]
            self.model.mem[lo:hi] = scene.mem[lo:hi]

    async def start_frame(self, scene):
        """Runs the model on the commands added since the last frame and rings the doorbell."""
        first = not self.started
        self.load_inputs(scene, whole=first)
        new_wptr = scene.finish()
        self.memory.mem[scene.ring_base:scene.ring_base + scene.ring_size] = \
            scene.mem[scene.ring_base:scene.ring_base + scene.ring_size]
        self.model.mem[scene.ring_base:scene.ring_base + scene.ring_size] = \
            scene.mem[scene.ring_base:scene.ring_base + scene.ring_size]
        npass = len(self.model.passes)
        self.model.run(scene.ring_base, scene.ring_size, self.wptr, new_wptr)
        for info in self.model.passes[npass:]:
            self.quads.expect(info["quads"])
            self.bound.expect(info["tile_pq"])
        if first:
            await self.lite.write_dword(REG_RING_BASE, scene.ring_base)
            await self.lite.write_dword(REG_RING_SIZE, scene.ring_size)
            await self.lite.write_dword(REG_RING_RPTR, self.wptr)
            await self.lite.write_dword(REG_IRQ_ENABLE, 0x3F)
            await self.lite.write_dword(REG_CTRL, 1)
            self.started = True
        self.fence_seen = {}
        await self.lite.write_dword(REG_RING_WPTR, new_wptr)
        self.wptr = new_wptr
        return self.model.passes[npass:]

    async def wait_fence(self, addr, value, max_cycles):
        for _ in range(max_cycles // 16):
            if self.fence_seen.get(addr) == value:
                await ClockCycles(self.clk, 48)
                return True
            await ClockCycles(self.clk, 16)
        return False

    async def run_frame(self, scene, max_cycles=200_000, check=True):
        passes = await self.start_frame(scene)
        start = self.memory.cycle
        addr, value = scene.fences[-1]
        if not await self.wait_fence(addr, value, max_cycles):
            self._fail(f"watchdog: fence {value:#x} at {addr:#x} not written within {max_cycles} cycles; "
                       f"{len(self.memory.log['ar'])} reads, {len(self.memory.log['aw'])} writes, "
                       f"{self.shader.accepted} quads out, {self.shader.returned} back")
            return passes
        self.frames.append((start, self.memory.cycle, passes))
        if check:
            await self.check_frame()
        return passes

    async def check_frame(self):
        m = self.model
        targets = [(info["layout"], info.get("tolerance", {})) for info in m.passes]
        errs = compare_memory(self.memory.mem, m.mem, m.compare_regions(), targets, {}, self.log)
        if errs:
            self._fail(f"memory image: {len(errs)} mismatching words, first {errs[0]}")
        for reg, name, want in ((REG_CNT_REJECT, "CNT_REJECT", m.cnt_reject), (REG_CNT_CULL, "CNT_CULL", m.cnt_cull),
                                (REG_PASS_COUNT, "PASS_COUNT", m.pass_count), (REG_LAST_TILE, "LAST_TILE", m.last_tile)):
            got = await self.lite.read_dword(reg)
            if got != want:
                self._fail(f"{name} {got}, expected {want}")
        # the fence write's response and the pass-end bookkeeping can trail the data by a memory latency
        for _ in range(40):
            status = await self.lite.read_dword(REG_STATUS)
            if status & 0x7F == 1:
                break
            await ClockCycles(self.clk, 50)
        else:
            self._fail(f"STATUS {status:#x} 2000 cycles after the last fence, expected idle")
        irq = await self.lite.read_dword(REG_IRQ_STATUS)
        if irq & 0x3F != 0x21 or not sig_int(self.dut.irq_o):
            self._fail(f"IRQ_STATUS {irq:#x}, irq_o {sig_int(self.dut.irq_o)}, expected fence and pass end only")
        await self.lite.write_dword(REG_IRQ_STATUS, irq)

    def _fail(self, msg):
        self.log.error(msg)
        self.errors.append(msg)

    def report_figures(self):
        b = self.bound
        if b.first_open is not None and b.last_close and self.model and len(self.model.passes) == 1:
            q = sum(sum(c[1] for c in info["tile_pq"]) for info in self.model.passes)
            span = b.last_close - b.first_open
            if q and span > 0:
                self.log.info(f"RASTER QUADS PER CLOCK: {q} quads of the model over {span} cycles of tile windows "
                              f"= {q / span:.3f}")
        figure = self.quads_per_clock()
        if figure and figure[0] and len(self.model.passes) == 1:
            n, cycles = figure
            self.log.info(f"QUADS PER CLOCK: {n} sh_out quads over {cycles} cycles of tile windows = {n / cycles:.3f}")
        records = len(self.model.passes[-1]["records"]) if self.model and self.model.passes else 0
        rate = self.setup_rate(records)
        if rate:
            self.log.info(f"SETUP RATE: {records} records written over {rate[1]} cycles, {rate[0]:.2f} cycles a record")

    async def finish(self):
        await ClockCycles(self.clk, 4)
        self.report_figures()
        if os.environ.get("MDR_DUMP"):
            import json
            with open(os.environ["MDR_DUMP"], "w") as f:
                json.dump(dict(ar=self.memory.log["ar"], aw=self.memory.log["aw"], sh=self.shader.accept_cycles,
                               windows=self.bound.results), f)
        self.quads.finish()
        errors = list(self.errors)
        errors += [f"AXI: {e}" for e in self.memory.errors[:10]]
        errors += [f"sh_out: {e}" for e in self.quads.errors[:10]]
        errors += [f"bound: {e}" for e in self.bound.errors[:10]]
        self.log.info(f"sh_out quads checked: {self.quads.checked}; {self.bound.summary()}")
        for pidx, idx, cycles, allowance, p, q, stall, start in self.bound.results:
            self.log.info(f"tile window: pass {pidx} tile {idx} cycles {start}..{start + cycles} = {cycles}, "
                          f"allowance {allowance} (p {p} q {q} stall {stall})")
        for e in errors:
            self.log.error(e)
        if errors:
            raise TestFailure(f"{len(errors)} errors, first: {errors[0]}")

    # FIGURES

    def quads_per_clock(self):
        b = self.bound
        if b.first_open is None or b.last_close is None or b.last_close <= b.first_open:
            return None
        n = sum(1 for c in self.shader.accept_cycles if b.first_open <= c <= b.last_close)
        return n, b.last_close - b.first_open

    def setup_rate(self, records):
        """Cycles per record between the first and last setup-record write of the binner.

        Records are allocated upward from the pool base, so binner writes in the lower half of the
        pool are taken as record writes.
        """
        if not self.model or not self.model.passes:
            return None
        layout = self.model.passes[-1]["layout"]
        mid = (layout.pool_base + layout.pool_end) // 2
        aw = [c for c, aid, addr, _ in self.memory.log["aw"] if aid == 0 and layout.pool_base <= addr < mid]
        if len(aw) < 2 or records < 2:
            return None
        return (max(aw) - min(aw)) / (records - 1), max(aw) - min(aw)


async def run_scene(dut, scene, name, seed=0, kill_rate=0, knobs=None, max_cycles=200_000):
    """Resets the block, runs every command of the scene as one frame and checks the result."""
    env = Env(dut, scene, kill_rate=kill_rate, seed=seed, name=name)
    if knobs:
        knobs(env)
    await env.reset()
    await env.run_frame(scene, max_cycles=max_cycles)
    await env.finish()
    return env
