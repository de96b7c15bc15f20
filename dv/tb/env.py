import json
import os
import sys

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Timer, ClockCycles
from pyuvm import ConfigDB, uvm_env, uvm_test

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from agents import (BoundMonitor, EnvConfig, FrameSequence, HizAgent, HostAgent, MemoryAgent,  # noqa: E402
                    QuadChecker, ShadingAgent, input_spans)
from axi_mem import sig_int  # noqa: E402
from figures import figure  # noqa: E402
from mdr_model import Model  # noqa: E402
from regs import (IRQ_SIG, RECORD_AFTER_STORE, REG_CNT_CULL, REG_CNT_REJECT, REG_IRQ_STATUS,  # noqa: E402
                  REG_LAST_TILE, REG_PASS_COUNT, REG_SIG_0, REG_SIG_FIRST, REG_SIG_MISMATCH, REG_SIG_PASS,
                  REG_SIG_STATUS, REG_STATUS, REG_VERSION, VERSION)
from ring import Scene  # noqa: E402
from scoreboard import RecordScoreboard, compare_memory  # noqa: E402

CLOCK_NS = 10


class TestFailure(AssertionError):
    pass


class Env(uvm_env):
    """Clock, reset, the port agents and the checkers around one mdr_rast instance."""

    def build_phase(self):
        cfg = ConfigDB().get(self, "", "cfg")
        self.dut = cocotb.top
        self.log = self.dut._log
        self.clk, self.rst = self.dut.clk_i, self.dut.rst_ni
        self.scene = cfg.scene
        self.test_name = cfg.name
        self.shade_seed, self.kill_rate = cfg.shade_seed, cfg.kill_rate
        # Reset falls 1 ns in, well before the first rising edge at half a period, so that it has an edge
        # whatever value the block started with, X in four states or random in two.
        self.rst.value = Immediate(1)
        Clock(self.clk, CLOCK_NS, unit="ns").start(start_high=False)
        cocotb.start_soon(self._assert_reset())

        # AGENTS
        self.host = HostAgent("host", self)
        self.memory_agent = MemoryAgent("memory_agent", self)
        self.shading = ShadingAgent("shading", self)
        self.bound_monitor = BoundMonitor("bound_monitor", self)
        self.hiz_monitor = HizAgent("hiz_monitor", self)
        self.scoreboard = QuadChecker("scoreboard", self)

        self.errors = []
        self.figures = set()
        self.model = None
        self.fence_seen = {}
        self.frames = []
        self.record_delays = set()

    def connect_phase(self):
        self.shading.ap.connect(self.scoreboard.analysis_export)
        self.bound_monitor.connect_models(self.memory, self.shader)
        self.hiz.model_of = lambda: self.model
        self.host.driver.memory = self.memory
        self.host.driver.predictor = self.predict
        self.memory.write_hooks.append(self._on_write)
        self.records = RecordScoreboard(self.memory, self.log)
        self.records.watch = lambda: self.model is not None and self.model.sig_seen

    # MODELS OF THE AGENTS

    @property
    def lite(self):
        return self.host.driver.lite

    @property
    def memory(self):
        return self.memory_agent.memory

    @property
    def shader(self):
        return self.shading.shader

    @property
    def bound(self):
        return self.bound_monitor.bound

    @property
    def hiz(self):
        return self.hiz_monitor.hiz

    @property
    def quads(self):
        return self.scoreboard.board

    @property
    def wptr(self):
        return self.host.driver.wptr

    @wptr.setter
    def wptr(self, value):
        self.host.driver.wptr = value

    @property
    def started(self):
        return self.host.driver.started

    @started.setter
    def started(self, value):
        self.host.driver.started = value

    async def _assert_reset(self):
        await Timer(1, unit="ns")
        self.rst.value = 0

    # RESET

    async def reset(self, cycles=8):
        self.rst.value = 0
        await ClockCycles(self.clk, cycles)
        self.rst.value = 1
        await ClockCycles(self.clk, 3)
        self.model = Model(self.memory.mem, self.shade_seed, self.kill_rate)
        self.records.reset()
        self.wptr = 0
        self.started = False

    def _on_write(self, wid, addr, raw, strb):
        if wid == 1:
            self.fence_seen[addr] = int.from_bytes(raw[:4], "little")

    # FRAMES

    def predict(self, frame):
        """Runs the model on the frame's commands and hands its quads and tile counts to the checkers."""
        scene = frame.scene
        for lo, hi in input_spans(scene, frame.first):
            self.model.mem[lo:hi] = scene.mem[lo:hi]
        self.model.mem[scene.ring_base:scene.ring_base + scene.ring_size] = \
            scene.mem[scene.ring_base:scene.ring_base + scene.ring_size]
        npass, nrecord = len(self.model.passes), len(self.model.sig_records)
        self.model.run(scene.ring_base, scene.ring_size, frame.rptr, frame.wptr)
        frame.passes = self.model.passes[npass:]
        self._expect(frame.passes)
        self.records.expect(self.model.sig_records[nrecord:])
        self.fence_seen = {}

    def _expect(self, passes):
        for info in passes:
            self.quads.expect(info["quads"])
            self.bound.expect(info["tile_pq"], info)

    async def start_frame(self, scene):
        """Hands the commands added since the last frame to the block through the host sequencer."""
        sequence = FrameSequence("frame", scene)
        await sequence.start(self.host.sequencer)
        return sequence.passes

    async def wait_fence(self, addr, value, max_cycles):
        for _ in range(max_cycles // 16):
            if self.fence_seen.get(addr) == value:
                await ClockCycles(self.clk, 48)
                return True
            await ClockCycles(self.clk, 16)
        return False

    async def run_frame(self, scene, max_cycles=200_000, check=True):
        """Starts the frame on the host sequencer, waits for its last fence and checks the frame."""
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
        if m.sig_seen:
            await self.check_signatures()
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
        if m.sig_seen:
            want = 0x21 | (IRQ_SIG if m.sig_registers()["irq"] else 0)
            if irq & 0x7F != want or not sig_int(self.dut.irq_o):
                self._fail(f"IRQ_STATUS {irq:#x}, irq_o {sig_int(self.dut.irq_o)}, expected {want:#x}")
        elif irq & 0x3F != 0x21 or not sig_int(self.dut.irq_o):
            self._fail(f"IRQ_STATUS {irq:#x}, irq_o {sig_int(self.dut.irq_o)}, expected fence and pass end only")
        await self.lite.write_dword(REG_IRQ_STATUS, irq)
        if irq & IRQ_SIG and m.sig_seen:
            m.clear_sig_irq()

    # SIGNATURES

    async def check_signatures(self):
        """Checks the records written so far, then the SIG registers against the model."""
        self.records.missing()
        self.records.check(self.model)
        self.check_record_timing()
        await self.check_sig_registers()

    def check_record_timing(self):
        for pn, delay, stall in self.records.response_delays():
            if (pn, delay) in self.record_delays:
                continue
            self.record_delays.add((pn, delay))
            if delay > RECORD_AFTER_STORE + stall:
                self._fail(f"signature record of pass {pn}: write response {delay} cycles after the last store "
                           f"response, bound {RECORD_AFTER_STORE} + {stall} memory stall")

    async def check_sig_registers(self):
        regs = self.model.sig_registers()
        # a read of SIG_STATUS latches SIG_PASS and the signatures
        got = dict(status=await self.lite.read_dword(REG_SIG_STATUS))
        got["pass_number"] = await self.lite.read_dword(REG_SIG_PASS)
        got["values"] = [await self.lite.read_dword(REG_SIG_0 + 4 * r) for r in range(8)]
        got["mismatch"] = await self.lite.read_dword(REG_SIG_MISMATCH)
        got["first"] = await self.lite.read_dword(REG_SIG_FIRST)
        for key, name in (("status", "SIG_STATUS"), ("pass_number", "SIG_PASS"), ("mismatch", "SIG_MISMATCH"),
                          ("first", "SIG_FIRST")):
            if got[key] != regs[key]:
                self._fail(f"{name} {got[key]:#x}, expected {regs[key]:#x}")
        for r in range(8):
            if got["values"][r] != regs["values"][r]:
                self._fail(f"SIG_{r} {got['values'][r]:#010x}, expected {regs['values'][r]:#010x}")
        version = await self.lite.read_dword(REG_VERSION)
        if version != VERSION:
            self._fail(f"VERSION {version:#x}, expected {VERSION:#x}")
        return got

    async def clear_sig_mismatch(self, mask):
        await self.lite.write_dword(REG_SIG_MISMATCH, mask)
        self.model.clear_sig_mismatch(mask)

    def _fail(self, msg):
        self.log.error(msg)
        self.errors.append(msg)

    def figure(self, key, value, unit, target=None, detail=""):
        """Logs a figure of this test once, as test.key."""
        name = f"{self.test_name}.{key}"
        if name not in self.figures:
            self.figures.add(name)
            figure(self.log, name, value, unit, target, detail)

    def report_figures(self):
        rate = self.sustained_rate()
        if rate:
            quads, span = rate
            self.figure("quads_per_clock", quads / span, "quads/clock", None,
                        f"{quads} quads of the model from the first window open to the last color write, "
                        f"{span} cycles")
        shaded = self.quads_per_clock()
        if shaded and shaded[0] and self.model and len(self.model.passes) == 1:
            n, cycles = shaded
            self.figure("sh_out_quads_per_clock", n / cycles, "quads/clock", None,
                        f"{n} sh_out quads over the same {cycles} cycles")
        records = len(self.model.passes[-1]["records"]) if self.model and self.model.passes else 0
        setup = self.setup_rate(records)
        if setup:
            self.figure("setup_cycles_per_record", setup[0], "cycles/record", None,
                        f"{records} records written over {setup[1]} cycles")

    def check_phase(self):
        self.bound.finish()
        hiz = self.hiz.finish()
        self.report_figures()
        if os.environ.get("MDR_DUMP"):
            with open(os.environ["MDR_DUMP"], "w") as f:
                json.dump(dict(ar=self.memory.log["ar"], aw=self.memory.log["aw"], sh=self.shader.accept_cycles,
                               windows=self.bound.results), f)
        if self.model is not None and self.model.sig_seen:
            self.records.missing()
            delays = self.records.response_delays()
            if delays:
                self.figure("record_after_store", max(d for _, d, _ in delays), "cycles", RECORD_AFTER_STORE,
                            f"longest of {len(delays)} records, from the last store response to the record's "
                            f"write response")
        errors = list(self.errors)
        errors += [f"records: {e}" for e in self.records.errors[:10]]
        errors += [f"AXI: {e}" for e in self.memory.errors[:10]]
        errors += [f"sh_out: {e}" for e in self.quads.errors[:10]]
        errors += [f"bound: {e}" for e in self.bound.errors[:10]]
        errors += [f"hierarchical depth: {e}" for e in self.hiz.errors[:10]]
        self.log.info(f"sh_out quads checked: {self.quads.checked}; {self.bound.summary()}")
        self.log.info(f"hierarchical depth: {hiz}")
        for pidx, idx, cycles, allowance, p, q, stall, start in self.bound.results:
            self.log.info(f"tile window: pass {pidx} tile {idx} cycles {start}..{start + cycles} = {cycles}, "
                          f"allowance {allowance} (p {p} q {q} stall {stall})")
        for key, tile, gap, bound in self.bound.gaps:
            self.log.info(f"gap before window: pass {key[1]} tile {tile} {gap} cycles, bound {bound}")
        for e in errors:
            self.log.error(e)
        if errors:
            raise TestFailure(f"{len(errors)} errors, first: {errors[0]}")

    # FIGURES

    def sustained_rate(self):
        """Model quads over the cycles from the first window open to the last color write of a one-pass test."""
        b = self.bound
        if b.first_open is None or b.last_close is None or not self.model or len(self.model.passes) != 1:
            return None
        quads = sum(q for _, q in self.model.passes[0]["tile_pq"])
        span = b.last_close - b.first_open
        return (quads, span) if quads and span > 0 else None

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


# BASE TEST

class RastTest(uvm_test):
    """Resets the block and runs the test's scene as one frame, checked in the env's check phase.

    A test overrides make_scene() for its scene, configure() for the knobs of the port models and
    scenario() for a flow other than a single frame.
    """

    env_type = Env
    kill_rate = 0
    seed = 0
    max_cycles = 200_000

    def build_phase(self):
        self.scene = self.make_scene()
        cfg = EnvConfig(self.scene, kill_rate=self.kill_rate, seed=self.seed, name=type(self).__name__)
        ConfigDB().set(self, "env*", "cfg", cfg)
        self.env = self.env_type.create("env", self)

    def end_of_elaboration_phase(self):
        self.configure(self.env)

    def make_scene(self):
        return Scene()

    def configure(self, env):
        pass

    async def run_phase(self):
        self.raise_objection()
        await self.env.reset()
        await self.scenario(self.env)
        await ClockCycles(self.env.clk, 4)
        self.drop_objection()

    async def scenario(self, env):
        await env.run_frame(self.scene, max_cycles=self.max_cycles)
