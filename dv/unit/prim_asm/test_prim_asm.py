"""Primitive assembly against a Python model of topology, restart and vertex decode."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from mdr_types import DRAW, PRIM, VERTEX, pack_state

TOPO_POINTS, TOPO_LINES, TOPO_LINE_STRIP, TOPO_TRIS, TOPO_TRI_STRIP, TOPO_FAN = range(6)
PRIM_POINT, PRIM_LINE, PRIM_TRI = range(3)
LAT = int(__import__("os").environ.get("LAT", "40"))


class Memory:
    """Sparse byte memory shared by both read clients."""

    def __init__(self, rng):
        self.rng = rng
        self.data = {}

    def write_word(self, addr, value):
        for k in range(4):
            self.data[addr + k] = (value >> (8 * k)) & 0xFF

    def write_half(self, addr, value):
        for k in range(2):
            self.data[addr + k] = (value >> (8 * k)) & 0xFF

    def byte(self, addr):
        if addr not in self.data:
            self.data[addr] = self.rng.getrandbits(8)
        return self.data[addr]

    def word(self, addr):
        return sum(self.byte(addr + k) << (8 * k) for k in range(4))

    def beat(self, addr):
        return sum(self.byte(addr + k) << (8 * k) for k in range(16))


class ReadPort:
    """Read client responder with a fixed latency and random ready and gaps."""

    def __init__(self, dut, prefix, mem, rng, latency, ready_pct=80, gap_pct=10):
        self.dut = dut
        self.prefix = prefix
        self.mem = mem
        self.rng = rng
        self.latency = latency
        self.ready_pct = ready_pct
        self.gap_pct = gap_pct
        self.bursts = deque()
        self.cycle = 0
        self.ar_count = 0
        self.errors = []
        self.sig = lambda name: getattr(dut, f"{prefix}_{name}")
        self.sig("ar_ready_i").value = 0
        self.sig("r_valid_i").value = 0
        self.sig("r_data_i").value = 0
        self.sig("r_last_i").value = 0

    async def run(self):
        """Everything is sampled and driven at the falling edge, for the next rising edge."""
        beat_index = 0
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            ready = int(self.rng.randrange(100) < self.ready_pct)
            if ready and int(self.sig("ar_valid_o").value):
                addr = int(self.sig("ar_addr_o").value)
                length = int(self.sig("ar_len_o").value) + 1
                if addr % 16:
                    self.errors.append(f"unaligned burst {addr:#x}")
                if (addr % 4096) // 16 + length > 256:
                    self.errors.append(f"burst {addr:#x}+{length} crosses 4 KB")
                self.bursts.append((self.cycle + self.latency, addr, length))
                self.ar_count += 1
            self.sig("ar_ready_i").value = ready
            valid = 0
            if self.bursts and self.bursts[0][0] <= self.cycle and self.rng.randrange(100) >= self.gap_pct:
                _, addr, length = self.bursts[0]
                valid = 1
                self.sig("r_data_i").value = self.mem.beat(addr + 16 * beat_index)
                self.sig("r_last_i").value = int(beat_index == length - 1)
                beat_index += 1
                if beat_index == length:
                    self.bursts.popleft()
                    beat_index = 0
            self.sig("r_valid_i").value = valid


def decode_vertex(mem, addr, attr_count):
    words = [mem.word(addr + 4 * k) for k in range(4 + attr_count)]
    attrs = words[4:] + [0] * (8 - attr_count)
    return {"x": words[0], "y": words[1], "z": words[2] & 0xFFFFFF, "edge_flag": words[2] >> 31,
            "rhw": words[3], "attr": sum(a << (32 * i) for i, a in enumerate(attrs))}


ZERO_VERTEX = {"x": 0, "y": 0, "z": 0, "edge_flag": 0, "rhw": 0, "attr": 0}


def reference(draw, mem):
    """Primitives of one draw as the spec assembles them."""
    if draw["eop"]:
        return [{"kind": PRIM_TRI, "v": [ZERO_VERTEX] * 3, "strip_cont": 0,
                 "draw_idx": draw["draw_idx"], "eop": 1}]
    size = {0: 0, 1: 2, 2: 4}[draw["index_type"]]
    segments = [[]]
    for n in range(draw["count"]):
        if size:
            addr = draw["index_base"] + (draw["first"] + n) * size
            index = mem.word(addr) if size == 4 else mem.byte(addr) | (mem.byte(addr + 1) << 8)
            if draw["restart_en"] and index == draw["restart_index"]:
                segments.append([])
                continue
        else:
            index = (draw["first"] + n) & 0xFFFFFFFF
        segments[-1].append(index)
    attr_count = draw["attr_count"]
    prims = []

    def vert(i):
        return decode_vertex(mem, (draw["vertex_base"] + i * draw["stride"]) & 0xFFFFFFFF, attr_count)

    def emit(kind, vs, cont=0):
        vs = [vert(i) for i in vs] + [ZERO_VERTEX] * (3 - len(vs))
        prims.append({"kind": kind, "v": vs, "strip_cont": cont, "draw_idx": draw["draw_idx"], "eop": 0})

    topo = draw["topology"]
    for seg in segments:
        n = len(seg)
        if topo == TOPO_POINTS:
            for i in range(n):
                emit(PRIM_POINT, [seg[i]])
        elif topo == TOPO_LINES:
            for i in range(n // 2):
                emit(PRIM_LINE, [seg[2 * i], seg[2 * i + 1]])
        elif topo == TOPO_LINE_STRIP:
            for i in range(n - 1):
                emit(PRIM_LINE, [seg[i], seg[i + 1]], int(i > 0))
        elif topo == TOPO_TRIS:
            for i in range(n // 3):
                emit(PRIM_TRI, seg[3 * i:3 * i + 3], int(i > 0))
        elif topo == TOPO_TRI_STRIP:
            for i in range(n - 2):
                emit(PRIM_TRI, [seg[i], seg[i + 1], seg[i + 2]] if i % 2 == 0 else [seg[i + 1], seg[i], seg[i + 2]],
                     int(i > 0))
        elif topo == TOPO_FAN:
            for i in range(n - 2):
                emit(PRIM_TRI, [seg[0], seg[i + 1], seg[i + 2]], int(i > 0))
    return prims


def unpack_prim(word):
    fields = PRIM.unpack(word)
    verts = []
    for k in range(3):
        verts.append(VERTEX.unpack((fields["v"] >> (VERTEX.width * k)) & ((1 << VERTEX.width) - 1)))
    return {"kind": fields["kind"], "v": verts, "strip_cont": fields["strip_cont"],
            "draw_idx": fields["draw_idx"], "eop": fields["eop"], "state": fields["state"]}


def pack_draw(draw):
    state = pack_state(attr_count=draw["attr_count"], fill=draw.get("fill", 0))
    draw["state"] = state
    return DRAW.pack(topology=draw["topology"], index_type=draw["index_type"],
                     restart_en=draw["restart_en"], restart_index=draw["restart_index"],
                     vertex_base=draw["vertex_base"], vertex_stride=draw["stride"],
                     index_base=draw["index_base"], first=draw["first"], count=draw["count"],
                     draw_idx=draw["draw_idx"], state=state, eop=draw["eop"])


class Bench:
    def __init__(self, dut, seed, latency=20, ready_pct=80, gap_pct=10, prim_ready_pct=80,
                 setup_reads=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = Memory(self.rng)
        self.idx = ReadPort(dut, "idx", self.mem, self.rng, latency, ready_pct, gap_pct)
        self.vtx = ReadPort(dut, "vtx", self.mem, self.rng, latency, ready_pct, gap_pct)
        self.prim_ready_pct = prim_ready_pct
        self.setup_reads = setup_reads   # ready only in this cycle of a valid, when nonzero
        self.offered = 0
        self.received = []
        self.prim_cycles = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.abort_i.value = 0
        dut.draw_valid_i.value = 0
        dut.draw_i.value = 0
        dut.prim_ready_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        assert int(dut.draw_ready_o.value) == 0
        assert int(dut.prim_valid_o.value) == 0
        dut.rst_ni.value = 1
        cocotb.start_soon(self.idx.run())
        cocotb.start_soon(self.vtx.run())
        cocotb.start_soon(self.collect())

    async def collect(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            valid = int(dut.prim_valid_o.value)
            if self.setup_reads:
                self.offered = self.offered + 1 if valid else 0
                ready = int(self.offered == self.setup_reads)
            else:
                ready = int(self.rng.randrange(100) < self.prim_ready_pct)
            if ready and valid:
                self.received.append(unpack_prim(int(dut.prim_o.value)))
                self.prim_cycles.append(self.cycle)
                self.offered = 0
            dut.prim_ready_i.value = ready

    async def send(self, draw):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.draw_i.value = pack_draw(draw)
        dut.draw_valid_i.value = 1
        for _ in range(20000):
            taken = int(dut.draw_ready_o.value)
            await RisingEdge(dut.clk_i)
            if taken:
                break
            await FallingEdge(dut.clk_i)
        else:
            raise AssertionError("draw never taken")
        await FallingEdge(dut.clk_i)
        dut.draw_valid_i.value = 0

    async def wait_idle(self, limit=20000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if int(self.dut.idle_o.value) and not self.idx.bursts and not self.vtx.bursts:
                return
        raise AssertionError("unit never went idle")

    def check(self, expected):
        errors = self.idx.errors + self.vtx.errors
        assert not errors, errors[:5]
        assert len(self.received) == len(expected), \
            f"{len(self.received)} prims, expected {len(expected)}: {[p['draw_idx'] for p in self.received]}"
        for n, (got, exp) in enumerate(zip(self.received, expected)):
            for key in ("kind", "strip_cont", "draw_idx", "eop"):
                assert got[key] == exp[key], f"prim {n} {key}: {got[key]} != {exp[key]}"
            for k in range(3):
                for key in ZERO_VERTEX:
                    assert got["v"][k][key] == exp["v"][k][key], \
                        f"prim {n} v{k}.{key}: {got['v'][k][key]:#x} != {exp['v'][k][key]:#x}"


def random_draw(rng, topology, indexed, draw_idx, count=None, attr_count=None, restart=False):
    attr_count = rng.randrange(9) if attr_count is None else attr_count
    size = 4 * (4 + attr_count)
    draw = {
        "topology": topology, "index_type": indexed, "restart_en": int(restart),
        "restart_index": 0xFFFF if indexed == 1 else 0xFFFFFFFF,
        "vertex_base": rng.randrange(0, 1 << 20) * 4, "stride": rng.choice([size, size + 4, 64, 4 * rng.randrange(4, 200)]),
        "index_base": 0, "first": rng.randrange(0, 50),
        "count": rng.randrange(0, 40) if count is None else count,
        "draw_idx": draw_idx, "attr_count": attr_count, "eop": 0,
    }
    draw["stride"] = max(draw["stride"], 4)
    return draw


def fill_indices(rng, mem, draw, pool, restart_pct=0):
    size = 2 if draw["index_type"] == 1 else 4
    draw["index_base"] = rng.randrange(1 << 16, 1 << 22) * size
    for n in range(draw["count"]):
        addr = draw["index_base"] + (draw["first"] + n) * size
        if restart_pct and rng.randrange(100) < restart_pct:
            value = draw["restart_index"]
        else:
            value = rng.choice(pool)
        if size == 2:
            mem.write_half(addr, value)
        else:
            mem.write_word(addr, value)


@cocotb.test()
async def test_topologies(dut):
    bench = Bench(dut, seed=1)
    await bench.start()
    expected = []
    for n in range(30):
        draw = random_draw(bench.rng, n % 6, 0, n)
        await bench.send(draw)
        expected += reference(draw, bench.mem)
    await bench.wait_idle()
    bench.check(expected)


@cocotb.test()
async def test_indexed_restart_cache(dut):
    bench = Bench(dut, seed=2)
    await bench.start()
    expected = []
    references = 0
    for n in range(30):
        indexed = 1 + n % 2
        draw = random_draw(bench.rng, (n // 2) % 6, indexed, n, restart=(n % 3 != 0))
        pool = [bench.rng.randrange(0, 40) for _ in range(6)]
        fill_indices(bench.rng, bench.mem, draw, pool, restart_pct=10 if draw["restart_en"] else 0)
        await bench.send(draw)
        expected += reference(draw, bench.mem)
        references += draw["count"]
    await bench.wait_idle()
    bench.check(expected)
    # Six distinct indices a draw, so most vertices come from the cache
    dut._log.info("%d vertex bursts for %d index references", bench.vtx.ar_count, references)
    assert bench.vtx.ar_count < references // 2


@cocotb.test()
async def test_page_straddle(dut):
    bench = Bench(dut, seed=3)
    await bench.start()
    expected = []
    for n in range(12):
        attr_count = 8 if n % 2 else bench.rng.randrange(9)
        draw = random_draw(bench.rng, [TOPO_TRIS, TOPO_TRI_STRIP, TOPO_POINTS][n % 3], n % 3, n,
                           count=24, attr_count=attr_count)
        draw["stride"] = 4 * (4 + attr_count) + 4 * bench.rng.randrange(0, 3)
        # Place vertices so that several of them run over a 4 KB page end
        draw["vertex_base"] = 4096 * bench.rng.randrange(1, 100) - draw["stride"] * 3 - 4 * bench.rng.randrange(0, 4)
        draw["first"] = 0
        if draw["index_type"]:
            fill_indices(bench.rng, bench.mem, draw, list(range(8)))
        await bench.send(draw)
        expected += reference(draw, bench.mem)
    await bench.wait_idle()
    bench.check(expected)


@cocotb.test()
async def test_eop_order(dut):
    bench = Bench(dut, seed=4)
    await bench.start()
    expected = []
    for n in range(40):
        if n % 7 == 6:
            draw = random_draw(bench.rng, 0, 0, n)
            draw["eop"] = 1
        else:
            draw = random_draw(bench.rng, bench.rng.randrange(6), 0, n, count=bench.rng.choice([0, 1, 2, 5]))
        await bench.send(draw)
        expected += reference(draw, bench.mem)
    await bench.wait_idle()
    bench.check(expected)
    eops = [p for p in bench.received if p["eop"]]
    assert len(eops) == 5


@cocotb.test()
async def test_abort(dut):
    bench = Bench(dut, seed=5, latency=30)
    await bench.start()
    for n in range(6):
        draw = random_draw(bench.rng, TOPO_TRIS, 1 + n % 2, n, count=60)
        fill_indices(bench.rng, bench.mem, draw, list(range(100)))
        await bench.send(draw)
    for _ in range(bench.rng.randrange(5, 40)):
        await RisingEdge(dut.clk_i)
    dut.abort_i.value = 1
    # A draw offered during the abort is taken and dropped
    draw = random_draw(bench.rng, TOPO_TRIS, 0, 99, count=9)
    await bench.send(draw)
    await bench.wait_idle()
    for _ in range(5):
        await RisingEdge(dut.clk_i)
    dut.abort_i.value = 0
    await RisingEdge(dut.clk_i)
    before = len(bench.received)
    # The unit works normally after the abort
    draw = random_draw(bench.rng, TOPO_TRI_STRIP, 0, 7, count=10)
    await bench.send(draw)
    expected = reference(draw, bench.mem)
    await bench.wait_idle()
    got = bench.received[before:]
    bench.received = got
    bench.check(expected)


@cocotb.test()
async def test_strip_rate(dut):
    bench = Bench(dut, seed=6, latency=LAT, ready_pct=100, gap_pct=0, prim_ready_pct=100)
    await bench.start()
    draw = random_draw(bench.rng, TOPO_TRI_STRIP, 0, 1, count=202, attr_count=0)
    draw["stride"] = 16
    draw["vertex_base"] &= ~0xF
    await bench.send(draw)
    expected = reference(draw, bench.mem)
    await bench.wait_idle()
    bench.check(expected)
    span = bench.prim_cycles[-1] - bench.prim_cycles[20]
    rate = span / (len(bench.prim_cycles) - 21)
    dut._log.info("strip: %.2f cycles per triangle", rate)
    assert rate <= 4.0, f"{rate:.2f} cycles per triangle"


@cocotb.test()
async def test_strip_rate_setup_reads(dut):
    # Triangle setup reads a primitive over four cycles and raises its ready in
    # the fourth, then starts the next one in the following cycle. A strip must
    # keep that interval, so no cycle may pass between a handshake and the
    # next primitive.
    bench = Bench(dut, seed=8, latency=LAT, ready_pct=100, gap_pct=0, setup_reads=4)
    await bench.start()
    for n, (attr_count, stride) in enumerate([(0, 16), (4, 32), (8, 48)]):
        bench.received = []
        bench.prim_cycles = []
        draw = random_draw(bench.rng, TOPO_TRI_STRIP, 0, n, count=122, attr_count=attr_count)
        draw["stride"] = stride
        draw["vertex_base"] &= ~0xF
        await bench.send(draw)
        expected = reference(draw, bench.mem)
        await bench.wait_idle()
        bench.check(expected)
        cycles = bench.prim_cycles
        rate = (cycles[-1] - cycles[20]) / (len(cycles) - 21)
        dut._log.info("strip with %d attributes, setup reads of 4 cycles: %.2f cycles per triangle",
                      attr_count, rate)
        assert rate <= 4.0, f"{attr_count} attributes: {rate:.2f} cycles per triangle"


def write_indices(rng, mem, draw, values):
    size = 2 if draw["index_type"] == 1 else 4
    draw["index_base"] = rng.randrange(1 << 16, 1 << 22) * size
    draw["count"] = len(values)
    for n, value in enumerate(values):
        addr = draw["index_base"] + (draw["first"] + n) * size
        if size == 2:
            mem.write_half(addr, value)
        else:
            mem.write_word(addr, value)


@cocotb.test()
async def test_slow_setup_store(dut):
    # A slow consumer keeps a primitive in the output while the cache, the fan
    # history and that primitive each hold vertices of their own. In the
    # crafted fans the old centre and a hit on the oldest cache entry are both
    # evicted before the output is taken, so every slot of the store is held.
    bench = Bench(dut, seed=7, latency=12, ready_pct=90, gap_pct=5, prim_ready_pct=10)
    await bench.start()
    fetch = dut.u_dut.u_vertex_fetch
    full = []

    async def count_full_store():
        while True:
            await FallingEdge(dut.clk_i)
            if int(fetch.head_whole.value) and not int(fetch.free_any.value):
                full.append(bench.cycle)

    cocotb.start_soon(count_full_store())
    expected = []
    for n in range(40):
        indexed = 1 + n % 2
        if n % 4 == 0:
            draw = random_draw(bench.rng, TOPO_FAN, indexed, n, restart=True)
            base = bench.rng.randrange(0, 100)
            values = []
            for _ in range(4):
                values += [base + 100] + [base + k for k in range(8)] + [base, draw["restart_index"]]
                base += 20
            values += [base + k for k in range(4)]
            write_indices(bench.rng, bench.mem, draw, values)
        else:
            topology = [TOPO_TRIS, TOPO_TRI_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_FAN, TOPO_LINE_STRIP][n % 6]
            if n % 7 == 6:
                indexed = 0
            draw = random_draw(bench.rng, topology, indexed, n, count=bench.rng.randrange(3, 60),
                               restart=(n % 3 == 1))
            if indexed:
                pool = [bench.rng.randrange(0, 200) for _ in range(bench.rng.choice([3, 10, 16]))]
                fill_indices(bench.rng, bench.mem, draw, pool, restart_pct=8 if draw["restart_en"] else 0)
        await bench.send(draw)
        expected += reference(draw, bench.mem)
    await bench.wait_idle(limit=100000)
    bench.check(expected)
    dut._log.info("%d cycles with a decoded vertex waiting for a free store slot", len(full))
    assert full, "the store never filled, so the test did not reach its case"
