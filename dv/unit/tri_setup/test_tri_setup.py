import math
import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, ReadOnly

from tri_model import (GUARD, MAX_BEATS, MIN_NORMAL, bits_f32, f32_bits, field, is_finite_word, pack_pass,
                       pack_prim, setup, to_signed, unpack_rec)

WIDTH, HEIGHT = 1920, 1080
HANDSHAKE_LIMIT = 5000  # cycles a primitive may wait for ready


def vertex(x, y, z=0, rhw=1.0, attr=()):
    attr = [f32_bits(a) if isinstance(a, float) else a for a in attr]
    return {"x": x & 0xFFFFFFFF, "y": y & 0xFFFFFFFF, "z": z, "rhw": f32_bits(rhw),
            "attr": list(attr) + [0] * (8 - len(attr))}


def tri(v, draw_idx=0, **state):
    return {"v": v, "draw_idx": draw_idx, "state": state}


class Bench:
    def __init__(self, dut, ready_rate=1.0, valid_rate=1.0, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        self.valid_rate = valid_rate
        self.records = []
        self.rejects = 0
        self.culls = 0
        self.accept_cycles = []
        self.cycle = 0

    async def start(self, width=WIDTH, height=HEIGHT):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.abort_i.value = 0
        dut.prim_valid_i.value = 0
        dut.rec_ready_i.value = 0
        dut.prim_i.value = 0
        dut.pass_i.value = pack_pass(width, height)
        await ClockCycles(dut.clk_i, 3)
        await ReadOnly()
        assert dut.prim_ready_o.value == 0 and dut.rec_valid_o.value == 0
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.rec_ready_i.value = int(self.rng.random() < self.ready_rate)
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if dut.rec_valid_o.value == 1 and dut.rec_ready_i.value == 1:
                self.records.append(int(dut.rec_o.value))
            self.rejects += int(dut.reject_o.value)
            self.culls += int(dut.cull_o.value)
            if dut.prim_valid_i.value == 1 and dut.prim_ready_o.value == 1:
                self.accept_cycles.append(self.cycle)

    async def send(self, prims):
        dut = self.dut
        for prim in prims:
            await FallingEdge(dut.clk_i)
            while self.rng.random() >= self.valid_rate:
                dut.prim_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.prim_valid_i.value = 1
            dut.prim_i.value = pack_prim(prim)
            for _ in range(HANDSHAKE_LIMIT):
                await ReadOnly()
                fire = dut.prim_ready_o.value == 1
                await RisingEdge(dut.clk_i)
                if fire:
                    break
                await FallingEdge(dut.clk_i)
            else:
                raise AssertionError(f"primitive not taken in {HANDSHAKE_LIMIT} cycles")
        await FallingEdge(dut.clk_i)
        dut.prim_valid_i.value = 0

    async def run(self, prims, width=WIDTH, height=HEIGHT):
        await self.send(prims)
        for _ in range(2000):
            if len(self.records) >= len(prims):
                break
            await RisingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, 40)
        await ReadOnly()
        assert self.dut.idle_o.value == 1
        check(prims, self.records, self.rejects, self.culls, width, height)


# Relative tolerance of the plane words against the exact scaled planes
V0_TOL = Fraction(1, 2**23)
GRAD_TOL = Fraction(1, 2**19)


def check_persp(index, got_beats, planes, ranges):
    assert planes is not None, f"prim {index}: an infinite or NaN rhw or attribute without attrs_free"
    bits = 0
    for b in range(3, MAX_BEATS):
        bits |= got_beats[b] << (128 * (b - 3))
    for p, (v0, gx, gy, bx, by, sx, sy) in enumerate(planes):
        word = (bits >> (96 * p)) & ((1 << 96) - 1)
        words = [(word >> (32 * k)) & 0xFFFFFFFF for k in range(3)]
        assert all(is_finite_word(w) for w in words), f"prim {index} plane {p}: {[hex(w) for w in words]}"
        g_v0, g_gx, g_gy = (Fraction(bits_f32(w)) for w in words)
        assert abs(g_v0 - v0) <= V0_TOL * abs(v0) + MIN_NORMAL, \
            f"prim {index} plane {p} v0 {float(g_v0)} != {float(v0)}"
        assert abs(g_gx - gx) <= GRAD_TOL * (bx + abs(gx)) + sx, \
            f"prim {index} plane {p} gx {float(g_gx)} != {float(gx)} (bound {float(bx)})"
        assert abs(g_gy - gy) <= GRAD_TOL * (by + abs(gy)) + sy, \
            f"prim {index} plane {p} gy {float(g_gy)} != {float(gy)} (bound {float(by)})"
    used = 96 * len(planes)
    for attr, (lows, highs) in enumerate(ranges):
        low = (bits >> (used + 64 * attr)) & 0xFFFFFFFF
        high = (bits >> (used + 64 * attr + 32)) & 0xFFFFFFFF
        assert low in lows, f"prim {index} attribute {attr} smallest {low:#010x} not in {sorted(map(hex, lows))}"
        assert high in highs, f"prim {index} attribute {attr} largest {high:#010x} not in {sorted(map(hex, highs))}"
    used += 64 * len(ranges)
    assert bits >> used == 0, f"prim {index}: bits beyond the planes and ranges"


# Header bits of the ranges flag, the length and the perspective reference
ATTR_FIELDS = (1 << 3) | (0xF << 9) | (0x3 << 85)


def check(prims, records, rejects, culls, width, height):
    assert len(records) == len(prims), f"{len(records)} records for {len(prims)} prims"
    want_rejects = want_culls = 0
    for index, (prim, raw) in enumerate(zip(prims, records)):
        want, counter = setup(prim, width, height)
        want_rejects += counter == "reject"
        want_culls += counter == "cull"
        got = unpack_rec(raw)
        assert got["prim_last"] == 1, f"prim {index}: prim_last"
        assert got["present"] == want["present"], f"prim {index}: present {got['present']} want {want['present']}"
        assert got["eop"] == want["eop"], f"prim {index}: eop"
        if not want["present"]:
            assert raw >> 3 == 0, f"prim {index}: drop token carries data"
            continue
        for key in ("conservative", "edge_en", "edges"):
            assert got[key] == want[key], f"prim {index}: {key} {got[key]} want {want[key]}"
        names = ["header", "geometry", "depth"]
        # With an rhw that is not a positive normal only the attribute content is free
        free = ATTR_FIELDS if prim.get("attrs_free") else 0
        for b in range(3):
            got_beat = got["beats"][b] & ~(free if b == 0 else 0)
            want_beat = want["beats"][b] & ~(free if b == 0 else 0)
            assert got_beat == want_beat, f"prim {index}: {names[b]} {got_beat:#x} want {want_beat:#x}"
        if prim.get("attrs_free"):
            continue
        if want["shade_ext"]:
            check_persp(index, got["beats"], want["persp"], want["ranges"])
        else:
            for b in range(3, MAX_BEATS):
                assert got["beats"][b] == want["beats"][b], \
                    f"prim {index}: beat {b} {got['beats'][b]:#x} want {want['beats'][b]:#x}"
    assert rejects == want_rejects, f"rejects {rejects} want {want_rejects}"
    assert culls == want_culls, f"culls {culls} want {want_culls}"


def rand_color(rng):
    choice = rng.random()
    if choice < 0.1:
        return rng.choice([0.0, 1.0, -0.5, 2.0, float("inf"), -0.0])
    if choice < 0.15:
        return f32_bits(float("nan")) | 1
    return rng.random()


def rand_tri(rng, span=2000 * 256, center=(1000 * 256, 500 * 256), shade_ext=None, **state):
    if shade_ext is None:
        shade_ext = rng.random() < 0.3
    vs = []
    for _ in range(3):
        x = center[0] + rng.randint(-span, span)
        y = center[1] + rng.randint(-span, span)
        z = rng.randrange(1 << 24)
        rhw = rng.uniform(0.05, 2.0)
        if shade_ext:
            attr = [rng.uniform(-4.0, 4.0) for _ in range(8)]
        else:
            attr = [rand_color(rng) for _ in range(8)]
        vs.append(vertex(x, y, z, rhw, attr))
    if shade_ext is None:
        shade_ext = rng.random() < 0.3
    st = {"fill": rng.choice([0, 0, 1]), "cull": rng.choice([0, 0, 1, 2]),
          "front_cw": rng.randint(0, 1), "shade_ext": int(shade_ext), "attr_count": rng.randint(0, 8)}
    st.update(state)
    return tri(vs, draw_idx=rng.randrange(256), **st)


@cocotb.test()
async def test_basic(dut):
    """Both windings, flat and Gouraud color, depth planes."""
    bench = Bench(dut)
    await bench.start()
    red = [1.0, 0.0, 0.0, 1.0]
    prims = [
        tri([vertex(100 * 256, 100 * 256, 1000, attr=red), vertex(200 * 256, 100 * 256, 2000, attr=red),
             vertex(100 * 256, 200 * 256, 3000, attr=red)]),
        tri([vertex(100 * 256, 100 * 256, 1000, attr=red), vertex(100 * 256, 200 * 256, 3000, attr=red),
             vertex(200 * 256, 100 * 256, 2000, attr=[0.0, 1.0, 0.5, 0.25])]),
        tri([vertex(10 * 256 + 3, 7 * 256 + 9, 0xFFFFFF, attr=[0.5, 0.5, 0.5, 0.5]),
             vertex(640 * 256 + 77, 30 * 256, 0, attr=[0.25, 0.75, 1.0, 0.0]),
             vertex(300 * 256, 470 * 256 + 200, 12345, attr=[0.1, 0.2, 0.3, 0.4])]),
    ]
    await bench.run(prims)


@cocotb.test()
async def test_cull_modes(dut):
    """Back, front and no culling with both front_cw settings, zero area, eop."""
    bench = Bench(dut, seed=3)
    await bench.start()
    a = vertex(100 * 256, 100 * 256)
    b = vertex(200 * 256, 100 * 256)
    c = vertex(100 * 256, 200 * 256)
    prims = []
    for cull in range(3):
        for front_cw in range(2):
            prims.append(tri([a, b, c], cull=cull, front_cw=front_cw))
            prims.append(tri([a, c, b], cull=cull, front_cw=front_cw))
    prims.append(tri([a, b, vertex(300 * 256, 100 * 256)]))
    prims.append(tri([a, a, c]))
    prims.append({"v": [a, b, c], "draw_idx": 0, "state": {}, "eop": 1})
    prims.append(tri([a, b, c]))
    await bench.run(prims)


@cocotb.test()
async def test_guard_and_box(dut):
    """Guard band edges, clipping, empty boxes and conservative boxes."""
    bench = Bench(dut, seed=5)
    await bench.start()
    g = GUARD
    prims = [
        tri([vertex(-g, 0), vertex(g, 0), vertex(0, g)]),
        tri([vertex(-g - 1, 0), vertex(g, 0), vertex(0, g)]),
        tri([vertex(0, 0), vertex(g + 1, 0), vertex(0, g)]),
        tri([vertex(0, -g), vertex(g, -g), vertex(0, -g - 1)]),
        tri([vertex(-900 * 256, -900 * 256), vertex(-800 * 256, -900 * 256), vertex(-900 * 256, -800 * 256)]),
        tri([vertex(5000 * 256, 100), vertex(5100 * 256, 100), vertex(5000 * 256, 900)]),
        tri([vertex(16 * 16, 16 * 16), vertex(48 * 16, 16 * 16), vertex(16 * 16, 48 * 16)], fill=1),
        tri([vertex(16 * 16 + 5, 16 * 16 + 5), vertex(48 * 16, 16 * 16), vertex(16 * 16, 48 * 16)], fill=1),
        tri([vertex(-8, -8), vertex(300, -8), vertex(-8, 300)], fill=1),
        tri([vertex(-100, -100), vertex(-50, -100), vertex(-100, -50)], fill=1),
        tri([vertex(-100, -100), vertex(-50, -100), vertex(-100, -50)], fill=0),
        tri([vertex(1919 * 256, 1079 * 256), vertex(1925 * 256, 1079 * 256), vertex(1919 * 256, 1085 * 256)]),
    ]
    await bench.run(prims)


@cocotb.test()
async def test_gradient_limits(dut):
    """One minimum and two maximum vertices and the reverse: gradient overflow and underflow."""
    bench = Bench(dut, seed=9)
    await bench.start()
    g = GUARD
    prims = []
    for z_lo, z_hi in ((0, (1 << 24) - 1), ((1 << 24) - 1, 0)):
        prims.append(tri([vertex(0, 0, z_lo, attr=[0.0] * 4), vertex(16, 0, z_hi, attr=[1.0] * 4),
                          vertex(0, 16, z_hi, attr=[1.0] * 4)]))
        prims.append(tri([vertex(0, 0, z_lo, attr=[0.0] * 4), vertex(g, 16, z_hi, attr=[1.0] * 4),
                          vertex(16, g, z_hi, attr=[1.0] * 4)]))
        prims.append(tri([vertex(-g, -g, z_lo, attr=[0.0] * 4), vertex(g, -g, z_hi, attr=[1.0] * 4),
                          vertex(-g, g, z_hi, attr=[1.0] * 4)]))
        prims.append(tri([vertex(0, 0, z_lo, attr=[0.0] * 4), vertex(g, 0, z_hi, attr=[1.0] * 4),
                          vertex(g, 16, z_hi, attr=[1.0] * 4)]))
        prims.append(tri([vertex(0, 0, z_lo, attr=[0.0] * 4), vertex(24, 8, z_hi, attr=[1.0] * 4),
                          vertex(8, 9, z_hi, attr=[1.0] * 4)]))
        # Slivers of area 1/2 subpixel squared saturate every gradient
        lo, hi = [0.0] * 4, [1.0] * 4
        if z_lo:
            lo, hi = hi, lo
        for v1, v2 in (((1000, 1), (1001, 1)), ((1, 1000), (1, 1001)), ((16000, 1), (16001, 1))):
            prims.append(tri([vertex(0, 0, z_lo, attr=lo), vertex(v1[0] * 16, v1[1] * 16, z_lo, attr=lo),
                              vertex(v2[0] * 16, v2[1] * 16, z_hi, attr=hi)]))
            prims.append(tri([vertex(0, 0, z_hi, attr=hi), vertex(v1[0] * 16, v1[1] * 16, z_hi, attr=hi),
                              vertex(v2[0] * 16, v2[1] * 16, z_lo, attr=lo)]))
    saturated = set()
    for prim in prims:
        rec, _ = setup(prim, WIDTH, HEIGHT)
        if rec["present"]:
            depth = rec["beats"][2]
            for lsb, width in ((24, 40), (64, 40)):
                g = to_signed(field(depth, lsb, width), width)
                if g in (2**39 - 1, -2**39):
                    saturated.add(("z", g > 0))
            colors = rec["beats"][3] | rec["beats"][4] << 128
            for chan in range(4):
                for lsb in (8, 36):
                    g = to_signed(field(colors, 64 * chan + lsb, 28), 28)
                    if g in (2**27 - 1, -2**27):
                        saturated.add(("c", g > 0))
    assert saturated == {("z", True), ("z", False), ("c", True), ("c", False)}, saturated
    await bench.run(prims)


@cocotb.test()
async def test_random(dut):
    """Random triangles of all modes with random valid and ready."""
    bench = Bench(dut, ready_rate=0.6, valid_rate=0.7, seed=21)
    await bench.start()
    rng = random.Random(1234)
    prims = []
    for i in range(300):
        span = rng.choice([40 * 256, 2000 * 256, GUARD])
        prims.append(rand_tri(rng, span=span))
    await bench.run(prims)


@cocotb.test()
async def test_persp(dut):
    """External shading planes of rhw and attributes within tolerance."""
    bench = Bench(dut, seed=31)
    await bench.start()
    rng = random.Random(99)
    prims = [rand_tri(rng, span=300 * 256, shade_ext=True, cull=0) for _ in range(80)]
    await bench.run(prims)
    check_read_back(dut, prims, bench.records)


@cocotb.test()
async def test_abort(dut):
    """Under abort every output is a token without a record and nothing is counted."""
    bench = Bench(dut, ready_rate=0.8, seed=51)
    await bench.start()
    dut.abort_i.value = 1
    rng = random.Random(8)
    prims = [rand_tri(rng, span=GUARD) for _ in range(30)]
    prims.append({"v": prims[0]["v"], "draw_idx": 0, "state": {}, "eop": 1})
    await bench.send(prims)
    for _ in range(400):
        if len(bench.records) >= len(prims):
            break
        await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, 40)
    await ReadOnly()
    assert dut.idle_o.value == 1
    assert len(bench.records) == len(prims)
    for index, raw in enumerate(bench.records):
        want_eop = int(index == len(prims) - 1)
        assert raw == (0b10 | want_eop), f"prim {index}: {raw:#x}"
    assert bench.rejects == 0 and bench.culls == 0


@cocotb.test()
async def test_rate(dut):
    """A long stream is taken at one triangle every 4 cycles."""
    bench = Bench(dut, seed=41)
    await bench.start()
    rng = random.Random(5)
    prims = [rand_tri(rng, cull=0) for _ in range(200)]
    await bench.run(prims)
    gaps = [b - a for a, b in zip(bench.accept_cycles, bench.accept_cycles[1:])]
    assert max(gaps) == 4 and min(gaps) == 4, f"accept gaps {sorted(set(gaps))}"


# ATTRIBUTE RANGES
# Record lengths of the specification for 0 to 8 attributes, without and with ranges
LEN_PLANES = [4, 5, 6, 6, 7, 8, 9, 9, 10]
LEN_RANGES = [4, 5, 7, 8, 9, 10, 12, 13, 14]


def header(raw):
    beat0 = unpack_rec(raw)["beats"][0]
    return {"ranges": field(beat0, 3, 1), "nplanes": field(beat0, 5, 4), "len": field(beat0, 9, 4),
            "persp_ref": field(beat0, 85, 2)}


def spread_tri(rhws, attr_count, rng, order=(0, 1, 2), attrs=None, draw_idx=0):
    pos = [(100 * 256, 100 * 256), (260 * 256 + 40, 120 * 256), (130 * 256, 290 * 256 + 7)]
    vs = []
    for k in range(3):
        x, y = pos[order[k]]
        attr = attrs[k] if attrs is not None else [rng.uniform(-8.0, 8.0) for _ in range(8)]
        vs.append(vertex(x, y, rng.randrange(1 << 24), rhws[k], attr))
    return tri(vs, draw_idx=draw_idx, shade_ext=1, attr_count=attr_count, cull=0)


def check_flags(bench, wants):
    """Ranges, reference and length as the test states them, apart from the model."""
    for index, (raw, want) in enumerate(zip(bench.records, wants)):
        hdr = header(raw)
        ranges, count, ref = want
        length = (LEN_RANGES if ranges else LEN_PLANES)[count]
        assert hdr["ranges"] == ranges, f"prim {index}: ranges {hdr['ranges']} want {ranges}"
        assert hdr["len"] == length, f"prim {index}: length {hdr['len']} want {length}"
        assert hdr["nplanes"] == count + 1, f"prim {index}: planes {hdr['nplanes']}"
        if ref is not None:
            assert hdr["persp_ref"] == ref, f"prim {index}: reference {hdr['persp_ref']} want {ref}"


def after_swap(order, index):
    """Record vertex of input vertex index for a triangle built by spread_tri with that order."""
    swapped = order == (0, 2, 1)
    return {0: 0, 1: 2, 2: 1}[index] if swapped else index


# The positions of spread_tri have extents of 12 bits each and an area2 of 23 bits
SPREAD_TRI_EXTENTS = 12 + 12 - 23


@cocotb.test()
async def test_range_spread_steps(dut):
    """Largest rhw exponent 4, 5 and 6 above the second smallest, one and two small vertices at every place."""
    bench = Bench(dut, seed=61)
    await bench.start()
    rng = random.Random(61)
    prims = []
    wants = []
    count = 0
    for spread in (4, 5, 6):
        for big, small in ((1.0, 1.0), (1.5, 1.9), (1.99, 1.0)):
            for where in range(3):
                for two_small in (False, True):
                    order = rng.choice([(0, 1, 2), (0, 2, 1)])
                    rhws = [big] * 3
                    rhws[where] = small * 2.0**-spread
                    if two_small:
                        rhws[(where + 1) % 3] = small * 2.0**-spread * 1.25 ** rng.randint(0, 1)
                    smallest = min(range(3), key=lambda k: (rhws[k], after_swap(order, k)))
                    count = count % 8 + 1
                    prims.append(spread_tri(rhws, count, rng, order=order))
                    exps = [(f32_bits(r) >> 23) & 0xFF for r in sorted(rhws)]
                    wants.append((int(SPREAD_TRI_EXTENTS + exps[2] - exps[1] >= 6), count,
                                  after_swap(order, smallest)))
    # The same at small and large exponents, and ties of the smallest rhw
    for scale in (2.0**-100, 2.0**60):
        for spread in (4, 5):
            prims.append(spread_tri([scale, scale * 2.0**-spread, scale * 2.0**-spread], 3, rng))
            wants.append((int(spread >= 5), 3, 1))
    for order in ((0, 1, 2), (0, 2, 1)):
        prims.append(spread_tri([0.5, 0.25, 0.25], 2, rng, order=order))
        wants.append((0, 2, 1))
        prims.append(spread_tri([0.25, 0.25, 0.25], 2, rng, order=order))
        wants.append((0, 2, 0))
    await bench.run(prims)
    check_flags(bench, wants)


@cocotb.test()
async def test_range_rhw_not_normal(dut):
    """A zero or subnormal rhw leaves coverage, depth and the record's other fields as they are."""
    bench = Bench(dut, seed=62)
    await bench.start()
    rng = random.Random(62)
    cases = [[0.0, 1.0, 1.0], [1.0, -0.0, 1.0], [1.0, 1.0, 0.0], [0.0, 0.0, 0.0], [0.0, 1e-40, 1.0],
             [1e-40, 1.0, 0.5], [-1.0, 1.0, 0.5]]
    prims = []
    for n, rhws in enumerate(cases):
        prim = spread_tri(rhws, n % 8 + 1, rng)
        prim["attrs_free"] = 1
        prims.append(prim)
    await bench.run(prims)
    for index, raw in enumerate(bench.records):
        hdr = header(raw)
        table = LEN_RANGES if hdr["ranges"] else LEN_PLANES
        assert hdr["len"] == table[hdr["nplanes"] - 1], f"prim {index}: length {hdr['len']} with ranges {hdr['ranges']}"
        assert hdr["persp_ref"] < 3, f"prim {index}: reference {hdr['persp_ref']}"


@cocotb.test()
async def test_range_attr_counts(dut):
    """0 to 8 attributes with and without ranges, ties of equal values and of both zeros."""
    bench = Bench(dut, seed=63)
    await bench.start()
    rng = random.Random(63)
    special = [0.0, -0.0, 1.0, -1.0, 3.5, 1e20, -1e20, 1e-30, -1e30]
    prims = []
    wants = []
    for ranges in (0, 1):
        for count in range(9):
            for trial in range(3):
                if trial == 0:
                    attrs = [[rng.uniform(-100.0, 100.0) for _ in range(8)] for _ in range(3)]
                elif trial == 1:
                    attrs = [[rng.choice(special) for _ in range(8)] for _ in range(3)]
                else:
                    same = [rng.choice(special + [0.25]) for _ in range(8)]
                    attrs = [list(same), list(same), [rng.choice([x, -x]) if x == 0 else x for x in same]]
                rhws = [1.0, 2.0**-12, 2.0**-13] if ranges else [1.0, 0.75, 0.5]
                rng.shuffle(rhws)
                prims.append(spread_tri(rhws, count, rng, attrs=attrs, draw_idx=count))
                wants.append((ranges, count, None))
    await bench.run(prims)
    check_flags(bench, wants)


@cocotb.test()
async def test_range_random(dut):
    """Random triangles with 1/w spread over 2^-24 to 2^8 and random valid and ready."""
    bench = Bench(dut, ready_rate=0.5, valid_rate=0.8, seed=64)
    await bench.start()
    rng = random.Random(64)
    prims = []
    for _ in range(200):
        prim = rand_tri(rng, span=rng.choice([40 * 256, 600 * 256]), shade_ext=rng.random() < 0.8)
        for v in prim["v"]:
            v["rhw"] = f32_bits(rng.uniform(1.0, 2.0) * 2.0 ** rng.randint(-24, 8))
        prims.append(prim)
    await bench.run(prims)
    check_read_back(dut, [p for p in prims if p["state"]["shade_ext"]],
                    [raw for p, raw in zip(prims, bench.records) if p["state"]["shade_ext"]])


def record_geometry(raw):
    beat1 = unpack_rec(raw)["beats"][1]
    return [(to_signed(field(beat1, 40 * k, 20), 20), to_signed(field(beat1, 40 * k + 20, 20), 20)) for k in range(3)]


def plane_value(raw, bits, plane, x, y):
    """A record plane evaluated exactly at subpixel (x, y) from its reference vertex."""
    x0, y0 = record_geometry(raw)[header(raw)["persp_ref"]]
    word = bits >> (96 * plane)
    v0, gx, gy = (Fraction(bits_f32((word >> (32 * k)) & 0xFFFFFFFF)) for k in range(3))
    return v0 + gx * (x - x0) + gy * (y - y0)


def exact_value(raw, prim, attr, x, y):
    """Perspective-correct value at subpixel (x, y) from the snapped vertices, in the input order."""
    pos = [((to_signed(v["x"], 32) + 8) >> 4, (to_signed(v["y"], 32) + 8) >> 4) for v in prim["v"]]
    weights = []
    for k in range(3):
        (xa, ya), (xb, yb) = pos[(k + 1) % 3], pos[(k + 2) % 3]
        weights.append((ya - yb) * (x - xa) + (xb - xa) * (y - ya))
    rhw = [Fraction(bits_f32(v["rhw"])) for v in prim["v"]]
    values = [Fraction(bits_f32(v["attr"][attr])) for v in prim["v"]]
    num = sum(w * r * a for w, r, a in zip(weights, rhw, values))
    den = sum(w * r for w, r in zip(weights, rhw))
    return num / den


@cocotb.test()
async def test_range_spread_cases(dut):
    """Triangles of the top-level perspective tests: the planes alone at the failing samples."""
    bench = Bench(dut, seed=65)
    await bench.start()
    cases = [
        [(2777, 984, 5.955989837646484, [1.52597487, 9.343083382, 0.800168991, 1.996829629]),
         (5884, 3990, 5.226914882659912, [-1.192367077, 163.797744751, 0.892476618, 390474.8125]),
         (4905, 4616, 4.1364983189851046e-06, [1.076785088, -41.781932831, 0.463601381, 5.407472134])],
        [(7256, 7303, 1.9466423988342285, [2.019500017, 7.245935917, 0.897378147]),
         (7722, 7271, 2.405015707015991, [-3.385439157, -175.282333374, 0.39556852]),
         (7170, 7831, 1.5357043594121933e-05, [0.810340643, -222.210021973, 0.587398052])],
        [(15986, -7655, 2.458896233292762e-07, [-3.020008087, 56.224163055, 0.677811742, -2519.608886719]),
         (27390, 2081, 1.6492551565170288, [-3.616005421, -50.300476074, 0.678820908, 11315.850585938]),
         (10993, 8247, 3.0376057225112163e-07, [3.204531908, -42.599887848, 0.068214461, 5.0463e-05])],
        [(11565, 3700, 0.6709718108177185, [-0.29182905, -250.434402466, 0.562377512, 850.977905273]),
         (13986, 8378, 8.504517609253526e-05, [1.571307778, -31.810918808, 0.402629346, 14066.567382812]),
         (13775, 8481, 9.24009145819582e-05, [3.389672279, 140.469985962, 0.953035891, 45.95375824])],
        [(2336, 4003, 1.3122310638427734, [3.687641144, -232.376876831, 0.012542665, -50.716762543]),
         (13597, 11028, 3.1693886626271706e-07, [3.382632017, -257.806030273, 0.131391615, -12340.028320312]),
         (13421, 11304, 4.035967720028566e-07, [-3.673892498, -44.430862427, 0.274831653, 0.611841142])],
        [(9255, 4399, 762.38916015625, [-3.4642887, 1.3378614, -3.1731079, 2.9970121]),
         (1506, 764, 0.004404312931001186, [-0.2759144, -0.2622689, -2.9877992, -0.2840778]),
         (3657, 576, 0.012373482808470726, [3.8398655, -0.8090583, 1.8767105, -3.2168050])],
        [(1861 * 16, 552 * 16, 5.337100787983218e-07,
          [1.057124138, -123.992858887, 0.924839735, 0.185576737, 2.151679277, 295.566589355, 0.330397993,
           -4.705e-06]),
         (1769 * 16, 1280 * 16, 0.5924387574195862,
          [-1.205699921, 237.526580811, 0.272470325, -249588.0, 1.293043733, -205.675674438, 0.640188754,
           -174257.296875]),
         (879 * 16, 1653 * 16, 5.008063794775808e-07,
          [2.926315308, 256.632202148, 0.567391992, 0.090898678, -2.589729548, 174.908203125, 0.080569655,
           -4194.541992188])],
    ]
    # Samples inside the range of the attribute, in subpixels. The last one lies on the edge
    # between the triangle's two small vertices.
    samples = [[], [], [((776, 232), 0)], [((863, 528), 1), ((864, 528), 1)], [((840, 696), 0)],
               [((184, 40), attr) for attr in range(4)],
               [((x, y), attr) for x, y in ((1855, 559), (1840, 544), (1855, 544), (1840, 559))
                for attr in range(8)] + [((1327, 1151), 1)]]
    prims = []
    for verts in cases:
        vs = [vertex(x, y, 0, rhw, attrs) for x, y, rhw, attrs in verts]
        prims.append(tri(vs, shade_ext=1, attr_count=len(verts[0][3]), cull=0))
    await bench.run(prims)
    for index, (prim, raw) in enumerate(zip(prims, bench.records)):
        bits = 0
        for b in range(3, MAX_BEATS):
            bits |= unpack_rec(raw)["beats"][b] << (128 * (b - 3))
        for (x, y), attr in samples[index]:
            got = plane_value(raw, bits, attr + 1, x, y) / plane_value(raw, bits, 0, x, y)
            want_value = exact_value(raw, prim, attr, x, y)
            values = [bits_f32(v["attr"][attr]) for v in prim["v"]]
            tol = 2.0**-12 * max(1.0, max(abs(v) for v in values))
            ratio = float(abs(got - want_value)) / tol
            dut._log.info("case %d at (%d, %d) attribute %d: planes give %r, exact %r, %.3f of the bound",
                          index, x, y, attr, float(got), float(want_value), ratio)
            assert ratio <= 1.0, f"case {index}: the planes alone miss the bound at ({x}, {y})"


# A quarter of the tolerance for the rounding of the gradients and 2^-10 of it for the vertex
# products and differences
READ_BACK_BUDGET = 0.25 + 2.0**-10


def read_back_ratio(prim, raw):
    """Largest error of the vertex values read back from the record's planes, in tolerances."""
    rec = unpack_rec(raw)
    bits = 0
    for b in range(3, MAX_BEATS):
        bits |= rec["beats"][b] << (128 * (b - 3))
    count = header(raw)["nplanes"] - 1
    worst = 0.0
    for attr in range(count):
        values = [bits_f32(v["attr"][attr]) for v in prim["v"]]
        tol = Fraction(2.0**-12 * max(1.0, max(abs(v) for v in values)))
        for v, value in zip(prim["v"], values):
            x, y = (to_signed(v["x"], 32) + 8) >> 4, (to_signed(v["y"], 32) + 8) >> 4
            got = plane_value(raw, bits, attr + 1, x, y) / plane_value(raw, bits, 0, x, y)
            worst = max(worst, float(abs(got - Fraction(value)) / tol))
    return worst


def check_read_back(dut, prims, records):
    """Wherever ranges is clear, the planes give every vertex value within the budget."""
    worst = 0.0
    for index, (prim, raw) in enumerate(zip(prims, records)):
        if not unpack_rec(raw)["present"] or header(raw)["ranges"]:
            continue
        ratio = read_back_ratio(prim, raw)
        worst = max(worst, ratio)
        assert ratio <= READ_BACK_BUDGET, f"prim {index}: vertex value read back {ratio:.3f} tolerances off"
    dut._log.info("largest read-back error without ranges: %.4f tolerances", worst)


def sliver(rng, length, offset, attr_count, rhw=(0.5, 2.0)):
    """A triangle of two vertices length subpixels apart at a random angle and a third offset from
    the line between them, in the input order that the random winding gives."""
    angle = rng.uniform(0.0, 2.0 * math.pi)
    x0, y0 = rng.randint(2000, 20000), rng.randint(2000, 12000)
    x1, y1 = x0 + round(length * math.cos(angle)), y0 + round(length * math.sin(angle))
    t = rng.random()
    x2 = round(x0 + t * (x1 - x0) - offset * math.sin(angle))
    y2 = round(y0 + t * (y1 - y0) + offset * math.cos(angle))
    vs = []
    for x, y in ((x0, y0), (x1, y1), (x2, y2)):
        attr = [rng.uniform(-4.0, 4.0) for _ in range(8)]
        vs.append(vertex(16 * x, 16 * y, rng.randrange(1 << 24), rng.uniform(*rhw), attr))
    if rng.random() < 0.5:
        vs[1], vs[2] = vs[2], vs[1]
    return tri(vs, draw_idx=rng.randrange(256), shade_ext=1, attr_count=attr_count, cull=0,
               fill=rng.choice([0, 1]))


@cocotb.test()
async def test_range_conservative_sliver(dut):
    """A conservative sliver of area2 41 whose planes read its largest vertex value back 1.7 tolerances high."""
    bench = Bench(dut, seed=66)
    await bench.start(64, 32)
    vs = [vertex(36 * 16, -665 * 16, 0, 1.82614541, [0.409380972]),
          vertex(760 * 16, 288 * 16, 0, 1.7675029, [0.677589715]),
          vertex(235 * 16, -403 * 16, 0, 1.42837858, [0.0])]
    prims = [tri(vs, shade_ext=1, attr_count=1, cull=0, fill=1)]
    await bench.run(prims, 64, 32)
    check_flags(bench, [(1, 1, 2)])
    low, high = [bits_f32(field(unpack_rec(bench.records[0])["beats"][4], 64 + 32 * k, 32)) for k in (0, 1)]
    assert (low, high) == (0.0, bits_f32(f32_bits(0.677589715))), f"range {low}, {high}"


@cocotb.test()
async def test_range_slivers(dut):
    """Slivers at random angles with one to eight attributes: ranges as the rule gives, and planes
    within the budget where it is clear."""
    bench = Bench(dut, ready_rate=0.7, valid_rate=0.8, seed=67)
    await bench.start()
    rng = random.Random(67)
    prims = []
    for n in range(160):
        length = rng.choice([40, 200, 700, 3000, 12000])
        offset = rng.choice([0.5, 1.0, 3.0, 10.0, length / 40])
        prims.append(sliver(rng, length, offset, n % 8 + 1))
    await bench.run(prims)
    flags = [header(raw)["ranges"] for raw, prim in zip(bench.records, prims) if unpack_rec(raw)["present"]]
    assert 20 <= sum(flags) <= len(flags) - 20, f"{sum(flags)} of {len(flags)} slivers with ranges"
    check_read_back(dut, prims, bench.records)


@cocotb.test()
async def test_range_normal(dut):
    """Triangles of fair shape with rhw within a factor of four stay without ranges."""
    bench = Bench(dut, seed=68)
    await bench.start()
    rng = random.Random(68)
    prims = []
    while len(prims) < 80:
        size = rng.choice([24, 100, 800, 6000, 60000])
        x0, y0 = rng.randint(-size, 30000), rng.randint(-size, 17000)
        X = [x0 + rng.randint(0, size) for _ in range(3)]
        Y = [y0 + rng.randint(0, size) for _ in range(3)]
        area2 = abs((X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0]))
        if 4 * area2 < (max(X) - min(X)) * (max(Y) - min(Y)):
            continue
        base = 2.0 ** rng.randint(-30, 10)
        vs = [vertex(16 * x, 16 * y, 0, base * rng.uniform(1.0, 4.0), [rng.uniform(-50.0, 50.0) for _ in range(8)])
              for x, y in zip(X, Y)]
        prim = tri(vs, shade_ext=1, attr_count=len(prims) % 8 + 1, cull=0)
        if setup(prim, WIDTH, HEIGHT)[0]["present"]:
            prims.append(prim)
    await bench.run(prims)
    check_flags(bench, [(0, prim["state"]["attr_count"], None) for prim in prims])
    check_read_back(dut, prims, bench.records)


# PERSPECTIVE SCALE
def plane_words(raw, nplanes):
    """The record's plane words: per plane (value at the reference, gx, gy)."""
    rec = unpack_rec(raw)
    bits = 0
    for b in range(3, MAX_BEATS):
        bits |= rec["beats"][b] << (128 * (b - 3))
    return [tuple((bits >> (96 * p + 32 * k)) & 0xFFFFFFFF for k in range(3)) for p in range(nplanes)]


def binade_word(rng, exp):
    """A positive binary32 word of random fraction in [2^exp, 2^(exp + 1))."""
    return (exp + 127) << 23 | rng.getrandbits(23)


def fair_positions(rng):
    """Subpixel positions of a triangle whose area2 is at least a quarter of its box."""
    while True:
        size = rng.choice([24, 100, 800, 6000, 60000])
        x0, y0 = rng.randint(-size, 30000), rng.randint(-size, 17000)
        X = [x0 + rng.randint(0, size) for _ in range(3)]
        Y = [y0 + rng.randint(0, size) for _ in range(3)]
        area2 = abs((X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0]))
        if 4 * area2 >= (max(X) - min(X)) * (max(Y) - min(Y)):
            return list(zip(X, Y))


@cocotb.test()
async def test_persp_scale_sweep(dut):
    """rhw 1.25, 1.5 and 1.75 times 2^k for k from -126 to 126 give the same plane words, all
    gradients non-zero."""
    bench = Bench(dut, seed=71)
    await bench.start()
    pos = [(32, 48), (448, 80), (160, 464)]
    steps = range(-126, 127)
    prims = []
    for k in steps:
        vs = [vertex(16 * x, 16 * y, 0, rhw * 2.0**k, [a]) for (x, y), rhw, a in zip(pos, (1.25, 1.5, 1.75),
                                                                                   (0.1, 0.9, 0.5))]
        prims.append(tri(vs, shade_ext=1, attr_count=1, cull=0))
    await bench.run(prims)
    first = plane_words(bench.records[0], 2)
    for k, raw in zip(steps, bench.records):
        words = plane_words(raw, 2)
        for p, (_, gx, gy) in enumerate(words):
            assert gx & 0x7FFFFFFF and gy & 0x7FFFFFFF, f"k {k} plane {p}: gradients {gx:#010x}, {gy:#010x}"
        assert words == first, f"k {k}: plane words {words} differ from those of k -126 {first}"


def binade_prims(rng, count, exps):
    """Fair triangles whose three rhw share a binade 2^exp, exp drawn from exps, with attributes
    of magnitudes 2^-3 to 2^126."""
    prims = []
    while len(prims) < count:
        exp = rng.choice(exps)
        attr_count = len(prims) % 8 + 1
        mags = [rng.choice([0, 8, 30, 64, 100, 125]) for _ in range(attr_count)]
        vs = []
        for x, y in fair_positions(rng):
            attr = [rng.getrandbits(1) << 31 | binade_word(rng, mag - rng.randint(0, 3)) for mag in mags]
            v = vertex(16 * x, 16 * y, rng.randrange(1 << 24), attr=attr)
            v["rhw"] = binade_word(rng, exp)
            vs.append(v)
        prim = tri(vs, draw_idx=rng.randrange(256), shade_ext=1, attr_count=attr_count, cull=0)
        if setup(prim, WIDTH, HEIGHT)[0]["present"]:
            prims.append(prim)
    return prims


@cocotb.test()
async def test_persp_scale_binades(dut):
    """Fair triangles with every rhw in one binade near 2^-126 to 2^-110 or 2^110 to 2^127 and
    attributes up to 2^126: finite planes within tolerance of the exact scaled planes."""
    bench = Bench(dut, ready_rate=0.7, valid_rate=0.8, seed=72)
    await bench.start()
    rng = random.Random(72)
    prims = binade_prims(rng, 60, range(-126, -109)) + binade_prims(rng, 60, range(110, 128))
    await bench.run(prims)
    check_flags(bench, [(0, prim["state"]["attr_count"], None) for prim in prims])
    check_read_back(dut, prims, bench.records)


@cocotb.test()
async def test_persp_scale_spread(dut):
    """rhw spread 90 binades or less scale from the largest, wider spreads from the smallest, which
    lands at 2^-114 and never flushes, and the reference stays on the smallest rhw."""
    bench = Bench(dut, seed=73)
    await bench.start()
    rng = random.Random(73)
    # rhw of the three vertices, the reference and its scaled rhw word
    cases = [([1.5, 2.0**-90, 1.0], 1, 0x06800000), ([1.5, 2.0**-91, 1.0], 1, 0x06800000),
             ([1.0, 1.5, 2.0**-103], 2, 0x06800000), ([2.0**-110, 2.0**-103, 1.0], 0, 0x06800000),
             ([2.0**-120, 2.0**110, 2.0**-125], 2, 0x06800000), ([1.0, 1.5 * 2.0**-104, 1.25], 1, 0x06C00000),
             ([1.5 * 2.0**60, 2.0**-126, 1.0], 1, 0x06800000), ([1.0, 1.5 * 2.0**-40, 1.25], 1, 0x1FC00000)]
    prims = [spread_tri(rhws, 2, rng) for rhws, _, _ in cases]
    await bench.run(prims)
    for index, (raw, (_, ref, v0)) in enumerate(zip(bench.records, cases)):
        hdr = header(raw)
        assert hdr["nplanes"] == 3 and hdr["persp_ref"] == ref, f"prim {index}: {hdr}"
        got = plane_words(raw, 1)[0][0]
        assert got == v0, f"prim {index}: rhw at the reference {got:#010x} want {v0:#010x}"


@cocotb.test()
async def test_persp_scale_extremes(dut):
    """The largest finite attributes of both signs on slivers of area2 2 across the guard band:
    every vertex product, difference and gradient stays finite."""
    bench = Bench(dut, seed=74)
    await bench.start()
    top = 0x7F7FFFFF
    g = GUARD // 16
    rhw_sets = [[1.0, 1.0, 1.0], [1.5 * 2.0**127, 1.25 * 2.0**127, 1.75 * 2.0**127],
                [1.9 * 2.0**-126, 2.0**-126, 1.5 * 2.0**-126], [1.0, 2.0**-60, 2.0**-30]]
    attr_sets = [[top, top | 1 << 31, top], [top | 1 << 31, top, 0x3F800000], [0x00800000, top, top | 1 << 31]]
    prims = []
    for rhws in rhw_sets:
        for attrs in attr_sets:
            for pos in (((-g, 0), (g, 1), (g - 2, 1)), ((0, -g), (1, g), (1, g - 2))):
                vs = [vertex(16 * x, 16 * y, 0, rhw, [a, a ^ 1 << 31]) for (x, y), rhw, a in zip(pos, rhws, attrs)]
                prims.append(tri(vs, shade_ext=1, attr_count=2, cull=0))
    await bench.run(prims)
