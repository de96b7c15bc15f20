import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import depth_ref as ref
from depth_ref import (TOK_DRAW, TOK_PRIM, TOK_QUAD, TOK_TILE_BEGIN, TOK_TILE_END, block_order,
                       draw_set, dtok_kind, dquad_late, expected, join, kill_masks, make_stream,
                       pack_draw, pack_item, pack_prim, pack_tile, qaddr, quad_cov, random_quad,
                       split)

LATE_DEPTH = 128      # late queue entries at the default configuration
SAT_COUNT = 15        # late accesses held per quad before the head waits
CLEAR_VALUE = 0x5AABCDEF


def val(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


def all_quads():
    return [qaddr(h, x, y) for h in range(2) for x in range(16) for y in range(16)]


class Bench:
    """Drives the unit like the interpolator and the color unit, and the plane port directly."""

    def __init__(self, dut, seed, in_rate=1.0, out_ready=1.0, resp_ready=1.0, latency=(16, 16),
                 kill_rate=0.2):
        self.dut = dut
        self.seed = seed
        self.rnd = random.Random(seed)
        self.in_rate, self.out_ready, self.resp_ready = in_rate, out_ready, resp_ready
        self.latency = latency
        self.kill_of = kill_masks(seed, kill_rate)
        self.hold_requests = False
        self.abort = False
        self.cycle = 0
        self.reset_stats()

    def reset_stats(self):
        self.pending = deque()
        self.tok = None
        self.req = None
        self.tokens = []
        self.responses = []
        self.requests = deque()
        self.late_sent = 0
        self.last_due = 0
        self.first_accept = None
        self.last_out = None
        self.both_lanes = 0
        self.accepted = 0
        self.input_stalls = 0

    def chance(self, p):
        return p >= 1.0 or self.rnd.random() < p

    def quiet_inputs(self):
        d = self.dut
        d.abort_i.value = 0
        d.tok_valid_i.value = 0
        d.tok_i.value = 0
        d.out_ready_i.value = 0
        d.late_valid_i.value = 0
        d.late_kill_i.value = 0
        d.late_out_ready_i.value = 0
        d.clear_value_i.value = CLEAR_VALUE
        d.clear_rows_i.value = 0
        d.bench_en_i.value = 0
        d.bench_rd_valid_i.value = 0
        d.bench_rd_addr_i.value = 0
        d.bench_wr_valid_i.value = 0
        d.bench_wr_addr_i.value = 0
        d.bench_wr_data_i.value = 0
        d.bench_wr_be_i.value = 0

    async def start(self, clock=True):
        if clock:
            self.dut.rst_ni.value = 0
            self.quiet_inputs()
            cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        await self.reset()

    async def reset(self):
        d = self.dut
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 0
        self.quiet_inputs()
        await ClockCycles(d.clk_i, 3)
        await ReadOnly()
        for name in ("tok_ready_o", "late_ready_o", "out_valid_o", "late_out_valid_o"):
            assert val(getattr(d, name)) == 0, f"{name} high in reset"
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        self.reset_stats()

    # PLANE ACCESS

    async def load_plane(self, plane):
        d = self.dut
        for addr in all_quads():
            await FallingEdge(d.clk_i)
            d.bench_en_i.value = 1
            d.bench_wr_valid_i.value = 1
            d.bench_wr_addr_i.value = addr
            d.bench_wr_data_i.value = join(plane[addr], 32)
            d.bench_wr_be_i.value = (1 << 64) - 1
        await FallingEdge(d.clk_i)
        d.bench_wr_valid_i.value = 0
        d.bench_en_i.value = 0

    async def read_plane(self):
        d = self.dut
        plane = {}
        addrs = all_quads()
        pending = deque()
        n = 0
        while n < len(addrs) or pending:
            await FallingEdge(d.clk_i)
            d.bench_en_i.value = 1
            d.bench_rd_valid_i.value = int(n < len(addrs))
            d.bench_rd_addr_i.value = addrs[n] if n < len(addrs) else 0
            await ReadOnly()
            if val(d.bench_rd_data_valid_o):
                plane[pending.popleft()] = split(val(d.bench_rd_data_o), 16, 32)
            if n < len(addrs):
                pending.append(addrs[n])
                n += 1
        await FallingEdge(d.clk_i)
        d.bench_rd_valid_i.value = 0
        d.bench_en_i.value = 0
        return plane

    async def clear_half(self, half):
        await FallingEdge(self.dut.clk_i)
        self.dut.clear_rows_i.value = 0xFFFF << (16 * half)
        await FallingEdge(self.dut.clk_i)
        self.dut.clear_rows_i.value = 0

    # TRAFFIC

    async def run(self, stream, limit=40000, abort_at=None, stop=None):
        """Runs until the unit is idle or stop holds. A later call goes on where this one stopped."""
        d = self.dut
        self.pending.extend(stream)
        idle_run = 0
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            if abort_at is not None and self.accepted >= abort_at:
                self.abort = True
            d.abort_i.value = int(self.abort)
            if self.tok is None and self.pending and self.chance(self.in_rate):
                self.tok = pack_item(self.pending.popleft())
            d.tok_valid_i.value = int(self.tok is not None)
            d.tok_i.value = self.tok if self.tok is not None else 0
            d.out_ready_i.value = int(self.chance(self.out_ready))
            d.late_out_ready_i.value = int(self.chance(self.resp_ready))
            if self.req is None and self.requests and self.requests[0][0] <= self.cycle \
                    and not self.hold_requests:
                self.req = self.requests.popleft()[1]
            d.late_valid_i.value = int(self.req is not None)
            d.late_kill_i.value = self.req if self.req is not None else 0

            await ReadOnly()
            if self.tok is not None:
                if val(d.tok_ready_o):
                    if self.first_accept is None:
                        self.first_accept = self.cycle
                    self.tok = None
                    self.accepted += 1
                else:
                    self.input_stalls += 1
            if val(d.out_valid_o) and val(d.out_ready_i):
                out = val(d.out_o)
                self.tokens.append(out)
                self.last_out = self.cycle
                if dtok_kind(out) == TOK_QUAD and dquad_late(out):
                    lo, hi = self.latency
                    due = max(self.last_due, self.cycle + self.rnd.randint(lo, hi))
                    self.last_due = due
                    self.requests.append((due, self.kill_of(self.late_sent)))
                    self.late_sent += 1
            if self.req is not None and val(d.late_ready_o):
                self.req = None
            if val(d.late_out_valid_o) and val(d.late_out_ready_i):
                self.responses.append(val(d.late_out_cov_o))
                self.last_out = self.cycle
            if val(d.lane_read_o) == 3:
                self.both_lanes += 1
            if stop is not None and stop(self):
                return
            busy = self.tok is not None or self.pending or self.requests \
                or self.req is not None or not val(d.depth_idle_o)
            idle_run = 0 if busy else idle_run + 1
            if idle_run > 4:
                return
            assert self.cycle < limit, "no progress: the stream did not drain"


def random_plane(seed):
    rnd = random.Random(seed)
    return {a: [rnd.getrandbits(32) for _ in range(16)] for a in all_quads()}


def check_tokens(bench, want_tokens, want_responses):
    got = bench.tokens
    assert len(got) == len(want_tokens), f"{len(got)} tokens out, {len(want_tokens)} expected"
    for n, (g, w) in enumerate(zip(got, want_tokens)):
        assert g == w, f"token {n}: got {g:065x} want {w:065x}"
    assert len(bench.responses) == len(want_responses), \
        f"{len(bench.responses)} late responses, {len(want_responses)} expected"
    for n, (g, w) in enumerate(zip(bench.responses, want_responses)):
        assert g == w, f"late response {n}: got {g:04x} want {w:04x}"


def check_plane(dut, got, want):
    bad = [a for a in want if got[a] != want[a]]
    for a in bad[:4]:
        dut._log.error(f"quad {a:03x}: got {[f'{v:08x}' for v in got[a]]} "
                       f"want {[f'{v:08x}' for v in want[a]]}")
    assert not bad, f"{len(bad)} quads of the plane differ"


async def run_case(dut, seed, stream, clock=True, plane_seed=None, **bench_args):
    """Loads a random plane, runs the stream and checks tokens, responses and the plane."""
    bench = Bench(dut, seed, **bench_args)
    await bench.start(clock)
    plane = random_plane(seed if plane_seed is None else plane_seed)
    await bench.load_plane(plane)
    want_plane = {a: list(v) for a, v in plane.items()}
    want_tokens, want_responses = expected(want_plane, stream, bench.kill_of)
    await bench.run(stream)
    check_tokens(bench, want_tokens, want_responses)
    check_plane(dut, await bench.read_plane(), want_plane)
    return bench


def dense_tile(draw, half=0, seq=7):
    tile = pack_tile(1, 1, half)
    rnd = random.Random(seq)
    stream = [(TOK_TILE_BEGIN, tile), (TOK_DRAW, draw), (TOK_PRIM, pack_prim(seq))]
    for qx, qy in block_order():
        stream.append((TOK_QUAD, random_quad(rnd, draw, qx, qy, zlevels=64, cov=0xFFFF)))
    stream.append((TOK_TILE_END, tile))
    return stream


# TESTS

@cocotb.test()
async def test_compare_stencil(dut):
    """Every compare function and stencil operation, early and late, random masks and kills."""
    rnd = random.Random(11)
    draws = []
    for func in range(8):
        for op in range(8):
            draws += draw_set(rnd, 1, depth_en=1, depth_func=func, stencil_en=1,
                              stencil_func=(func + op) % 8, stencil_sfail=op,
                              stencil_zfail=(op + 3) % 8, stencil_zpass=(op + 5) % 8)
    draws += draw_set(rnd, 4, depth_en=0, stencil_en=0)
    stream = make_stream(rnd, draws, tiles=4, prims=40, span=2)
    await run_case(dut, 1, stream, latency=(4, 30), in_rate=0.9, out_ready=0.8)


@cocotb.test()
async def test_backpressure(dut):
    """Random input gaps, output and response stalls, and shading latencies."""
    rnd = random.Random(13)
    draws = draw_set(rnd, 12)
    stream = make_stream(rnd, draws, tiles=6, prims=30, span=4)
    await run_case(dut, 3, stream, latency=(1, 40), in_rate=0.7, out_ready=0.5,
                   resp_ready=0.5, kill_rate=0.3)


@cocotb.test()
async def test_late_early_shared(dut):
    """Late and early draws on shared quads give the same results at two shading latencies."""
    rnd = random.Random(14)
    early = draw_set(rnd, 3, late_z=0, depth_en=1, stencil_en=1)
    late = draw_set(rnd, 3, late_z=1, depth_en=1, stencil_en=1)
    stream = make_stream(rnd, early + late, tiles=4, prims=60, span=2, quads=(1, 4))
    fast = await run_case(dut, 4, stream, latency=(1, 2), kill_rate=0.4)
    slow = await run_case(dut, 4, stream, clock=False, latency=(30, 60), kill_rate=0.4)
    assert fast.responses == slow.responses and fast.tokens == slow.tokens


@cocotb.test()
async def test_rate(dut):
    """A tile of 256 quads in raster order runs at a quad a clock on each path."""
    cases = [
        ("early test", dict(late_z=0, depth_en=1, depth_func=3, depth_write=1, stencil_en=1,
                            stencil_func=7, stencil_zpass=3)),
        ("no test", dict(late_z=0, depth_en=0, stencil_en=0)),
        ("late test", dict(late_z=1, depth_en=1, depth_func=3, depth_write=1, stencil_en=1,
                           stencil_func=7, stencil_zpass=3)),
    ]
    first = True
    for name, fields in cases:
        draw = pack_draw(**fields)
        stream = dense_tile(draw)
        bench = await run_case(dut, 7, stream, clock=first, kill_rate=0.0)
        first = False
        span = bench.last_out - bench.first_accept
        dut._log.info(f"{name}: 256 quads in {span} cycles, {bench.input_stalls} input stalls")
        assert span <= 256 + 30, f"{name}: {span} cycles"


@cocotb.test()
async def test_lanes_together(dut):
    """Early and late draws of two tiles overlap: both lanes read in one cycle, at full rate."""
    late = pack_draw(late_z=1, depth_en=1, depth_func=7, depth_write=1)
    early = pack_draw(late_z=0, depth_en=1, depth_func=7, depth_write=1)
    stream = dense_tile(late, half=0, seq=1) + dense_tile(early, half=1, seq=2)
    bench = await run_case(dut, 8, stream, kill_rate=0.1, latency=(100, 100))
    span = bench.last_out - bench.first_accept
    dut._log.info(f"512 quads in {span} cycles, both lanes read in {bench.both_lanes} cycles, "
                  f"{bench.input_stalls} input stalls, first {bench.first_accept}")
    assert bench.both_lanes > 80, "the lanes did not overlap"
    assert span <= 512 + 40, f"{span} cycles"


@cocotb.test()
async def test_same_quad(dut):
    """Back-to-back accesses to one quad forward the writes before them and stay exact."""
    rnd = random.Random(18)
    for seed, late_z in ((9, 0), (10, 1)):
        draw = pack_draw(late_z=late_z, depth_en=1, depth_func=7, depth_write=1, stencil_en=1,
                         stencil_func=7, stencil_zpass=6)
        tile = pack_tile(2, 3, 1)
        stream = [(TOK_TILE_BEGIN, tile), (TOK_DRAW, draw)]
        for q in range(64):
            stream.append((TOK_PRIM, pack_prim(q)))
            stream.append((TOK_QUAD, random_quad(rnd, draw, 5, 5, zlevels=1 << 12, cov=0xFFFF)))
        stream.append((TOK_TILE_END, tile))
        bench = await run_case(dut, seed, stream, clock=seed == 9, kill_rate=0.2)
        span = bench.last_out - bench.first_accept
        dut._log.info(f"late_z={late_z}: 64 quads on one position in {span} cycles")
        # A single-port bank takes a read and a write for each quad
        assert span <= 2 * 64 + 40, f"{span} cycles"


@cocotb.test()
async def test_late_queue_full(dut):
    """Late requests held until the late queue fills: the input stops, nothing is lost."""
    rnd = random.Random(19)
    draw = pack_draw(late_z=1, depth_en=1, depth_func=3, depth_write=1)
    stream = []
    for t in range(2):
        tile = pack_tile(t, 0, t)
        stream += [(TOK_TILE_BEGIN, tile), (TOK_DRAW, draw), (TOK_PRIM, pack_prim(t))]
        for qx, qy in block_order()[:100]:
            stream.append((TOK_QUAD, random_quad(rnd, draw, qx, qy, cov=0xFFFF)))
        stream.append((TOK_TILE_END, tile))
    bench = Bench(dut, 12)
    await bench.start()
    plane = random_plane(12)
    await bench.load_plane(plane)
    want_plane = {a: list(v) for a, v in plane.items()}
    want_tokens, want_responses = expected(want_plane, stream, bench.kill_of)
    bench.hold_requests = True
    await bench.run(stream, stop=lambda b: b.input_stalls > 50)
    held = sum(1 for t in bench.tokens if dtok_kind(t) == TOK_QUAD)
    dut._log.info(f"{held} late quads out while the requests were held")
    assert held == LATE_DEPTH, f"the late queue held {held} quads"
    bench.hold_requests = False
    await bench.run([])
    assert bench.accepted == len(stream)
    check_tokens(bench, want_tokens, want_responses)
    check_plane(dut, await bench.read_plane(), want_plane)


@cocotb.test()
async def test_late_drain_gaps(dut):
    """Late requests held while late quads come on with a primitive between every eight: once
    released, a request is taken every clock while the queue pushes and reads in one cycle."""
    rnd = random.Random(24)
    draw = pack_draw(late_z=1, depth_en=0, stencil_en=0)
    tile = pack_tile(1, 2, 0)
    stream = [(TOK_TILE_BEGIN, tile), (TOK_DRAW, draw)]
    order = block_order()
    for p in range(32):
        stream.append((TOK_PRIM, pack_prim(p)))
        for qx, qy in order[8 * p:8 * p + 8]:
            stream.append((TOK_QUAD, random_quad(rnd, draw, qx, qy, cov=0xFFFF)))
    stream.append((TOK_TILE_END, tile))
    bench = Bench(dut, 24, kill_rate=0.0)
    await bench.start()
    plane = random_plane(24)
    await bench.load_plane(plane)
    want_plane = {a: list(v) for a, v in plane.items()}
    want_tokens, want_responses = expected(want_plane, stream, bench.kill_of)
    bench.hold_requests = True
    await bench.run(stream, stop=lambda b: b.accepted >= 72)
    bench.hold_requests = False
    waits = []

    def watch(b):
        if b.req is not None:
            waits.append(b.cycle)
        return False

    await bench.run([], stop=watch)
    dut._log.info(f"{bench.late_sent} late quads, requests waited in {len(waits)} cycles")
    assert not waits, f"late requests waited in cycles {waits[:8]}"
    check_tokens(bench, want_tokens, want_responses)
    check_plane(dut, await bench.read_plane(), want_plane)


@cocotb.test()
async def test_count_saturates(dut):
    """More late quads on one position than its count holds: the head waits, then goes on."""
    rnd = random.Random(20)
    late = pack_draw(late_z=1, depth_en=1, depth_func=7, depth_write=1, stencil_en=1,
                     stencil_func=7, stencil_zpass=3)
    early = pack_draw(late_z=0, depth_en=1, depth_func=7, depth_write=1, stencil_en=1,
                      stencil_func=7, stencil_zpass=3)
    tile = pack_tile(0, 0, 0)
    stream = [(TOK_TILE_BEGIN, tile), (TOK_DRAW, late)]
    for q in range(40):
        stream.append((TOK_PRIM, pack_prim(q)))
        stream.append((TOK_QUAD, random_quad(rnd, late, 3, 3, cov=0xFFFF)))
    stream.append((TOK_DRAW, early))
    for q in range(8):
        stream.append((TOK_PRIM, pack_prim(40 + q)))
        stream.append((TOK_QUAD, random_quad(rnd, early, 3, 3, cov=0xFFFF)))
    stream.append((TOK_TILE_END, tile))
    bench = await run_case(dut, 13, stream, latency=(40, 40), kill_rate=0.1)
    assert bench.input_stalls >= 40 - SAT_COUNT, "the count did not hold the head"


@cocotb.test()
async def test_fast_clear(dut):
    """Tiles on cleared halves read the clear value, and partial writes keep it in other bytes."""
    rnd = random.Random(21)
    draws = draw_set(rnd, 6, depth_en=1, stencil_en=1)
    bench = Bench(dut, 14)
    await bench.start()
    plane = random_plane(14)
    await bench.load_plane(plane)
    want_plane = {a: list(v) for a, v in plane.items()}
    for t in range(4):
        stream = make_stream(rnd, draws, tiles=1, prims=20, span=4, first_tile=t)
        half = t % 2
        await bench.clear_half(half)
        for a in want_plane:
            if a >> 8 == half:
                want_plane[a] = [CLEAR_VALUE] * 16
        bench.reset_stats()
        bench.kill_of = kill_masks(14 + t, 0.2)
        want_tokens, want_responses = expected(want_plane, stream, bench.kill_of)
        await bench.run(stream)
        check_tokens(bench, want_tokens, want_responses)
    check_plane(dut, await bench.read_plane(), want_plane)


@cocotb.test()
async def test_abort(dut):
    """Abort with quads in flight: every late quad gets its response, tokens pass, no new tests."""
    rnd = random.Random(16)
    draws = draw_set(rnd, 8, depth_en=1)
    stream = make_stream(rnd, draws, tiles=4, prims=30, span=3)
    bench = Bench(dut, 6, latency=(5, 40))
    await bench.start()
    await bench.load_plane(random_plane(6))
    await bench.run(stream, abort_at=len(stream) // 3)
    kinds = [k for k, _ in stream]
    assert [dtok_kind(t) for t in bench.tokens] == kinds, "token kinds differ"
    late = sum(1 for t in bench.tokens if dtok_kind(t) == TOK_QUAD and dquad_late(t))
    assert len(bench.responses) == late, f"{len(bench.responses)} responses for {late} late quads"
    aborted = bench.tokens[len(stream) // 3:]
    assert all(quad_cov(t) == 0 for t in aborted if dtok_kind(t) == TOK_QUAD), \
        "a quad after the abort kept its coverage"
    assert val(dut.depth_idle_o) == 1
    bench.abort = False
    # The unit takes the next pass normally
    stream = make_stream(rnd, draws, tiles=2, prims=10, span=3)
    await FallingEdge(dut.clk_i)
    dut.abort_i.value = 0
    await run_case(dut, 15, stream, clock=False)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with quads and late accesses in flight, then a stream from the first cycle after."""
    rnd = random.Random(22)
    draws = draw_set(rnd, 8, depth_en=1)
    stream = make_stream(rnd, draws, tiles=3, prims=30, span=3)
    bench = Bench(dut, 16, latency=(10, 30))
    await bench.start()
    await bench.load_plane(random_plane(16))
    await bench.run(stream, stop=lambda b: b.accepted > len(stream) // 2 and b.late_sent > 5)
    await bench.reset()
    # The plane's clear bits are reset with it, so every quad reads the clear value
    plane = {a: [CLEAR_VALUE] * 16 for a in all_quads()}
    stream = make_stream(rnd, draws, tiles=2, prims=20, span=3)
    bench.kill_of = kill_masks(17, 0.2)
    want_tokens, want_responses = expected(plane, stream, bench.kill_of)
    start = bench.cycle
    await bench.run(stream)
    assert bench.first_accept == start + 1, "the first token waited after reset"
    check_tokens(bench, want_tokens, want_responses)
    check_plane(dut, await bench.read_plane(), plane)
