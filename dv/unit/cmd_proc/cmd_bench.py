import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

# Register offsets
ID, VERSION, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
RING_BASE, RING_SIZE, RING_RPTR, RING_WPTR, TIME_LIMIT = 0x18, 0x1C, 0x20, 0x24, 0x28
ERR_ADDR, ERR_INFO, POOL_EXT_BASE, POOL_EXT_END, POOL_EXT_ARM = 0x2C, 0x30, 0x34, 0x38, 0x3C
CNT_REJECT, CNT_CULL, LAST_TILE, PASS_COUNT = 0x40, 0x44, 0x48, 0x4C
SIG_STATUS, SIG_PASS, SIG_MISMATCH, SIG_FIRST, SIG_0 = 0x50, 0x54, 0x58, 0x5C, 0x60
HIZ_DROPPED = 0x80

IRQ_FENCE, IRQ_CMD, IRQ_BUS, IRQ_POOL, IRQ_TIME, IRQ_PASS, IRQ_SIG = (1 << b for b in range(7))
DONE, CMD_ERROR, BUS_ERROR, HOST_ABORT, TIME_LIMIT_ST, RING_ERROR = range(6)

OP_NOP, OP_SET_STATE, OP_BEGIN_PASS, OP_DRAW, OP_END_PASS, OP_FENCE, OP_SIGNATURE = range(7)
BEATS = {OP_NOP: 1, OP_SET_STATE: 3, OP_BEGIN_PASS: 7, OP_DRAW: 3, OP_END_PASS: 1, OP_FENCE: 1,
         OP_SIGNATURE: 7}
FENCE_CLIENT = 1
DRAW_STATES = 256
MASK32 = 0xFFFFFFFF


def val(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


# COMMANDS, as lists of 32-bit words padded to whole beats
def command(op, words, beats=None):
    beats = BEATS.get(op, 1) if beats is None else beats
    body = [op | (beats << 8)] + list(words)
    body += [0] * (4 * beats - len(body))
    return body[:4 * beats]


def set_state(state):
    return command(OP_SET_STATE, state)


def begin_pass(layout):
    return command(OP_BEGIN_PASS, layout)


def draw(topology=3, index_type=0, restart=0, vbase=0x1000, stride=16, ibase=0x2000, first=0,
         count=3, restart_index=0xFFFF):
    flags = topology | (index_type << 4) | (restart << 8)
    return command(OP_DRAW, [flags, vbase, stride, ibase, first, count, restart_index])


def end_pass():
    return command(OP_END_PASS, [])


def fence(addr, value):
    return command(OP_FENCE, [addr, value])


def nop():
    return command(OP_NOP, [])


def random_layout(rng):
    words = [rng.randrange(0, 1 << 32, 64), rng.randrange(0, 1 << 16, 64),
             rng.randint(1, 4096) | (rng.randint(1, 4096) << 16)]
    words += [rng.randrange(0, 1 << 32, 64) for _ in range(3)]
    words += [rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(2)]
    for _ in range(8):
        words.append(rng.getrandbits(13) | (rng.getrandbits(13) << 16))
        words.append(rng.getrandbits(13) | (rng.getrandbits(13) << 16))
    return words


def random_state(rng):
    return [rng.getrandbits(32) for _ in range(8)]


# REFERENCE MODEL of the draw path, from the interface description
class Reference:
    def __init__(self):
        self.state = [0] * 8
        self.snap = None
        self.first = True
        self.used = 0
        self.in_pass = False
        self.draws = []
        self.slots = []
        self.passes = []

    def run(self, words):
        pos = 0
        while pos < len(words):
            op = words[pos] & 0xFF
            beats = (words[pos] >> 8) & 0xFF
            body = words[pos + 1:pos + 4 * beats]
            pos += 4 * beats
            if op == OP_SET_STATE:
                self.state = body[:8]
            elif op == OP_BEGIN_PASS:
                self.in_pass = True
                self.first = True
                self.used = 0
                self.passes.append(body[:25])
            elif op == OP_DRAW:
                if self.first or self.state != self.snap:
                    slot = 0 if self.first else self.used
                    assert slot < DRAW_STATES, "reference: table overflow"
                    self.used = slot + 1
                    self.first = False
                    self.snap = list(self.state)
                    self.slots.append((slot, list(self.state)))
                self.draws.append(dict(topology=body[0] & 7, index_type=(body[0] >> 4) & 3,
                                       restart_en=(body[0] >> 8) & 1, vertex_base=body[1],
                                       vertex_stride=body[2] & 0xFFF, index_base=body[3],
                                       first=body[4], count=body[5], restart_index=body[6],
                                       draw_idx=self.used - 1, state=list(self.snap), eop=0))
            elif op == OP_END_PASS and self.in_pass:
                self.in_pass = False
                self.draws.append(dict(eop=1))


def hiz_dropped(count, completed):
    """HIZ_DROPPED after a pass that dropped count blocks."""
    return min(count, (1 << 31) - 1) | (int(completed) << 31)


def state_words(value):
    return [(value >> (32 * j)) & MASK32 for j in range(8)]


class Bench:
    def __init__(self, dut, seed=0):
        self.dut = dut
        self.clk = dut.clk_i
        self.rng = random.Random(seed)
        self.cycle = 0
        self.mem = {}
        self.ring_base = 0x10F00
        self.ring_size = 1024
        self.wptr = 0
        self.ring_latency = 20
        self.ring_bursts = deque()
        self.ring_beat = None
        self.ring_err_addrs = set()
        self.ring_ars = []
        self.fence_writes = []
        self.record_writes = []
        self.fence_aws = deque()
        self.fence_beats = []
        self.fence_b = deque()
        self.fence_open = 0
        self.aw_valid_q = 0
        self.b_latency = 5
        self.record_b_latency = 5
        self.b_err_addrs = set()
        self.b_cycles = []
        self.sig_layouts = []
        self.planned = {}
        self.plan_open = None
        self.plan_results = {}
        self.draws = []
        self.slot_writes = []
        self.events = []
        self.draw_ready_rate = 0.6
        self.auto_pass = True
        self.geom_delay = 15
        self.render_delay = 25
        self.pending_geom = []
        self.pending_render = []
        self.idle_hold = 0
        self.idle_left = 0
        self.abort_q = 0
        self.irq_q = 0
        self.inputs = {}
        self.pool_arms = []
        self.lite_busy = False
        self.layouts = []
        self.drop_rng = random.Random(seed + 1000)
        self.drop_rate = 0.0
        self.drop_on = False
        self.drops = 0
        self.drop_counts = []
        self.pass_end_q = 0
        self.hiz_q = 0
        self.hiz_after = []
        self.hiz_moved = []

    # SETUP
    async def start(self, reset_cycles=5):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.drive_idle_inputs()
        dut.rst_ni.value = 0
        await ClockCycles(self.clk, reset_cycles)
        await FallingEdge(self.clk)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.run())

    def drive_idle_inputs(self):
        dut = self.dut
        for name in ("s_axil_awaddr", "s_axil_awvalid", "s_axil_wdata", "s_axil_wvalid",
                     "s_axil_bready", "s_axil_araddr", "s_axil_arvalid", "s_axil_rready",
                     "ring_ar_ready", "ring_r_data", "ring_r_err", "ring_r_last", "ring_r_valid",
                     "fence_aw_ready", "fence_w_ready", "fence_b_err", "fence_b_valid",
                     "draw_ready", "geom_done", "render_done", "pool_stall", "bus_err",
                     "bus_err_addr", "bus_err_client", "bus_err_pending", "reject_inc",
                     "cull_inc", "tile_stored",
                     "tile_stored_idx", "sig_values", "sig_busy", "hiz_drop"):
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF
        dut.units_idle.value = 1

    # MEMORY
    def write_words(self, addr, words):
        for k, word in enumerate(words):
            self.mem[addr + 4 * k] = word & MASK32

    def read_beat(self, addr):
        return sum(self.mem.get(addr + 4 * k, 0) << (32 * k) for k in range(4))

    async def setup_ring(self, base=None, size=None, enable=True):
        self.ring_base = self.ring_base if base is None else base
        self.ring_size = self.ring_size if size is None else size
        await self.write(RING_BASE, self.ring_base)
        await self.write(RING_SIZE, self.ring_size)
        await self.write(RING_RPTR, 0)
        await self.write(RING_WPTR, 0)
        self.wptr = 0
        if enable:
            await self.write(CTRL, 1)

    def place(self, commands):
        """Writes commands into the ring at the write pointer and returns their offsets."""
        offsets = []
        for words in commands:
            offsets.append(self.wptr)
            for k in range(0, len(words), 4):
                self.write_words(self.ring_base + self.wptr, words[k:k + 4])
                self.wptr = (self.wptr + 16) % self.ring_size
        return offsets

    async def submit(self, commands):
        offsets = self.place(commands)
        await self.write(RING_WPTR, self.wptr)
        return offsets

    # AXI4-LITE
    async def write(self, addr, data, strb=0xF, order="together"):
        dut = self.dut
        for _ in range(200):
            if not self.lite_busy:
                break
            await FallingEdge(self.clk)
        else:
            raise AssertionError("AXI4-Lite port still busy with another access")
        self.lite_busy = True
        await FallingEdge(self.clk)
        aw_left = True
        w_left = True
        wait = 0
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data & MASK32
        dut.s_axil_wstrb.value = strb
        dut.s_axil_awvalid.value = int(order != "w_first")
        dut.s_axil_wvalid.value = int(order != "aw_first")
        dut.s_axil_bready.value = 1
        resp = None
        while resp is None:
            await ReadOnly()
            if val(dut.s_axil_awvalid) and val(dut.s_axil_awready):
                aw_left = False
            if val(dut.s_axil_wvalid) and val(dut.s_axil_wready):
                w_left = False
            if val(dut.s_axil_bvalid):
                resp = val(dut.s_axil_bresp)
            await FallingEdge(self.clk)
            wait += 1
            dut.s_axil_awvalid.value = int(aw_left and (order != "w_first" or wait > 3))
            dut.s_axil_wvalid.value = int(w_left and (order != "aw_first" or wait > 3))
            assert wait < 50, "AXI4-Lite write hangs"
        dut.s_axil_bready.value = 0
        self.lite_busy = False
        return resp

    async def read_resp(self, addr):
        dut = self.dut
        for _ in range(200):
            if not self.lite_busy:
                break
            await FallingEdge(self.clk)
        else:
            raise AssertionError("AXI4-Lite port still busy with another access")
        self.lite_busy = True
        await FallingEdge(self.clk)
        dut.s_axil_araddr.value = addr
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        result = None
        wait = 0
        while result is None:
            await ReadOnly()
            ar_done = val(dut.s_axil_arvalid) and val(dut.s_axil_arready)
            if val(dut.s_axil_rvalid):
                result = (val(dut.s_axil_rdata), val(dut.s_axil_rresp))
            await FallingEdge(self.clk)
            if ar_done:
                dut.s_axil_arvalid.value = 0
            wait += 1
            assert wait < 50, "AXI4-Lite read hangs"
        dut.s_axil_rready.value = 0
        self.lite_busy = False
        return result

    async def read(self, addr):
        data, resp = await self.read_resp(addr)
        assert resp == 0, f"read of {addr:#x} answered {resp}"
        return data

    # CYCLE LOOP
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(self.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        rng = self.rng

        # ring reads
        dut.ring_ar_ready.value = int(rng.random() < 0.7)
        beat = None
        if self.ring_bursts and self.ring_bursts[0][0] <= self.cycle and rng.random() < 0.8:
            start, addr, left = self.ring_bursts[0]
            beat = (addr, left == 1)
            if left == 1:
                self.ring_bursts.popleft()
            else:
                self.ring_bursts[0] = (start, addr + 16, left - 1)
        self.ring_beat = beat
        if beat:
            addr, last = beat
            dut.ring_r_valid.value = 1
            dut.ring_r_data.value = self.read_beat(addr)
            dut.ring_r_err.value = int(addr in self.ring_err_addrs)
            dut.ring_r_last.value = int(last)
        else:
            dut.ring_r_valid.value = 0

        # fence writes, whose error responses the memory arbiter also reports two cycles later,
        # pending from the cycle after the response
        dut.fence_aw_ready.value = int(rng.random() < 0.6)
        dut.fence_w_ready.value = int(rng.random() < 0.6)
        if self.fence_b and self.fence_b[0][0] <= self.cycle:
            _, addr, err = self.fence_b.popleft()
            dut.fence_b_valid.value = 1
            dut.fence_b_err.value = int(err)
            self.fence_open -= 1
            self.b_cycles.append((self.cycle, addr))
            if err:
                self.pulse("bus_err", 1, delay=2)
                self.pulse("bus_err_addr", addr, delay=2)
                self.pulse("bus_err_client", 8 | FENCE_CLIENT, delay=2)
                self.pulse("bus_err_pending", 1, length=2, delay=1)
        else:
            dut.fence_b_valid.value = 0
            dut.fence_b_err.value = 0

        # AXI4-Lite accesses planned for an exact cycle
        self.drive_planned()

        # draws and pass responses
        dut.draw_ready.value = int(rng.random() < self.draw_ready_rate)
        dut.geom_done.value = int(self.cycle in self.pending_geom)
        dut.render_done.value = int(self.cycle in self.pending_render)

        if self.idle_left > 0:
            self.idle_left -= 1
        dut.units_idle.value = int(self.idle_left == 0)

        # blocks dropped by hierarchical depth, from the cycle after the pass start to its end
        drop = self.drop_on and self.drop_rng.random() < self.drop_rate
        dut.hiz_drop.value = int(drop)
        self.drops += int(drop)

        for name, values in list(self.inputs.items()):
            if values:
                getattr(dut, name).value = values.popleft()
            else:
                del self.inputs[name]

    def sample(self):
        dut = self.dut
        c = self.cycle
        if val(dut.ring_ar_valid) and val(dut.ring_ar_ready):
            addr = val(dut.ring_ar_addr)
            beats = val(dut.ring_ar_len) + 1
            self.ring_ars.append((addr, beats))
            start = max([c + self.ring_latency] + [b[0] for b in self.ring_bursts])
            self.ring_bursts.append((start, addr, beats))

        # One write at a time on the fence client: a fence record or a region record
        aw_valid = val(dut.fence_aw_valid)
        if aw_valid and not self.aw_valid_q:
            self.events.append((c, "aw_valid", val(dut.fence_aw_addr)))
        self.aw_valid_q = aw_valid
        if val(dut.fence_aw_valid) and val(dut.fence_aw_ready):
            assert self.fence_open == 0 and not self.fence_aws, f"cycle {c}: second write open"
            self.fence_aws.append((val(dut.fence_aw_addr), val(dut.fence_aw_len) + 1))
            self.fence_open += 1
        if val(dut.fence_w_valid) and val(dut.fence_w_ready):
            self.fence_beats.append((val(dut.fence_w_data), val(dut.fence_w_strb),
                                     val(dut.fence_w_last)))
            if not self.fence_aws:
                assert self.fence_open == 0 and len(self.fence_beats) <= 4, \
                    f"cycle {c}: W beats without an open write"
        if self.fence_aws and len(self.fence_beats) >= self.fence_aws[0][1]:
            addr, beats = self.fence_aws.popleft()
            burst = self.fence_beats[:beats]
            del self.fence_beats[:beats]
            for k, (_, strb, last) in enumerate(burst):
                assert strb == 0xFFFF and last == int(k == beats - 1), f"cycle {c}: beat {k}"
            words = [w for data, _, _ in burst for w in state_words(data)[:4]]
            self.write_words(addr, words)
            if beats == 1:
                self.fence_writes.append((c, addr, words))
                self.events.append((c, "fence", words[0]))
                latency = self.b_latency
            else:
                assert beats == 4 and addr % 64 == 0, f"record burst of {beats} beats at {addr:#x}"
                self.record_writes.append((c, addr, words))
                self.events.append((c, "record", words[0]))
                latency = self.record_b_latency
            self.fence_b.append((c + latency, addr, addr in self.b_err_addrs))

        if val(dut.draw_valid) and val(dut.draw_ready):
            if val(dut.draw_eop):
                record = dict(eop=1)
                if self.auto_pass:
                    self.pending_geom.append(c + self.geom_delay)
            else:
                record = dict(topology=val(dut.draw_topology), index_type=val(dut.draw_index_type),
                              restart_en=val(dut.draw_restart_en),
                              vertex_base=val(dut.draw_vertex_base),
                              vertex_stride=val(dut.draw_vertex_stride),
                              index_base=val(dut.draw_index_base), first=val(dut.draw_first),
                              count=val(dut.draw_count), restart_index=val(dut.draw_restart_index),
                              draw_idx=val(dut.draw_idx), state=state_words(val(dut.draw_state)),
                              eop=0)
            self.draws.append(record)
            self.events.append((c, "draw", record["eop"]))
        if val(dut.dst_we):
            self.slot_writes.append((val(dut.dst_waddr), state_words(val(dut.dst_wdata))))
        hiz = val(dut.hiz_dropped)
        if self.pass_end_q:
            self.hiz_after.append(hiz)
        elif hiz != self.hiz_q:
            self.hiz_moved.append((c, hiz))
        self.hiz_q = hiz
        self.pass_end_q = val(dut.pass_end)
        if self.pass_end_q:
            self.events.append((c, "pass_end", None))
            self.drop_counts.append(self.drops)
            self.drop_on = False
        if val(dut.pass_start):
            self.drops = 0
            self.drop_on = True
            self.events.append((c, "pass_start", None))
            self.layouts.append(self.pass_layout())
            self.sig_layouts.append(self.sig_layout())
        if val(dut.geom_done):
            self.events.append((c, "geom_done", None))
        if val(dut.render_start):
            self.events.append((c, "render_start", None))
            if self.auto_pass:
                self.pending_render.append(c + self.render_delay)
        abort = val(dut.abort)
        if abort and not self.abort_q:
            self.events.append((c, "abort", None))
            self.idle_left = self.idle_hold
        if not abort and self.abort_q:
            self.events.append((c, "abort_end", None))
        self.abort_q = abort
        if val(dut.pool_arm):
            self.pool_arms.append(c)
        if val(dut.render_done):
            self.events.append((c, "render_done", None))
        if val(dut.bus_err):
            self.events.append((c, "bus_err", val(dut.bus_err_client)))
        if val(dut.irq) and not self.irq_q:
            self.events.append((c, "irq", None))
        self.irq_q = val(dut.irq)
        self.sample_planned()

    # PLANNED ACCESSES
    # The host side of an access set for one cycle: a read's AR or a write's AW and W
    # handshake at the clock edge that ends that cycle.
    def plan(self, cycle, addr, data=None):
        assert cycle not in self.planned and cycle > self.cycle + 1, f"cannot plan cycle {cycle}"
        self.planned[cycle] = (addr, data)

    async def access_at(self, cycle, addr, data=None):
        """Reads (data None) or writes addr with its handshake in the given cycle."""
        for _ in range(200):
            if not self.lite_busy:
                break
            await FallingEdge(self.clk)
        self.lite_busy = True
        self.plan(cycle, addr, data)
        while cycle not in self.plan_results:
            await FallingEdge(self.clk)
        self.lite_busy = False
        return self.plan_results.pop(cycle)

    def drive_planned(self):
        dut = self.dut
        if self.plan_open and self.plan_open[2] == self.cycle - 1:
            dut.s_axil_arvalid.value = 0
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
        if self.plan_open and self.plan_open[3]:
            dut.s_axil_rready.value = 0
            dut.s_axil_bready.value = 0
            self.plan_results[self.plan_open[2]] = self.plan_open[3][0]
            self.plan_open = None
        if self.cycle in self.planned:
            assert self.plan_open is None, "planned accesses overlap"
            addr, data = self.planned.pop(self.cycle)
            if data is None:
                dut.s_axil_araddr.value = addr
                dut.s_axil_arvalid.value = 1
                dut.s_axil_rready.value = 1
            else:
                dut.s_axil_awaddr.value = addr
                dut.s_axil_wdata.value = data & MASK32
                dut.s_axil_wstrb.value = 0xF
                dut.s_axil_awvalid.value = 1
                dut.s_axil_wvalid.value = 1
                dut.s_axil_bready.value = 1
            self.plan_open = [addr, data, self.cycle, None]

    def sample_planned(self):
        dut = self.dut
        if self.plan_open is None:
            return
        addr, data, start, done = self.plan_open
        if self.cycle == start:
            if data is None:
                assert val(dut.s_axil_arready), f"read planned at cycle {start} not taken"
            else:
                assert val(dut.s_axil_awready) and val(dut.s_axil_wready), \
                    f"write planned at cycle {start} not taken"
        if done is None and data is None and val(dut.s_axil_rvalid):
            self.plan_open[3] = (val(dut.s_axil_rdata),)
        elif done is None and data is not None and val(dut.s_axil_bvalid):
            self.plan_open[3] = (val(dut.s_axil_bresp),)

    # HELPERS
    def pulse(self, name, value=1, length=1, delay=0):
        self.inputs[name] = deque([0] * delay + [value] * length + [0])

    def report_error(self, cycle, addr, client, held=0):
        """The arbiter's report of an error response on bus_err in the given cycle. A write error
        is pending from the cycle after its response reached the client, two cycles before the
        report, and read errors reported meanwhile hold it back by held cycles more."""
        delay = cycle - self.cycle - 1
        assert delay >= held + 1, f"report at cycle {cycle} planned too late"
        self.pulse("bus_err", 1, delay=delay)
        self.pulse("bus_err_addr", addr, delay=delay)
        self.pulse("bus_err_client", client, delay=delay)
        if client & 8:
            self.pulse("bus_err_pending", 1, length=2 + held, delay=delay - 1 - held)

    async def wait_for(self, predicate, limit=5000, text="condition"):
        for _ in range(limit):
            await FallingEdge(self.clk)
            if predicate():
                return
        raise AssertionError(f"timed out waiting for {text}")

    async def feed(self, commands, limit=10000):
        """Places commands as the ring frees up, ringing the doorbell after each group."""
        pending = deque(commands)
        start = self.cycle
        while pending:
            rptr = await self.read(RING_RPTR)
            free = self.ring_size - 16 - ((self.wptr - rptr) % self.ring_size)
            group = []
            while pending and 4 * len(pending[0]) <= free:
                free -= 4 * len(pending[0])
                group.append(pending.popleft())
            if group:
                start = self.cycle
                await self.submit(group)
            else:
                assert self.cycle - start < limit, f"ring not freed in {limit} cycles, read pointer {rptr:#x}"
                await ClockCycles(self.clk, 20)

    async def wait_idle(self, limit=5000):
        for _ in range(limit // 8):
            await ClockCycles(self.clk, 8)
            status = await self.read(STATUS)
            if status & 1:
                return status
        raise AssertionError("command processor never idle")

    def sig_layout(self):
        dut = self.dut
        rects = val(dut.sig_rect)
        out = [val(dut.sig_enable)]
        for r in range(8):
            rect = (rects >> (52 * r)) & ((1 << 52) - 1)
            out.append(((rect >> 39) & 0x1FFF, (rect >> 26) & 0x1FFF, (rect >> 13) & 0x1FFF,
                        rect & 0x1FFF))
        return out

    def pass_layout(self):
        dut = self.dut
        clip = val(dut.pass_clip)
        words = [val(dut.pass_target_base), val(dut.pass_target_stride),
                 val(dut.pass_target_w) | (val(dut.pass_target_h) << 16), val(dut.pass_bin_base),
                 val(dut.pass_pool_base), val(dut.pass_pool_end), val(dut.pass_clear_color),
                 val(dut.pass_clear_depth) | (val(dut.pass_clear_stencil) << 24),
                 val(dut.pass_color_load) | (val(dut.pass_store_en) << 1) |
                 (val(dut.pass_hiz_en) << 2)]
        for r in range(8):
            rect = (clip >> (52 * r)) & ((1 << 52) - 1)
            y1, x1 = rect & 0x1FFF, (rect >> 13) & 0x1FFF
            y0, x0 = (rect >> 26) & 0x1FFF, (rect >> 39) & 0x1FFF
            words += [x0 | (y0 << 16), x1 | (y1 << 16)]
        return words


def expected_layout(words):
    out = [words[0], words[1] & 0xFFFF, words[2] & 0x1FFF1FFF] + words[3:8] + [words[8] & 7]
    for r in range(8):
        out += [words[9 + 2 * r] & 0x1FFF1FFF, words[10 + 2 * r] & 0x1FFF1FFF]
    return out


# REGION SIGNATURES, from the interface description
class SigConfig:
    def __init__(self, base=0, slots=1, enable=0, compare=0, rects=None, expected=None):
        self.base = base
        self.slots = slots
        self.enable = enable
        self.compare = compare
        self.rects = list(rects) if rects else [(0, 0, 0, 0)] * 8
        self.expected = list(expected) if expected else [0] * 8

    @classmethod
    def random(cls, rng, base=None, slots=None, enable=None, compare=None):
        return cls(base=rng.randrange(0, 1 << 32, 64) if base is None else base,
                   slots=1 << rng.randint(0, 8) if slots is None else slots,
                   enable=rng.getrandbits(8) if enable is None else enable,
                   compare=rng.getrandbits(8) if compare is None else compare,
                   rects=[tuple(rng.getrandbits(13) for _ in range(4)) for _ in range(8)],
                   expected=[rng.getrandbits(32) for _ in range(8)])

    def command(self, rng=None, beats=7):
        """The SIGNATURE command, with random bits in every field that is ignored."""
        junk = (lambda bits: rng.getrandbits(bits)) if rng else (lambda bits: 0)
        words = [self.base, self.slots | (junk(7) << 9) | (self.enable << 16) | (self.compare << 24)]
        for x0, y0, x1, y1 in self.rects:
            words += [x0 | (junk(3) << 13) | (y0 << 16) | (junk(3) << 29),
                      x1 | (junk(3) << 13) | (y1 << 16) | (junk(3) << 29)]
        words += self.expected + [junk(32)]
        return command(OP_SIGNATURE, words, beats)

    def layout(self):
        return [self.enable] + [tuple(v & 0x1FFF for v in rect) for rect in self.rects]

    def address(self, n):
        return (self.base + 64 * (n % self.slots)) & MASK32


def signature_off():
    """A SIGNATURE that enables no region."""
    return SigConfig(slots=1)


def sig_record(cfg, pass_num, status, store, values):
    """The 16 record words of a pass that has a region of cfg enabled."""
    valid = int(status == DONE and bool(store))
    used = cfg.compare & cfg.enable
    sigs = [values[r] if valid and (cfg.enable >> r) & 1 else 0 for r in range(8)]
    mismatch = sum(1 << r for r in range(8)
                   if valid and (used >> r) & 1 and sigs[r] != cfg.expected[r])
    word = mismatch | (cfg.enable << 8) | (used << 16) | (status << 24) | (valid << 31)
    return [pass_num, word] + sigs + [0] * 5 + [pass_num]


def sig_values_word(values):
    return sum((v & MASK32) << (32 * r) for r, v in enumerate(values))


def layout_with(rng, store=True, load=False):
    words = random_layout(rng)
    words[8] = int(load) | (int(store) << 1)
    return words
