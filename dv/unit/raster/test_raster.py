"""Unit tests of the coarse and fine rasterizer against the reference coverage."""

import math
import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import raster_model as rm

TOK_TILE_BEGIN = 0
TOK_DRAW = 1
TOK_PRIM = 2
TOK_QUAD = 3
TOK_TILE_END = 4

TARGET = 4096
GUARD = 16384 * 16
HANDSHAKE_LIMIT = 20000  # cycles a token may wait for ready
TOK_KIND_LSB = 670


# TOKEN PACKING

def pack_tile(tx, ty, index=None):
    if index is None:
        index = ty * 128 + tx
    return rm.put(index, 16, 14) | rm.put(tx, 9, 7) | rm.put(ty, 2, 7)


def pack_tok(kind, tile=0, draw=0, hdr=0, geom=0, zplane=0):
    return (rm.put(zplane, 0, 128) | rm.put(geom, 128, 128) | rm.put(hdr, 256, 128)
            | rm.put(draw, 384, 256) | rm.put(tile, 640, 30) | rm.put(kind, TOK_KIND_LSB, 3))


def unpack_out(value):
    data = rm.field(value, 0, 256)
    return {
        'kind': rm.field(value, 256, 3),
        'data': data,
        'qy': rm.field(data, 0, 4),
        'qx': rm.field(data, 4, 4),
        'cov': rm.field(data, 8, 16),
        'smooth': rm.field(data, 24, 32),
    }


def pack_pass(rects, hiz=0, clear_depth=0):
    clip = 0
    for r, (x0, y0, x1, y1) in enumerate(rects):
        rect = rm.put(y1, 0, 13) | rm.put(x1, 13, 13) | rm.put(y0, 26, 13) | rm.put(x0, 39, 13)
        clip |= rect << (52 * r)
    return clip | rm.put(hiz, 416, 1) | rm.put(clear_depth, 427, 24)


# PRIMITIVES

def make_tri(verts, conservative=False, seq=0):
    rec = rm.tri_record(verts, TARGET, TARGET, conservative)
    if rec is None or rec[1] is None:
        return None
    verts, box = rec
    prim = {'kind': rm.REC_TRI, 'verts': verts, 'box': box}
    prim['hdr'] = rm.pack_hdr(rm.REC_TRI, box, seq=seq)
    prim['geom'] = rm.pack_tri(verts)
    return prim


def make_line(p0, p1, half, seq=0, s0=0):
    if p0 == p1:
        return None
    x_major, box = rm.line_record(p0, p1, half, TARGET, TARGET)
    if box is None:
        return None
    prim = {'kind': rm.REC_QUAD, 'p0': p0, 'p1': p1, 'half': half, 'point': 0,
            'x_major': x_major, 'box': box, 's0': s0}
    prim['hdr'] = rm.pack_hdr(rm.REC_QUAD, box, seq=seq, aux=s0)
    prim['geom'] = rm.pack_line(p0, p1, half, 0, x_major)
    return prim


def make_smooth(p0, p1, width, seq=0, s0=0):
    """Anti-aliased line with the box of its widened band and its inverse length."""
    if p0 == p1:
        return None
    half = max(1, width >> 1)
    dx = p1[0] - p0[0]
    dy = p1[1] - p0[1]
    x_major = int(abs(dx) >= abs(dy))
    grow = half + 16
    if x_major:
        xs = [min(p0[0], p1[0]) - 8, max(p0[0], p1[0]) + 8]
        ys = [min(p0[1], p1[1]) - grow, max(p0[1], p1[1]) + grow]
    else:
        xs = [min(p0[0], p1[0]) - grow, max(p0[0], p1[0]) + grow]
        ys = [min(p0[1], p1[1]) - 8, max(p0[1], p1[1]) + 8]
    box = rm.clip_box(min(xs) >> 4, max(xs) >> 4, min(ys) >> 4, max(ys) >> 4, TARGET, TARGET)
    if box is None:
        return None
    inv = 1.0 / math.sqrt(dx * dx + dy * dy)
    shift = 15 - math.floor(math.log2(inv))
    mant = min(int(round(inv * 2 ** shift)), 0xffff)
    aux = s0 | mant << 16 | shift << 32
    prim = {'kind': rm.REC_SMOOTH, 'p0': p0, 'p1': p1, 'half': half, 'point': 0,
            'x_major': x_major, 'box': box, 's0': s0}
    prim['hdr'] = rm.pack_hdr(rm.REC_SMOOTH, box, seq=seq, aux=aux)
    prim['geom'] = rm.pack_line(p0, p1, half, 0, x_major)
    return prim


def make_point(p0, half, seq=0):
    box = rm.point_record(p0, half, TARGET, TARGET)
    if box is None:
        return None
    prim = {'kind': rm.REC_QUAD, 'p0': p0, 'p1': p0, 'half': half, 'point': 1,
            'x_major': 1, 'box': box}
    prim['hdr'] = rm.pack_hdr(rm.REC_QUAD, box, seq=seq)
    prim['geom'] = rm.pack_line(p0, p0, half, 1, 1)
    return prim


# HARNESS

def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit='ns').start())


class Bench:
    """Drives tokens, takes the output stream, and records tile windows."""

    def __init__(self, dut, rects=(), ready_prob=1.0, valid_prob=1.0, seed=1, hiz=0, clear_depth=0):
        self.dut = dut
        self.rects = list(rects) + [(0, 0, 0, 0)] * (8 - len(rects))
        self.hiz = hiz
        self.clear_depth = clear_depth
        self.drops = 0
        self.ready_prob = ready_prob
        self.valid_prob = valid_prob
        self.rng = random.Random(seed)
        self.out = []
        self.cycle = 0
        self.begin_cycles = []
        self.begin_index = []
        self.end_cycles = []
        self.abort_cycle = None
        self.worst_smooth = 0.0
        self.backlog = 0
        self.backlog_trace = []

    async def start(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.abort_i.value = 0
        dut.tok_valid_i.value = 0
        dut.tok_i.value = 0
        dut.out_ready_i.value = 0
        dut.color_backlog_i.value = 0
        dut.pass_i.value = pack_pass(self.rects, self.hiz, self.clear_depth)
        await ClockCycles(dut.clk_i, 3)
        await ReadOnly()
        assert int(dut.tok_ready_o.value) == 0
        assert int(dut.out_valid_o.value) == 0
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.monitor_task = cocotb.start_soon(self.monitor())

    def stop(self):
        self.monitor_task.cancel()

    async def monitor(self):
        dut = self.dut
        while True:
            ready = 1 if self.rng.random() < self.ready_prob else 0
            dut.out_ready_i.value = ready
            dut.color_backlog_i.value = self.backlog
            self.backlog_trace.append(self.backlog)
            await ReadOnly()
            self.drops += int(dut.hiz_drop_o.value)
            if int(dut.tile_begin_o.value):
                self.begin_cycles.append(self.cycle)
                self.begin_index.append(int(dut.tile_begin_idx_o.value))
            if int(dut.out_valid_o.value) and ready:
                tok = unpack_out(int(dut.out_o.value))
                tok['cycle'] = self.cycle
                self.out.append(tok)
                if tok['kind'] == TOK_TILE_END:
                    self.end_cycles.append(self.cycle)
            await RisingEdge(dut.clk_i)
            self.cycle += 1

    async def send(self, toks):
        dut = self.dut
        for tok in toks:
            while self.rng.random() >= self.valid_prob:
                dut.tok_valid_i.value = 0
                await RisingEdge(dut.clk_i)
            dut.tok_valid_i.value = 1
            dut.tok_i.value = tok
            for _ in range(HANDSHAKE_LIMIT):
                await ReadOnly()
                accepted = int(dut.tok_ready_o.value)
                await RisingEdge(dut.clk_i)
                if accepted:
                    break
            else:
                raise AssertionError(f"token not taken in {HANDSHAKE_LIMIT} cycles")
        dut.tok_valid_i.value = 0

    async def drain(self, expect_tokens, limit=20000, settle=4):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if sum(1 for t in self.out if t['kind'] != TOK_QUAD) >= expect_tokens:
                break
        await ClockCycles(self.dut.clk_i, settle)
        await ReadOnly()
        assert int(self.dut.idle_o.value) == 1, 'not idle after the stream'


def build_stream(tiles):
    """tiles: list of (tx, ty, draw, prims), a primitive may name its own 'draw' and 'slot'.

    Returns the input tokens as the scheduler sends them, the expected output, and per
    input token the number of tokens other than quads that it adds to the output."""
    toks = []
    expect = []
    produces = []
    for tx, ty, draw, prims in tiles:
        tile = pack_tile(tx, ty)
        toks.append(pack_tok(TOK_TILE_BEGIN, tile=tile))
        produces.append(1)
        expect.append((TOK_TILE_BEGIN, tile))
        slot = None
        for prim in prims:
            prim_draw = prim.get('draw', draw)
            prim_slot = prim.get('slot', 0)
            hdr = prim['hdr'] | rm.put(prim_slot, 13, 8)
            if prim_slot != slot:
                toks.append(pack_tok(TOK_DRAW, tile=tile, draw=prim_draw))
                produces.append(0)
                expect.append((TOK_DRAW, prim_draw))
                slot = prim_slot
            toks.append(pack_tok(TOK_PRIM, tile=tile, draw=prim_draw, hdr=hdr, geom=prim['geom'],
                                 zplane=prim.get('zplane', 0)))
            produces.append(1 + int(expect[-1][0] == TOK_DRAW))
            expect.append((TOK_PRIM, (prim, prim_draw, tx, ty, hdr)))
        toks.append(pack_tok(TOK_TILE_END, tile=tile))
        produces.append(1)
        expect.append((TOK_TILE_END, tile))
    return toks, expect, produces


def check_stream(bench, expect, rects, aborted=False, drops=None):
    """Compares the output with the reference. Returns the quads per primitive.

    drops lists, per primitive in stream order, the blocks that hierarchical depth drops."""
    out = bench.out
    pos = 0
    per_prim = []
    prim_index = 0
    for kind, info in expect:
        assert pos < len(out), f'stream ended early, expected kind {kind}'
        tok = out[pos]
        assert tok['kind'] == kind, f'token {pos}: kind {tok["kind"]}, expected {kind}'
        pos += 1
        if kind in (TOK_TILE_BEGIN, TOK_TILE_END, TOK_DRAW):
            assert tok['data'] == info, f'token {pos - 1}: payload {tok["data"]:#x}, expected {info:#x}'
            continue
        prim, draw_word, tx, ty, hdr = info
        assert tok['data'] == hdr | prim['geom'] << 128, f'token {pos - 1}: wrong primitive data'
        got = {}
        smooth = {}
        while pos < len(out) and out[pos]['kind'] == TOK_QUAD:
            q = out[pos]
            key = (q['qx'], q['qy'])
            assert key not in got, f'quad {key} emitted twice'
            assert q['cov'] != 0, 'empty quad emitted'
            assert q['data'] >> 56 == 0, 'quad payload above the quad is not zero'
            if prim['kind'] != rm.REC_SMOOTH:
                assert q['smooth'] == 0xffffffff
            got[key] = q['cov']
            smooth[key] = q['smooth']
            pos += 1
        if aborted:
            continue
        draw = rm.draw_fields(draw_word)
        ref = rm.quads(rm.coverage(prim, draw, rects, tx, ty))
        if drops is not None:
            ref = {k: v for k, v in ref.items() if (k[1] // 4) * 4 + k[0] // 4 not in drops[prim_index]}
        prim_index += 1
        if got != ref:
            missing = {k: v for k, v in ref.items() if got.get(k) != v}
            extra = {k: v for k, v in got.items() if ref.get(k) != v}
            raise AssertionError(f'prim {prim}: wrong quads, expected {missing}, got {extra}')
        if prim['kind'] == rm.REC_SMOOTH:
            check_smooth(bench, prim, draw, tx, ty, got, smooth)
        per_prim.append(got)
    assert pos == len(out), f'{len(out) - pos} extra tokens'
    return per_prim


def check_smooth(bench, prim, draw, tx, ty, got, smooth):
    """Coverage values within 1/16 of the exact area, zero on uncovered pixels."""
    for (qx, qy), cov in got.items():
        px = np.array([32 * tx + 2 * qx + dx for dy in range(2) for dx in range(2)])
        py = np.array([32 * ty + 2 * qy + dy for dy in range(2) for dx in range(2)])
        area = rm.smooth_area(prim, draw['line_width'], px, py)
        for p in range(4):
            value = (smooth[(qx, qy)] >> (8 * p)) & 255
            if (cov >> (4 * p)) & 15:
                error = abs(value / 255.0 - area[p])
                bench.worst_smooth = max(bench.worst_smooth, error)
                assert error <= 1 / 16, (f'pixel {px[p]},{py[p]}: coverage {value}, '
                                         f'area {area[p]:.4f}, prim {prim}')
            else:
                assert value == 0, f'uncovered pixel with coverage {value}'


async def run_tiles(dut, tiles, rects=(), ready_prob=1.0, valid_prob=1.0, seed=1):
    start_clock(dut)
    bench = Bench(dut, rects, ready_prob, valid_prob, seed)
    await bench.start()
    toks, expect, _ = build_stream(tiles)
    await bench.send(toks)
    await bench.drain(len(expect))
    quads = check_stream(bench, expect, bench.rects)
    return bench, quads


def rand_vert(rng, tx, ty, spread):
    cx = 512 * tx + 256
    cy = 512 * ty + 256
    return (cx + rng.randint(-spread, spread), cy + rng.randint(-spread, spread))


def rand_samples(rng):
    return tuple(rng.randrange(16) | rng.randrange(16) << 4 for _ in range(4))


# TESTS

@cocotb.test()
async def test_random_triangles(dut):
    """Random triangles of every size and orientation, 4x with random positions."""
    rng = random.Random(11)
    tiles = []
    for t in range(10):
        tx, ty = rng.randrange(1, 126), rng.randrange(1, 126)
        draw = rm.pack_draw(msaa4=1, sample_pos=rand_samples(rng))
        prims = []
        while len(prims) < 8:
            spread = rng.choice([40, 200, 400, 1200, 20000, GUARD - 70000])
            verts = [rand_vert(rng, tx, ty, spread) for _ in range(3)]
            verts = [(max(-GUARD, min(GUARD, x)), max(-GUARD, min(GUARD, y))) for x, y in verts]
            prim = make_tri(verts, seq=len(prims))
            if prim is not None:
                prims.append(prim)
        tiles.append((tx, ty, draw, prims))
    await run_tiles(dut, tiles, ready_prob=0.7, valid_prob=0.8, seed=3)


@cocotb.test()
async def test_edge_cases(dut):
    """Edges through sample positions, along rows and columns, at tile and block corners."""
    tx, ty = 5, 7
    ox, oy = 512 * tx, 512 * ty
    prims = []
    centre = [(0x88,) * 4, (0x00, 0xff, 0x0f, 0xf0)]
    # Edges along a row and a column of samples, from both sides
    for (dx, dy) in ((0, 8), (8, 0), (0, 0), (128, 128), (512, 512), (0, 512), (512, 0)):
        x = ox + dx
        y = oy + dy
        shapes = [
            [(x, y), (x + 300, y), (x, y + 300)],
            [(x, y), (x - 300, y), (x, y + 300)],
            [(x, y), (x + 300, y), (x, y - 300)],
            [(x, y), (x - 300, y), (x, y - 300)],
            [(x - 200, y), (x + 200, y), (x, y + 1)],
            [(x, y - 200), (x, y + 200), (x + 1, y)],
        ]
        for verts in shapes:
            prim = make_tri(verts, seq=len(prims))
            if prim is not None:
                prims.append(prim)
    # Shared diagonal edges through sample positions
    for k in range(4):
        a = (ox + 8 + 16 * k, oy + 8)
        b = (ox + 8 + 16 * (k + 7), oy + 8 + 16 * (2 * k + 5))
        c = (ox + 500, oy + 8)
        d = (ox + 8, oy + 500)
        for verts in ([a, b, c], [a, d, b]):
            prim = make_tri(verts, seq=len(prims))
            if prim is not None:
                prims.append(prim)
    # A triangle covering only the tile-corner sample
    prims.append(make_tri([(ox - 4, oy - 4), (ox + 1, oy), (ox, oy + 1)], seq=len(prims)))
    tiles = [(tx, ty, rm.pack_draw(msaa4=1, sample_pos=pos), prims) for pos in centre]
    await run_tiles(dut, tiles)


@cocotb.test()
async def test_shared_edges(dut):
    """Fans around a pixel centre with rims on pixel centres: every sample covered once."""
    tx, ty = 3, 2
    ox, oy = 512 * tx, 512 * ty
    centre = (ox + 16 * 15 + 8, oy + 16 * 14 + 8)
    steps = [(9, 0), (7, 5), (3, 8), (0, 9), (-4, 7), (-9, 2), (-8, -3), (-5, -8), (0, -10),
             (2, -6), (8, -7), (9, -2)]
    rim = [(centre[0] + 32 * a, centre[1] + 32 * b) for a, b in steps]
    prims = [make_tri([centre, rim[k], rim[(k + 1) % len(rim)]], seq=k) for k in range(len(rim))]
    # A square split along both diagonals through sample rows
    sq = [(ox + 8, oy + 8), (ox + 8 + 16 * 12, oy + 8), (ox + 8 + 16 * 12, oy + 8 + 16 * 12),
          (ox + 8, oy + 8 + 16 * 12)]
    mid = (ox + 8 + 16 * 6, oy + 8 + 16 * 6)
    prims += [make_tri([mid, sq[k], sq[(k + 1) % 4]], seq=20 + k) for k in range(4)]
    tiles = [(tx, ty, rm.pack_draw(msaa4=1, sample_pos=pos), prims)
             for pos in ((0x88, 0x88, 0x88, 0x88), (0x00, 0x88, 0x48, 0x84))]
    bench, quads = await run_tiles(dut, tiles)
    fan = len(rim)
    for start in range(0, len(quads), len(prims)):
        for group in (quads[start:start + fan], quads[start + fan:start + len(prims)]):
            seen = {}
            for got in group:
                for key, bits in got.items():
                    assert seen.get(key, 0) & bits == 0, f'sample covered twice in quad {key}'
                    seen[key] = seen.get(key, 0) | bits
            assert seen, 'no coverage'
        # Samples well inside the fan are all covered
        fan_cover = {}
        for got in quads[start:start + fan]:
            for key, bits in got.items():
                fan_cover[key] = fan_cover.get(key, 0) | bits
        assert fan_cover.get((7, 7), 0) == 0xffff


@cocotb.test()
async def test_single_and_conservative(dut):
    """1x draws with programmable sample 0 and conservative triangles."""
    rng = random.Random(21)
    tiles = []
    for t in range(6):
        tx, ty = rng.randrange(0, 40), rng.randrange(0, 40)
        conservative = t % 2
        draw = rm.pack_draw(fill=conservative, msaa4=int(t >= 4), sample_pos=rand_samples(rng))
        prims = []
        while len(prims) < 8:
            spread = rng.choice([20, 100, 300, 3000])
            verts = [rand_vert(rng, tx, ty, spread) for _ in range(3)]
            prim = make_tri(verts, conservative=bool(conservative), seq=len(prims))
            if prim is not None:
                prims.append(prim)
        tiles.append((tx, ty, draw, prims))
    await run_tiles(dut, tiles, ready_prob=0.8)


@cocotb.test()
async def test_lines_points(dut):
    """Aliased and wide lines in all eight octants, and points."""
    rng = random.Random(31)
    tiles = []
    for t in range(6):
        tx, ty = rng.randrange(1, 60), rng.randrange(1, 60)
        draw = rm.pack_draw(msaa4=t % 2, sample_pos=rand_samples(rng) if t % 3 else (0x88,) * 4)
        prims = []
        for octant in range(8):
            length = rng.choice([30, 200, 700, 5000])
            ang = (octant + rng.random()) * math.pi / 4
            p0 = rand_vert(rng, tx, ty, 300)
            p1 = (p0[0] + int(length * math.cos(ang)), p0[1] + int(length * math.sin(ang)))
            half = rng.choice([8, 8, 1, 20, 64])
            prim = make_line(p0, p1, half, seq=len(prims))
            if prim is not None:
                prims.append(prim)
        for k in range(4):
            p0 = rand_vert(rng, tx, ty, 300)
            prim = make_point(p0, rng.choice([1, 8, 24, 100]), seq=len(prims))
            if prim is not None:
                prims.append(prim)
        # Axis-aligned lines along sample rows and columns
        ox, oy = 512 * tx, 512 * ty
        for p0, p1 in (((ox + 8, oy + 40), (ox + 400, oy + 40)),
                       ((ox + 400, oy + 56), (ox + 8, oy + 56)),
                       ((ox + 40, oy + 8), (ox + 40, oy + 400)),
                       ((ox + 56, oy + 400), (ox + 56, oy + 8))):
            prims.append(make_line(p0, p1, 8, seq=len(prims)))
        tiles.append((tx, ty, draw, prims))
    await run_tiles(dut, tiles, ready_prob=0.6)


@cocotb.test()
async def test_stipple(dut):
    """Stippled lines of every direction with factors 1 to 256 and start offsets."""
    rng = random.Random(71)
    tiles = []
    for t in range(8):
        tx, ty = rng.randrange(0, 100), rng.randrange(0, 100)
        factor = rng.choice([0, 1, 2, 4, 6, 30, 31, 32, 100, 255])
        draw = rm.pack_draw(stipple_en=1, pattern=rng.randrange(1, 1 << 16), factor=factor,
                            msaa4=t % 2, sample_pos=rand_samples(rng))
        prims = []
        for octant in range(8):
            length = rng.choice([100, 600, 3000, 60000])
            ang = (octant + rng.random()) * math.pi / 4
            p0 = rand_vert(rng, tx, ty, rng.choice([300, 600, 20000]))
            p1 = (p0[0] + int(length * math.cos(ang)), p0[1] + int(length * math.sin(ang)))
            p1 = (max(-GUARD, min(GUARD, p1[0])), max(-GUARD, min(GUARD, p1[1])))
            prim = make_line(p0, p1, rng.choice([8, 24]), seq=len(prims),
                             s0=rng.choice([0, 5, 1000, 65535]))
            if prim is not None:
                prims.append(prim)
        tiles.append((tx, ty, draw, prims))
    await run_tiles(dut, tiles, ready_prob=0.8)


@cocotb.test()
async def test_smooth_lines(dut):
    """Anti-aliased lines in all octants against the exact area of each pixel."""
    rng = random.Random(81)
    tiles = []
    for t in range(6):
        tx, ty = rng.randrange(0, 100), rng.randrange(0, 100)
        width = rng.choice([16, 24, 5, 40, 100])
        draw = rm.pack_draw(line_mode=2, line_width=width, msaa4=t % 2,
                            stipple_en=int(t == 5), pattern=0x0f0f, factor=1)
        prims = []
        for octant in range(8):
            length = rng.choice([40, 300, 900, 30000])
            ang = (octant + rng.random()) * math.pi / 4
            p0 = rand_vert(rng, tx, ty, 300)
            p1 = (p0[0] + int(length * math.cos(ang)), p0[1] + int(length * math.sin(ang)))
            prim = make_smooth(p0, p1, width, seq=len(prims))
            if prim is not None:
                prims.append(prim)
        ox, oy = 512 * tx, 512 * ty
        prims.append(make_smooth((ox + 40, oy + 100), (ox + 400, oy + 100), width))
        prims.append(make_smooth((ox + 100, oy + 400), (ox + 100, oy + 40), width))
        tiles.append((tx, ty, draw, prims))
    bench, _ = await run_tiles(dut, tiles, ready_prob=0.8)
    dut._log.info(f'largest coverage error {bench.worst_smooth:.4f} of a pixel')


def guard_line(centre, direction):
    """Ends of the line through centre along direction, both out to the guard band."""
    def reach(sign):
        limits = []
        for c, d in zip(centre, direction):
            if d * sign > 0:
                limits.append((GUARD - c) / abs(d))
            elif d * sign < 0:
                limits.append((GUARD + c) / abs(d))
        return min(limits)

    ends = []
    for sign in (-1, 1):
        t = sign * reach(sign)
        end = (int(c + t * d) for c, d in zip(centre, direction))
        ends.append(tuple(max(-GUARD, min(GUARD, v)) for v in end))
    return ends


@cocotb.test()
async def test_smooth_guard_band_corners(dut):
    """Anti-aliased lines across the guard band at 30 to 45 degrees, both majors, in the corner tiles."""
    rng = random.Random(83)
    last = TARGET // 32 - 1
    tiles = []
    for t, (tx, ty) in enumerate(((0, 0), (last, 0), (0, last), (last, last))):
        width = (24, 5, 100, 40)[t]
        draw = rm.pack_draw(line_mode=2, line_width=width, msaa4=t % 2)
        prims = []
        for x_major in (1, 0):
            for step in range(6):
                degrees = min(44.9, 30 + 3 * step + rng.uniform(0, 2))
                along = rng.choice((-1, 1)) * math.cos(math.radians(degrees))
                across = rng.choice((-1, 1)) * math.sin(math.radians(degrees))
                direction = (along, across) if x_major else (across, along)
                centre = (512 * tx + rng.randrange(512), 512 * ty + rng.randrange(512))
                p0, p1 = guard_line(centre, direction)
                prims.append(make_smooth(p0, p1, width, seq=len(prims)))
        # Exactly 45 degrees, rising and falling
        for slope in (1, -1):
            centre = (512 * tx + 256, 512 * ty + 256)
            p0, p1 = guard_line(centre, (1, slope))
            prims.append(make_smooth(p0, p1, width, seq=len(prims)))
        tiles.append((tx, ty, draw, prims))
    bench, _ = await run_tiles(dut, tiles, ready_prob=0.8)
    dut._log.info(f'largest coverage error {bench.worst_smooth:.4f} of a pixel')


@cocotb.test()
async def test_clip_rects(dut):
    """Inclusive and exclusive clip rectangles, with lines crossing their borders."""
    rng = random.Random(41)
    tx, ty = 2, 3
    px0, py0 = 32 * tx, 32 * ty
    rects = [(px0 + 3, py0 + 5, px0 + 20, py0 + 17),
             (px0 + 10, py0 + 10, px0 + 30, py0 + 31),
             (px0 + 12, py0 + 0, px0 + 14, py0 + 32),
             (0, 0, px0 + 8, py0 + 8),
             (px0 + 8, py0 + 8, px0 + 24, py0 + 24),
             (px0 + 40, py0, px0 + 50, py0 + 10),
             (px0, py0, px0 + 32, py0 + 32),
             (px0 + 16, py0 + 16, px0 + 17, py0 + 17)]
    tiles = []
    for t, (en, excl) in enumerate(((0x01, 0x00), (0x03, 0x02), (0x10, 0x10), (0x5f, 0x14),
                                    (0x40, 0x40), (0x88, 0x80), (0xff, 0xaa))):
        draw = rm.pack_draw(msaa4=1, clip_en=en, clip_excl=excl, sample_pos=rand_samples(rng))
        prims = []
        for k in range(5):
            verts = [rand_vert(rng, tx, ty, 500) for _ in range(3)]
            prim = make_tri(verts, seq=k)
            if prim is not None:
                prims.append(prim)
        ox, oy = 512 * tx, 512 * ty
        # Starts just inside rectangle 0 and ends just outside it
        prims.append(make_line((ox + 16 * 3 + 1, oy + 16 * 9), (ox + 16 * 20 + 3, oy + 16 * 12), 8))
        prims.append(make_line((ox + 16 * 6, oy + 16 * 5 + 2), (ox + 16 * 8, oy + 16 * 17 + 5), 8))
        tiles.append((tx, ty, draw, prims))
    await run_tiles(dut, tiles, rects=rects, ready_prob=0.9)


@cocotb.test()
async def test_abort(dut):
    """Abort drops quads and passes every other token through."""
    rng = random.Random(51)
    tiles = []
    for t in range(4):
        tx, ty = t, 0
        prims = [make_tri([rand_vert(rng, tx, ty, 2000) for _ in range(3)], seq=k)
                 for k in range(6)]
        prims = [p for p in prims if p is not None]
        tiles.append((tx, ty, rm.pack_draw(), prims))
    start_clock(dut)
    bench = Bench(dut, ready_prob=0.5, seed=9)
    await bench.start()
    toks, expect, _ = build_stream(tiles)
    send = cocotb.start_soon(bench.send(toks))
    await ClockCycles(dut.clk_i, 40)
    dut.abort_i.value = 1
    abort_cycle = bench.cycle
    await send
    await bench.drain(len(expect))
    check_stream(bench, expect, bench.rects, aborted=True)
    # The quad already in the output register still goes out, and the count of the
    # abort cycle may be one behind the clock edge that sampled it
    late = [t for t in bench.out if t['kind'] == TOK_QUAD and t['cycle'] >= abort_cycle]
    assert len(late) <= 2, f'{len(late)} quads after abort'
    assert any(t['kind'] == TOK_QUAD for t in bench.out), 'abort came before any quad'
    await RisingEdge(dut.clk_i)
    dut.abort_i.value = 0


@cocotb.test()
async def test_tile_window(dut):
    """Cycles from tile begin to tile end against 64 + 6 per primitive + 1 per quad."""
    rng = random.Random(61)
    tx, ty = 4, 4
    ox, oy = 512 * tx, 512 * ty
    big = [(ox - 40000, oy - 40000), (ox + 90000, oy - 30000), (ox - 30000, oy + 90000)]
    cases = []
    # Screen-sized triangles inside an exclusive rectangle
    excl = [(0, 0, 4000, 4000)]
    cases.append(('exclusive, 20 large', excl, rm.pack_draw(clip_en=1, clip_excl=1),
                  [make_tri(big, seq=k) for k in range(20)]))
    cases.append(('full tile, 4', [], rm.pack_draw(), [make_tri(big, seq=k) for k in range(4)]))
    small = []
    while len(small) < 40:
        prim = make_tri([rand_vert(rng, tx, ty, 240) for _ in range(3)], seq=len(small))
        if prim is not None:
            small.append(prim)
    cases.append(('small, 40', [], rm.pack_draw(), small))
    slivers = [make_line((ox - 100, oy + 13 * k), (ox + 700, oy + 400 - 7 * k), 1, seq=k)
               for k in range(16)]
    cases.append(('thin lines, 16', [], rm.pack_draw(), slivers))
    start_clock(dut)
    for name, rects, draw, prims in cases:
        bench = Bench(dut, rects)
        await bench.start()
        toks, expect, _ = build_stream([(tx, ty, draw, prims)])
        await bench.send(toks)
        await bench.drain(len(expect))
        check_stream(bench, expect, bench.rects)
        nquads = sum(1 for t in bench.out if t['kind'] == TOK_QUAD)
        window = bench.end_cycles[0] - bench.begin_cycles[0]
        bound = 64 + 6 * len(prims) + nquads
        dut._log.info(f'{name}: {len(prims)} prims, {nquads} quads, window {window} cycles, '
                      f'bound {bound}')
        assert window <= bound, f'{name}: window {window} over {bound}'
        assert bench.begin_index == [ty * 128 + tx]
        bench.stop()


@cocotb.test()
async def test_idle_tracks_work(dut):
    """idle_o stays low while an accepted token has not come out, and rises after the last one."""
    rng = random.Random(71)
    tiles = []
    for t in range(3):
        tx, ty = t, 1
        prims = [make_tri([rand_vert(rng, tx, ty, 300) for _ in range(3)], seq=k) for k in range(3)]
        prims.append(make_line(rand_vert(rng, tx, ty, 200), rand_vert(rng, tx, ty, 200), 8, seq=3))
        tiles.append((tx, ty, rm.pack_draw(), [p for p in prims if p is not None]))
    start_clock(dut)
    bench = Bench(dut, ready_prob=0.7, seed=13)
    await bench.start()
    toks, expect, produces = build_stream(tiles)
    counts = {'in': 0, 'out': 0, 'checked': 0, 'taken': 0, 'begin': 0}

    # Every token but a quad comes out once, in order. A draw-state token of the
    # scheduler is dropped, and one is made ahead of a primitive of a new draw slot.
    async def check_idle():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            idle = int(dut.idle_o.value)
            if counts['in'] > counts['out']:
                counts['checked'] += 1
                assert idle == 0, (f"idle_o high with {counts['in'] - counts['out']} tokens inside, "
                                   f"cycle {bench.cycle}")
            if idle:
                assert int(dut.out_valid_o.value) == 0, f"idle_o with out_valid_o, cycle {bench.cycle}"
            if int(dut.tok_valid_i.value) and int(dut.tok_ready_o.value):
                counts['in'] += produces[counts['taken']]
                counts['begin'] += int(rm.field(toks[counts['taken']], TOK_KIND_LSB, 3) == TOK_TILE_BEGIN)
                counts['taken'] += 1
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                kind = unpack_out(int(dut.out_o.value))['kind']
                if kind != TOK_QUAD:
                    counts['out'] += 1
                counts['begin'] -= int(kind == TOK_TILE_BEGIN)

    # One token inside at a time, so a stage holding it is the only busy one. A tile
    # begin stays until the token behind it has arrived, so the next one follows it.
    checker = cocotb.start_soon(check_idle())
    for tok in toks:
        for _ in range(HANDSHAKE_LIMIT):
            if counts['in'] - counts['out'] == counts['begin']:
                break
            await RisingEdge(dut.clk_i)
        else:
            raise AssertionError(f"token {counts['in']} not out in {HANDSHAKE_LIMIT} cycles")
        await ClockCycles(dut.clk_i, rng.randrange(8))
        await bench.send([tok])
    await bench.drain(len(expect))
    checker.cancel()
    check_stream(bench, expect, bench.rects)
    assert counts['taken'] == len(toks)
    assert counts['in'] == sum(produces) and counts['out'] == sum(produces)
    assert counts['checked'] > 0
    bench.stop()


@cocotb.test()
async def test_draw_slots(dut):
    """Draw slots changing inside a tile: a draw-state token ahead of each change, coverage by each draw."""
    rng = random.Random(91)
    draws = [rm.pack_draw(msaa4=1, sample_pos=rand_samples(rng)),
             rm.pack_draw(msaa4=0, sample_pos=rand_samples(rng)),
             rm.pack_draw(fill=1, msaa4=1, sample_pos=rand_samples(rng))]
    tiles = []
    for t, slots in enumerate(([0, 0, 1, 2, 2, 0, 1], [0, 2, 2, 2, 1], [1])):
        tx, ty = 9 + t, 4
        prims = []
        for slot in slots:
            prim = None
            while prim is None:
                verts = [rand_vert(rng, tx, ty, rng.choice([60, 300, 900])) for _ in range(3)]
                prim = make_tri(verts, conservative=(slot == 2), seq=len(prims))
            prim['slot'] = slot
            prim['draw'] = draws[slot]
            prims.append(prim)
        tiles.append((tx, ty, draws[0], prims))
    # An empty tile between them has no draw-state token
    tiles.insert(1, (20, 4, draws[0], []))
    bench, _ = await run_tiles(dut, tiles, ready_prob=0.3, valid_prob=0.9, seed=17)
    draw_tokens = sum(1 for t in bench.out if t['kind'] == TOK_DRAW)
    assert draw_tokens == 5 + 3 + 1, f'{draw_tokens} draw-state tokens'


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with tokens in every stage, then a stream taken from the first cycle after reset."""
    rng = random.Random(101)
    tiles = []
    for t in range(3):
        tx, ty = t, 2
        prims = [make_tri([rand_vert(rng, tx, ty, 1500) for _ in range(3)], seq=k) for k in range(6)]
        tiles.append((tx, ty, rm.pack_draw(), [p for p in prims if p is not None]))
    start_clock(dut)
    bench = Bench(dut, ready_prob=0.6, seed=21)
    await bench.start()
    toks, _, _ = build_stream(tiles)
    send = cocotb.start_soon(bench.send(toks))
    await ClockCycles(dut.clk_i, 60)
    assert any(t['kind'] == TOK_QUAD for t in bench.out), 'reset came before any quad'
    send.cancel()
    bench.stop()

    # In reset and in the cycle after it no transfer is offered or taken
    dut.rst_ni.value = 0
    dut.tok_valid_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    await ReadOnly()
    assert int(dut.tok_ready_o.value) == 0 and int(dut.out_valid_o.value) == 0
    assert int(dut.idle_o.value) == 1, 'state left over in reset'

    # The next stream starts on the first rising edge after reset ends
    fresh = []
    for t in range(2):
        tx, ty = 30 + t, 6
        prims = [make_tri([rand_vert(rng, tx, ty, 800) for _ in range(3)], seq=k) for k in range(4)]
        fresh.append((tx, ty, rm.pack_draw(msaa4=1, sample_pos=rand_samples(rng)),
                      [p for p in prims if p is not None]))
    toks, expect, _ = build_stream(fresh)
    after = Bench(dut, ready_prob=0.7, seed=23)
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.tok_valid_i.value = 1
    dut.tok_i.value = toks[0]
    after.monitor_task = cocotb.start_soon(after.monitor())
    await after.send(toks)
    await after.drain(len(expect))
    check_stream(after, expect, after.rects)
    after.stop()


# EMPTY TILES

async def send_timed(bench, toks, gaps=None):
    """Sends the tokens and returns the cycle in which each one was taken."""
    dut = bench.dut
    taken = []
    for i, tok in enumerate(toks):
        if gaps is not None and gaps[i]:
            dut.tok_valid_i.value = 0
            await ClockCycles(dut.clk_i, gaps[i])
        dut.tok_valid_i.value = 1
        dut.tok_i.value = tok
        for _ in range(HANDSHAKE_LIMIT):
            await ReadOnly()
            accepted = int(dut.tok_ready_o.value)
            cycle = bench.cycle
            await RisingEdge(dut.clk_i)
            if accepted:
                taken.append(cycle)
                break
        else:
            raise AssertionError(f"token not taken in {HANDSHAKE_LIMIT} cycles")
    dut.tok_valid_i.value = 0
    return taken


# The copies of a bypassed tile's tokens run on until the smooth stages drop them,
# about ten cycles after the tile has left, and the rasterizer is not idle before.
BYPASS_SETTLE = 16


def empty_tiles(first, count, ty=3):
    return [(first + t, ty, rm.pack_draw(), []) for t in range(count)]


@cocotb.test()
async def test_empty_tile_bypass(dut):
    """An empty tile in an idle rasterizer: its begin is offered two cycles after its end is taken."""
    start_clock(dut)
    bench = Bench(dut)
    await bench.start()
    await ClockCycles(dut.clk_i, 5)
    toks, expect, _ = build_stream(empty_tiles(7, 1))
    taken = await send_timed(bench, toks)
    await bench.drain(len(expect), settle=BYPASS_SETTLE)
    check_stream(bench, expect, bench.rects)
    delay = bench.begin_cycles[0] - taken[1]
    dut._log.info(f'begin offered {delay} cycles after the end was taken')
    assert delay <= 2, f'begin offered {delay} cycles after its end was taken'
    assert bench.end_cycles[0] == bench.begin_cycles[0] + 1
    bench.stop()

    # Five empty tiles back to back, each begin two cycles after its own end
    bench = Bench(dut)
    await bench.start()
    toks, expect, _ = build_stream(empty_tiles(20, 5))
    taken = await send_timed(bench, toks)
    await bench.drain(len(expect), settle=BYPASS_SETTLE)
    check_stream(bench, expect, bench.rects)
    for t in range(5):
        delay = bench.begin_cycles[t] - taken[2 * t + 1]
        assert delay <= 2, f'tile {t}: begin offered {delay} cycles after its end was taken'
    bench.stop()


@cocotb.test()
async def test_empty_tiles_mixed(dut):
    """Empty tiles before, between and after full ones, with gaps and backpressure: the stream stays in order."""
    rng = random.Random(111)
    start_clock(dut)
    for seed, ready_prob in ((3, 1.0), (5, 0.6), (7, 0.2)):
        tiles = []
        for t in range(14):
            tx, ty = t, 5
            prims = []
            if rng.random() < 0.4:
                count = rng.randrange(1, 4)
                prims = [make_tri([rand_vert(rng, tx, ty, rng.choice([100, 600])) for _ in range(3)],
                                  seq=k) for k in range(count)]
                prims = [p for p in prims if p is not None]
            tiles.append((tx, ty, rm.pack_draw(), prims))
        bench = Bench(dut, ready_prob=ready_prob, seed=seed)
        await bench.start()
        toks, expect, _ = build_stream(tiles)
        gaps = [rng.choice([0, 0, 0, 1, 2, 3, 5]) for _ in toks]
        await send_timed(bench, toks, gaps)
        await bench.drain(len(expect), settle=BYPASS_SETTLE)
        check_stream(bench, expect, bench.rects)
        assert bench.begin_index == [ty * 128 + tx for tx, ty, _, _ in tiles]
        bench.stop()


@cocotb.test()
async def test_empty_tile_late_end(dut):
    """An end taken three or more cycles after its begin, or behind a full tile still in flight, goes the long way in order."""
    rng = random.Random(121)
    start_clock(dut)
    bench = Bench(dut)
    await bench.start()
    toks, expect, _ = build_stream(empty_tiles(40, 3))
    taken = await send_timed(bench, toks, [0, 3, 0, 6, 0, 12])
    await bench.drain(len(expect), settle=BYPASS_SETTLE)
    check_stream(bench, expect, bench.rects)
    for t in range(3):
        assert bench.begin_cycles[t] > taken[2 * t + 1], 'begin offered before its end was taken'
    bench.stop()

    # A full tile directly ahead of an empty one
    tx, ty = 50, 2
    prims = [make_tri([rand_vert(rng, tx, ty, 900) for _ in range(3)], seq=k) for k in range(3)]
    tiles = [(tx, ty, rm.pack_draw(), [p for p in prims if p is not None])] + empty_tiles(51, 2, ty)
    bench = Bench(dut, ready_prob=0.8, seed=31)
    await bench.start()
    toks, expect, _ = build_stream(tiles)
    await send_timed(bench, toks)
    await bench.drain(len(expect), settle=BYPASS_SETTLE)
    check_stream(bench, expect, bench.rects)
    bench.stop()


@cocotb.test()
async def test_empty_tiles_abort(dut):
    """Abort while empty tiles bypass the stages and full ones drain: every token goes out in order."""
    rng = random.Random(131)
    start_clock(dut)
    tiles = []
    for t in range(10):
        tx, ty = t, 7
        prims = []
        if t % 3 == 1:
            prims = [make_tri([rand_vert(rng, tx, ty, 2000) for _ in range(3)], seq=k) for k in range(4)]
            prims = [p for p in prims if p is not None]
        tiles.append((tx, ty, rm.pack_draw(), prims))
    bench = Bench(dut, ready_prob=0.5, seed=37)
    await bench.start()
    toks, expect, _ = build_stream(tiles)
    send = cocotb.start_soon(send_timed(bench, toks))
    await ClockCycles(dut.clk_i, 30)
    dut.abort_i.value = 1
    await send
    await bench.drain(len(expect), settle=BYPASS_SETTLE)
    check_stream(bench, expect, bench.rects, aborted=True)
    await RisingEdge(dut.clk_i)
    dut.abort_i.value = 0
    bench.stop()


@cocotb.test()
async def test_empty_tile_output_full(dut):
    """Empty tiles while the interpolator holds off: a bypass needs two free output entries and one for the quad walk."""
    rng = random.Random(141)
    depth = 8
    draw = rm.pack_draw()
    fields = rm.draw_fields(draw)
    rects = [(0, 0, 0, 0)] * 8
    tx, ty = 60, 1
    start_clock(dut)
    for quads in range(5):
        # A tile of one triangle with the wanted number of covered quads fills the queue
        prim = None
        while prim is None:
            cand = make_tri([rand_vert(rng, tx, ty, rng.choice([20, 40, 80])) for _ in range(3)])
            if cand is not None and len(rm.quads(rm.coverage(cand, fields, rects, tx, ty))) == quads:
                prim = cand
        full = [(tx, ty, draw, [prim])]
        filled = 4 + quads
        bench = Bench(dut, ready_prob=0.0, seed=41 + quads)
        await bench.start()
        bypasses = []

        async def count_bypasses():
            while True:
                await ReadOnly()
                if int(dut.bypass.value):
                    bypasses.append(bench.cycle)
                await RisingEdge(dut.clk_i)

        counter = cocotb.start_soon(count_bypasses())
        toks, expect, _ = build_stream(full)
        await send_timed(bench, toks)
        await ClockCycles(dut.clk_i, 40)
        assert not bypasses, 'a tile with a primitive bypassed the stages'

        # Two empty tiles back to back against the entries left
        toks_empty, expect_empty, _ = build_stream(empty_tiles(61, 2, ty))
        send = cocotb.start_soon(send_timed(bench, toks_empty))
        await ClockCycles(dut.clk_i, 40)
        expected = 0
        free = depth - filled
        for _ in range(2):
            if free >= 3:
                expected += 1
                free -= 2
        dut._log.info(f'{filled} entries queued: {len(bypasses)} of 2 empty tiles bypassed')
        assert len(bypasses) == expected, (f'{filled} entries queued: {len(bypasses)} bypasses, '
                                           f'expected {expected}')
        bench.ready_prob = 1.0
        await send
        await bench.drain(len(expect) + len(expect_empty), settle=BYPASS_SETTLE)
        check_stream(bench, expect + expect_empty, bench.rects)
        counter.cancel()
        bench.stop()


# HIERARCHICAL DEPTH

CLEAR_FAR = (1 << 24) - 1


# COLOR BACKLOG

@cocotb.test()
async def test_backlog_holds_begin(dut):
    """A tile begin waits while the color unit reports a backlog, the tokens ahead of it go on, and the stream stays in order."""
    rng = random.Random(151)
    tiles = []
    for t in range(3):
        tx, ty = 10 + t, 6
        prims = [make_tri([rand_vert(rng, tx, ty, 300) for _ in range(3)], seq=k) for k in range(3)]
        tiles.append((tx, ty, rm.pack_draw(), [p for p in prims if p is not None]))
    tiles += empty_tiles(13, 2, 6)
    start_clock(dut)
    bench = Bench(dut)
    await bench.start()
    toks, expect, _ = build_stream(tiles)

    # The first begin is held from the start, each later one from the begin before it
    # until its tile has ended, and one hold runs long enough to stall the input
    bench.backlog = 1
    send = cocotb.start_soon(bench.send(toks))
    releases = []
    flowed = []
    for t in range(len(tiles)):
        while len(bench.end_cycles) < t:
            await RisingEdge(dut.clk_i)
        await ClockCycles(dut.clk_i, 200 if t == 2 else 20)
        assert len(bench.begin_cycles) == t, f'tile {t}: begin offered during a backlog'
        releases.append(bench.cycle)
        bench.backlog = 0
        while len(bench.begin_cycles) <= t:
            await RisingEdge(dut.clk_i)
        bench.backlog = 1
        flowed.append(len(bench.out))
    bench.backlog = 0
    await send
    await bench.drain(len(expect), settle=BYPASS_SETTLE)
    check_stream(bench, expect, bench.rects)

    for t, cycle in enumerate(bench.begin_cycles):
        assert bench.backlog_trace[cycle - 1] == 0, f'tile {t}: begin out at cycle {cycle} behind a backlog'
        delay = cycle - releases[t]
        assert delay <= 2, f'tile {t}: begin out {delay} cycles after the backlog fell'
    quads = [sum(1 for tok in bench.out[:flowed[t + 1]] if tok['kind'] == TOK_QUAD) for t in range(2)]
    assert 0 < quads[0] < quads[1], f'quads out by the second and third begins {quads}, expected them to flow'
    bench.stop()

    # An abort does not wait for the backlog
    bench = Bench(dut, ready_prob=0.5, seed=43)
    await bench.start()
    bench.backlog = 1
    toks, expect, _ = build_stream(tiles)
    send = cocotb.start_soon(bench.send(toks))
    await ClockCycles(dut.clk_i, 30)
    dut.abort_i.value = 1
    await send
    await bench.drain(len(expect), settle=BYPASS_SETTLE)
    check_stream(bench, expect, bench.rects, aborted=True)
    await RisingEdge(dut.clk_i)
    dut.abort_i.value = 0
    bench.stop()


def with_plane(prim, z0, gx=0, gy=0, draw=None, slot=None):
    prim = dict(prim)
    prim['plane'] = (z0, gx, gy)
    prim['zplane'] = rm.pack_zplane(z0, gx, gy)
    if draw is not None:
        prim['draw'] = draw
    if slot is not None:
        prim['slot'] = slot
    return prim


def first_vertex(prim):
    return prim['verts'][0] if prim['kind'] == rm.REC_TRI else prim['p0']


def hiz_drops(tiles, rects, clear_depth, enable=1):
    """Blocks dropped per primitive, in stream order, by the rules of the specification."""
    rects = list(rects) + [(0, 0, 0, 0)] * (8 - len(rects))
    drops = []
    for tx, ty, draw, prims in tiles:
        state = rm.HizTile(clear_depth)
        for prim in prims:
            word = prim.get('draw', draw)
            masks = rm.block_masks(rm.coverage(prim, rm.draw_fields(word), rects, tx, ty))
            depth = rm.depth_fields(word)
            z0, gx, gy = prim.get('plane', (0, 0, 0))
            x0, y0 = first_vertex(prim)
            dropped = set()
            for b in range(16):
                pmin, pmax = rm.block_range(z0, gx, gy, x0, y0, tx, ty, b % 4, b // 4)
                if state.block(enable, depth, prim['kind'] == rm.REC_SMOOTH, pmin, pmax, b, masks[b]):
                    dropped.add(b)
            drops.append(dropped)
    return drops


async def run_hiz(dut, tiles, clear_depth, hiz=1, rects=(), ready_prob=1.0, valid_prob=1.0, seed=1):
    start_clock(dut)
    bench = Bench(dut, rects, ready_prob, valid_prob, seed, hiz=hiz, clear_depth=clear_depth)
    await bench.start()
    toks, expect, _ = build_stream(tiles)
    await bench.send(toks)
    await bench.drain(len(expect))
    drops = hiz_drops(tiles, rects, clear_depth, hiz)
    quads = check_stream(bench, expect, bench.rects, drops=drops)
    total = sum(len(d) for d in drops)
    assert bench.drops == total, f'{bench.drops} drop pulses, expected {total}'
    bench.stop()
    return bench, quads, drops


def tile_halves(tx, ty, margin=64):
    """Two triangles sharing the diagonal, together covering the whole tile."""
    x0, y0 = 512 * tx - margin, 512 * ty - margin
    x1, y1 = 512 * tx + 512 + margin, 512 * ty + 512 + margin
    return (make_tri([(x0, y0), (x1, y0), (x1, y1)]), make_tri([(x0, y0), (x1, y1), (x0, y1)]))


def prim_gap(bench, first_seq, second_seq):
    """Output cycles between two primitive tokens, and the quads between them."""
    cycles = {}
    between = 0
    for tok in bench.out:
        if tok['kind'] == TOK_PRIM:
            seq = rm.field(tok['data'], 21, 16)
            cycles[seq] = tok['cycle']
        elif tok['kind'] == TOK_QUAD and first_seq in cycles and second_seq not in cycles:
            between += 1
    return cycles[second_seq] - cycles[first_seq], between


def tile_cover(tx, ty):
    """One triangle holding the whole tile, so every block is issued and covered whole."""
    x0, y0 = 512 * tx - 600, 512 * ty - 600
    return make_tri([(x0, y0), (x0 + 2600, y0), (x0, y0 + 2600)])


@cocotb.test()
async def test_hiz_dropped_block_cycle(dut):
    """A surface behind a closer one: every block dropped, no quad, one cycle a block."""
    tx, ty = 2, 1
    draw = rm.pack_draw() | rm.pack_depth(func=rm.CMP_LESS)
    prims = [with_plane(tile_cover(tx, ty), 1000), with_plane(tile_cover(tx, ty), 2000),
             with_plane(tile_cover(tx, ty), 999)]
    for k, prim in enumerate(prims):
        prim['hdr'] = prim['hdr'] | rm.put(k, 21, 16)
    tiles = [(tx, ty, draw, prims)]
    start_clock(dut)
    bench = Bench(dut, hiz=1, clear_depth=CLEAR_FAR)
    await bench.start()
    toks, expect, _ = build_stream(tiles)
    # The near surface drains first, so the output queue does not hide the walk's cycles
    await bench.send(toks[:3])
    await ClockCycles(dut.clk_i, 400)
    await bench.send(toks[3:])
    await bench.drain(len(expect))
    drops = hiz_drops(tiles, (), CLEAR_FAR)
    quads = check_stream(bench, expect, bench.rects, drops=drops)
    assert bench.drops == 16
    assert drops == [set(), set(range(16)), set()]
    assert len(quads[0]) == 256 and not quads[1] and len(quads[2]) == 256
    # The primitive token and sixteen dropped blocks, one cycle each
    gap, between = prim_gap(bench, 1, 2)
    assert between == 0
    assert gap == 17, f'16 dropped blocks took {gap - 1} cycles'


@cocotb.test()
async def test_hiz_flag_clear(dut):
    """The same surfaces with the pass flag clear: every quad emitted, no drop pulse."""
    tx, ty = 2, 1
    draw = rm.pack_draw() | rm.pack_depth(func=rm.CMP_LESS)
    prims = [with_plane(p, 1000) for p in tile_halves(tx, ty)]
    prims += [with_plane(p, 2000) for p in tile_halves(tx, ty)]
    bench, quads, drops = await run_hiz(dut, [(tx, ty, draw, prims)], CLEAR_FAR, hiz=0)
    assert all(not d for d in drops)
    assert bench.drops == 0
    assert all(quads), 'a primitive without quads'


def block_square(tx, ty, bx, by):
    """Two triangles covering exactly the samples of one block."""
    x0, y0 = 512 * tx + 128 * bx, 512 * ty + 128 * by
    x1, y1 = x0 + 128, y0 + 128
    return (make_tri([(x0, y0), (x1, y0), (x1, y1)]), make_tri([(x0, y0), (x1, y1), (x0, y1)]))


@cocotb.test()
async def test_hiz_block_pairs(dut):
    """Blocks of one tile block one token apart: each sees the update of the one before."""
    tx, ty = 6, 3
    draw = rm.pack_draw(msaa4=1, sample_pos=(0x00, 0xff, 0x0f, 0xf0)) | rm.pack_depth(func=rm.CMP_LEQUAL)
    half_a, half_b = block_square(tx, ty, 1, 2)
    prims = [
        with_plane(half_a, 500),
        with_plane(half_b, 500),      # completes the layer: zhi of block 9 becomes 500
        with_plane(half_a, 501),      # dropped right behind it
        with_plane(half_b, 500),      # passes less or equal
        with_plane(half_b, 499),      # passes, zlo falls to 499
    ]
    for k, prim in enumerate(prims):
        prim['hdr'] = prim['hdr'] | rm.put(k, 21, 16)
    bench, quads, drops = await run_hiz(dut, [(tx, ty, draw, prims)], CLEAR_FAR)
    assert drops == [set(), set(), {9}, set(), set()]
    assert not quads[2] and quads[3] and quads[4]


@cocotb.test()
async def test_hiz_layer_join(dut):
    """One half of a shared edge narrows only the blocks it covers whole, both halves narrow all."""
    tx, ty = 9, 4
    draw = rm.pack_draw(msaa4=0) | rm.pack_depth(func=rm.CMP_LESS)
    near_a, near_b = tile_halves(tx, ty)
    far = tile_halves(tx, ty)
    prims = [with_plane(near_a, 3000)]
    prims += [with_plane(p, 4000) for p in far]
    prims += [with_plane(near_b, 3000)]
    prims += [with_plane(p, 4000) for p in far]
    bench, quads, drops = await run_hiz(dut, [(tx, ty, draw, prims)], CLEAR_FAR)
    # Blocks on the diagonal are cut by the shared edge and stay open until the second half
    assert drops[1] | drops[2] and len(drops[1] | drops[2]) < 16
    assert (drops[4] | drops[5]) == set(range(16))


def random_depth_draw(rng):
    func = rng.choice([rm.CMP_LESS, rm.CMP_LEQUAL, rm.CMP_GREATER, rm.CMP_GEQUAL, rm.CMP_EQUAL,
                       rm.CMP_NOTEQUAL, rm.CMP_ALWAYS, rm.CMP_NEVER, rm.CMP_LESS, rm.CMP_GREATER])
    stencil_en = int(rng.random() < 0.2)
    keep = rng.random() < 0.5
    depth = rm.pack_depth(depth_en=int(rng.random() < 0.9), func=func, write=int(rng.random() < 0.8),
                          stencil_en=stencil_en, sfail=0 if keep else 1, zfail=0 if keep else 2)
    late = int(rng.random() < 0.2) << 8
    return rm.pack_draw(msaa4=rng.randrange(2), sample_pos=rand_samples(rng)) | depth | late


def random_hiz_tiles(rng):
    tiles = []
    for _ in range(8):
        tx, ty = rng.randrange(1, 126), rng.randrange(1, 126)
        draws = [random_depth_draw(rng) for _ in range(3)]
        prims = []
        while len(prims) < 14:
            slot = rng.randrange(3)
            shape = rng.random()
            if shape < 0.5:
                prim = rng.choice(tile_halves(tx, ty, rng.choice([0, 64, 300])))
            elif shape < 0.8:
                spread = rng.choice([200, 400, 1200])
                prim = make_tri([rand_vert(rng, tx, ty, spread) for _ in range(3)])
            elif shape < 0.9:
                prim = make_line(rand_vert(rng, tx, ty, 300), rand_vert(rng, tx, ty, 300), 40)
            else:
                prim = make_smooth(rand_vert(rng, tx, ty, 300), rand_vert(rng, tx, ty, 300), 48)
            if prim is None:
                continue
            z0 = rng.choice([100, 5000, 5000, 9000, 0xfffff0])
            grad = rng.choice([0, 0, 1 << 10, 1 << 16, -(1 << 16), 1 << 30])
            gx = rng.randint(-abs(grad), abs(grad))
            gy = rng.randint(-abs(grad), abs(grad))
            prim = with_plane(prim, z0, gx, gy, draw=draws[slot], slot=slot)
            prim['hdr'] = prim['hdr'] | rm.put(len(prims), 21, 16)
            prims.append(prim)
        tiles.append((tx, ty, draws[0], prims))
    return tiles


@cocotb.test()
async def test_hiz_random(dut):
    """Random surfaces, planes and depth functions in several tiles, against the rules of the specification."""
    tiles = random_hiz_tiles(random.Random(29))
    _, _, drops = await run_hiz(dut, tiles, CLEAR_FAR, ready_prob=0.7, valid_prob=0.8, seed=5)
    total = sum(len(d) for d in drops)
    dut._log.info(f'{total} blocks dropped')
    assert total > 0


@cocotb.test()
async def test_hiz_random_clear_depth(dut):
    """Random surfaces against a clear depth inside their range, with steady output."""
    tiles = random_hiz_tiles(random.Random(31))
    _, _, drops = await run_hiz(dut, tiles, 6000, ready_prob=0.95, seed=6)
    total = sum(len(d) for d in drops)
    dut._log.info(f'{total} blocks dropped')
    assert total > 0
