import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

NUM_RD = 6
NUM_WR = 3
RD_OUTSTANDING = 16
WR_OUTSTANDING = 16
LATENCY = 40
MEM_SIZE = 1 << 20
ERR_BASE = 0xF0000
RD_RING, RD_INDEX, RD_VERTEX, RD_BIN, RD_RECORD, RD_LOAD = range(6)
HIGH = (RD_BIN, RD_RECORD)
BEAT = 16


def val(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


def limit_4k(addr, length):
    room = (0x1000 - (addr & 0xFFF)) // BEAT
    return min(length, room)


class SlowRead(AxiRamRead):
    """Serves each burst no earlier than LATENCY cycles after its AR, and fails the error region."""

    def __init__(self, bench, bus, clock, reset, mem):
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)
        self.bench = bench
        self.left = 0

    async def _read(self, address, length):
        if self.left == 0:
            issued, beats = self.bench.ar_log.popleft()
            self.left = beats
            wait = issued + LATENCY - self.bench.cycle
            if wait > 0:
                await ClockCycles(self.bench.clk, wait)
        self.left -= 1
        if address >= ERR_BASE:
            raise ValueError("error region")
        return await super()._read(address, length)


class FailWrite(AxiRamWrite):
    def __init__(self, bus, clock, reset, mem):
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    async def _write(self, address, data):
        if address >= ERR_BASE:
            raise ValueError("error region")
        await super()._write(address, data)


class Bench:
    def __init__(self, dut, seed, pause=True):
        self.dut = dut
        self.clk = dut.clk_i
        self.rng = random.Random(seed)
        self.cycle = 0
        self.ar_log = deque()
        self.mem = Memory(MEM_SIZE)
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.rd = SlowRead(self, bus.read, dut.clk_i, dut.rst_ni, self.mem.mem)
        self.wr = FailWrite(bus.write, dut.clk_i, dut.rst_ni, self.mem.mem)
        self.rd.ar_channel.queue_occupancy_limit = 64
        logging.getLogger("cocotb.tb_mem_arb.m_axi").setLevel(logging.WARNING)
        if pause:
            prng = random.Random(seed + 1)
            for channel in (self.rd.ar_channel, self.rd.r_channel, self.wr.aw_channel,
                            self.wr.w_channel, self.wr.b_channel):
                channel.set_pause_generator(self._pauses(prng))
        self.rd_pending = [deque() for _ in range(NUM_RD)]
        self.rd_cur = [None] * NUM_RD
        self.rd_expect = [deque() for _ in range(NUM_RD)]
        self.wr_pending = [deque() for _ in range(NUM_WR)]
        self.wr_cur = [None] * NUM_WR
        self.wr_beats = [deque() for _ in range(NUM_WR)]
        self.wr_bursts = [0] * NUM_WR
        self.wr_b = [deque() for _ in range(NUM_WR)]
        self.rd_grants = []
        self.bus_errs = []
        self.rd_out = 0
        self.wr_out = 0
        self.rd_out_max = 0
        self.wr_out_max = 0
        self.request_rate = 0.7
        self.errors = []

    @staticmethod
    def _pauses(prng):
        while True:
            yield prng.random() < 0.3

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("rd_ar_addr", "rd_ar_len", "rd_ar_valid", "wr_aw_addr", "wr_aw_len",
                     "wr_aw_valid", "wr_w_data", "wr_w_last", "wr_w_valid"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 5)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.run())

    def fill(self, base, size):
        data = bytes(self.rng.getrandbits(8) for _ in range(size))
        self.mem.write(base, data)

    def check(self, cond, text):
        if not cond:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def busy(self):
        return (any(self.rd_pending[i] or self.rd_cur[i] or self.rd_expect[i] for i in range(NUM_RD))
                or any(self.wr_pending[i] or self.wr_cur[i] or self.wr_beats[i] or self.wr_b[i]
                       for i in range(NUM_WR)))

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(self.clk)
            self.cycle += 1

            # drive read requests
            addr = len_ = valid = 0
            for i in range(NUM_RD):
                if self.rd_cur[i] is None and self.rd_pending[i] and self.rng.random() < self.request_rate:
                    self.rd_cur[i] = self.rd_pending[i].popleft()
                if self.rd_cur[i] is not None:
                    a, n = self.rd_cur[i]
                    addr |= a << (32 * i)
                    len_ |= (n - 1) << (4 * i)
                    valid |= 1 << i
            dut.rd_ar_addr.value = addr
            dut.rd_ar_len.value = len_
            dut.rd_ar_valid.value = valid

            # drive write requests and beats
            addr = len_ = valid = wdata = wlast = wvalid = 0
            for i in range(NUM_WR):
                if self.wr_cur[i] is None and self.wr_pending[i] and self.rng.random() < self.request_rate:
                    self.wr_cur[i] = self.wr_pending[i].popleft()
                if self.wr_cur[i] is not None:
                    a, beats = self.wr_cur[i]
                    addr |= a << (32 * i)
                    len_ |= (len(beats) - 1) << (4 * i)
                    valid |= 1 << i
                if self.wr_beats[i]:
                    data, last = self.wr_beats[i][0]
                    wdata |= data << (128 * i)
                    wlast |= int(last) << i
                    wvalid |= 1 << i
            dut.wr_aw_addr.value = addr
            dut.wr_aw_len.value = len_
            dut.wr_aw_valid.value = valid
            dut.wr_w_data.value = wdata
            dut.wr_w_last.value = wlast
            dut.wr_w_valid.value = wvalid

            await ReadOnly()
            self.sample()

    def sample(self):
        dut = self.dut
        rd_valid = val(dut.rd_ar_valid)
        rd_ready = val(dut.rd_ar_ready)
        r_valid = val(dut.rd_r_valid)
        r_last = val(dut.rd_r_last)
        r_err = val(dut.rd_r_err)

        # read grants and priorities
        granted = rd_valid & rd_ready
        self.check(bin(rd_ready).count("1") <= 1, "more than one read grant")
        for i in range(NUM_RD):
            if granted >> i & 1:
                if i not in HIGH:
                    self.check(not any(rd_valid >> h & 1 for h in HIGH),
                               f"client {i} granted over a record or bin-list request")
                if i == RD_LOAD:
                    self.check(rd_valid == 1 << RD_LOAD, "tile load granted over another client")
                a, n = self.rd_cur[i]
                for k in range(n):
                    beat_addr = a + BEAT * k
                    err = beat_addr >= ERR_BASE
                    data = 0 if err else int.from_bytes(self.mem.read(beat_addr, BEAT), "little")
                    self.rd_expect[i].append((data, k == n - 1, err, a))
                self.rd_grants.append(i)
                self.rd_cur[i] = None

        # read beats in order per client
        if r_valid:
            self.check(bin(r_valid).count("1") == 1, "read beat routed to several clients")
            data = val(dut.rd_r_data)
            for i in range(NUM_RD):
                if r_valid >> i & 1:
                    if not self.rd_expect[i]:
                        self.check(False, f"unexpected read beat for client {i}")
                        continue
                    exp_data, exp_last, exp_err, _ = self.rd_expect[i].popleft()
                    self.check(bool(r_last >> i & 1) == exp_last, f"client {i} r_last")
                    self.check(bool(r_err >> i & 1) == exp_err, f"client {i} r_err")
                    if not exp_err:
                        self.check(data == exp_data, f"client {i} read data {data:x} != {exp_data:x}")

        # writes
        aw_valid = val(dut.wr_aw_valid)
        aw_ready = val(dut.wr_aw_ready)
        w_valid = val(dut.wr_w_valid)
        w_ready = val(dut.wr_w_ready)
        b_valid = val(dut.wr_b_valid)
        b_err = val(dut.wr_b_err)
        for i in range(NUM_WR):
            if (aw_valid & aw_ready) >> i & 1:
                a, beats = self.wr_cur[i]
                for k, data in enumerate(beats):
                    self.wr_beats[i].append((data, k == len(beats) - 1))
                self.wr_b[i].append(a >= ERR_BASE)
                self.wr_cur[i] = None
            if (w_valid & w_ready) >> i & 1:
                self.wr_beats[i].popleft()
            if b_valid >> i & 1:
                if not self.wr_b[i]:
                    self.check(False, f"unexpected write response for client {i}")
                else:
                    self.check(bool(b_err >> i & 1) == self.wr_b[i].popleft(), f"client {i} b_err")

        if val(dut.bus_err):
            self.bus_errs.append((val(dut.bus_err_addr), val(dut.bus_err_client)))

        # AXI side: outstanding bursts
        if val(dut.m_axi_arvalid) and val(dut.m_axi_arready):
            self.ar_log.append((self.cycle, val(dut.m_axi_arlen) + 1))
            self.rd_out += 1
        if val(dut.m_axi_rvalid) and val(dut.m_axi_rready) and val(dut.m_axi_rlast):
            self.rd_out -= 1
        if val(dut.m_axi_awvalid) and val(dut.m_axi_awready):
            self.wr_out += 1
        if val(dut.m_axi_bvalid) and val(dut.m_axi_bready):
            self.wr_out -= 1
        self.rd_out_max = max(self.rd_out_max, self.rd_out)
        self.wr_out_max = max(self.wr_out_max, self.wr_out)
        self.check(self.rd_out <= RD_OUTSTANDING, "too many reads outstanding")
        self.check(self.wr_out <= WR_OUTSTANDING, "too many writes outstanding")

    def random_read(self, client, base=0, span=0x10000):
        addr = base + self.rng.randrange(0, span, BEAT)
        return addr, limit_4k(addr, self.rng.randint(1, 16))

    def random_write(self, client, count):
        base = 0x20000 + client * 0x8000
        for _ in range(count):
            addr = base + self.rng.randrange(0, 0x8000, BEAT)
            beats = [self.rng.getrandbits(128) for _ in range(limit_4k(addr, self.rng.randint(1, 16)))]
            self.wr_pending[client].append((addr, beats))
            self.wr_bursts[client] += 1

    async def drain(self, limit=20000):
        for _ in range(limit):
            await FallingEdge(self.clk)
            if not self.busy():
                break
        await ClockCycles(self.clk, 5)
        await FallingEdge(self.clk)
        assert not self.busy(), (
            f"traffic did not drain: rd_pending {[len(q) for q in self.rd_pending]} "
            f"rd_cur {self.rd_cur} rd_expect {[len(q) for q in self.rd_expect]} "
            f"wr_pending {[len(q) for q in self.wr_pending]} wr_cur {[c is not None for c in self.wr_cur]} "
            f"wr_beats {[len(q) for q in self.wr_beats]} wr_b {[len(q) for q in self.wr_b]} "
            f"errors {self.errors[:5]}")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads and writes from every client against a slow memory with backpressure."""
    bench = Bench(dut, seed=1)
    bench.fill(0, 0x10000)
    await bench.reset()
    for i in range(NUM_RD):
        for _ in range(40):
            bench.rd_pending[i].append(bench.random_read(i))
    final = {}
    for i in range(NUM_WR):
        bench.random_write(i, 30)
        for addr, beats in bench.wr_pending[i]:
            for k, data in enumerate(beats):
                final[addr + BEAT * k] = data
    await bench.drain()
    bench.finish()
    for addr, data in final.items():
        got = int.from_bytes(bench.mem.read(addr, BEAT), "little")
        assert got == data, f"memory at {addr:x} holds {got:x}, expected {data:x}"
    assert val(dut.idle) == 1, "idle low after the traffic drained"
    assert bench.rd_out_max == RD_OUTSTANDING, f"read limit not reached ({bench.rd_out_max})"
    assert not bench.bus_errs


@cocotb.test()
async def test_priorities(dut):
    """Record and bin-list reads first, tile loads last, round robin among ring, index, vertex."""
    bench = Bench(dut, seed=2, pause=False)
    bench.fill(0, 0x10000)
    bench.request_rate = 1.0
    await bench.reset()
    dut.rd_ar_valid.value = 0
    for i in range(NUM_RD):
        for _ in range(12):
            addr = bench.rng.randrange(0, 0x10000, 0x1000)
            bench.rd_pending[i].append((addr, 1))
    await bench.drain()
    bench.finish()
    grants = bench.rd_grants
    first_mid = min(k for k, g in enumerate(grants) if g not in HIGH)
    assert all(g in HIGH for g in grants[:first_mid])
    assert sorted(grants[:first_mid]) == sorted([RD_BIN] * 12 + [RD_RECORD] * 12), grants
    mid = [g for g in grants if g in (RD_RING, RD_INDEX, RD_VERTEX)]
    for k in range(0, 36, 3):
        assert sorted(mid[k:k + 3]) == [0, 1, 2], f"no round robin: {mid}"
    assert grants[-12:] == [RD_LOAD] * 12, grants


@cocotb.test()
async def test_error_responses(dut):
    """SLVERR beats reach the client, and bus_err names the burst's address and client."""
    bench = Bench(dut, seed=3)
    bench.fill(0, 0x10000)
    await bench.reset()
    bench.rd_pending[RD_VERTEX].append((0x1000, 2))
    bench.rd_pending[RD_VERTEX].append((ERR_BASE + 0x200, 4))
    bench.rd_pending[RD_VERTEX].append((0x2000, 3))
    await bench.drain()
    bench.wr_pending[1].append((ERR_BASE + 0x8000, [1, 2]))
    await bench.drain()
    bench.rd_pending[RD_RECORD].append((ERR_BASE + 0x40, 1))
    bench.wr_pending[2].append((0x30000, [5]))
    await bench.drain()
    bench.finish()
    assert bench.bus_errs == [(ERR_BASE + 0x200, RD_VERTEX), (ERR_BASE + 0x8000, 0x8 | 1),
                              (ERR_BASE + 0x40, RD_RECORD)], bench.bus_errs


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset with bursts in flight leaves the arbiter idle and working."""
    bench = Bench(dut, seed=4, pause=False)
    bench.fill(0, 0x10000)
    await bench.reset()
    for i in range(NUM_RD):
        for _ in range(10):
            bench.rd_pending[i].append(bench.random_read(i))
    await ClockCycles(dut.clk_i, 30)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for i in range(NUM_RD):
        bench.rd_pending[i].clear()
        bench.rd_expect[i].clear()
        bench.rd_cur[i] = None
    await ReadOnly()
    assert val(dut.m_axi_arvalid) == 0 and val(dut.rd_ar_ready) == 0
    assert val(dut.m_axi_rready) == 0 and val(dut.m_axi_bready) == 0
    assert val(dut.wr_aw_ready) == 0 and val(dut.wr_w_ready) == 0
    assert val(dut.idle) == 1
    await ClockCycles(dut.clk_i, 5)
    await FallingEdge(dut.clk_i)
    bench.ar_log.clear()
    bench.rd.left = 0
    bench.rd_out = bench.wr_out = 0
    bench.errors.clear()
    dut.rst_ni.value = 1
    for i in range(NUM_RD):
        bench.rd_pending[i].append(bench.random_read(i))
    bench.random_write(0, 2)
    await bench.drain()
    bench.finish()
