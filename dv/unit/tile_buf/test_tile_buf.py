import os
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

LATENCY = 40
PIPE_DELAY = 48    # rasterizer to color write, in the pace test
STORE_DRAIN = 288  # last color write to last store beat: the last tile's 256 beats and 32 cycles
SEED_OFFSET = int(os.environ.get("MDR_SEED", "0"))  # fixed unless set for a sweep
MEM_SIZE = 1 << 20
QUAD_BYTES = 64
FULL_BE = (1 << QUAD_BYTES) - 1
MASK512 = (1 << 512) - 1
SIG_REGIONS = 8
COORD_W = 13


def val(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


def sig_pass_value(enable, rects):
    """Regions as the packed pass input: the enables above eight rectangles of x0, y0, x1, y1."""
    value = enable
    for x0, y0, x1, y1 in reversed(rects):
        value = (value << 4 * COORD_W) | (((x0 << COORD_W | y0) << COORD_W | x1) << COORD_W) | y1
    return value


def quad_addr(half, qx, qy):
    return (half << 8) | (qx << 4) | qy


def be_mask(be):
    mask = 0
    for i in range(QUAD_BYTES):
        if (be >> i) & 1:
            mask |= 0xFF << (8 * i)
    return mask


def replicate(word):
    value = 0
    for k in range(16):
        value |= word << (32 * k)
    return value


def resolve(quad, pixel):
    out = 0
    for c in range(4):
        total = 2
        for s in range(4):
            total += (quad >> (32 * (4 * pixel + s) + 8 * c)) & 0xFF
        out |= (total >> 2) << (8 * c)
    return out


class Pass:
    def __init__(self, base=0x10000, stride=0x200, width=80, height=72, clear_color=0x80402010,
                 clear_depth=0xABCDEF, clear_stencil=0x5A, color_load=0, store_en=1):
        self.base = base
        self.stride = stride
        self.width = width
        self.height = height
        self.clear_color = clear_color
        self.clear_depth = clear_depth
        self.clear_stencil = clear_stencil
        self.color_load = color_load
        self.store_en = store_en


class PlaneModel:
    """Quads of both halves; None stands for a cleared quad."""

    def __init__(self, clear_word):
        self.clear_word = clear_word
        self.quads = [[None] * 256 for _ in range(2)]

    def clear(self, half):
        self.quads[half] = [None] * 256

    def read(self, half, qx, qy):
        value = self.quads[half][qx * 16 + qy]
        return replicate(self.clear_word()) if value is None else value

    def write(self, half, qx, qy, data, be):
        old = self.read(half, qx, qy)
        mask = be_mask(be)
        self.quads[half][qx * 16 + qy] = (old & ~mask & MASK512) | (data & mask)


class PlanePort:
    """Drives one plane's read and write streams and checks read data two cycles later."""

    def __init__(self, bench, prefix, model):
        self.bench = bench
        self.dut = bench.dut
        self.prefix = prefix
        self.model = model
        self.reads = []       # (cycle, addr)
        self.writes = []      # (cycle, addr, data, be)
        self.expect = []
        self.read_fire = False
        self.write_fire = False
        self.stalls = 0
        self.reads_done = 0
        self.writes_done = 0
        self.first_write_at = None

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def drive(self, cycle):
        rd = self.reads[0] if self.reads and self.reads[0][0] <= cycle else None
        wr = self.writes[0] if self.writes and self.writes[0][0] <= cycle else None
        self.sig("rd_valid_i").value = 1 if rd else 0
        self.sig("rd_addr_i").value = rd[1] if rd else 0
        self.sig("wr_valid_i").value = 1 if wr else 0
        self.sig("wr_addr_i").value = wr[1] if wr else 0
        self.sig("wr_data_i").value = wr[2] if wr else 0
        self.sig("wr_be_i").value = wr[3] if wr else 0
        self.rd = rd
        self.wr = wr

    def sample(self, cycle):
        if val(self.sig("rd_data_valid_o")):
            assert self.expect, f"{self.prefix}: read data without a read"
            due, addr, want = self.expect.pop(0)
            assert due == cycle, f"{self.prefix}: read data at {cycle}, expected at {due}"
            got = val(self.sig("rd_data_o"))
            assert got == want, (f"{self.prefix}: read of quad {addr:03x} at {cycle - 2}: "
                                 f"got {got:0128x} want {want:0128x}")
        # A write accepted in the same cycle as a read is visible to that read
        if self.wr:
            if val(self.sig("wr_ready_o")):
                half, qx, qy = self.wr[1] >> 8, (self.wr[1] >> 4) & 15, self.wr[1] & 15
                self.model.write(half, qx, qy, self.wr[2], self.wr[3])
                self.writes.pop(0)
                self.writes_done += 1
                if self.first_write_at is None:
                    self.first_write_at = cycle
            else:
                self.stalls += 1
        if self.rd:
            if val(self.sig("rd_ready_o")):
                addr = self.rd[1]
                want = self.model.read(addr >> 8, (addr >> 4) & 15, addr & 15)
                self.expect.append((cycle + 2, addr, want))
                self.reads.pop(0)
                self.reads_done += 1
            else:
                self.stalls += 1

    def busy(self):
        return bool(self.reads or self.writes or self.expect)


class Memory:
    """Load reads and store writes with a fixed latency and random ready."""

    def __init__(self, bench, rng, ready_prob=1.0):
        self.bench = bench
        self.dut = bench.dut
        self.rng = rng
        self.ready_prob = ready_prob
        self.data = bytearray(rng.getrandbits(8) for _ in range(MEM_SIZE))
        self.r_beats = []     # (cycle, data, last)
        self.r_next = 0
        self.aw_queue = []
        self.w_beat = 0
        self.b_due = []
        self.bursts_in_w = 0
        self.w_gaps = 0
        self.writes = []
        self.reads = []
        self.outstanding_b = 0
        self.last_w_cycle = None
        self.beats = []       # (address, data) of every write beat, in order

    def check_burst(self, addr, length):
        assert addr % 16 == 0, f"unaligned burst {addr:x}"
        assert 1 <= length <= 16
        assert (addr & 0xFFF) + 16 * length <= 0x1000, f"burst {addr:x}+{length} crosses 4 KB"

    def drive(self, cycle):
        self.ar_ready = self.rng.random() < self.ready_prob
        self.aw_ready = self.rng.random() < self.ready_prob
        self.w_ready = self.rng.random() < self.ready_prob
        self.dut.ar_ready_i.value = int(self.ar_ready)
        self.dut.aw_ready_i.value = int(self.aw_ready)
        self.dut.w_ready_i.value = int(self.w_ready)
        beat = self.r_beats[0] if self.r_beats and self.r_beats[0][0] <= cycle else None
        self.dut.r_valid_i.value = 1 if beat else 0
        self.dut.r_data_i.value = beat[1] if beat else 0
        self.dut.r_last_i.value = beat[2] if beat else 0
        if beat:
            self.r_beats.pop(0)
        due = self.b_due and self.b_due[0] <= cycle
        self.dut.b_valid_i.value = 1 if due else 0
        if due:
            self.b_due.pop(0)
            self.outstanding_b -= 1

    def sample(self, cycle):
        if val(self.dut.ar_valid_o) and self.ar_ready:
            addr = val(self.dut.ar_addr_o)
            length = val(self.dut.ar_len_o) + 1
            self.check_burst(addr, length)
            self.reads.append((addr, length))
            start = max(cycle + LATENCY, self.r_next)
            for i in range(length):
                a = addr + 16 * i
                self.r_beats.append((start + i, int.from_bytes(self.data[a:a + 16], "little"),
                                     int(i == length - 1)))
            self.r_next = start + length
        if val(self.dut.aw_valid_o) and self.aw_ready:
            addr = val(self.dut.aw_addr_o)
            length = val(self.dut.aw_len_o) + 1
            self.check_burst(addr, length)
            self.aw_queue.append([addr, length, 0])
            self.writes.append((addr, length))
            self.outstanding_b += 1
        w_valid = val(self.dut.w_valid_o)
        if self.aw_queue and self.aw_queue[0][2] > 0 and not w_valid and self.w_ready:
            self.w_gaps += 1
        if w_valid and self.w_ready:
            self.last_w_cycle = cycle
            assert self.aw_queue, "write beat without a burst"
            burst = self.aw_queue[0]
            a = burst[0] + 16 * burst[2]
            data = val(self.dut.w_data_o)
            strb = val(self.dut.w_strb_o)
            self.beats.append((a, data))
            for i in range(16):
                if (strb >> i) & 1:
                    self.data[a + i] = (data >> (8 * i)) & 0xFF
            burst[2] += 1
            last = val(self.dut.w_last_o)
            assert last == int(burst[2] == burst[1]), "w_last does not match the burst length"
            if last:
                self.aw_queue.pop(0)
                due = max([cycle + LATENCY] + [d + 1 for d in self.b_due[-1:]])
                self.b_due.append(due)

    def pixel(self, addr):
        return int.from_bytes(self.data[addr:addr + 4], "little")


class Bench:
    def __init__(self, dut, seed, ready_prob=1.0):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cycle = 0
        self.pas = Pass()
        self.depth = PlaneModel(lambda: (self.pas.clear_stencil << 24) | self.pas.clear_depth)
        self.color = PlaneModel(lambda: self.pas.clear_color)
        self.zb = PlanePort(self, "zb", self.depth)
        self.cb = PlanePort(self, "cb", self.color)
        self.mem = Memory(self, self.rng, ready_prob)
        self.begins = []
        self.ends = []
        self.stored = []
        self.half_tile = [None, None]
        self.abort = 0
        self.stored_at = {}
        self.sig_enable = 0
        self.sig_rects = [(0, 0, 0, 0)] * SIG_REGIONS
        self.pass_start = 0
        self.check_busy = False
        self.fired = [False, False]   # write beats in the last two cycles

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        dut = self.dut
        dut.rst_ni.value = 0
        dut.abort_i.value = 0
        for name in ("begin_valid_i", "tile_end_valid_i", "zb_rd_valid_i", "zb_wr_valid_i",
                     "cb_rd_valid_i", "cb_wr_valid_i", "r_valid_i", "b_valid_i"):
            getattr(dut, name).value = 0
        self.drive_pass()
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def set_pass(self, pas):
        self.pas = pas

    def drive_pass(self):
        pas = self.pas
        dut = self.dut
        dut.abort_i.value = self.abort
        dut.target_base_i.value = pas.base
        dut.target_stride_i.value = pas.stride
        dut.target_w_i.value = pas.width
        dut.target_h_i.value = pas.height
        dut.clear_color_i.value = pas.clear_color
        dut.clear_depth_i.value = pas.clear_depth
        dut.clear_stencil_i.value = pas.clear_stencil
        dut.color_load_i.value = pas.color_load
        dut.store_en_i.value = pas.store_en
        dut.pass_start_i.value = self.pass_start
        dut.sig_pass_i.value = sig_pass_value(self.sig_enable, self.sig_rects)

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        dut = self.dut
        self.drive_pass()
        self.zb.drive(self.cycle)
        self.cb.drive(self.cycle)
        self.mem.drive(self.cycle)
        begin = self.begins[0] if self.begins else None
        dut.begin_valid_i.value = 1 if begin else 0
        if begin:
            index, tx, ty, half, load = begin
            dut.begin_index_i.value = index
            dut.begin_tx_i.value = tx
            dut.begin_ty_i.value = ty
            dut.begin_half_i.value = half
            dut.begin_load_i.value = load
        end = self.ends[0] if self.ends and self.end_due(self.ends[0]) else None
        dut.tile_end_valid_i.value = 1 if end else 0
        if end:
            dut.tile_end_index_i.value = end[0]
            dut.tile_end_half_i.value = end[1]
        await ReadOnly()
        self.zb.sample(self.cycle)
        self.cb.sample(self.cycle)
        self.mem.sample(self.cycle)
        if begin and val(dut.begin_ready_o):
            self.begins.pop(0)
            index, tx, ty, half, load = begin
            self.half_tile[half] = (index, tx, ty)
            self.depth.clear(half)
            self.color.clear(half)
            if load:
                self.model_load(half, tx, ty)
        if end and val(dut.tile_end_ready_o):
            self.ends.pop(0)
        if val(dut.tile_stored_o):
            self.stored.append(val(dut.tile_stored_idx_o))
            self.stored_at[val(dut.tile_stored_idx_o)] = self.cycle
        if self.check_busy:
            busy = val(dut.sig_busy_o)
            assert busy == int(any(self.fired)), (f"signature busy {busy} at cycle {self.cycle}, "
                                                  f"write beats in the two cycles before {self.fired}")
        self.fired = [bool(val(dut.w_valid_o)) and self.mem.w_ready, self.fired[0]]
        self.cycle += 1

    async def reset(self, cycles=3):
        """Reset in mid-traffic: the memory drops its bursts in flight like the block."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        for name in ("begin_valid_i", "tile_end_valid_i", "zb_rd_valid_i", "zb_wr_valid_i",
                     "cb_rd_valid_i", "cb_wr_valid_i", "r_valid_i", "b_valid_i"):
            getattr(self.dut, name).value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
        for port in (self.zb, self.cb):
            port.reads, port.writes, port.expect = [], [], []
        self.mem.r_beats, self.mem.aw_queue, self.mem.b_due = [], [], []
        self.mem.outstanding_b = 0
        self.fired = [False, False]
        self.begins, self.ends = [], []
        self.depth.clear(0)
        self.depth.clear(1)
        self.color.clear(0)
        self.color.clear(1)
        self.dut.rst_ni.value = 1

    def end_due(self, end):
        """A tile end given with a write count waits until that many color writes are accepted."""
        return len(end) < 3 or self.cb.writes_done >= end[2]

    def model_load(self, half, tx, ty):
        pas = self.pas
        for qx in range(16):
            for qy in range(16):
                value = 0
                for p in range(4):
                    x = 32 * tx + 2 * qx + (p & 1)
                    y = 32 * ty + 2 * qy + (p >> 1)
                    if x < pas.width and y < pas.height:
                        word = self.mem.pixel(pas.base + y * pas.stride + 4 * x)
                    else:
                        word = pas.clear_color
                    for s in range(4):
                        value |= word << (32 * (4 * p + s))
                self.color.quads[half][qx * 16 + qy] = value

    async def run_until(self, cond, limit=20000):
        for _ in range(limit):
            if cond():
                return
            await self.step()
        raise AssertionError(f"timeout at cycle {self.cycle}: {self.debug_state()}")

    def debug_state(self):
        try:
            top = self.dut.u_dut
            return (f"halves {top.state_q.value} load {top.u_load.state_q.value} "
                    f"issued {top.u_load.issued_q.value} out {top.u_load.beats_out_q.value} "
                    f"resolve {top.u_store.res_busy_q.value} bursts {top.u_store.aw_state_q.value} "
                    f"loaded {top.loaded_q.value} chase {top.chase_q.value}")
        except AttributeError:
            return "internal state not visible"

    async def begin_tile(self, index, tx, ty, half, load=0):
        self.begins.append((index, tx, ty, half, load))
        await self.run_until(lambda: not self.begins)
        await self.run_until(lambda: val(self.dut.half_ready_o) >> half & 1)

    def expected_tile(self, half, tx, ty):
        """Resolved pixels of a half as (address, value) for the in-bounds part of the tile."""
        pas = self.pas
        out = []
        for qx in range(16):
            for qy in range(16):
                quad = self.color.read(half, qx, qy)
                for p in range(4):
                    x = 32 * tx + 2 * qx + (p & 1)
                    y = 32 * ty + 2 * qy + (p >> 1)
                    if x < pas.width and y < pas.height:
                        out.append((pas.base + y * pas.stride + 4 * x, resolve(quad, p)))
        return out

    def snapshot_outside(self, tx, ty):
        """Bytes of the target rows around the tile that the store must leave alone."""
        pas = self.pas
        keep = {}
        for y in range(32 * ty, min(32 * ty + 32, pas.height) + 1):
            row = pas.base + y * pas.stride
            for x in (32 * tx - 1, min(32 * tx + 32, pas.width)):
                if x >= 0:
                    keep[row + 4 * x] = self.mem.pixel(row + 4 * x)
        return keep

    def check_tile(self, expected, keep):
        bad = [(a, v, self.mem.pixel(a)) for a, v in expected if self.mem.pixel(a) != v]
        if bad:
            pas = self.pas
            where = [((a - pas.base) % pas.stride // 4, (a - pas.base) // pas.stride) for a, _, _ in bad]
            self.dut._log.error(f"wrong pixels at {where[:80]}")
        assert not bad, f"{len(bad)} wrong pixels, first {bad[0][0]:x}: want {bad[0][1]:08x} got {bad[0][2]:08x}"
        for a, v in keep.items():
            if a not in {e[0] for e in expected}:
                assert self.mem.pixel(a) == v, f"store wrote outside the tile at {a:x}"


# QUAD STREAMS
def line_quads(x0, y0, x1, y1):
    """Quads along a line in quad space, in order from the first end to the second."""
    out = []
    dx, dy = abs(x1 - x0), abs(y1 - y0)
    sx = 1 if x1 >= x0 else -1
    sy = 1 if y1 >= y0 else -1
    err = dx - dy
    x, y = x0, y0
    while True:
        out.append((x, y))
        if x == x1 and y == y1:
            return out
        e2 = 2 * err
        if e2 > -dy:
            err -= dy
            x += sx
        if e2 < dx:
            err += dx
            y += sy


def triangle_quads(rng):
    """Quads of a random convex shape, row by row, rows in either order and either direction."""
    pts = [(rng.uniform(0, 16), rng.uniform(0, 16)) for _ in range(3)]
    rows = []
    for qy in range(16):
        row = []
        for qx in range(16):
            cx, cy = qx + 0.5, qy + 0.5
            inside = True
            area = 0
            for i in range(3):
                (ax, ay), (bx, by) = pts[i], pts[(i + 1) % 3]
                area += ax * by - bx * ay
            for i in range(3):
                (ax, ay), (bx, by) = pts[i], pts[(i + 1) % 3]
                e = (bx - ax) * (cy - ay) - (by - ay) * (cx - ax)
                if (e < -0.7) if area > 0 else (e > 0.7):
                    inside = False
            if inside:
                row.append((qx, qy))
        if row:
            rows.append(row)
    if rng.random() < 0.5:
        rows.reverse()
    serpentine = rng.random() < 0.5
    left = rng.random() < 0.5
    out = []
    for i, row in enumerate(rows):
        forward = left ^ (serpentine and i % 2 == 1)
        out.extend(row if forward else row[::-1])
    return out or [(rng.randrange(16), rng.randrange(16))]


def random_stream(rng):
    """A quad stream and whether it is a convex primitive's."""
    kind = rng.random()
    if kind < 0.5:
        return triangle_quads(rng), True
    if kind < 0.9:
        angle = rng.randrange(8)
        x0, y0 = rng.randrange(16), rng.randrange(16)
        steps = rng.randrange(4, 16)
        ddx, ddy = [(1, 0), (1, 1), (0, 1), (-1, 1), (-1, 0), (-1, -1), (0, -1), (1, -1)][angle]
        x1 = min(15, max(0, x0 + ddx * steps))
        y1 = min(15, max(0, y0 + ddy * steps + rng.choice([0, 0, 1, -1])))
        y1 = min(15, max(0, y1))
        return line_quads(x0, y0, x1, y1), True
    return [(rng.randrange(16), rng.randrange(16)) for _ in range(rng.randrange(1, 6))], False


def random_be(rng):
    pick = rng.random()
    if pick < 0.4:
        return FULL_BE
    if pick < 0.7:
        be = 0
        for s in range(16):
            if rng.random() < 0.5:
                be |= 0xF << (4 * s)
        return be
    return rng.getrandbits(QUAD_BYTES)


def schedule_rmw(bench, port, half, quads, start, delay, rng):
    """Reads a quad a cycle from start and writes each quad delay cycles after its read."""
    for i, (qx, qy) in enumerate(quads):
        addr = quad_addr(half, qx, qy)
        port.reads.append((start + i, addr))
        port.writes.append((start + i + delay, addr, rng.getrandbits(512), random_be(rng)))


async def render_streams(bench, half, count, rng, check_stalls=True, gap=0):
    """Back-to-back primitives on both planes of a half, revisiting quads."""
    stalls = []
    for _ in range(count):
        quads, convex = random_stream(rng)
        delay = rng.randrange(2, 12)
        start = bench.cycle + 1
        before = (bench.zb.stalls, bench.cb.stalls)
        schedule_rmw(bench, bench.zb, half, quads, start, delay, rng)
        schedule_rmw(bench, bench.cb, half, quads, start + 3, delay + 2, rng)
        await bench.run_until(lambda: not bench.zb.reads and not bench.cb.reads)
        stalls.append((bench.zb.stalls - before[0], bench.cb.stalls - before[1], len(quads),
                       convex, quads, delay))
        for _ in range(gap):
            await bench.step()
    await bench.run_until(lambda: not bench.zb.busy() and not bench.cb.busy())
    return stalls


# REGION SIGNATURES
def expected_signatures(pas, beats, enable, rects):
    """CRC-32 per region of the written beats that hold a region pixel, other pixels zeroed."""
    streams = [bytearray() for _ in range(SIG_REGIONS)]
    for addr, data in beats:
        y = (addr - pas.base) // pas.stride
        x = (addr - pas.base) % pas.stride // 4
        raw = data.to_bytes(16, "little")
        for r, (x0, y0, x1, y1) in enumerate(rects):
            if not enable >> r & 1:
                continue
            chunk = bytearray(16)
            hit = False
            for k in range(4):
                px = x + k
                if px < pas.width and y < pas.height and x0 <= px < x1 and y0 <= y < y1:
                    chunk[4 * k:4 * k + 4] = raw[4 * k:4 * k + 4]
                    hit = True
            if hit:
                streams[r] += chunk
    return [zlib.crc32(bytes(stream)) for stream in streams], [len(stream) // 16 for stream in streams]


def signatures(dut):
    value = val(dut.sig_o)
    return [(value >> (32 * r)) & 0xFFFFFFFF for r in range(SIG_REGIONS)]


async def start_sig_pass(bench, enable, rects):
    """Regions of a new pass and the pass start pulse, with the store idle."""
    assert not val(bench.dut.sig_busy_o), "signature unit busy at a pass start"
    bench.sig_enable = enable
    bench.sig_rects = list(rects) + [(0, 0, 0, 0)] * (SIG_REGIONS - len(rects))
    bench.pass_start = 1
    bench.mem.beats = []
    await bench.step()
    bench.pass_start = 0
    bench.check_busy = True


async def fill_tile(bench, half, rng):
    """Random color in every quad of a half, a quad a cycle."""
    start = bench.cycle + 1
    for i in range(256):
        bench.cb.writes.append((start + i, quad_addr(half, i // 16, i % 16), rng.getrandbits(512),
                                FULL_BE))
    await bench.run_until(lambda: not bench.cb.busy())


async def store_walk(bench, tiles, rng, index=0):
    """Renders and stores tiles in the given order over both halves, then waits for the store."""
    dut = bench.dut
    first = len(bench.stored)
    for i, (tx, ty) in enumerate(tiles):
        half = (index + i) & 1
        await bench.run_until(lambda: val(dut.half_free_o) >> half & 1)
        await bench.begin_tile(index + i, tx, ty, half)
        await fill_tile(bench, half, rng)
        await render_streams(bench, half, 2, rng)
        await end_and_store(bench, index + i, half)
    await bench.run_until(lambda: len(bench.stored) - first == len(tiles))
    await bench.run_until(lambda: val(dut.store_idle_o))
    for _ in range(3):
        await bench.step()


def check_signatures(bench, name, beats=None):
    want, counts = expected_signatures(bench.pas, bench.mem.beats, bench.sig_enable, bench.sig_rects)
    got = signatures(bench.dut)
    bench.dut._log.info(f"{name}: beats per region {counts}")
    for r in range(SIG_REGIONS):
        assert got[r] == want[r], (f"{name}: region {r} {bench.sig_rects[r]} signature {got[r]:08x}, "
                                   f"expected {want[r]:08x} over {counts[r]} beats")
    if beats is not None:
        want_counts = beats + [0] * (SIG_REGIONS - len(beats))
        assert counts == want_counts, f"{name}: beats per region {counts}, expected {want_counts}"
    return counts


async def end_and_store(bench, index, half):
    bench.ends.append((index, half))
    await bench.run_until(lambda: not bench.ends)


async def setup(dut, seed, ready_prob=1.0, **pass_args):
    bench = Bench(dut, seed, ready_prob)
    bench.pas = Pass(**pass_args)
    await bench.start()
    bench.set_pass(bench.pas)
    for _ in range(2):
        await bench.step()
    return bench


# TESTS
@cocotb.test()
async def test_reset_state(dut):
    """Both halves free and every ready low in reset, idle after."""
    bench = Bench(dut, 1)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    for name in ("begin_ready_o", "tile_end_ready_o", "zb_rd_ready_o", "zb_wr_ready_o",
                 "cb_rd_ready_o", "cb_wr_ready_o", "ar_valid_o", "aw_valid_o", "w_valid_o"):
        assert val(getattr(dut, name)) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for name in ("begin_valid_i", "tile_end_valid_i", "zb_rd_valid_i", "zb_wr_valid_i",
                 "cb_rd_valid_i", "cb_wr_valid_i", "r_valid_i", "b_valid_i", "abort_i"):
        getattr(dut, name).value = 0
    bench.drive_pass()
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    assert val(dut.half_free_o) == 3
    assert val(dut.idle_o) == 1 and val(dut.store_idle_o) == 1


@cocotb.test()
async def test_fast_clear_values(dut):
    """A cleared half reads the clear values on both planes, and a partial write merges them."""
    bench = await setup(dut, 2)
    await bench.begin_tile(0, 0, 0, 0)
    rng = bench.rng
    for qx in range(16):
        for qy in range(16):
            bench.zb.reads.append((bench.cycle + 1, quad_addr(0, qx, qy)))
            bench.cb.reads.append((bench.cycle + 1, quad_addr(0, qx, qy)))
    await bench.run_until(lambda: not bench.zb.busy() and not bench.cb.busy())
    # partial writes onto cleared quads, then read back
    for _ in range(40):
        qx, qy = rng.randrange(16), rng.randrange(16)
        addr = quad_addr(0, qx, qy)
        bench.cb.writes.append((bench.cycle, addr, rng.getrandbits(512), rng.getrandbits(64)))
        bench.zb.writes.append((bench.cycle, addr, rng.getrandbits(512), rng.getrandbits(64)))
    await bench.run_until(lambda: not bench.zb.busy() and not bench.cb.busy())
    for qx in range(16):
        for qy in range(16):
            bench.zb.reads.append((bench.cycle + 1, quad_addr(0, qx, qy)))
            bench.cb.reads.append((bench.cycle + 1, quad_addr(0, qx, qy)))
    await bench.run_until(lambda: not bench.zb.busy() and not bench.cb.busy())
    # a second begin of the half clears again
    await end_and_store(bench, 0, 0)
    await bench.run_until(lambda: val(dut.half_free_o) & 1)
    await bench.begin_tile(2, 0, 0, 0)
    for qx in range(16):
        bench.cb.reads.append((bench.cycle + 1, quad_addr(0, qx, 3)))
    await bench.run_until(lambda: not bench.cb.busy())


@cocotb.test()
async def test_read_after_write(dut):
    """Reads at every distance after a write to the same quad, with bank conflicts."""
    bench = await setup(dut, 3)
    await bench.begin_tile(0, 0, 0, 1)
    rng = bench.rng
    for _ in range(300):
        qx, qy = rng.randrange(16), rng.randrange(16)
        addr = quad_addr(1, qx, qy)
        base = bench.cycle + 2
        port = bench.cb if rng.random() < 0.5 else bench.zb
        port.writes.append((base, addr, rng.getrandbits(512), random_be(rng)))
        dist = rng.randrange(0, 5)
        port.reads.append((base + dist, addr))
        # a read of another quad in the same bank next to the write
        other = quad_addr(1, (qx + 4 * rng.randrange(1, 4)) % 16, qy)
        port.reads.append((base + dist, other))
        if rng.random() < 0.5:
            port.writes.append((base + 1, addr, rng.getrandbits(512), random_be(rng)))
        await bench.run_until(lambda: not port.busy())


@cocotb.test()
async def test_rmw_streams_no_stall(dut):
    """Random read-modify-write streams in all directions at a read and a write a cycle.

    The color plane takes them without a stall. The depth plane has no write buffer and its
    client keeps reads off the banks written in the same cycle, so a read that meets a write
    there waits, and its stalls are only counted here.
    """
    bench = await setup(dut, 4)
    await bench.begin_tile(5, 1, 1, 0)
    stalls = await render_streams(bench, 0, 120, bench.rng)
    convex = [s for s in stalls if s[3]]
    for s in convex:
        if s[1]:
            dut._log.info(f"stalls {s[0]}/{s[1]} delay {s[5]} quads {s[4]}")
    total = sum(s[1] for s in convex)
    depth_total = sum(s[0] for s in convex)
    quads = sum(s[2] for s in convex)
    dut._log.info(f"{len(convex)} primitives, {quads} quads, {total} color stall cycles, "
                  f"{depth_total} depth stall cycles")
    assert total == 0, f"{total} stall cycles on convex quad streams"
    await end_and_store(bench, 5, 0)
    await bench.run_until(lambda: bench.stored)
    assert bench.stored == [5]


@cocotb.test()
async def test_store_edge_tiles(dut):
    """Every tile of an 80x72 target: resolve values, strobes, short bursts and bounds."""
    bench = await setup(dut, 5)
    rng = bench.rng
    half = 0
    index = 0
    for ty in range(3):
        for tx in range(3):
            await bench.run_until(lambda: val(dut.half_free_o) >> half & 1)
            await bench.begin_tile(index, tx, ty, half)
            await render_streams(bench, half, 8, rng)
            expected = bench.expected_tile(half, tx, ty)
            keep = bench.snapshot_outside(tx, ty)
            await end_and_store(bench, index, half)
            await bench.run_until(lambda: index in bench.stored)
            bench.check_tile(expected, keep)
            half ^= 1
            index += 1
    assert bench.mem.w_gaps == 0, f"{bench.mem.w_gaps} gaps inside write bursts"


@cocotb.test()
async def test_store_while_render(dut):
    """The store of one half overlaps rendering in the other, under memory backpressure."""
    bench = await setup(dut, 6, ready_prob=0.7, width=96, height=96)
    rng = bench.rng
    pending = []
    for index in range(6):
        half = index & 1
        tx, ty = index % 3, index // 3
        await bench.run_until(lambda: val(dut.half_free_o) >> half & 1)
        for old_index, old_half, exp, keep in list(pending):
            if old_index in bench.stored:
                bench.check_tile(exp, keep)
                pending.remove((old_index, old_half, exp, keep))
        await bench.begin_tile(index, tx, ty, half)
        store_busy_at_start = not val(dut.store_idle_o)
        await render_streams(bench, half, 6, rng, gap=1)
        if index > 0:
            assert store_busy_at_start or bench.stored, "no overlap of store and render"
        # neighbours are stored meanwhile, so only the values are checked here
        pending.append((index, half, bench.expected_tile(half, tx, ty), {}))
        await end_and_store(bench, index, half)
    await bench.run_until(lambda: len(bench.stored) == 6)
    for old_index, old_half, exp, keep in pending:
        bench.check_tile(exp, keep)
    assert bench.stored == list(range(6))
    await bench.run_until(lambda: val(dut.idle_o))


@cocotb.test()
async def test_load_pass(dut):
    """Color load of every tile of an 80x72 target, rows across a 4 KB page included."""
    bench = await setup(dut, 7, ready_prob=0.8, base=0x10FC0, stride=0x1C0, color_load=1)
    rng = bench.rng
    index = 0
    for ty in range(3):
        for tx in range(3):
            half = index & 1
            await bench.run_until(lambda: val(dut.half_free_o) >> half & 1)
            await bench.begin_tile(index, tx, ty, half, load=1)
            # the loaded plane reads back the target, clear color outside
            for qx in range(16):
                for qy in range(16):
                    bench.cb.reads.append((bench.cycle + 1, quad_addr(half, qx, qy)))
                    bench.zb.reads.append((bench.cycle + 1, quad_addr(half, qx, qy)))
            await bench.run_until(lambda: not bench.cb.busy() and not bench.zb.busy())
            await render_streams(bench, half, 3, rng)
            expected = bench.expected_tile(half, tx, ty)
            keep = bench.snapshot_outside(tx, ty)
            await end_and_store(bench, index, half)
            await bench.run_until(lambda: index in bench.stored)
            bench.check_tile(expected, keep)
            index += 1
    crossing = [r for r in bench.mem.reads if (r[0] & 0xFFF) == 0xFC0]
    assert crossing or any((r[0] & 0xFFF) == 0x000 for r in bench.mem.reads)


@cocotb.test()
async def test_no_store_and_abort(dut):
    """store_en clear and abort free a half without writes, and a load drains on abort."""
    bench = await setup(dut, 8, base=0x10FC0, store_en=0)
    await bench.begin_tile(0, 0, 0, 0)
    await render_streams(bench, 0, 3, bench.rng)
    await end_and_store(bench, 0, 0)
    await bench.run_until(lambda: val(dut.half_free_o) & 1)
    assert not bench.mem.writes and not bench.stored
    # abort in the middle of a load
    bench.pas.store_en = 1
    bench.pas.color_load = 1
    bench.set_pass(bench.pas)
    bench.begins.append((3, 0, 1, 1, 1))
    await bench.run_until(lambda: len(bench.mem.reads) >= 3)
    bench.abort = 1
    await bench.run_until(lambda: val(dut.half_ready_o) & 2, limit=2000)
    await end_and_store(bench, 1, 1)
    await bench.run_until(lambda: val(dut.idle_o), limit=2000)
    assert not bench.mem.writes and not bench.stored
    assert val(dut.half_free_o) == 3
    assert len(bench.mem.reads) < 64, "the load went on after the abort"
    bench.abort = 0
    await bench.step()


@cocotb.test()
async def test_load_follows_store(dut):
    """In a color-load pass the next tile of a half loads while the half is still being stored."""
    bench = await setup(dut, 9, ready_prob=0.9, base=0x20FC0, stride=0x2C0, width=160, height=72,
                        color_load=1)
    rng = bench.rng
    tiles = [(index, index % 5, index // 5) for index in range(15)]
    pending = []
    overlaps = 0
    for index, tx, ty in tiles:
        half = index & 1
        await bench.run_until(lambda: val(dut.half_free_o) >> half & 1)
        # the previous tile of this half is still being stored
        storing = index >= 2 and (index - 2) not in bench.stored_at
        bench.begins.append((index, tx, ty, half, 1))
        await bench.run_until(lambda: not bench.begins)
        accepted = bench.cycle
        await bench.run_until(lambda: val(dut.half_ready_o) >> half & 1)
        if storing:
            # The load runs beside the store: the half is ready before or shortly
            # after the store ends, unless the begin came too late for a whole load.
            after_begin = bench.cycle - accepted
            if (index - 2) in bench.stored_at:
                after_store = bench.cycle - bench.stored_at[index - 2]
                dut._log.info(f"tile {index}: ready {after_store} cycles after the store, "
                              f"{after_begin} after the begin")
                assert after_store < 120 or after_begin < 360, f"tile {index}: load did not overlap"
            else:
                dut._log.info(f"tile {index}: ready before the store ended, {after_begin} after the begin")
        overlaps += storing
        await render_streams(bench, half, 3, rng)
        pending.append((index, bench.expected_tile(half, tx, ty)))
        await end_and_store(bench, index, half)
    await bench.run_until(lambda: len(bench.stored) == len(tiles))
    for index, expected in pending:
        bad = [a for a, v in expected if bench.mem.pixel(a) != v]
        if bad:
            dut._log.error(f"tile {index}: {len(bad)} wrong pixels")
    for index, expected in pending:
        bench.check_tile(expected, {})
    assert bench.stored == [t[0] for t in tiles]
    assert overlaps > 0, "no load overlapped a store"
    await bench.run_until(lambda: val(dut.idle_o))


@cocotb.test()
async def test_store_keeps_pace(dut):
    """Sixteen tiles of a 128x128 target, each written in full at a quad a cycle, and the store keeps pace."""
    bench = await setup(dut, 10, base=0x40000, stride=0x200, width=128, height=128)
    rng = bench.rng
    tiles = [(index, index % 4, index // 4) for index in range(16)]
    expected = []
    waits = []
    raster_free = None   # cycle at which the rasterizer has emitted the tile before
    writes = 0
    for index, tx, ty in tiles:
        half = index & 1
        # the scheduler begins a tile once its half is free
        await bench.run_until(lambda: (val(dut.half_free_o) >> half & 1) and not bench.begins)
        bench.begins.append((index, tx, ty, half, 0))
        await bench.run_until(lambda: not bench.begins)
        await bench.run_until(lambda: val(dut.half_ready_o) >> half & 1)
        # The rasterizer starts the tile once its half is ready and the tile
        # before has left it. Its color writes follow PIPE_DELAY cycles later.
        start = bench.cycle if raster_free is None else max(bench.cycle, raster_free)
        if raster_free is not None:
            waits.append(start - raster_free)
        order = list(range(256))
        rng.shuffle(order)
        quads = {}
        for i, q in enumerate(order):
            qx, qy = q // 16, q % 16
            data = rng.getrandbits(512)
            quads[(qx, qy)] = data
            bench.cb.writes.append((start + PIPE_DELAY + i, quad_addr(half, qx, qy), data, FULL_BE))
        writes += 256
        bench.ends.append((index, half, writes))
        raster_free = start + 256
        for (qx, qy), data in quads.items():
            for p in range(4):
                x, y = 32 * tx + 2 * qx + (p & 1), 32 * ty + 2 * qy + (p >> 1)
                expected.append((bench.pas.base + y * bench.pas.stride + 4 * x, resolve(data, p)))
    await bench.run_until(lambda: len(bench.stored) == len(tiles), limit=4000)
    span = bench.mem.last_w_cycle - bench.cb.first_write_at
    bound = 256 * len(tiles) + STORE_DRAIN
    dut._log.info(f"FIGURE test_store_keeps_pace.store_cycles {span} cycles target {bound} | "
                  f"{len(tiles)} full tiles from the first color write to the last store beat, "
                  f"rasterizer waits for a half {waits}, {bench.cb.stalls} write stalls")
    bench.check_tile(expected, {})
    assert bench.stored == [t[0] for t in tiles]
    assert bench.mem.w_gaps == 0, f"{bench.mem.w_gaps} gaps inside write bursts"
    assert span <= bound, f"store fell behind: {span} cycles against {bound}"
    await bench.run_until(lambda: val(dut.idle_o))


@cocotb.test()
async def test_reset_mid_store(dut):
    """A reset while a tile is resolved and written out, then a begin from the first cycle after it."""
    bench = await setup(dut, 11, ready_prob=0.8)
    rng = bench.rng
    await bench.begin_tile(0, 0, 0, 0)
    await render_streams(bench, 0, 6, rng)
    await bench.begin_tile(1, 1, 0, 1)
    await render_streams(bench, 1, 3, rng)
    await end_and_store(bench, 0, 0)
    await end_and_store(bench, 1, 1)
    await bench.run_until(lambda: len(bench.mem.writes) >= 12)
    assert not bench.stored, "the stores ended before the reset"
    await bench.reset()
    # the begin is offered from the first cycle after the reset
    bench.begins.append((4, 1, 1, 0, 0))
    writes_before = len(bench.mem.writes)
    await bench.step()
    assert val(dut.store_idle_o), "a store survived the reset"
    await bench.run_until(lambda: not bench.begins, limit=20)
    await bench.run_until(lambda: val(dut.half_ready_o) & 1)
    await render_streams(bench, 0, 5, rng)
    expected = bench.expected_tile(0, 1, 1)
    keep = bench.snapshot_outside(1, 1)
    await end_and_store(bench, 4, 0)
    await bench.run_until(lambda: bench.stored)
    bench.check_tile(expected, keep)
    assert bench.stored == [4]
    assert len(bench.mem.writes) - writes_before == 32, "bursts other than the new tile's rows"
    await bench.run_until(lambda: val(dut.idle_o))
    assert val(dut.half_free_o) == 3



@cocotb.test()
async def test_sig_regions(dut):
    """Eight regions at once on a 75x70 target: inside a tile, across tile edges, a corner pixel,
    across and beyond the right and bottom edges, overlapping, and the whole target."""
    bench = await setup(dut, 12, base=0x10000, stride=0x200, width=75, height=70)
    rng = bench.rng
    rects = [
        (5, 6, 20, 17),         # inside tile (0, 0)
        (28, 10, 37, 12),       # across the edge between tiles (0, 0) and (1, 0)
        (30, 29, 34, 35),       # over the corner of four tiles
        (32, 32, 33, 33),       # the first pixel of tile (1, 1)
        (70, 60, 90, 80),       # across the right and bottom edges of the target
        (75, 10, 100, 20),      # right of the target
        (15, 8, 30, 40),        # overlapping regions 0, 1 and 2
        (0, 0, 8191, 8191),     # the whole target
    ]
    await start_sig_pass(bench, 0xFF, rects)
    tiles = [(tx, ty) for ty in range(3) for tx in range(3)]
    await store_walk(bench, tiles, rng)
    check_signatures(bench, "eight regions", beats=[44, 6, 12, 1, 20, 0, 160, 1330])
    assert signatures(dut)[5] == 0, "a region outside the target has a signature"
    edge = [b for b in bench.mem.beats if (b[0] - bench.pas.base) % bench.pas.stride == 4 * 72]
    assert edge, "no beat with pixels outside the target"

    # A second pass starts over, with a one-pixel region on the last pixel of tile (0, 0),
    # the last pixel of the target and a region below the target
    rects = [(31, 31, 32, 32), (74, 69, 75, 70), (0, 70, 75, 90), (33, 0, 32, 50)]
    await start_sig_pass(bench, 0x0F, rects)
    await bench.step()
    assert signatures(dut) == [0] * SIG_REGIONS, "the pass start left a signature"
    await store_walk(bench, tiles, rng, index=9)
    check_signatures(bench, "corner pixels", beats=[1, 1])
    assert signatures(dut)[2:] == [0] * (SIG_REGIONS - 2), "an empty region has a signature"


@cocotb.test()
async def test_sig_page_split(dut):
    """Rows split at a 4 KB page carry beats 4 to 7 in their second burst, under backpressure."""
    bench = await setup(dut, 13, ready_prob=0.7, base=0x10FC0, stride=0x1C0, width=80, height=72)
    rng = bench.rng
    rects = [(10, 0, 60, 72), (16, 3, 17, 40), (20, 20, 52, 52), (0, 0, 80, 72)]
    await start_sig_pass(bench, 0x0F, rects)
    tiles = [(tx, ty) for ty in range(3) for tx in range(3)]
    await store_walk(bench, tiles, rng)
    check_signatures(bench, "page split", beats=[936, 37, 256, 1440])
    split = [w for w in bench.mem.writes if (w[0] & 0xFFF) == 0xFC0 and w[1] == 4]
    assert split, "no row was split at a page"
    assert bench.mem.w_gaps == 0, f"{bench.mem.w_gaps} gaps inside write bursts"


@cocotb.test()
async def test_sig_random(dut):
    """Random targets and regions over several passes, tiles stored while others render."""
    bench = await setup(dut, 14, ready_prob=0.8, base=0x20000, stride=0x200, width=96, height=96)
    rng = bench.rng
    for pas_index in range(4):
        width, height = rng.randrange(33, 128), rng.randrange(33, 128)
        bench.pas.width, bench.pas.height = width, height
        rects = []
        for _ in range(SIG_REGIONS):
            x0, y0 = rng.randrange(0, width + 8), rng.randrange(0, height + 8)
            rects.append((x0, y0, x0 + rng.randrange(0, 48), y0 + rng.randrange(0, 48)))
        enable = rng.getrandbits(SIG_REGIONS)
        await start_sig_pass(bench, enable, rects)
        tiles = [(tx, ty) for ty in range((height + 31) // 32) for tx in range((width + 31) // 32)]
        await store_walk(bench, tiles, rng, index=len(bench.stored))
        check_signatures(bench, f"pass {pas_index} {width}x{height} enable {enable:02x}")


@cocotb.test()
async def test_sig_reset_mid_store(dut):
    """A reset in the middle of a store clears the signatures, and the next pass starts clean."""
    bench = await setup(dut, 15, ready_prob=0.8)
    rng = bench.rng
    rects = [(0, 0, 64, 64), (20, 20, 40, 40)]
    await start_sig_pass(bench, 0x03, rects)
    await bench.begin_tile(0, 0, 0, 0)
    await fill_tile(bench, 0, rng)
    await end_and_store(bench, 0, 0)
    await bench.run_until(lambda: len(bench.mem.beats) >= 40)
    await bench.reset()
    # the next pass starts in the first cycle after the reset
    dut.pass_start_i.value = 1
    bench.mem.beats = []
    await ReadOnly()
    assert signatures(dut) == [0] * SIG_REGIONS, "signatures survived the reset"
    assert val(dut.sig_busy_o) == 0, "signature unit busy after the reset"
    await bench.step()
    assert signatures(dut) == [0] * SIG_REGIONS
    await store_walk(bench, [(1, 0), (0, 1)], rng, index=1)
    check_signatures(bench, "after reset", beats=[512, 48])
