import os
import sys

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from edges import EdgeCounter  # noqa: E402
from regs import REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_SIG_FIRST, REG_SIG_MISMATCH  # noqa: E402
from ring import TARGET_BASE, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from scoreboard import compare_memory  # noqa: E402
from sys_env import IRQ_FENCE, SysTest  # noqa: E402

FENCE_ID = 1
RECORD_BASE = 0x8000
IRQ_SIG = 0x40
# the pass-end edge comes three edges after the B handshake of the record, and irq_o is high from the
# second cycle after a bit of IRQ_STATUS is set (interface, Pass sequence)
PASS_END_AFTER_RECORD = 3
IRQ_LAG = 2
# release of a held response, in edges after the hold is seen, so that a write three edges ahead of the
# event can still be placed
RELEASE_AHEAD = 14
# empty regions sign as 0, so the expected values alone choose which region mismatches
SIG_RECTS = [(0, 0, 0, 0), (5, 5, 5, 9)]
TRIANGLE = ((2.25, 1.5), (14.5, 4.75), (5.5, 13.25))


# SCENES

def small_pass(sc, k):
    layout = PassLayout(width=16, height=16, target_base=TARGET_BASE + 0x1000 * (k % 32),
                        clear_color=0xFF000000 | (0x10305 * k & 0xFFFFFF))
    sc.begin_pass(layout)
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, [Vtx(x, y, attrs=(0.25, 0.5, 0.75, 1.0)) for x, y in TRIANGLE])
    sc.end_pass()


def signature_pass(sc, k, base, mismatch):
    expected = [int(mismatch >> r & 1) for r in range(len(SIG_RECTS))]
    sc.signature(base, 1, 0x03, compare=0x03, rects=SIG_RECTS, expected=expected)
    small_pass(sc, k)


# HOST PORT AT THE PINS

class HostPins(EdgeCounter):
    """Handshakes on s_axil and m_axi stamped with the number of their clock edge, register writes placed
    on chosen edges at the pins, and write responses held back on either port."""

    def __init__(self, env):
        super().__init__(env)
        self.lite_aw, self.lite_w, self.lite_b = [], [], []
        self.mem_b = []            # (edge, id)
        self.irq_rises = []
        self.irq = 0
        self.offset = None         # edge number minus memory cycle
        self.hold = None           # (id, address) of the memory write whose response is held
        self.held = {}             # address -> queued response
        memory = env.memory
        memory.event_hooks.append(self._on_memory)
        write_beat = memory._w_beat

        def held_beat(now):
            burst = memory.writes[0] if memory.writes else None
            count = len(memory.bq)
            write_beat(now)
            if burst is None or len(memory.bq) == count or self.hold != (burst["id"], burst["addr"]):
                return
            memory.bq[-1]["due"] = 1 << 60
            self.held[burst["addr"]] = memory.bq[-1]

        memory._w_beat = held_beat
        cocotb.start_soon(self._run())

    def _on_memory(self, channel, aid, addr):
        self.offset = self.edge() - self.env.memory.cycle
        if channel == "b":
            self.mem_b.append((self.edge(), aid))

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            self.tick()
            if sig_int(d.s_axil_awvalid) and sig_int(d.s_axil_awready):
                self.lite_aw.append(self.cycle)
            if sig_int(d.s_axil_wvalid) and sig_int(d.s_axil_wready):
                self.lite_w.append(self.cycle)
            if sig_int(d.s_axil_bvalid) and sig_int(d.s_axil_bready):
                self.lite_b.append(self.cycle)
            irq = sig_int(d.irq_o)
            if irq and not self.irq:
                self.irq_rises.append(self.cycle)
            self.irq = irq

    # MEMORY RESPONSES

    def release(self, addr, edge):
        """Lets the held response at addr go, for a B handshake on edge when the block is ready."""
        self.held.pop(addr)["due"] = edge - 1 - self.offset
        self.hold = None

    def response_edge(self, aid, since):
        return next((c for c, i in self.mem_b if i == aid and c >= since), None)

    # REGISTER WRITES

    @property
    def b_sink(self):
        return self.env.lite.write_if.b_channel

    async def write(self, reg, value, aw_edge, w_edge, wait_response=True):
        """Offers AW from the edge before aw_edge and W from the edge before w_edge; returns the edges of
        both handshakes. The host port's own master is idle meanwhile, and the response is taken off its
        queue."""
        d = self.dut
        await self.wait_edge(min(aw_edge, w_edge) - 1)
        if self.edge() >= min(aw_edge, w_edge):
            self.env._fail(f"write of {reg:#x} placed on edges {aw_edge} and {w_edge} started late at {self.edge()}")
        d.s_axil_awaddr.value = reg
        d.s_axil_awprot.value = 0
        d.s_axil_wdata.value = value
        d.s_axil_wstrb.value = 0xF
        aw = w = None
        responses = len(self.lite_b)
        for _ in range(400):
            d.s_axil_awvalid.value = int(aw is None and self.edge() + 1 >= aw_edge)
            d.s_axil_wvalid.value = int(w is None and self.edge() + 1 >= w_edge)
            await RisingEdge(d.clk_i)
            now = self.edge()
            if aw is None and now >= aw_edge and sig_int(d.s_axil_awready):
                aw = now
            if w is None and now >= w_edge and sig_int(d.s_axil_wready):
                w = now
            if aw is not None and w is not None:
                break
        d.s_axil_awvalid.value = 0
        d.s_axil_wvalid.value = 0
        if aw is None or w is None:
            self.env._fail(f"write of {reg:#x}: handshakes AW {aw} W {w} within 400 cycles")
            return aw, w
        if wait_response:
            await self.take_responses(responses + 1)
        return aw, w

    async def take_responses(self, count):
        """Waits for count B handshakes on s_axil in all, dropping each from the master's queue so that the
        queue never fills and holds bready low."""
        for _ in range(400):
            self.b_sink.clear()
            if len(self.lite_b) >= count:
                await RisingEdge(self.dut.clk_i)
                self.b_sink.clear()
                return
            await RisingEdge(self.dut.clk_i)
        self.env._fail(f"{count - len(self.lite_b)} write responses on s_axil not seen within 400 cycles")


# BASE TEST

class RegsTest(SysTest):
    kill_rate = 0
    irq_enable = 0x7F

    def configure(self, env):
        env.host.driver.irq_enable = self.irq_enable
        self.pins = HostPins(env)
        self.failed_points = []

    async def scenario(self, env):
        """Every variant at every offset, then the variants behind held write responses."""
        k = 0
        for variant in self.variants:
            for offset in self.offsets:
                if not await self.run_point(env, k, variant, offset):
                    return
                k += 1
        for variant in self.held_variants:
            for offset in self.held_offsets:
                if not await self.run_point(env, k, variant, offset, held=self.held_writes):
                    return
                k += 1
        self.summary(env, k)

    def make_scene(self):
        return Scene()

    async def settle(self, env, since, fence, what):
        """Waits for the first fence-client response since an edge, then for the fence and an idle block."""
        if await self.pins.wait_for(lambda: self.pins.response_edge(FENCE_ID, since), 40_000, what) is None:
            return False
        if not await env.wait_fence_or_fail(*fence, 20_000, what):
            return False
        return await env.wait_status(0x7F, 0x1, 4000) is not None

    async def clear(self, reg, value, aw_edge, w_edge, held, release):
        """The clear, behind held writes of IRQ_ENABLE whose responses the host takes only from the edge
        release on; returns the edges of its handshakes and of every response."""
        pins = self.pins
        responses = len(pins.lite_b)
        if held:
            pins.b_sink.pause = True
            first = min(aw_edge, w_edge)
            for n in range(held, 0, -1):
                await pins.write(REG_IRQ_ENABLE, self.irq_enable, first - 2 * n, first - 2 * n, wait_response=False)
        aw, w = await pins.write(reg, value, aw_edge, w_edge, wait_response=False)
        if held:
            await pins.wait_edge(release)
            pins.b_sink.pause = False
        await pins.take_responses(responses + 1 + held)
        return aw, w, pins.lite_b[responses:]

    def check_memory(self, env, tag):
        m = env.model
        targets = [(info["layout"], info.get("tolerance", {})) for info in m.passes]
        errs = compare_memory(env.memory.mem, m.mem, m.compare_regions(), targets, {}, env.log)
        if errs:
            env._fail(f"{tag}: memory image: {len(errs)} mismatching words, first {errs[0]}")

    def point_failed(self, env, tag, msg):
        env._fail(f"{tag}: {msg}")
        self.failed_points.append(tag)

    def summary(self, env, points):
        env.log.info(f"{points - len(self.failed_points)} of {points} points as the rules say; failing: "
                     f"{self.failed_points}")


# 1. SIGNATURE MISMATCH CLEARED ACROSS THE PASS END

@pyuvm.test()
class test_regs_sig_clear(RegsTest):
    # Pass 1 mismatches in region 0 and pass 2 in region 1. Pass 2's record response is held to a chosen
    # edge, which fixes the pass-end edge E, and a write-one-to-clear of SIG_MISMATCH or of bit 6 of
    # IRQ_STATUS has its later handshake swept from E - 3 to E + 2. A write whose handshakes have both
    # taken place by E leaves pass 2's bits set, and SIG_FIRST takes pass 2 when bit 0 went with it.
    irq_enable = IRQ_SIG
    offsets = range(-3, 3)
    variants = (("SIG_MISMATCH", REG_SIG_MISMATCH, 0xFF, 0, 0),
                ("SIG_MISMATCH, AW two edges ahead", REG_SIG_MISMATCH, 0xFF, -2, 0),
                ("IRQ_STATUS bit 6", REG_IRQ_STATUS, IRQ_SIG, 0, 0),
                ("IRQ_STATUS bit 6, W two edges ahead", REG_IRQ_STATUS, IRQ_SIG, 0, -2))
    # three writes of IRQ_ENABLE wait on s_axil for their responses while the clear goes in behind them
    held_variants = (variants[0], variants[2])
    held_offsets = (-8, -6, -4, -2, -1, 0, 1)
    held_writes = 3

    def place(self, env, base, event, before):
        """Puts a host clear before or after the record at base in the model's register events."""
        events = env.model.sig_events
        at = next(k for k, (kind, arg) in enumerate(events) if kind == "record" and arg["address"] == base)
        events.insert(at if before else at + 1, event)

    async def run_point(self, env, k, variant, offset, held=0):
        name, reg, value, aw_lead, w_lead = variant
        tag = f"{name} at E{offset:+d}" + (f" behind {held} held responses" if held else "")
        pins, sc = self.pins, self.scene
        await env.wr(REG_SIG_MISMATCH, 0xFF)
        env.model.clear_sig_mismatch(0xFF)
        await env.wr(REG_IRQ_STATUS, 0x7F)
        env.model.clear_sig_irq()
        base_a = RECORD_BASE + 128 * k
        base_b = base_a + 64
        signature_pass(sc, 2 * k, base_a, 0x1)
        signature_pass(sc, 2 * k + 1, base_b, 0x2)
        fence = (sc.fence(0x7000 + k), 0x7000 + k)
        pins.hold = (FENCE_ID, base_b)
        start = pins.edge()
        await env.start_frame(sc)

        # pass 1 raises irq_o through bit 6
        first_b = await pins.wait_for(lambda: pins.response_edge(FENCE_ID, start), 40_000, f"{tag}: record 1")
        if first_b is None:
            return False
        rise = await pins.wait_for(lambda: next((c for c in pins.irq_rises if c > first_b), None), 200,
                                   f"{tag}: irq_o after record 1")
        if rise is not None and rise - first_b != PASS_END_AFTER_RECORD + IRQ_LAG:
            self.point_failed(env, tag, f"irq_o high {rise - first_b} edges after the B handshake of record 1, "
                                        f"expected {PASS_END_AFTER_RECORD + IRQ_LAG}")

        # pass 2's record response at a chosen edge, and the clear around the pass-end edge
        if await pins.wait_for(lambda: True if base_b in pins.held else None, 40_000, f"{tag}: record 2") is None:
            return False
        target = pins.edge() + RELEASE_AHEAD
        pins.release(base_b, target)
        end = target + PASS_END_AFTER_RECORD
        aw, w, answered = await self.clear(reg, value, end + offset + aw_lead, end + offset + w_lead, held,
                                           end + 3)
        if aw is None or w is None:
            return False
        if not await self.settle(env, target, fence, f"{tag}: record 2 response"):
            return False
        record_b = pins.response_edge(FENCE_ID, target)
        end = record_b + PASS_END_AFTER_RECORD
        later = max(aw, w)
        event = ("clear_mismatch", value) if reg == REG_SIG_MISMATCH else ("clear_irq", 0)
        self.place(env, base_b, event, later <= end)

        # registers and irq_o against the model
        regs = env.model.sig_registers()
        got_mismatch = await env.rd(REG_SIG_MISMATCH)
        got_first = await env.rd(REG_SIG_FIRST)
        got_irq = await env.rd(REG_IRQ_STATUS)
        irq_o = sig_int(env.dut.irq_o)
        env.log.info(f"{tag}: later handshake at E{later - end:+d} (AW {aw - end:+d}, W {w - end:+d}, "
                     f"responses {[b - end for b in answered]}); "
                     f"SIG_MISMATCH {got_mismatch:#x} SIG_FIRST {got_first} IRQ_STATUS {got_irq:#x} irq_o {irq_o}")
        want_irq = int(regs["irq"])
        if (got_mismatch, got_first, got_irq >> 6 & 1, irq_o) != (regs["mismatch"], regs["first"], want_irq,
                                                                   want_irq):
            self.point_failed(env, tag, f"later handshake at E{later - end:+d}: SIG_MISMATCH {got_mismatch:#x} "
                                        f"SIG_FIRST {got_first} IRQ_STATUS bit 6 {got_irq >> 6 & 1} irq_o {irq_o}, "
                                        f"expected {regs['mismatch']:#x}, {regs['first']}, {want_irq}, {want_irq}")
        env.records.missing()
        env.records.check(env.model)
        self.check_memory(env, tag)
        return True


# 2. FENCE ACKNOWLEDGED WHILE THE NEXT ONE ARRIVES

@pyuvm.test()
class test_regs_fence_ack(RegsTest):
    # Passes each followed by a fence, with only the fence interrupt enabled. Each fence's response is held
    # to a chosen edge, and while bit 0 is still set from the fence before, the host acknowledges that one
    # with a write of 0x1 to IRQ_STATUS whose later handshake is swept around the edge F at which this
    # fence sets bit 0. A clear before or at F leaves the new fence's bit set.
    irq_enable = IRQ_FENCE
    offsets = (0, -1, -2, -3, 1, 2)
    variants = (("AW and W together", 0, 0), ("AW two edges ahead", -2, 0))
    # three writes of IRQ_ENABLE wait on s_axil for their responses while the acknowledge goes in behind them
    held_variants = variants[:1]
    held_offsets = (-10, -6, -3, -1, 0, 1)
    held_writes = 3

    async def fence_frame(self, env, k, hold):
        """One pass and its fence; returns the fence address and value."""
        sc = self.scene
        small_pass(sc, k)
        fence = (sc.fence(0x7100 + k), 0x7100 + k)
        if hold:
            self.pins.hold = (FENCE_ID, fence[0])
        await env.start_frame(sc)
        return fence

    async def arm(self, env, k):
        """Runs fences until bit 0 is set by a fence, and takes the edge at which a fence sets it from the
        rise of irq_o behind a fence that found bit 0 clear."""
        pins = self.pins
        while True:
            irq = await env.rd(REG_IRQ_STATUS)
            if irq & IRQ_FENCE and self.fence_lag is not None:
                return True
            if irq & IRQ_FENCE:
                await env.wr(REG_IRQ_STATUS, IRQ_FENCE)
            start = pins.edge()
            fence = await self.fence_frame(env, k, hold=False)
            if not await self.settle(env, start, fence, "fence"):
                return False
            b = pins.response_edge(FENCE_ID, start)
            rise = next((c for c in pins.irq_rises if c > b), None)
            if rise is None:
                env._fail(f"fence with bit 0 clear: irq_o did not rise after its response at {b}")
                return False
            lag = rise - IRQ_LAG - b
            if self.fence_lag is None:
                self.fence_lag = lag
                env.log.info(f"a fence sets bit 0 {lag} edges after the B handshake of its record")
            elif lag != self.fence_lag:
                env._fail(f"a fence set bit 0 {lag} edges after its response, and {self.fence_lag} before")
            k += 1000

    async def run_point(self, env, k, variant, offset, held=0):
        name, aw_lead, w_lead = variant
        tag = f"{name} at F{offset:+d}" + (f" behind {held} held responses" if held else "")
        pins = self.pins
        if not await self.arm(env, 100 + k):
            return False
        start = pins.edge()
        fence = await self.fence_frame(env, k, hold=True)
        addr = fence[0]
        if await pins.wait_for(lambda: True if addr in pins.held else None, 40_000, f"{tag}: fence") is None:
            return False
        target = pins.edge() + RELEASE_AHEAD
        pins.release(addr, target)
        event = target + self.fence_lag
        aw, w, answered = await self.clear(REG_IRQ_STATUS, IRQ_FENCE, event + offset + aw_lead,
                                           event + offset + w_lead, held, event + 3)
        if aw is None or w is None:
            return False
        if not await self.settle(env, target, fence, f"{tag}: fence response"):
            return False
        event = pins.response_edge(FENCE_ID, target) + self.fence_lag
        later = max(aw, w)
        want = int(later <= event)
        got = await env.rd(REG_IRQ_STATUS)
        irq_o = sig_int(env.dut.irq_o)
        env.log.info(f"{tag}: later handshake at F{later - event:+d} (AW {aw - event:+d}, W {w - event:+d}, "
                     f"responses {[b - event for b in answered]}); IRQ_STATUS {got:#x} irq_o {irq_o}")
        if (got & IRQ_FENCE, irq_o) != (want, want):
            self.point_failed(env, tag, f"acknowledge with its later handshake at F{later - event:+d}: bit 0 "
                                        f"{got & IRQ_FENCE}, irq_o {irq_o}, expected {want} and {want}")
        self.check_memory(env, tag)
        return True

    async def scenario(self, env):
        self.fence_lag = None
        await super().scenario(env)
