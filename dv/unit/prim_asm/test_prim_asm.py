"""Primitive assembly against a Python model of topology, restart and vertex decode."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mdr_types import DRAW, PRIM, VERTEX, pack_state

TOPO_POINTS, TOPO_LINES, TOPO_LINE_STRIP, TOPO_TRIS, TOPO_TRI_STRIP, TOPO_FAN = range(6)
PRIM_POINT, PRIM_LINE, PRIM_TRI = range(3)
LAT = int(__import__("os").environ.get("LAT", "40"))
INDEX_REGION = 1 << 24   # index buffers, above every vertex of the tests
BUFFER_BEATS = 128       # vertex beat buffer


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


class SharedPort:
    """Both read clients on one port, as at the top level: one AR and one R beat a cycle in all,
    at most 16 bursts in flight, bursts answered in the order they were accepted.

    Each client keeps the view that the tests read from a ReadPort: its bursts, AR count and errors.
    The port also logs every AR as (cycle, client, address, beats) and notes any AR that a client
    raises while abort_i is high.
    """

    class Client:
        def __init__(self, dut, prefix):
            self.prefix = prefix
            self.sig = lambda name: getattr(dut, f"{prefix}_{name}")
            self.bursts = deque()
            self.ar_count = 0
            self.errors = []
            self.valid_before = 0

    def __init__(self, dut, mem, rng, latency, slots=16):
        self.dut = dut
        self.mem = mem
        self.rng = rng
        self.latency = latency
        self.slots = slots
        self.ar_stall_pct = 0     # chance of a cycle with no AR accepted
        self.clients = [SharedPort.Client(dut, "idx"), SharedPort.Client(dut, "vtx")]
        self.idx, self.vtx = self.clients
        self.order = deque()      # [due, client, addr, beats, sent]
        self.log = []
        self.cycle = 0
        self.turn = 0
        for c in self.clients:
            c.sig("ar_ready_i").value = 0
            c.sig("r_valid_i").value = 0
            c.sig("r_data_i").value = 0
            c.sig("r_last_i").value = 0

    def in_flight(self):
        return len(self.order)

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            abort = int(self.dut.abort_i.value)
            valid = [int(c.sig("ar_valid_o").value) for c in self.clients]
            for c, v in zip(self.clients, valid):
                if abort and v and not c.valid_before:
                    c.errors.append(f"{c.prefix} read raised at cycle {self.cycle} during an abort")
                c.valid_before = v
            pick = None
            stall = self.ar_stall_pct and self.rng.randrange(100) < self.ar_stall_pct
            if len(self.order) < self.slots and not stall:
                for i in (self.turn, 1 - self.turn):
                    if valid[i]:
                        pick = i
                        break
            for i, c in enumerate(self.clients):
                c.sig("ar_ready_i").value = int(pick == i)
            if pick is not None:
                c = self.clients[pick]
                addr = int(c.sig("ar_addr_o").value)
                beats = int(c.sig("ar_len_o").value) + 1
                if addr % 16:
                    c.errors.append(f"unaligned burst {addr:#x}")
                if (addr % 4096) // 16 + beats > 256:
                    c.errors.append(f"burst {addr:#x}+{beats} crosses 4 KB")
                burst = [self.cycle + self.latency, pick, addr, beats, 0]
                self.order.append(burst)
                c.bursts.append(burst)
                c.ar_count += 1
                self.log.append((self.cycle, pick, addr, beats))
                self.turn = 1 - pick
            r_valid = [0, 0]
            if self.order and self.order[0][0] <= self.cycle:
                burst = self.order[0]
                _, i, addr, beats, sent = burst
                c = self.clients[i]
                r_valid[i] = 1
                c.sig("r_data_i").value = self.mem.beat(addr + 16 * sent)
                c.sig("r_last_i").value = int(sent == beats - 1)
                burst[4] += 1
                if burst[4] == beats:
                    self.order.popleft()
                    c.bursts.popleft()
            for c, v in zip(self.clients, r_valid):
                c.sig("r_valid_i").value = v


def element_stream(draw, mem):
    """Elements of one draw as assembly must take them: a vertex, a restart or an empty marker."""
    if draw["eop"] or draw["count"] == 0:
        return [("empty", None, True)]
    size = {0: 0, 1: 2, 2: 4}[draw["index_type"]]
    elements = []
    for n in range(draw["count"]):
        last = n == draw["count"] - 1
        if size:
            addr = draw["index_base"] + (draw["first"] + n) * size
            index = mem.word(addr) if size == 4 else mem.byte(addr) | (mem.byte(addr + 1) << 8)
            if draw["restart_en"] and index == draw["restart_index"]:
                elements.append(("restart", None, last))
                continue
        else:
            index = (draw["first"] + n) & 0xFFFFFFFF
        vertex = decode_vertex(mem, (draw["vertex_base"] + index * draw["stride"]) & 0xFFFFFFFF,
                               draw["attr_count"])
        elements.append(("vertex", vertex, last))
    return elements


class AssemblyOrder:
    """Checks every element that assembly takes against the model's element stream, in order.

    Vertex data is followed into the store by slot, from the store writes, so the check sees what
    assembly reads, and the expected values come from memory through the index stream.
    """

    def __init__(self, dut, mem):
        self.dut = dut
        self.mem = mem
        self.expected = deque()
        self.store = {}
        self.errors = []
        self.taken = []     # (cycle, kind) of every element taken
        self.cycle = 0

    def add_draw(self, draw):
        self.expected.extend(element_stream(draw, self.mem))

    def clear(self):
        self.expected.clear()

    async def run(self):
        unit = self.dut.u_dut
        while True:
            # Sampled at the edge, before it updates anything
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            if int(unit.take.value):
                restart, empty = int(unit.vx_restart.value), int(unit.vx_empty.value)
                last = int(unit.vx_last.value)
                kind = "restart" if restart else "empty" if empty else "vertex"
                vertex = self.store.get(int(unit.vx_slot.value)) if kind == "vertex" else None
                self.check(kind, vertex, last)
            if int(unit.store_write.value):
                fields = VERTEX.unpack(int(unit.store_vertex.value))
                self.store[int(unit.store_slot.value)] = fields

    def check(self, kind, vertex, last):
        n = len(self.taken)
        self.taken.append((self.cycle, kind))
        if not self.expected:
            self.errors.append(f"element {n}: {kind} taken, none expected")
            return
        exp_kind, exp_vertex, exp_last = self.expected.popleft()
        if (kind, last) != (exp_kind, exp_last):
            self.errors.append(f"element {n}: {kind} last={last}, expected {exp_kind} last={int(exp_last)}")
        elif kind == "vertex":
            for key in ZERO_VERTEX:
                if vertex is None or vertex[key] != exp_vertex[key]:
                    self.errors.append(f"element {n}: vertex {key} differs from the model")
                    break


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
                 setup_reads=0, shared=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = Memory(self.rng)
        self.port = SharedPort(dut, self.mem, self.rng, latency) if shared else None
        if shared:
            self.idx, self.vtx = self.port.idx, self.port.vtx
        else:
            self.idx = ReadPort(dut, "idx", self.mem, self.rng, latency, ready_pct, gap_pct)
            self.vtx = ReadPort(dut, "vtx", self.mem, self.rng, latency, ready_pct, gap_pct)
        self.order = AssemblyOrder(dut, self.mem) if shared else None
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
        if self.port:
            cocotb.start_soon(self.port.run())
            cocotb.start_soon(self.order.run())
        else:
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
        if self.order and not int(dut.abort_i.value):
            self.order.add_draw(draw)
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
        if self.order:
            errors += self.order.errors
            if self.order.expected:
                errors.append(f"{len(self.order.expected)} elements never reached assembly")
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


def place_indices(rng, draw, size):
    """Index buffer of its own for each draw, above every vertex.

    Fetch runs several draws ahead of assembly, so the indices that the test writes for a later draw
    must never land on vertices or indices of a draw still in flight.
    """
    offset = rng.randrange(1 << 16, 1 << 22) * size
    draw["index_base"] = INDEX_REGION + ((draw["draw_idx"] & 0xFF) << 16) + (offset & 0xFFF)


def fill_indices(rng, mem, draw, pool, restart_pct=0):
    size = 2 if draw["index_type"] == 1 else 4
    place_indices(rng, draw, size)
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
    place_indices(rng, draw, size)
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
    fetch = dut.u_dut.u_vertex_fetch.u_decode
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


# FETCH RUN-AHEAD
# These tests put both read clients on one shared port model with the top level's 40-cycle
# latency and 16 bursts in flight, and check every element at the assembly against the model.

def first_read(port, client, lo, hi):
    """Cycle of the first accepted read of the client that covers a byte in [lo, hi)."""
    for cycle, who, addr, beats in port.log:
        if who == client and addr < hi and addr + 16 * beats > lo:
            return cycle
    return None


@cocotb.test()
async def test_fetch_across_restart(dut):
    # Strips of five sequential 32-byte vertices split by restarts, fed to a setup that takes a
    # triangle every four cycles. The reads of each strip must go out before the strip before it
    # has left assembly, and the triangles must keep the setup's pace.
    bench = Bench(dut, seed=11, latency=LAT, ready_pct=100, gap_pct=0, setup_reads=4, shared=True)
    await bench.start()
    segments, length = 40, 5
    draw = random_draw(bench.rng, TOPO_TRI_STRIP, 1, 1, attr_count=4, restart=True)
    draw["stride"] = 32
    draw["vertex_base"] = 0x40000
    draw["first"] = 0
    values = []
    for k in range(segments):
        if values:
            values.append(draw["restart_index"])
        values += [length * k + n for n in range(length)]
    write_indices(bench.rng, bench.mem, draw, values)
    await bench.send(draw)
    expected = reference(draw, bench.mem)
    await bench.wait_idle()
    bench.check(expected)

    cycles = bench.prim_cycles
    per_segment = length - 2
    late = []
    for k in range(1, segments):
        lo = draw["vertex_base"] + length * k * draw["stride"]
        read = first_read(bench.port, 1, lo, lo + draw["stride"])
        left = cycles[per_segment * k - 1]
        if read is None or read >= left:
            late.append((k, read, left))
    assert not late, f"strip reads issued after the strip before had left: {late[:4]}"
    rate = (cycles[-1] - cycles[20]) / (len(cycles) - 21)
    beats = sum(b for _, _, _, b in bench.port.log)
    dut._log.info("restart strips: %.2f cycles per triangle, %.2f read beats per triangle, %d bursts",
                  rate, beats / len(cycles), len(bench.port.log))
    assert rate <= 4.0, f"{rate:.2f} cycles per triangle across restarts"


@cocotb.test()
async def test_fetch_across_draws(dut):
    # Short indexed draws back to back, each with its own vertices and indices. The indices and
    # the vertices of every draw must be read before the last primitive of the draw before leaves.
    bench = Bench(dut, seed=12, latency=LAT, ready_pct=100, gap_pct=0, setup_reads=4, shared=True)
    await bench.start()
    expected = []
    draws = []
    topologies = [TOPO_TRI_STRIP, TOPO_TRIS, TOPO_FAN, TOPO_TRI_STRIP, TOPO_LINE_STRIP]
    for n in range(24):
        draw = random_draw(bench.rng, topologies[n % 5], 1 + n % 2, n, attr_count=[4, 0, 8, 2][n % 4],
                           restart=(n % 3 == 0))
        draw["vertex_base"] = 0x40000 * (n + 1) + 4 * bench.rng.randrange(0, 16)
        draw["stride"] = 4 * (4 + draw["attr_count"]) + 4 * bench.rng.randrange(0, 3)
        draw["first"] = bench.rng.randrange(0, 8)
        count = bench.rng.randrange(9, 16)
        if n % 4 == 3:
            values = [bench.rng.randrange(0, 12) for _ in range(count)]
        else:
            start = bench.rng.randrange(0, 50)
            values = [start + k for k in range(count)]
        if draw["restart_en"]:
            values[count // 2] = draw["restart_index"]
        write_indices(bench.rng, bench.mem, draw, [0] * draw["first"] + values)
        draw["count"] = count
        draws.append(draw)
    for draw in draws:
        await bench.send(draw)
        expected += reference(draw, bench.mem)
    await bench.wait_idle()
    bench.check(expected)

    # Last primitive of each draw, from the draw slots of the primitives taken
    last_prim = {}
    for cycle, prim in zip(bench.prim_cycles, bench.received):
        last_prim[prim["draw_idx"]] = cycle
    late = []
    for n in range(1, len(draws)):
        if n - 1 not in last_prim:
            continue
        draw = draws[n]
        size = 2 if draw["index_type"] == 1 else 4
        index_lo = draw["index_base"] + draw["first"] * size
        index_read = first_read(bench.port, 0, index_lo, index_lo + size * draw["count"])
        vertex_read = first_read(bench.port, 1, draw["vertex_base"], draw["vertex_base"] + 0x40000)
        left = last_prim[n - 1]
        if index_read is None or vertex_read is None or index_read >= left or vertex_read >= left:
            late.append((n, index_read, vertex_read, left))
    assert not late, f"draws read after the draw before had left: {late[:4]}"
    span = bench.prim_cycles[-1] - bench.prim_cycles[0]
    beats = sum(b for _, _, _, b in bench.port.log)
    dut._log.info("%d primitives of %d draws in %d cycles, %.2f cycles and %.2f read beats per primitive",
                  len(bench.prim_cycles), len(draws), span, span / max(1, len(bench.prim_cycles) - 1),
                  beats / len(bench.prim_cycles))


@cocotb.test()
async def test_abort_during_run_ahead(dut):
    # Long restart strips fill the run-ahead, and each round aborts at another depth of it. No
    # read may start after the abort, every read in flight is answered before the unit reports
    # idle, and no primitive starts during it. The unit then works normally.
    bench = Bench(dut, seed=13, latency=LAT, ready_pct=100, gap_pct=0, setup_reads=4, shared=True)
    await bench.start()
    for round_, (depth, offer, out) in enumerate([(6, 0, 4), (2, 1, 0), (8, 0, 12), (4, 1, 8)]):
        bench.received = []
        bench.order.clear()
        sent = []
        for n in range(3):
            draw = random_draw(bench.rng, TOPO_TRI_STRIP, 1 + n % 2, 10 * round_ + n, attr_count=4, restart=True)
            draw["stride"] = 32
            draw["vertex_base"] = 0x100000 * (n + 1) + 0x10000 * round_
            draw["first"] = 0
            values = []
            for k in range(30):
                if values:
                    values.append(draw["restart_index"])
                values += [5 * k + m for m in range(5)]
            write_indices(bench.rng, bench.mem, draw, values)
            sent.append(draw)
        for draw in sent:
            await bench.send(draw)

        # Abort once the port holds this many bursts of both clients' run-ahead and this many
        # primitives have left, in some rounds while the port holds back an offered vertex read
        for _ in range(bench.rng.randrange(0, 6)):
            await FallingEdge(dut.clk_i)
        for _ in range(2000):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if bench.port.in_flight() >= depth and len(bench.received) >= out and \
                    (not offer or int(dut.vtx_ar_valid_o.value)):
                break
        else:
            raise AssertionError(f"run-ahead never reached {depth} reads in flight")
        bench.port.ar_stall_pct = 100 if offer else 0
        await FallingEdge(dut.clk_i)
        in_flight = bench.port.in_flight()
        reads_before = len(bench.port.log)
        offered = int(dut.idx_ar_valid_o.value) + int(dut.vtx_ar_valid_o.value)
        received_before = len(bench.received)
        dut.abort_i.value = 1
        prim_prev = int(dut.prim_valid_o.value)

        # A draw offered during the abort is taken and dropped
        dropped = random_draw(bench.rng, TOPO_TRIS, 0, 99, count=9)
        await bench.send(dropped)
        early_idle = []
        rises = []
        for cycle in range(400):
            await FallingEdge(dut.clk_i)
            if cycle == 5:
                bench.port.ar_stall_pct = 0
            pending = bench.port.in_flight() or bench.port.idx.bursts or bench.port.vtx.bursts
            if int(dut.idle_o.value) and pending:
                early_idle.append(bench.port.cycle)
            valid = int(dut.prim_valid_o.value)
            if valid and not prim_prev:
                rises.append(bench.port.cycle)
            prim_prev = valid
        assert not bench.port.order, "reads still unanswered 400 cycles after the abort"
        assert int(dut.idle_o.value), "unit not idle after the abort drained"
        dut.abort_i.value = 0
        await RisingEdge(dut.clk_i)

        accepted_after = len(bench.port.log) - reads_before
        dut._log.info("abort with %d reads in flight, %d primitives out, %d reads accepted after it",
                      in_flight, received_before, accepted_after)
        errors = bench.idx.errors + bench.vtx.errors + bench.order.errors
        assert not errors, errors[:5]
        assert accepted_after <= offered, f"{accepted_after} reads accepted after the abort, {offered} offered at it"
        assert not early_idle, f"idle with reads in flight at cycles {early_idle[:4]}"
        assert not rises, f"primitive offered during the abort at cycles {rises[:4]}"

        # What left before the abort is the start of the model's primitives
        expected = []
        for draw in sent:
            expected += reference(draw, bench.mem)
        assert len(bench.received) <= len(expected)
        for n, (got, exp) in enumerate(zip(bench.received, expected)):
            assert (got["kind"], got["draw_idx"], got["v"]) == (exp["kind"], exp["draw_idx"], exp["v"]), \
                f"prim {n} before the abort differs from the model"

        # The unit works normally after the abort
        bench.order.clear()
        bench.received = []
        draw = random_draw(bench.rng, TOPO_TRI_STRIP, 1, 10 * round_ + 7, count=12, restart=True)
        draw["vertex_base"] = 0x800000 + 0x10000 * round_
        write_indices(bench.rng, bench.mem, draw, [0, 1, 2, 3, draw["restart_index"], 4, 5, 6, 7, 8, 9, 10])
        await bench.send(draw)
        await bench.wait_idle()
        bench.check(reference(draw, bench.mem))


@cocotb.test()
async def test_queue_full_behind_burst(dut):
    # Runs of sequential misses, each followed by a long run of cache hits, with a setup that
    # seldom takes. The order queue fills with hits behind a burst of misses still being
    # collected, and that burst must still go out.
    bench = Bench(dut, seed=14, latency=LAT, ready_pct=100, gap_pct=0, prim_ready_pct=10, shared=True)
    await bench.start()
    expected = []
    for n in range(6):
        draw = random_draw(bench.rng, [TOPO_TRIS, TOPO_POINTS, TOPO_TRI_STRIP][n % 3], 1 + n % 2, n,
                           attr_count=[0, 4, 8][n % 3])
        draw["stride"] = 4 * (4 + draw["attr_count"])
        draw["vertex_base"] = 0x40000 * (n + 1)
        draw["first"] = 0
        values = []
        for k in range(3):
            base = 20 * k
            values += [base + m for m in range(6)]
            values += [base + bench.rng.randrange(6) for _ in range(90)]
        write_indices(bench.rng, bench.mem, draw, values)
        await bench.send(draw)
        expected += reference(draw, bench.mem)
    await bench.wait_idle(limit=100000)
    bench.check(expected)


@cocotb.test()
async def test_one_triangle_strips(dut):
    # Strips of one triangle split by restarts give four elements a triangle, so assembly must
    # take an element every cycle to keep the setup's pace. The middle vertex of each strip hits
    # the oldest cache entry, which the last vertex of the strip then replaces, so the triangle
    # in the output holds a store slot that the cache no longer names while the first vertex of
    # the next strip is decoded behind the restart. Each triangle takes two single-beat reads,
    # which the port's 16 bursts in flight carry at 12 cycles of latency but not at 40.
    bench = Bench(dut, seed=15, latency=12, ready_pct=100, gap_pct=0, setup_reads=4, shared=True)
    await bench.start()
    draw = random_draw(bench.rng, TOPO_TRI_STRIP, 1, 1, attr_count=0, restart=True)
    draw["stride"] = 16
    draw["vertex_base"] = 0x40000
    draw["first"] = 0
    restart = draw["restart_index"]
    values = list(range(8)) + [restart]
    for k in range(60):
        values += [8 + 2 * k, 2 * k + 1, 9 + 2 * k, restart]
    write_indices(bench.rng, bench.mem, draw, values)
    await bench.send(draw)
    expected = reference(draw, bench.mem)
    await bench.wait_idle()
    bench.check(expected)

    cycles = bench.prim_cycles
    rate = (cycles[-1] - cycles[20]) / (len(cycles) - 21)
    dut._log.info("one-triangle strips: %.2f cycles per triangle, %d vertex reads",
                  rate, bench.vtx.ar_count)
    assert rate <= 4.0, f"{rate:.2f} cycles per triangle"


@cocotb.test()
async def test_beat_buffer_last_beats(dut):
    # The memory holds every vertex read while assembly is held, so no beat leaves the buffer.
    # The vertex client takes each beat as it arrives, so a burst reserves its room when it is
    # requested. The vertices before the one over the page end take 125 of the 128 beats, and
    # its two bursts of 1 and 2 beats must go out at once. The vertex after it must wait.
    bench = Bench(dut, seed=16, ready_pct=100, gap_pct=0, prim_ready_pct=0)
    await bench.start()
    base, size = 0x200000, 48
    offsets = [0x100 * n for n in range(39)] + [0x2704, 0x2804, 0x3000 - 16]
    offsets += [0x3100 + 0x100 * n for n in range(6)]
    draw = random_draw(bench.rng, TOPO_POINTS, 2, 1, attr_count=8)
    draw["stride"] = 4
    draw["vertex_base"] = base
    draw["first"] = 0
    write_indices(bench.rng, bench.mem, draw, [offset // 4 for offset in offsets])

    # Bursts of every vertex that fits, from the page and beat spans
    expected, room = [], BUFFER_BEATS
    for offset in offsets:
        first, last = (base + offset) // 16, (base + offset + size - 1) // 16
        if last - first + 1 > room:
            break
        room -= last - first + 1
        if first // 256 == last // 256:
            expected.append((16 * first, last - first + 1))
        else:
            page = 256 * (last // 256)
            expected += [(16 * first, page - first), (16 * page, last - page + 1)]
    assert room == 0 and len(expected) == 43, "the vertices do not fill the buffer"

    bench.vtx.latency = 1 << 30
    await bench.send(draw)
    for _ in range(400):
        await FallingEdge(dut.clk_i)
    requested = [(addr, beats) for _, addr, beats in bench.vtx.bursts]
    assert requested == expected, \
        f"{len(requested)} bursts of {sum(b for _, b in requested)} beats, last {requested[-2:]}"

    # The memory answers and assembly runs
    now = bench.vtx.cycle
    bench.vtx.bursts = deque((now + 5, addr, beats) for _, addr, beats in bench.vtx.bursts)
    bench.vtx.latency = 20
    bench.prim_ready_pct = 80
    await bench.wait_idle()
    bench.check(reference(draw, bench.mem))
