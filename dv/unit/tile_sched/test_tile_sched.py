import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

LATENCY = 40
SEED_OFFSET = int(os.environ.get("MDR_SEED", "0"))  # fixed unless set for a sweep
MEM_SIZE = 1 << 20
BIN_BASE = 0x00000
POOL_BASE = 0x40000
POOL_END = 0x80000
TOK_BEGIN, TOK_DRAW, TOK_PRIM, TOK_END = 0, 1, 2, 4
ENTRIES = 15


def val(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


def header(length, slot, seq, rng):
    """Record header with the length, draw slot and sequence number in place."""
    value = rng.getrandbits(128)
    value &= ~(0xF << 9) & ~(0xFF << 13) & ~(0xFFFF << 21)
    return value | (length << 9) | (slot << 13) | (seq << 21)


def fetched(addr16, length):
    """Record address and length that the scheduler reads for a bin entry."""
    length = min(max(length, 3), 14)
    if addr16 % 256 + length > 256:
        addr16 = addr16 - addr16 % 256 + 256 - length
    return addr16, length


def forwarded(hdr, length):
    """Header of a primitive token: the fetched length, at most nine planes, a reference the kind has."""
    kind = hdr & 3
    nplanes = min((hdr >> 5) & 0xF, 9)
    ref = (hdr >> 85) & 3
    if ref == 3 or (ref == 2 and kind != 0):
        ref = 0
    hdr &= ~(0xF << 9) & ~(0xF << 5) & ~(3 << 85)
    return hdr | (length << 9) | (nplanes << 5) | (ref << 85)


class Scene:
    """Records in the pool and bin lists in the bin table and overflow blocks, as the binner writes them."""

    def __init__(self, rng, width, height, nrec, lens=(3, 5), gap_prob=0.1, slot_runs=6,
                 span=3, empty_prob=0.2, entry_of=None):
        assert min(lens) >= 3, "a record holds at least its header, geometry and depth plane"
        self.rng = rng
        self.width = width
        self.height = height
        self.tiles_x = (width + 31) // 32
        self.tiles_y = (height + 31) // 32
        self.mem = bytearray(MEM_SIZE)
        self.records = []
        self.entries = []   # (addr16, len) of each record's bin entries
        self.lists = [[] for _ in range(self.tiles_x * self.tiles_y)]
        self.draw = [rng.getrandbits(256) for _ in range(256)]
        empty = {t for t in range(len(self.lists)) if rng.random() < empty_prob}
        ptr = POOL_BASE // 16
        slot = rng.randrange(256)
        for seq in range(nrec):
            length = rng.choice(lens)
            if rng.random() < gap_prob:
                ptr += rng.randrange(1, 4)
            if (ptr % 256) + length > 256:
                ptr = (ptr // 256 + 1) * 256
            if rng.random() < 1 / slot_runs:
                slot = rng.randrange(256)
            beats = [header(length, slot, seq, rng)] + [rng.getrandbits(128) for _ in range(length - 1)]
            for i, beat in enumerate(beats):
                self.mem[16 * (ptr + i):16 * (ptr + i + 1)] = beat.to_bytes(16, "little")
            self.records.append((ptr, length, slot, beats))
            self.entries.append(entry_of(seq, ptr, length) if entry_of else (ptr, length))
            tx0 = rng.randrange(self.tiles_x)
            ty0 = rng.randrange(self.tiles_y)
            for ty in range(ty0, min(self.tiles_y, ty0 + rng.randrange(1, span + 1))):
                for tx in range(tx0, min(self.tiles_x, tx0 + rng.randrange(1, span + 1))):
                    t = ty * self.tiles_x + tx
                    if t not in empty:
                        self.lists[t].append(seq)
            ptr += length
        self.pool_low = ptr * 16
        self.states = [0] * len(self.lists)
        block_ptr = POOL_END
        for t, entries in enumerate(self.lists):
            if not entries:
                continue
            block = BIN_BASE + 64 * t
            for start in range(0, len(entries), ENTRIES):
                chunk = entries[start:start + ENTRIES]
                words = [(self.entries[r][1] << 28) | self.entries[r][0] for r in chunk]
                words += [rng.getrandbits(32) for _ in range(16 - len(words))]
                more = start + ENTRIES < len(entries)
                nxt = None
                if more:
                    block_ptr -= 64
                    nxt = block_ptr
                    words[15] = nxt // 64
                for i, word in enumerate(words):
                    self.mem[block + 4 * i:block + 4 * i + 4] = word.to_bytes(4, "little")
                if not more:
                    count = len(chunk)
                    self.states[t] = ((block // 64) << 5) | (count << 1) | 1
                else:
                    block = nxt
        assert block_ptr > self.pool_low

    def word(self, addr):
        return int.from_bytes(self.mem[addr:addr + 4], "little")

    def walk(self, t):
        """Entry words of tile t as read from memory: links up to the tail block, where a link
        back to the kept block (moved after 1, 2, 4 ... links) goes to the tail block."""
        state = self.states[t]
        if not state & 1:
            return []
        tail = state >> 5
        count = (state >> 1) & 0xF
        block = BIN_BASE // 64 + t
        mark, steps, span = block, 1, 1
        words = []
        while block != tail:
            words += [self.word(64 * block + 4 * i) for i in range(ENTRIES)]
            nxt = self.word(64 * block + 60) & ((1 << 26) - 1)
            if nxt == mark:
                nxt = tail
            if steps == span:
                mark, steps, span = nxt, 1, 2 * span
            else:
                steps += 1
            block = nxt
        return words + [self.word(64 * block + 4 * i) for i in range(count)]

    def chain(self, t):
        """Block addresses of tile t's list in 64-byte units, as the binner wrote it."""
        blocks = [BIN_BASE // 64 + t]
        while blocks[-1] != self.states[t] >> 5:
            blocks.append(self.word(64 * blocks[-1] + 60))
        return blocks

    def meets(self, tx, ty, regions):
        """Whether the tile holds a target pixel of an enabled region."""
        for enable, (x0, y0, x1, y1) in regions:
            left = max(32 * tx, x0)
            right = min(32 * tx + 32, x1, self.width)
            top = max(32 * ty, y0)
            bottom = min(32 * ty + 32, y1, self.height)
            if enable and left < right and top < bottom:
                return True
        return False

    def tiles(self, color_load, regions=()):
        out = []
        for t, entries in enumerate(self.lists):
            tx, ty = t % self.tiles_x, t // self.tiles_x
            if entries or not color_load or self.meets(tx, ty, regions):
                out.append((t, tx, ty))
        return out

    def expected(self, color_load, regions=()):
        """Token and plane-beat streams of the pass."""
        toks = []
        planes = []
        tiles = self.tiles(color_load, regions)
        for n, (t, tx, ty) in enumerate(tiles):
            info = (t, tx, ty, n & 1, int(n == len(tiles) - 1))
            toks.append((TOK_BEGIN, info, None, None, None, None))
            slot = None
            for word in self.walk(t):
                addr16, length = fetched(word & 0xFFFFFFF, word >> 28)
                beats = [int.from_bytes(self.mem[16 * (addr16 + i):16 * (addr16 + i + 1)], "little")
                         for i in range(length)]
                rslot = (beats[0] >> 13) & 0xFF
                if rslot != slot:
                    toks.append((TOK_DRAW, info, self.draw[rslot], None, None, None))
                    slot = rslot
                toks.append((TOK_PRIM, info, self.draw[slot], forwarded(beats[0], length), beats[1],
                             beats[2]))
                for i in range(2, length):
                    planes.append((beats[i], int(i == length - 1)))
            toks.append((TOK_END, info, None, None, None, None))
        return toks, planes


class ReadPort:
    def __init__(self, bench, prefix, ready_prob):
        self.bench = bench
        self.dut = bench.dut
        self.prefix = prefix
        self.ready_prob = ready_prob
        self.beats = []
        self.next_free = 0
        self.bursts = []
        self.ready = 0

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def drive(self, cycle):
        self.ready = int(self.bench.rng.random() < self.ready_prob)
        self.sig("ar_ready_i").value = self.ready
        beat = self.beats[0] if self.beats and self.beats[0][0] <= cycle else None
        self.sig("r_valid_i").value = 1 if beat else 0
        self.sig("r_data_i").value = beat[1] if beat else 0
        self.sig("r_last_i").value = beat[2] if beat else 0
        if beat:
            self.beats.pop(0)

    def sample(self, cycle):
        if val(self.sig("ar_valid_o")):
            if self.bench.abort_cycle is not None and cycle > self.bench.abort_cycle + 1:
                assert self.bench.prev_ar.get(self.prefix), f"{self.prefix}: new read after abort"
        self.bench.prev_ar[self.prefix] = val(self.sig("ar_valid_o"))
        if val(self.sig("ar_valid_o")) and self.ready:
            addr = val(self.sig("ar_addr_o"))
            length = val(self.sig("ar_len_o")) + 1
            assert addr % 16 == 0
            assert (addr & 0xFFF) + 16 * length <= 0x1000, f"{self.prefix}: burst crosses 4 KB"
            self.bursts.append((cycle, addr, length))
            start = max(cycle + LATENCY, self.next_free)
            mem = self.bench.scene.mem
            for i in range(length):
                a = addr + 16 * i
                self.beats.append((start + i, int.from_bytes(mem[a:a + 16], "little"),
                                   int(i == length - 1)))
            self.next_free = start + length
            self.bench.prev_ar[self.prefix] = 0


class Bench:
    def __init__(self, dut, seed, ready_prob=1.0, tok_prob=1.0, plane_prob=1.0, begin_prob=1.0,
                 store_time=(100, 300), load_time=60):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cycle = 0
        self.scene = None
        self.color_load = 0
        self.regions = ()
        self.bin = ReadPort(self, "bin", ready_prob)
        self.rec = ReadPort(self, "rec", ready_prob)
        self.tok_prob = tok_prob
        self.plane_prob = plane_prob
        self.begin_prob = begin_prob
        self.store_time = store_time
        self.load_time = load_time
        self.half = ["free", "free"]
        self.half_timer = [0, 0]
        self.ts_data = 0
        self.ts_read = [None, None]   # table read, then the binner's output register
        self.dt_data = 0
        self.toks = []
        self.tok_cycles = []
        self.planes = []
        self.plane_cycles = []
        self.begins = []
        self.cleared = []
        self.done = []
        self.abort = 0
        self.abort_cycle = None
        self.prev_ar = {}
        self.start_pulse = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        self.dut.rst_ni.value = 0
        self.drive_quiet()
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await FallingEdge(self.dut.clk_i)

    def drive_quiet(self):
        dut = self.dut
        for name in ("abort_i", "render_start_i", "bin_r_valid_i", "rec_r_valid_i",
                     "tb_begin_ready_i", "tok_ready_i", "plane_ready_i", "bin_ar_ready_i",
                     "rec_ar_ready_i"):
            getattr(dut, name).value = 0
        dut.tb_half_ready_i.value = 0
        dut.tb_half_free_i.value = 3
        dut.store_idle_i.value = 1
        dut.ts_rdata_i.value = 0
        dut.dt_rdata_i.value = 0
        dut.bin_base_i.value = BIN_BASE
        dut.target_w_i.value = 32
        dut.target_h_i.value = 32
        dut.color_load_i.value = 0
        dut.sig_enable_i.value = 0
        dut.sig_rect_i.value = 0

    def load_scene(self, scene, color_load, regions=()):
        self.scene = scene
        self.color_load = color_load
        self.regions = regions

    def drive_regions(self):
        enable = 0
        rects = 0
        for r, (on, (x0, y0, x1, y1)) in enumerate(self.regions):
            enable |= int(on) << r
            rects |= ((x0 << 39) | (y0 << 26) | (x1 << 13) | y1) << (52 * r)
        self.dut.sig_enable_i.value = enable
        self.dut.sig_rect_i.value = rects

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        rng = self.rng
        dut.abort_i.value = self.abort
        dut.render_start_i.value = self.start_pulse
        self.start_pulse = 0
        if self.scene:
            dut.target_w_i.value = self.scene.width
            dut.target_h_i.value = self.scene.height
        dut.color_load_i.value = self.color_load
        self.drive_regions()
        self.bin.drive(self.cycle)
        self.rec.drive(self.cycle)
        read = self.ts_read.pop(0)
        self.ts_read.append(None)
        if read is not None:
            self.ts_data = read
        dut.ts_rdata_i.value = self.ts_data
        dut.dt_rdata_i.value = self.dt_data
        for h in range(2):
            if self.half[h] in ("prep", "ended") and self.half_timer[h] <= self.cycle:
                self.half[h] = "ready" if self.half[h] == "prep" else "free"
        dut.tb_half_ready_i.value = sum(1 << h for h in range(2) if self.half[h] == "ready")
        dut.tb_half_free_i.value = sum(1 << h for h in range(2) if self.half[h] == "free")
        dut.store_idle_i.value = int("ended" not in self.half)
        begin_ready = int(rng.random() < self.begin_prob)
        tok_ready = int(rng.random() < self.tok_prob)
        plane_ready = int(rng.random() < self.plane_prob)
        dut.tb_begin_ready_i.value = begin_ready
        dut.tok_ready_i.value = tok_ready
        dut.plane_ready_i.value = plane_ready
        half_ready = [self.half[h] == "ready" for h in range(2)]
        await ReadOnly()
        self.bin.sample(self.cycle)
        self.rec.sample(self.cycle)
        if val(dut.ts_re_o):
            self.ts_read[-1] = self.scene.states[val(dut.ts_idx_o)]
        if val(dut.ts_clr_o):
            self.cleared.append(val(dut.ts_clr_idx_o))
        if val(dut.dt_re_o):
            self.dt_data = self.scene.draw[val(dut.dt_raddr_o)]
        if val(dut.tb_begin_valid_o) and begin_ready:
            half = val(dut.tb_begin_half_o)
            assert self.half[half] == "free", f"begin into busy half {half}"
            self.half[half] = "prep"
            load = val(dut.tb_begin_load_o)
            self.half_timer[half] = self.cycle + (self.load_time if load else 2)
            self.begins.append((val(dut.tb_begin_index_o), half, load))
        if val(dut.tok_valid_o) and tok_ready:
            kind = val(dut.tok_kind_o)
            info = (val(dut.tok_index_o), val(dut.tok_tx_o), val(dut.tok_ty_o), val(dut.tok_half_o),
                    val(dut.tok_last_o))
            if kind == TOK_BEGIN:
                assert half_ready[info[3]], "tile begin before its half is ready"
                tok = (kind, info, None, None, None, None)
            elif kind == TOK_DRAW:
                tok = (kind, info, val(dut.tok_draw_o), None, None, None)
            elif kind == TOK_PRIM:
                tok = (kind, info, val(dut.tok_draw_o), val(dut.tok_hdr_o), val(dut.tok_geom_o),
                       val(dut.tok_zplane_o))
            else:
                tok = (kind, info, None, None, None, None)
                half = info[3]
                assert self.half[half] == "ready"
                self.half[half] = "ended"
                self.half_timer[half] = self.cycle + self.rng.randrange(*self.store_time)
            self.toks.append(tok)
            self.tok_cycles.append(self.cycle)
        if val(dut.plane_valid_o) and plane_ready:
            self.planes.append((val(dut.plane_data_o), val(dut.plane_last_o)))
            self.plane_cycles.append(self.cycle)
        if val(dut.render_done_o):
            self.done.append(self.cycle)
        self.cycle += 1

    async def run_until(self, cond, limit=20000):
        for _ in range(limit):
            if cond():
                return
            await self.step()
        raise AssertionError(f"timeout at cycle {self.cycle}")

    async def run_pass(self, scene, color_load=0, limit=20000, regions=()):
        self.load_scene(scene, color_load, regions)
        self.done = []
        await self.step()
        self.start_pulse = 1
        await self.step()
        await self.run_until(lambda: self.done, limit)
        for _ in range(20):
            await self.step()
        assert len(self.done) == 1, "render_done pulsed more than once"
        await self.run_until(lambda: val(self.dut.idle_o), 100)


def compare(bench, scene, color_load, regions=()):
    toks, planes = scene.expected(color_load, regions)
    got = bench.toks
    for i, (want, have) in enumerate(zip(toks, got)):
        assert want == have, (f"token {i}: want kind {want[0]} tile {want[1]}, "
                              f"got kind {have[0]} tile {have[1]}"
                              + ("" if want[0] != have[0] else
                                 " (depth plane differs)" if want[5] != have[5] else " (payload differs)"))
    assert len(got) == len(toks), f"{len(got)} tokens, expected {len(toks)}"
    assert bench.planes == planes, f"plane beats differ ({len(bench.planes)} vs {len(planes)})"
    nonempty = sorted(t for t, entries in enumerate(scene.lists) if entries)
    assert sorted(bench.cleared) == nonempty, "tile-state clears differ"
    ends = [c for c, t in zip(bench.tok_cycles, got) if t[0] == TOK_END]
    if ends:
        assert bench.done[0] > ends[-1]
    halves = [b[1] for b in bench.begins]
    assert halves == [n & 1 for n in range(len(halves))], "halves do not alternate"
    assert all(b[2] == color_load for b in bench.begins)


async def setup(dut, seed, **args):
    bench = Bench(dut, seed, **args)
    await bench.start()
    return bench


# TESTS
@cocotb.test()
async def test_single_tile(dut):
    """One tile with a few records: token order, draw reads and plane beats."""
    bench = await setup(dut, 1)
    scene = Scene(bench.rng, 32, 32, 6, lens=(3, 4, 5, 9), empty_prob=0.0)
    await bench.run_pass(scene)
    compare(bench, scene, 0)


@cocotb.test()
async def test_random_pass(dut):
    """An 80x72 target with list chains over several blocks, gaps and random backpressure."""
    bench = await setup(dut, 2, ready_prob=0.7, tok_prob=0.6, plane_prob=0.7, begin_prob=0.5)
    scene = Scene(bench.rng, 80, 72, 120, lens=(3, 4, 5, 7, 9, 10, 12, 14), gap_prob=0.2, span=3)
    assert max(len(entries) for entries in scene.lists) > 2 * ENTRIES
    await bench.run_pass(scene)
    compare(bench, scene, 0)


@cocotb.test()
async def test_merged_reads(dut):
    """Contiguous records of a tile come in merged bursts of up to 16 beats."""
    bench = await setup(dut, 3)
    scene = Scene(bench.rng, 32, 32, 60, lens=(3,), gap_prob=0.0, empty_prob=0.0)
    await bench.run_pass(scene)
    compare(bench, scene, 0)
    lengths = [b[2] for b in bench.rec.bursts]
    assert sum(lengths) == 180
    assert len(lengths) < 20, f"{len(lengths)} record bursts for 60 contiguous records"
    assert max(lengths) <= 16


@cocotb.test()
async def test_empty_tiles_and_load_skip(dut):
    """Empty tiles are cleared and stored, but skipped entirely in a color-load pass."""
    bench = await setup(dut, 4)
    scene = Scene(bench.rng, 160, 96, 20, empty_prob=0.5, span=2)
    await bench.run_pass(scene, color_load=0)
    compare(bench, scene, 0)
    bench.toks, bench.planes, bench.begins, bench.cleared = [], [], [], []
    scene = Scene(bench.rng, 160, 96, 20, empty_prob=0.5, span=2)
    await bench.run_pass(scene, color_load=1)
    compare(bench, scene, 1)
    # every tile empty in a color-load pass: no tile at all, still one render_done
    bench.toks, bench.planes, bench.begins, bench.cleared = [], [], [], []
    scene = Scene(bench.rng, 64, 64, 0)
    await bench.run_pass(scene, color_load=1)
    assert not bench.toks and not bench.begins


@cocotb.test()
async def test_rate(dut):
    """A tile of p small primitives costs about six cycles a primitive or less."""
    bench = await setup(dut, 5, store_time=(10, 20))
    scene = Scene(bench.rng, 64, 32, 100, lens=(3, 5), gap_prob=0.05, slot_runs=20, span=2,
                  empty_prob=0.0)
    await bench.run_pass(scene)
    compare(bench, scene, 0)
    begin_cycle = None
    prims = 0
    for cycle, tok in zip(bench.tok_cycles, bench.toks):
        if tok[0] == TOK_BEGIN:
            begin_cycle, prims = cycle, 0
        elif tok[0] == TOK_PRIM:
            prims += 1
        elif tok[0] == TOK_END:
            window = cycle - begin_cycle
            dut._log.info(f"tile {tok[1][0]}: {prims} primitives in {window} cycles")
            assert window <= 16 + 6 * prims, f"tile {tok[1][0]}: {window} cycles for {prims} primitives"


@cocotb.test()
async def test_abort_mid_tile(dut):
    """Abort while a tile renders: its end follows at once, begun tiles close, no new reads."""
    bench = await setup(dut, 6, tok_prob=0.5, plane_prob=0.5)
    scene = Scene(bench.rng, 96, 64, 80, lens=(3, 5, 7), empty_prob=0.0)
    bench.load_scene(scene, 0)
    await bench.step()
    bench.start_pulse = 1
    await bench.step()
    await bench.run_until(lambda: sum(1 for t in bench.toks if t[0] == TOK_PRIM) >= 30)
    bench.abort = 1
    bench.abort_cycle = bench.cycle
    await bench.run_until(lambda: val(dut.idle_o) and not bench.rec.beats and not bench.bin.beats,
                          limit=5000)
    for _ in range(10):
        await bench.step()
    assert val(dut.idle_o)
    bench.abort = 0
    await bench.step()
    assert not bench.done, "render_done after an abort"
    # tokens of every begun tile form begin ... end pairs
    open_tile = None
    after_abort = [i for i, c in enumerate(bench.tok_cycles) if c >= bench.abort_cycle]
    for i, tok in enumerate(bench.toks):
        if tok[0] == TOK_BEGIN:
            assert open_tile is None
            open_tile = tok[1]
        elif tok[0] == TOK_END:
            assert open_tile == tok[1]
            open_tile = None
    assert open_tile is None, "a begun tile never ended"
    begun = [b[0] for b in bench.begins]
    assert [t[1][0] for t in bench.toks if t[0] == TOK_BEGIN] == begun
    # the tile in progress ends within one token after the abort
    if after_abort:
        first = after_abort[0]
        kinds = [bench.toks[i][0] for i in after_abort[:2]]
        assert TOK_END in kinds or bench.toks[first - 1][0] == TOK_END
    # plane beats are exactly those of the emitted primitives
    want = 0
    for tok in bench.toks:
        if tok[0] == TOK_PRIM:
            want += ((tok[3] >> 9) & 0xF) - 2
    assert len(bench.planes) == want, f"{len(bench.planes)} plane beats, {want} expected"
    # a pass after the abort runs normally
    bench.toks, bench.planes, bench.begins, bench.cleared = [], [], [], []
    bench.abort_cycle = None
    scene = Scene(bench.rng, 64, 64, 30)
    await bench.run_pass(scene)
    compare(bench, scene, 0)


@cocotb.test()
async def test_token_burst(dut):
    """Records already on chip leave as one primitive token and one plane beat a cycle."""
    bench = await setup(dut, 7, begin_prob=0.0)
    scene = Scene(bench.rng, 32, 32, 40, lens=(3, 6), gap_prob=0.0, slot_runs=1000, empty_prob=0.0)
    bench.load_scene(scene, 0)
    await bench.step()
    bench.start_pulse = 1
    await bench.step()
    # the tile buffer holds off the begin while the first records arrive
    for _ in range(400):
        await bench.step()
    assert not bench.toks
    bench.begin_prob = 1.0
    await bench.run_until(lambda: bench.done, 5000)
    for _ in range(20):
        await bench.step()
    compare(bench, scene, 0)

    # the first 30 primitives were on chip before the tile began
    kinds = [t[0] for t in bench.toks]
    first = kinds.index(TOK_PRIM)
    burst = [i for i in range(first, len(kinds)) if kinds[i] == TOK_PRIM][:30]
    draws = sum(1 for i in range(burst[0], burst[-1]) if kinds[i] == TOK_DRAW)
    span = bench.tok_cycles[burst[-1]] - bench.tok_cycles[burst[0]]
    dut._log.info(f"30 primitive tokens in {span + 1} cycles with {draws} draw changes")
    assert span <= 29 + 4 * draws, f"30 primitive tokens took {span + 1} cycles"
    beats = bench.plane_cycles[:40]
    dut._log.info(f"40 plane beats in {beats[-1] - beats[0] + 1} cycles")
    assert beats[-1] - beats[0] <= 39 + 4, f"40 plane beats took {beats[-1] - beats[0] + 1} cycles"


def random_regions(rng, width, height):
    """Eight regions placed anywhere over and past the target, some empty, some disabled."""
    regions = []
    for _ in range(8):
        x0 = rng.randrange(width + 40)
        y0 = rng.randrange(height + 40)
        x1 = x0 + rng.choice((0, 1, rng.randrange(1, 80)))
        y1 = y0 + rng.choice((1, rng.randrange(1, 80)))
        if rng.random() < 0.1:
            x0, x1 = x1, x0
        regions.append((rng.random() < 0.7, (x0, y0, min(x1, 8191), min(y1, 8191))))
    return tuple(regions)


async def region_pass(bench, scene, color_load, regions):
    bench.toks, bench.planes, bench.begins, bench.cleared = [], [], [], []
    await bench.run_pass(scene, color_load=color_load, regions=regions)
    compare(bench, scene, color_load, regions)
    want = [t for t, _, _ in scene.tiles(color_load, regions)]
    assert [b[0] for b in bench.begins] == want, "begun tiles differ"


@cocotb.test()
async def test_region_load(dut):
    """Empty tiles that meet an enabled region are loaded and stored in a color-load pass."""
    bench = await setup(dut, 8, tok_prob=0.7, begin_prob=0.6)
    # 7 x 5 tiles, the last column and row 8 pixels wide
    regions = (
        (1, (40, 40, 50, 50)),        # inside tile (1, 1)
        (1, (60, 20, 100, 70)),       # across tile edges
        (1, (128, 96, 160, 128)),     # exactly tile (4, 3), ends on its edges
        (1, (191, 127, 192, 128)),    # one pixel on the corner of tile (5, 3)
        (1, (190, 130, 300, 200)),    # across the target corner
        (1, (210, 10, 250, 40)),      # right of the target
        (0, (0, 0, 200, 136)),        # disabled
        (1, (100, 0, 90, 136)),       # x0 past x1
    )
    scene = Scene(bench.rng, 200, 136, 12, empty_prob=0.6, span=2)
    inside = {(1, 1), (4, 3), (5, 3), (5, 4), (6, 4)}
    assert all(scene.meets(tx, ty, regions) for tx, ty in inside)
    assert not scene.meets(4, 2, regions) and not scene.meets(0, 0, regions)
    empty_met = [t for t, tx, ty in scene.tiles(1, regions) if not scene.lists[t]]
    empty_left = [t for t, entries in enumerate(scene.lists)
                  if not entries and t not in empty_met]
    assert empty_met and empty_left
    await region_pass(bench, scene, 1, regions)

    # no record at all: only the tiles of the regions, then one render done
    scene = Scene(bench.rng, 200, 136, 0)
    await region_pass(bench, scene, 1, regions)
    assert len(bench.begins) == len(scene.tiles(1, regions)) > 0

    # regions that meet no tile behave as none
    far = ((1, (200, 0, 400, 136)), (1, (0, 136, 200, 300)), (1, (50, 50, 50, 60)))
    scene = Scene(bench.rng, 200, 136, 12, empty_prob=0.6, span=2)
    await region_pass(bench, scene, 1, far)
    assert len(bench.begins) == len(scene.tiles(1))

    # a clear pass begins every tile whatever the regions
    scene = Scene(bench.rng, 200, 136, 12, empty_prob=0.6, span=2)
    await region_pass(bench, scene, 0, regions)


@cocotb.test()
async def test_region_random(dut):
    """Random regions over several color-load passes with backpressure, each pass with its own set."""
    bench = await setup(dut, 9, ready_prob=0.7, tok_prob=0.6, plane_prob=0.7, begin_prob=0.5,
                        store_time=(20, 80), load_time=20)
    met = skipped = 0
    for width, height in ((200, 136), (96, 64), (33, 250), (128, 128), (40, 31)):
        scene = Scene(bench.rng, width, height, 15, empty_prob=0.5, span=2)
        regions = random_regions(bench.rng, width, height)
        await region_pass(bench, scene, 1, regions)
        begun = {b[0] for b in bench.begins}
        empty = [t for t, entries in enumerate(scene.lists) if not entries]
        met += sum(1 for t in empty if t in begun)
        skipped += sum(1 for t in empty if t not in begun)
    dut._log.info(f"empty tiles: {met} loaded for a region, {skipped} skipped")
    assert met and skipped


@cocotb.test()
async def test_entry_length_mismatch(dut):
    """Bin entries whose length disagrees with the record header keep the plane stream in step."""
    bench = await setup(dut, 10, ready_prob=0.7, tok_prob=0.6, plane_prob=0.7, begin_prob=0.5)
    modes = []

    def entry_of(seq, ptr, length):
        mode = bench.rng.choice(("good", "good", "long", "short", "tiny", "page"))
        modes.append(mode)
        if mode == "long":
            return ptr, bench.rng.randrange(length + 1, 16)
        if mode == "short":
            return ptr, bench.rng.randrange(3, length) if length > 3 else 2
        if mode == "tiny":
            return ptr, bench.rng.randrange(3)
        if mode == "page":
            return ptr - ptr % 256 + bench.rng.randrange(243, 256), bench.rng.randrange(3, 16)
        return ptr, length

    scene = Scene(bench.rng, 96, 64, 90, lens=(3, 4, 5, 7, 9, 12, 14), gap_prob=0.2,
                  empty_prob=0.0, entry_of=entry_of)
    for mode in ("good", "long", "short", "tiny", "page"):
        assert mode in modes, f"no {mode} entry"
    await bench.run_pass(scene, limit=40000)
    compare(bench, scene, 0)

    # a pass of good entries after it, without a reset
    bench.toks, bench.planes, bench.begins, bench.cleared = [], [], [], []
    scene = Scene(bench.rng, 64, 64, 40, lens=(3, 5, 9, 14))
    await bench.run_pass(scene)
    compare(bench, scene, 0)


@cocotb.test()
async def test_link_loop(dut):
    """A link back to a block already read ends the list at its tail block, and the next pass is exact."""
    bench = await setup(dut, 11, ready_prob=0.8, tok_prob=0.7, plane_prob=0.8)
    scene = Scene(bench.rng, 96, 32, 150, lens=(3, 4, 6), span=3, empty_prob=0.0)
    chains = [scene.chain(t) for t in range(3)]
    assert all(len(c) >= 4 for c in chains), [len(c) for c in chains]
    # a block linked to itself, a link back to the first block, a link back two blocks
    links = ((0, 0, 0), (1, 2, 0), (2, 3, 1))
    for t, src, dst in links:
        block = chains[t][src]
        scene.mem[64 * block + 60:64 * block + 64] = chains[t][dst].to_bytes(4, "little")
    for t, _, _ in links:
        assert len(scene.walk(t)) != len(scene.lists[t])
    await bench.run_pass(scene)
    compare(bench, scene, 0)

    bench.toks, bench.planes, bench.begins, bench.cleared = [], [], [], []
    scene = Scene(bench.rng, 64, 64, 40, lens=(3, 5, 9, 14))
    await bench.run_pass(scene)
    compare(bench, scene, 0)
