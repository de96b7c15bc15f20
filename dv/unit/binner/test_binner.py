import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import binner_model as bm

CLK_NS = 10
TILE_STATES = 256
HANDSHAKE_LIMIT = 20000  # cycles a record may wait for ready
WR_OUTSTANDING = 16      # write bursts in flight, as configured in tb_binner

# Added to every test's seed to try other streams; 0 in regressions
SEED_OFFSET = int(os.environ.get("BINNER_SEED_OFFSET", "0"))

BIN_BASE = 0x0001_0000
POOL_BASE = 0x0002_0000
POOL_END = 0x0004_0000


def to_int_x(value):
    """Value with unknown bits read as zero, and the mask of unknown bits."""
    text = str(value)
    known = int("".join(c if c in "01" else "0" for c in text), 2)
    unknown = int("".join("0" if c in "01" else "1" for c in text), 2)
    return known, unknown


class Memory:
    """Write port model with random ready and B latency that checks the burst rules."""

    def __init__(self, dut, rng, ready_prob=0.8, b_latency=(0, 20)):
        self.dut = dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.b_latency = b_latency
        self.bytes = {}
        self.written = set()
        self.bursts = []
        self.regions = []
        self.cycle = 0
        self.aw_times = []
        self.errors = []
        self.max_pending = 0

    def reset_pass(self, regions):
        self.written = set()
        self.bursts = []
        self.regions = list(regions)

    def add_region(self, region):
        self.regions.append(region)

    def read(self, addr, nbytes):
        return sum(self.bytes.get(addr + i, 0) << (8 * i) for i in range(nbytes))

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def run(self):
        dut = self.dut
        bursts = []
        beat = 0
        b_queue = []
        aw_hold = None
        w_hold = None
        dut.aw_ready_i.value = 0
        dut.w_ready_i.value = 0
        dut.b_valid_i.value = 0
        dut.b_err_i.value = 0
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            aw_valid = int(dut.aw_valid_o.value)
            w_valid = int(dut.w_valid_o.value)
            aw_ready = int(dut.aw_ready_i.value)
            w_ready = int(dut.w_ready_i.value)

            # address channel
            if aw_valid:
                addr = int(dut.aw_addr_o.value)
                length = int(dut.aw_len_o.value) + 1
                if aw_hold is not None and aw_hold != (addr, length):
                    self.fail("AW payload changed while waiting")
                aw_hold = (addr, length)
                if aw_ready:
                    aw_hold = None
                    if addr % 16:
                        self.fail(f"unaligned AW {addr:#x}")
                    if (addr % bm.PAGE) + 16 * length > bm.PAGE:
                        self.fail(f"burst {addr:#x} x{length} crosses 4 KB")
                    bursts.append((addr, length, self.cycle))
                    self.aw_times.append(self.cycle)
            elif aw_hold is not None:
                self.fail("AW valid dropped before ready")

            # data channel, no gap allowed once the address is taken
            if bursts and bursts[0][2] < self.cycle and not w_valid:
                self.fail("gap in W beats")
            if w_valid:
                data, unknown = to_int_x(dut.w_data_o.value)
                if unknown:
                    self.fail("unknown bits on W data")
                strb = int(dut.w_strb_o.value)
                last = int(dut.w_last_o.value)
                if w_hold is not None and w_hold != (data, strb, last):
                    self.fail("W payload changed while waiting")
                w_hold = (data, strb, last)
                if w_ready:
                    w_hold = None
                    if not bursts or bursts[0][2] == self.cycle:
                        self.fail("W beat without a burst")
                    else:
                        burst = bursts[0]
                        addr = burst[0] + 16 * beat
                        if last != (beat == burst[1] - 1):
                            self.fail(f"bad WLAST at beat {beat} of {burst[1]}")
                        for i in range(16):
                            if (strb >> i) & 1:
                                byte_addr = addr + i
                                if byte_addr in self.written:
                                    self.fail(f"byte {byte_addr:#x} written twice")
                                if not any(lo <= byte_addr < hi for lo, hi in self.regions):
                                    self.fail(f"write outside the pass regions at {byte_addr:#x}")
                                self.written.add(byte_addr)
                                self.bytes[byte_addr] = (data >> (8 * i)) & 0xFF
                        beat += 1
                        if beat == burst[1]:
                            bursts.pop(0)
                            beat = 0
                            self.bursts.append(burst[:2])
                            lo, hi = self.b_latency
                            b_queue.append(self.cycle + self.rng.randint(lo, hi))
                            self.max_pending = max(self.max_pending, len(b_queue) + len(bursts))

            # responses in order
            if int(dut.b_valid_i.value):
                b_queue.pop(0)
            send_b = bool(b_queue) and b_queue[0] <= self.cycle
            dut.b_valid_i.value = int(send_b)
            dut.aw_ready_i.value = int(self.rng.random() < self.ready_prob)
            dut.w_ready_i.value = int(self.rng.random() < self.ready_prob)


class Bench:
    def __init__(self, dut, seed, **mem_args):
        self.dut = dut
        seed += 1000 * SEED_OFFSET
        self.rng = random.Random(seed)
        self.mem = Memory(dut, random.Random(seed + 1), **mem_args)
        self.cycle = 0
        self.accept_times = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLK_NS, unit="ns").start())
        for name in ("abort_i", "pass_start_i", "rec_valid_i", "pool_arm_i", "ts_re_i",
                     "ts_clr_i", "ts_idx_i", "ts_clr_idx_i", "rec_i", "pool_ext_base_i",
                     "pool_ext_end_i", "target_w_i", "target_h_i", "bin_base_i",
                     "pool_base_i", "pool_end_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.mem.run())
        cocotb.start_soon(self.count())
        await self.wait_idle(TILE_STATES + 100)

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    async def wait_idle(self, limit):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.idle_o.value):
                return
        raise AssertionError("binner never became idle")

    async def begin_pass(self, width, height, pool_base=POOL_BASE, pool_end=POOL_END):
        dut = self.dut
        self.width, self.height = width, height
        self.expect = bm.Expect(width, height)
        self.ntiles = self.expect.tiles_x * self.expect.tiles_y
        assert self.ntiles <= TILE_STATES
        self.mem.reset_pass([(BIN_BASE, BIN_BASE + 64 * self.ntiles), (pool_base, pool_end)])
        dut.target_w_i.value = width
        dut.target_h_i.value = height
        dut.bin_base_i.value = BIN_BASE
        dut.pool_base_i.value = pool_base
        dut.pool_end_i.value = pool_end
        dut.pass_start_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.pass_start_i.value = 0

    async def send(self, value, gap_prob=0.0):
        dut = self.dut
        while self.rng.random() < gap_prob:
            dut.rec_valid_i.value = 0
            await RisingEdge(dut.clk_i)
        dut.rec_i.value = value
        dut.rec_valid_i.value = 1
        for _ in range(HANDSHAKE_LIMIT):
            await RisingEdge(dut.clk_i)
            if int(dut.rec_ready_o.value):
                break
        else:
            raise AssertionError(f"record not taken in {HANDSHAKE_LIMIT} cycles")
        self.accept_times.append(self.cycle)
        dut.rec_valid_i.value = 0

    async def send_record(self, rec, gap_prob=0.0):
        self.expect.add(rec)
        await self.send(rec.pack(), gap_prob)

    async def end_pass(self, limit=20000):
        await self.send(bm.eop_token())
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.geom_done_o.value):
                return
        raise AssertionError("geom_done never came")

    async def read_tile_states(self, clear=False):
        """Reads every tile state through the scheduler port, clearing behind the reads."""
        dut = self.dut
        states = []
        for t in range(self.ntiles):
            dut.ts_re_i.value = 1
            dut.ts_idx_i.value = t
            if clear and t > 0:
                dut.ts_clr_i.value = 1
                dut.ts_clr_idx_i.value = t - 1
            await RisingEdge(dut.clk_i)
            dut.ts_re_i.value = 0
            dut.ts_clr_i.value = 0
            # the port is registered, so the data shows two edges after the read
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            word = int(dut.ts_rdata_o.value)
            states.append((word >> 5, (word >> 1) & 0xF, word & 1))
            await RisingEdge(dut.clk_i)
        if clear:
            dut.ts_clr_i.value = 1
            dut.ts_clr_idx_i.value = self.ntiles - 1
            await RisingEdge(dut.clk_i)
            dut.ts_clr_i.value = 0
        return states

    def check_lists(self, states, rec_regions):
        """Walks every tile's chain and compares it with the model."""
        mem = self.mem
        assert not mem.errors, "\n".join(mem.errors[:10])
        expect = self.expect
        seen_addr = {}
        for t in range(self.ntiles):
            tail64, count, nonempty = states[t]
            want = expect.lists[t]
            if not want:
                assert nonempty == 0, f"tile {t} nonempty without primitives"
                continue
            assert nonempty == 1, f"tile {t} should be nonempty"
            entries = []
            block = BIN_BASE + 64 * t
            while True:
                if block // 64 == tail64:
                    for w in range(count):
                        entries.append(mem.read(block + 4 * w, 4))
                    break
                for w in range(bm.ENTRIES_PER_BLOCK):
                    entries.append(mem.read(block + 4 * w, 4))
                link = mem.read(block + 60, 4)
                assert link != 0 and len(entries) <= len(want), f"tile {t}: broken chain"
                block = link * 64
            assert len(entries) == len(want), f"tile {t}: {len(entries)} entries, want {len(want)}"
            for entry, index in zip(entries, want):
                rec = expect.records[index]
                length = entry >> 28
                addr = (entry & bm.mask(28)) * 16
                assert length == rec.length, f"tile {t}: record {index} length {length}"
                if index in seen_addr:
                    assert seen_addr[index] == addr, f"record {index} at two addresses"
                seen_addr[index] = addr
        # every record in memory with its sequence number, placed by the rules
        placed = sorted((addr, index) for index, addr in seen_addr.items())
        for index, rec in enumerate(expect.records):
            if index not in seen_addr:
                continue
            addr = seen_addr[index]
            assert (addr % bm.PAGE) + 16 * rec.length <= bm.PAGE, f"record {index} straddles a page"
            assert any(lo <= addr and addr + 16 * rec.length <= hi for lo, hi in rec_regions), \
                f"record {index} outside the pool"
            for k, beat in enumerate(rec.written_beats(index)):
                got = mem.read(addr + 16 * k, 16)
                assert got == beat, f"record {index} beat {k} differs"
        for (a0, i0), (a1, i1) in zip(placed, placed[1:]):
            assert i1 > i0, "records out of order in the pool"
            assert a1 >= a0 + 16 * expect.records[i0].length, "records overlap"

    def split_bursts(self, pool_base):
        """Record bursts and bin block writes of the pass, told apart by the record addresses."""
        addrs = self.check_record_addresses(pool_base)
        low = pool_base
        high = max(addr + 16 * rec.length for addr, rec in zip(addrs, self.expect.records))
        records = [b for b in self.mem.bursts if low <= b[0] < high]
        blocks = [b for b in self.mem.bursts if not low <= b[0] < high]
        return records, blocks

    def check_record_addresses(self, pool_base):
        """Without exhaustion the record addresses follow from the sequence alone."""
        ptr = pool_base
        addrs = []
        for rec in self.expect.records:
            if (ptr % bm.PAGE) + 16 * rec.length > bm.PAGE:
                ptr = (ptr // bm.PAGE + 1) * bm.PAGE
            addrs.append(ptr)
            ptr += 16 * rec.length
        return addrs


async def finish_and_check(bench, rec_regions, exact_pool=None):
    await bench.end_pass()
    states = await bench.read_tile_states(clear=True)
    bench.check_lists(states, rec_regions)
    if exact_pool is not None:
        addrs = bench.check_record_addresses(exact_pool)
        for index, rec in enumerate(bench.expect.records):
            got = bench.mem.read(addrs[index], 16)
            assert got == rec.written_beats(index)[0], f"record {index} not at {addrs[index]:#x}"
    await bench.wait_idle(1000)
    again = await bench.read_tile_states()
    assert all(s == (0, 0, 0) for s in again), "tile states not cleared"
    return states


@cocotb.test()
async def test_random_stream(dut):
    """Random triangles, lines and points of 3 to 14 beats on a 16x10 tile target."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.begin_pass(500, 300)
    count = 0
    while count < 300:
        rec = bm.random_primitive(bench.rng, 500, 300)
        if rec is None:
            continue
        await bench.send_record(rec, gap_prob=0.3)
        count += 1
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)


@cocotb.test()
async def test_drops_and_small_target(dut):
    """Dropped tokens between records, a one-tile target and an empty second pass."""
    bench = Bench(dut, 12)
    await bench.start()
    await bench.begin_pass(17, 9)
    for _ in range(40):
        rec = bm.box_record(bench.rng, (0, 16, 0, 8), length=bench.rng.randint(1, 14))
        await bench.send_record(rec)
        await bench.send(bm.drop_token())
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    await bench.begin_pass(64, 64)
    await finish_and_check(bench, [(POOL_BASE, POOL_END)])


@cocotb.test()
async def test_one_tile_appends(dut):
    """Consecutive appends to one tile fill blocks and chain overflow blocks."""
    bench = Bench(dut, 13)
    await bench.start()
    await bench.begin_pass(256, 256)
    for _ in range(100):
        await bench.send_record(bm.box_record(bench.rng, (40, 50, 70, 90)))
    states = await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    tile = 2 * 8 + 1
    assert states[tile][1] == 100 - 6 * 15, "tail count"
    assert states[tile][0] * 64 == POOL_END - 6 * 64, "tail block from the pool top"


@cocotb.test()
async def test_evictions(dut):
    """Many tiles in turn through four cache lines: evictions and reopened blocks."""
    bench = Bench(dut, 14)
    await bench.start()
    await bench.begin_pass(512, 320)
    for i in range(400):
        tile_x = bench.rng.randrange(6)
        tile_y = bench.rng.randrange(3)
        x0 = 32 * tile_x + bench.rng.randrange(32)
        y0 = 32 * tile_y + bench.rng.randrange(32)
        x1 = min(x0 + bench.rng.choice([0, 5, 40]), 511)
        y1 = min(y0 + bench.rng.choice([0, 5, 40]), 319)
        await bench.send_record(bm.box_record(bench.rng, (x0, x1, y0, y1)))
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    # The beats of one eviction follow each other, so a block written again
    # after another block's eviction was reopened in between.
    _, blocks = bench.split_bursts(POOL_BASE)
    seen = set()
    reopened = 0
    last = None
    for addr, _ in blocks:
        block = addr // 64
        if block != last and block in seen:
            reopened += 1
        seen.add(block)
        last = block
    dut._log.info(f"{reopened} blocks written again after eviction")
    assert reopened > 20, "too few reopened blocks"


@cocotb.test()
async def test_pool_extension(dut):
    """Exhaustion in the middle of one primitive's appends, then an extension."""
    bench = Bench(dut, 15)
    await bench.start()
    width, height = 160, 128            # 5 x 4 tiles
    pool_end = POOL_BASE + 15 * 48 + 48 + 5 * 64
    ext_base, ext_end = 0x0008_0000, 0x0008_4000
    await bench.begin_pass(width, height, POOL_BASE, pool_end)
    for _ in range(15):
        await bench.send_record(bm.box_record(bench.rng, (0, 159, 0, 127)))
    big = bm.box_record(bench.rng, (0, 159, 0, 127))
    sender = cocotb.start_soon(bench.send_record(big))
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if int(dut.pool_stall_o.value):
            break
    else:
        raise AssertionError("no pool stall")
    for _ in range(50):
        await RisingEdge(dut.clk_i)
    assert int(dut.pool_stall_o.value) == 1
    assert not int(dut.idle_o.value)
    dut.pool_ext_base_i.value = ext_base
    dut.pool_ext_end_i.value = ext_end
    bench.mem.add_region((ext_base, ext_end))
    dut.pool_arm_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.pool_arm_i.value = 0
    await sender
    for _ in range(60):
        rec = bm.random_primitive(bench.rng, width, height)
        if rec is not None:
            await bench.send_record(rec)
    await finish_and_check(bench, [(POOL_BASE, pool_end), (ext_base, ext_end)])


@cocotb.test()
async def test_exhaustion_abort(dut):
    """Exhaustion, then abort: bursts finish, the table is swept, the next pass is clean."""
    bench = Bench(dut, 16)
    await bench.start()
    await bench.begin_pass(256, 256, POOL_BASE, POOL_BASE + 2048)
    stalled = False
    sender = None
    for _ in range(200):
        rec = bm.random_primitive(bench.rng, 256, 256)
        if rec is None:
            continue
        sender = cocotb.start_soon(bench.send_record(rec))
        for _ in range(5000):
            await RisingEdge(dut.clk_i)
            if sender.done() or int(dut.pool_stall_o.value):
                break
        else:
            raise AssertionError("record neither taken nor stalled")
        if int(dut.pool_stall_o.value):
            stalled = True
            break
    assert stalled, "pool never ran out"
    dut.abort_i.value = 1
    # count the addresses taken up to this edge, the memory model's included
    await ReadOnly()
    aw_before = len(bench.mem.aw_times)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    aw_mark = len(bench.mem.aw_times)
    await bench.wait_idle(TILE_STATES + 500)
    assert len(bench.mem.aw_times) == aw_mark, "new burst after abort"
    assert aw_mark - aw_before <= 1
    assert int(dut.pool_stall_o.value) == 0
    dut.abort_i.value = 0
    if not sender.done():
        sender.cancel()
    dut.rec_valid_i.value = 0
    await RisingEdge(dut.clk_i)
    assert not bench.mem.errors, "\n".join(bench.mem.errors[:10])
    bench.ntiles = 64
    states = await bench.read_tile_states()
    assert all(s == (0, 0, 0) for s in states), "tile states not swept"
    await bench.begin_pass(256, 256)
    for _ in range(50):
        rec = bm.random_primitive(bench.rng, 256, 256)
        if rec is not None:
            await bench.send_record(rec)
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)


@cocotb.test()
async def test_rate_single_tile(dut):
    """One single-tile 3-beat record every 4 cycles with a port that never waits."""
    bench = Bench(dut, 17, ready_prob=1.0, b_latency=(40, 40))
    await bench.start()
    await bench.begin_pass(256, 256)
    recs = []
    for i in range(240):
        tile = (i // 8) % 3
        x0 = 32 * tile + bench.rng.randrange(24)
        recs.append(bm.box_record(bench.rng, (x0, x0 + 4, 10, 14)))
    for rec in recs:
        await bench.send_record(rec)
    first, last = bench.accept_times[0], bench.accept_times[-1]
    cycles = last - first
    dut._log.info(f"{len(recs)} records in {cycles} cycles")
    assert cycles <= 4 * (len(recs) - 1) + 8, f"rate {cycles / (len(recs) - 1):.2f} cycles a record"
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    records, _ = bench.split_bursts(POOL_BASE)
    pool_bursts = [length for _, length in records]
    beats = sum(pool_bursts)
    assert beats == 3 * len(recs)
    assert len(pool_bursts) <= beats // 16 + 2, f"records left in {len(pool_bursts)} bursts"


@cocotb.test()
async def test_abort_midstream(dut):
    """Aborts at random points of busy passes, each followed by a clean pass."""
    bench = Bench(dut, 18)
    await bench.start()
    for trial in range(4):
        await bench.begin_pass(400, 256)

        async def stream():
            while True:
                rec = bm.random_primitive(bench.rng, 400, 256)
                if rec is not None:
                    await bench.send_record(rec, gap_prob=0.2)

        sender = cocotb.start_soon(stream())
        for _ in range(bench.rng.randrange(50, 600)):
            await RisingEdge(dut.clk_i)
        dut.abort_i.value = 1
        await RisingEdge(dut.clk_i)
        pending_aw = int(dut.aw_valid_o.value)
        aw_mark = len(bench.mem.aw_times)
        await RisingEdge(dut.clk_i)
        sender.cancel()
        dut.rec_valid_i.value = 0
        await bench.wait_idle(TILE_STATES + 500)
        assert len(bench.mem.aw_times) <= aw_mark + pending_aw, "new burst after abort"
        dut.abort_i.value = 0
        await RisingEdge(dut.clk_i)
        assert not bench.mem.errors, "\n".join(bench.mem.errors[:10])
        states = await bench.read_tile_states()
        assert all(st == (0, 0, 0) for st in states), "tile states not swept"
        await bench.begin_pass(400, 256)
        for _ in range(30 + 20 * trial):
            rec = bm.random_primitive(bench.rng, 400, 256)
            if rec is not None:
                await bench.send_record(rec)
        await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)


@cocotb.test()
async def test_rate_scattered_tiles(dut):
    """Single-tile 3-beat records on random tiles, each a cache miss, one every 4 cycles."""
    bench = Bench(dut, 19, ready_prob=1.0, b_latency=(40, 40))
    await bench.start()
    await bench.begin_pass(512, 512)
    recs = []
    for _ in range(200):
        x0 = 32 * bench.rng.randrange(16) + 8
        y0 = 32 * bench.rng.randrange(16) + 8
        recs.append(bm.box_record(bench.rng, (x0, x0 + 4, y0, y0 + 4)))
    for rec in recs:
        await bench.send_record(rec)
    cycles = bench.accept_times[-1] - bench.accept_times[0]
    dut._log.info(f"{len(recs)} scattered records in {cycles} cycles")
    # three record beats and one eviction beat fill the write port
    assert cycles <= 4 * (len(recs) - 1), f"rate {cycles / (len(recs) - 1):.2f} cycles a record"
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    _, blocks = bench.split_bursts(POOL_BASE)
    assert all(length == 1 for _, length in blocks), "eviction burst longer than one beat"


@cocotb.test()
async def test_rate_scattered_misses(dut):
    """Single-tile 3-beat records that each miss the open blocks: one record every 4 cycles."""
    bench = Bench(dut, 23, ready_prob=1.0, b_latency=(40, 40))
    await bench.start()
    await bench.begin_pass(512, 512)

    # Two rounds over all 256 tiles in one shuffled order. The first round opens every tile, the second
    # reopens each one after the other 255 have passed through the cache.
    order = list(range(256))
    bench.rng.shuffle(order)
    recs = []
    for tile in order + order:
        x0 = 32 * (tile % 16) + bench.rng.randrange(4, 20)
        y0 = 32 * (tile // 16) + bench.rng.randrange(4, 20)
        recs.append(bm.box_record(bench.rng, (x0, x0 + 6, y0, y0 + 6)))
    bursts_before = len(bench.mem.bursts)
    for rec in recs:
        await bench.send_record(rec)
    cycles = bench.accept_times[-1] - bench.accept_times[0]
    rate = cycles / (len(recs) - 1)
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    beats = sum(length for _, length in bench.mem.bursts[bursts_before:])
    dut._log.info(f"FIGURE test_binner.test_rate_scattered_misses.cycles_per_record {rate:.3f} cycles/record "
                  f"target 4 | {len(recs)} records in {cycles} cycles, {beats / len(recs):.2f} W beats a record "
                  f"counting the flush at the end of the pass")
    assert cycles <= 4 * (len(recs) - 1) + 8, f"rate {rate:.2f} cycles a record on tiles that miss the cache"


@cocotb.test()
async def test_backpressure(dut):
    """A slow port and long responses: the outstanding limit and full write buffers."""
    bench = Bench(dut, 20, ready_prob=0.3, b_latency=(20, 150))
    await bench.start()
    await bench.begin_pass(300, 200)
    count = 0
    while count < 150:
        rec = bm.random_primitive(bench.rng, 300, 200)
        if rec is not None:
            await bench.send_record(rec)
            count += 1
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    assert bench.mem.max_pending == WR_OUTSTANDING, \
        f"at most {bench.mem.max_pending} bursts outstanding"


@cocotb.test()
async def test_full_block_reopen(dut):
    """A tile evicted with a full block and no link yet links its next block after reopening."""
    bench = Bench(dut, 21)
    await bench.start()
    await bench.begin_pass(256, 64)

    def tile_box(tx):
        return (32 * tx + 3, 32 * tx + 9, 5, 20)

    for _ in range(15):
        await bench.send_record(bm.box_record(bench.rng, tile_box(0)))
    for tx in range(1, 7):
        await bench.send_record(bm.box_record(bench.rng, tile_box(tx)))
    for _ in range(3):
        await bench.send_record(bm.box_record(bench.rng, tile_box(0)))
    for tx in range(1, 7):
        await bench.send_record(bm.box_record(bench.rng, tile_box(tx)))
    await bench.send_record(bm.box_record(bench.rng, tile_box(0)))
    states = await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
    assert states[0] == ((POOL_END - 64) // 64, 4, 1)


@cocotb.test()
async def test_rate_long_records(dut):
    """Ten-beat single-tile records are bound by the write port at one beat a cycle."""
    bench = Bench(dut, 22, ready_prob=1.0, b_latency=(40, 40))
    await bench.start()
    await bench.begin_pass(256, 256)
    recs = [bm.box_record(bench.rng, (40, 44, 40, 44), length=10) for _ in range(100)]
    for rec in recs:
        await bench.send_record(rec)
    cycles = bench.accept_times[-1] - bench.accept_times[0]
    dut._log.info(f"{len(recs)} ten-beat records in {cycles} cycles")
    assert cycles <= 10.4 * (len(recs) - 1), f"rate {cycles / (len(recs) - 1):.2f} cycles a record"
    await finish_and_check(bench, [(POOL_BASE, POOL_END)], exact_pool=POOL_BASE)
