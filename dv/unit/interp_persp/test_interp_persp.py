import math
import os
import random
import sys
from fractions import Fraction

import cocotb
from cocotb.triggers import Timer

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "interp"))

import fp_model  # noqa: E402
from interp_stream import (RTOK, TOK_DRAW, TOK_TILE_BEGIN, TOK_TILE_END, Env, Prim,  # noqa: E402
                           bits_f32, check, f32_bits, make_stream, pack_draw, pack_tile, words)
from stream_pack import put  # noqa: E402

BOUND = 2.0 ** -12


async def run_stream(dut, seed, stream_args, margin=0.05, min_checked=1000, **env_args):
    rnd = random.Random(seed)
    toks, beats, expect = make_stream(rnd, **stream_args)
    env = Env(dut, seed, **env_args)
    await env.start()
    await env.run(toks, beats, limit=200000)
    worst = check(dut, env, expect, margin=margin)
    dut._log.info(f"{env.checked} attribute values checked, {env.skipped} outside the primitive skipped")
    assert env.checked >= min_checked
    return worst


@cocotb.test()
async def test_triangles(dut):
    """Random triangles with 0 to 8 attributes, 1x and 4x, centre and centroid, against double precision."""
    await run_stream(dut, 3, dict(tiles=20, prims=20, quads=(1, 8), ext_rate=1.0, near_quads=True,
                                  kinds=(0,), nattr_choices=tuple(range(9)), centroid=0.5),
                     min_checked=4000)


@cocotb.test()
async def test_lines_points(dut):
    """Line and point planes, with two and one vertices in the clamp range."""
    await run_stream(dut, 4, dict(tiles=8, prims=20, quads=(1, 6), ext_rate=1.0, near_quads=True,
                                  kinds=(1,), nattr_choices=(1, 4, 8)),
                     min_checked=2000)


@cocotb.test()
async def test_vertices_and_outside(dut):
    """Pixels at the vertices and pixels around the primitive stay within the vertex range."""
    rnd = random.Random(5)
    toks, beats, expect = [], [], []
    for t in range(6):
        txy = (rnd.randrange(128), rnd.randrange(128))
        tile = pack_tile(*txy, t % 2)
        toks.append(RTOK.pack(kind=TOK_TILE_BEGIN, data=tile))
        expect.append(("tok", TOK_TILE_BEGIN, tile))
        for n in range(10):
            draw = pack_draw(msaa4=1, centroid=0, shade_ext=1, sample_pos=rnd.getrandbits(32))
            toks.append(RTOK.pack(kind=TOK_DRAW, data=draw))
            expect.append(("tok", TOK_DRAW, draw))
            while True:
                pix = [(rnd.randrange(32), rnd.randrange(32)) for _ in range(3)]
                X = [512 * txy[0] + 16 * px + 8 for px, _ in pix]
                Y = [512 * txy[1] + 16 * py + 8 for _, py in pix]
                if (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0]) > 0:
                    break
            prim = Prim(rnd, txy, draw, ext=1, kind=0, nattr=8, persp_kind="tri",
                        verts=(X, Y), seq=10 * t + n)
            toks.append(prim.token())
            expect.append(("tok", 2, prim.info()))
            beats += [(b, i == len(prim.beats) - 1) for i, b in enumerate(prim.beats)]
            quads = {(px // 2 + dx, py // 2 + dy) for px, py in pix for dx in (-1, 0, 1)
                     for dy in (-1, 0, 1)}
            for qx, qy in sorted(q for q in quads if 0 <= q[0] < 16 and 0 <= q[1] < 16):
                toks.append(prim.quad(qx, qy, 0xFFFF))
                expect.append(("quad", prim, qx, qy, 0xFFFF))
        toks.append(RTOK.pack(kind=TOK_TILE_END, data=tile))
        expect.append(("tok", TOK_TILE_END, tile))
    env = Env(dut, 5)
    await env.start()
    await env.run(toks, beats, limit=200000)
    check(dut, env, expect, margin=0.3)
    dut._log.info(f"{env.checked} attribute values checked, {env.skipped} far outside skipped")
    assert env.checked >= 4000


# A triangle of the system tests, vertex words as setup receives them: its pixel (24, 87)
# lies about 250 subpixels right of and 190 below v0, far from the tile origin.
WIDE_TRI = dict(X=(144, 726, -29), Y=(1196, 1636, 1673), rhw=(0x3FA0B623, 0x3F38BC26, 0x3EC389D8),
                attrs=((0x403CF12C, 0x407A459C), (0x40316791, 0xBF4E0CC9), (0xBFC6F45F, 0x40757B42)))


@cocotb.test()
async def test_far_reference(dut):
    """Every quad of a large triangle in one tile, as in the system tests, 1x at the pixel centre."""
    tri = WIDE_TRI
    txy = (0, 2)
    tile = pack_tile(*txy, 0)
    draw = pack_draw(msaa4=0, centroid=0, shade_ext=1, sample_pos=0xD6_6D_53_88)
    values = ([bits_f32(w) for w in tri["rhw"]], [[bits_f32(a) for a in v] for v in tri["attrs"]])
    prim = Prim(random.Random(7), txy, draw, ext=1, kind=0, nattr=2, persp_kind="tri",
                verts=(list(tri["X"]), list(tri["Y"])), values=values, seq=10)
    toks = [RTOK.pack(kind=TOK_TILE_BEGIN, data=tile), RTOK.pack(kind=TOK_DRAW, data=draw),
            prim.token()]
    expect = [("tok", TOK_TILE_BEGIN, tile), ("tok", TOK_DRAW, draw), ("tok", 2, prim.info())]
    beats = [(b, i == len(prim.beats) - 1) for i, b in enumerate(prim.beats)]
    for qy in range(16):
        for qx in range(16):
            cov = 0xFF0F if (qx, qy) == (12, 11) else 0xFFFF
            toks.append(prim.quad(qx, qy, cov))
            expect.append(("quad", prim, qx, qy, cov))
    toks.append(RTOK.pack(kind=TOK_TILE_END, data=tile))
    expect.append(("tok", TOK_TILE_END, tile))
    env = Env(dut, 7)
    await env.start()
    await env.run(toks, beats, limit=20000)
    check(dut, env, expect, margin=0.0)
    dut._log.info(f"{env.checked} attribute values checked, {env.skipped} outside skipped")
    assert env.checked >= 300


@cocotb.test()
async def test_reciprocal_range(dut):
    """A constant 1/w at both ends of every seed interval, so each pixel divides by exactly that value."""
    rnd = random.Random(8)
    txy = (5, 9)
    tile = pack_tile(*txy, 1)
    toks = [RTOK.pack(kind=TOK_TILE_BEGIN, data=tile)]
    expect = [("tok", TOK_TILE_BEGIN, tile)]
    beats = []
    for n in range(4 * 128):
        index, edge = divmod(n, 4)
        low = (0, 1, 0xFFFF, rnd.randrange(1 << 16))[edge]
        rhw = bits_f32(rnd.randint(118, 129) << 23 | index << 16 | low)
        draw = pack_draw(msaa4=rnd.getrandbits(1), centroid=0, shade_ext=1,
                         sample_pos=rnd.getrandbits(32))
        toks.append(RTOK.pack(kind=TOK_DRAW, data=draw))
        expect.append(("tok", TOK_DRAW, draw))
        X = [512 * txy[0] + 40, 512 * txy[0] + 470, 512 * txy[0] + 60]
        Y = [512 * txy[1] + 30, 512 * txy[1] + 90, 512 * txy[1] + 480]
        values = ([rhw] * 3, [[rnd.uniform(-3, 3) for _ in range(8)] for _ in range(3)])
        prim = Prim(rnd, txy, draw, ext=1, kind=0, nattr=8, persp_kind="tri", verts=(X, Y),
                    values=values, seq=n)
        toks.append(prim.token())
        expect.append(("tok", 2, prim.info()))
        beats += [(b, i == len(prim.beats) - 1) for i, b in enumerate(prim.beats)]
        qx, qy = rnd.randrange(2, 8), rnd.randrange(2, 8)
        toks.append(prim.quad(qx, qy, 0xFFFF))
        expect.append(("quad", prim, qx, qy, 0xFFFF))
    toks.append(RTOK.pack(kind=TOK_TILE_END, data=tile))
    expect.append(("tok", TOK_TILE_END, tile))
    env = Env(dut, 8)
    await env.start()
    await env.run(toks, beats, limit=60000)
    check(dut, env, expect, margin=0.0)
    assert env.checked == 4 * 8 * 4 * 128


@cocotb.test()
async def test_many_with_stalls(dut):
    """Several hundred random primitives of every kind with stalls on every port."""
    await run_stream(dut, 6, dict(tiles=12, prims=30, quads=(0, 6), ext_rate=0.8, near_quads=True,
                                  kinds=(0, 0, 1), nattr_choices=tuple(range(9)), flat_rate=0.3),
                     min_checked=3000, in_rate=0.8, plane_rate=0.7, out_rate=0.7,
                     attr_rate=0.6)


# BINARY32 HELPERS
def rand_word(rng):
    choice = rng.random()
    if choice < 0.05:
        return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001, 0x3F800000,
                           0x00800000, 0x80800000, 0x7F7FFFFF])
    if choice < 0.15:
        return rng.randrange(1 << 32)
    exp = rng.randint(100, 154)
    return rng.randint(0, 1) << 31 | exp << 23 | rng.randrange(1 << 23)


def to_signed24(word):
    word &= 0xFFFFFF
    return word - (1 << 24) if word >> 23 else word


@cocotb.test()
async def test_fp_helpers(dut):
    """fp_mul, fp_add, fp_sub, fp_from_int and fp_mul_int against exact rounding."""
    rng = random.Random(12)
    for index in range(6000):
        a = rand_word(rng)
        b = rand_word(rng)
        if index % 3 == 0:
            # Near cancellation
            b = (a ^ 0x80000000) + rng.randint(-3, 3)
            b &= 0xFFFFFFFF
        if index % 7 == 0:
            # Results near the flush limit and overflow
            a = rng.randint(0, 1) << 31 | rng.choice([1, 2, 3, 252, 253, 254]) << 23 | rng.randrange(1 << 23)
            b = rng.randint(0, 1) << 31 | rng.choice([1, 60, 127, 128, 200]) << 23 | rng.randrange(1 << 23)
        width = rng.randint(1, 63)
        value = rng.randrange(-(1 << width), 1 << width)
        frac = rng.randint(0, 80)
        ib = rng.randrange(-(1 << 23), 1 << 23)
        dut.fp_a_i.value = a
        dut.fp_b_i.value = (b & 0xFF000000) | (ib & 0xFFFFFF) if index % 5 == 4 else b
        dut.fp_int_i.value = value & ((1 << 64) - 1)
        dut.fp_frac_i.value = frac
        await Timer(1, unit="ns")
        bb = int(dut.fp_b_i.value)
        for name, got, want in (
            ("mul", dut.fp_mul_o, fp_model.mul(a, bb)),
            ("add", dut.fp_add_o, fp_model.add(a, bb)),
            ("sub", dut.fp_sub_o, fp_model.sub(a, bb)),
            ("from_int", dut.fp_from_int_o, fp_model.from_int(value, frac)),
            ("mul_int", dut.fp_mul_int_o, fp_model.mul(a, fp_model.from_int(to_signed24(bb), 0))),
        ):
            g = int(got.value)
            assert fp_model.same(g, want), \
                f"{name}({a:#010x}, {bb:#010x}, {value}, {frac}) = {g:#010x}, want {want if want == 'nan' else hex(want)}"


# WIDE 1/W SPREADS
# The triangle of the top-level perspective-range test, positions snapped to 1/16 pixel
SPREAD_TRI = dict(X=(17, 136, 118), Y=(944, 330, 537),
                  rhw=(85.69412231445312, 14.13930892944336, 0.001519746147096157),
                  attrs=((3.9921584129333496, -1.8931975364685059, -2.4040908813476562, -3.562096118927002),
                         (-1.0746424198150635, 2.5244932174682617, 2.085376262664795, -1.205405354499817),
                         (1.186607003211975, -2.4816739559173584, -2.810137987136841, 3.107225179672241)))


def vertex_orders():
    """Three rotations of each winding."""
    for order in ((0, 1, 2), (1, 2, 0), (2, 0, 1), (0, 2, 1), (2, 1, 0), (1, 0, 2)):
        yield order


def line_distance(X, Y, x, y):
    dx, dy = X[1] - X[0], Y[1] - Y[0]
    return abs(dx * (y - Y[0]) - dy * (x - X[0])) / (dx * dx + dy * dy) ** 0.5


def spread_stream(rnd, tris, sample_pos, kind="tri", band=64):
    """The quads around each primitive in every tile its box meets, fully covered, 4x at the pixel centres."""
    toks, beats, expect, prims = [], [], [], []
    draw = pack_draw(msaa4=1, centroid=0, shade_ext=1, sample_pos=sample_pos)
    for n, (X, Y, rhw, attrs) in enumerate(tris):
        tiles = {(tx, ty) for tx in range(min(X) // 512, max(X) // 512 + 1)
                 for ty in range(min(Y) // 512, max(Y) // 512 + 1)}
        for txy in sorted(tiles):
            tile = pack_tile(*txy, n % 2)
            toks += [RTOK.pack(kind=TOK_TILE_BEGIN, data=tile), RTOK.pack(kind=TOK_DRAW, data=draw)]
            expect += [("tok", TOK_TILE_BEGIN, tile), ("tok", TOK_DRAW, draw)]
            prim = Prim(rnd, txy, draw, ext=1, kind=0 if kind == "tri" else 1, nattr=len(attrs[0]),
                        persp_kind=kind, verts=(list(X), list(Y)),
                        values=(list(rhw), [list(a) for a in attrs]), seq=n)
            prims.append(prim)
            toks.append(prim.token())
            expect.append(("tok", 2, prim.info()))
            beats += [(b, i == len(prim.beats) - 1) for i, b in enumerate(prim.beats)]
            for qy in range(16):
                for qx in range(16):
                    centre = (512 * txy[0] + 32 * qx + 16, 512 * txy[1] + 32 * qy + 16)
                    if not prim.persp.near(*centre, margin=0.1):
                        continue
                    if kind == "line" and line_distance(X, Y, *centre) > band:
                        continue
                    toks.append(prim.quad(qx, qy, 0xFFFF))
                    expect.append(("quad", prim, qx, qy, 0xFFFF))
            toks.append(RTOK.pack(kind=TOK_TILE_END, data=tile))
            expect.append(("tok", TOK_TILE_END, tile))
    spread_stream.prims = prims
    return toks, beats, expect


@cocotb.test()
async def test_spread_orders(dut):
    """A triangle with 1/w from 86 down to 0.0015, in every vertex order, pixels in and around it."""
    tri = SPREAD_TRI
    tris = []
    for order in vertex_orders():
        tris.append(tuple(tuple(tri[key][k] for k in order) for key in ("X", "Y", "rhw", "attrs")))
    toks, beats, expect = spread_stream(random.Random(13), tris, 0xD6_6D_53_88)
    env = Env(dut, 13)
    await env.start()
    await env.run(toks, beats, limit=100000)
    check(dut, env, expect, margin=0.05)
    assert env.checked >= 6 * 4 * 20


def spread_triangles(rnd, count):
    """Triangles with spreads of 10^4 to 10^7 in turn and the smallest 1/w at v0, v1 and v2 in turn."""
    tris = []
    for n in range(count):
        spread = 10.0 ** (4 + n % 4)
        while True:
            x0, y0 = rnd.randrange(1024, 3072), rnd.randrange(1024, 3072)
            size = rnd.choice([120, 300, 500])
            X = [x0] + [x0 + rnd.randint(-size, size) for _ in range(2)]
            Y = [y0] + [y0 + rnd.randint(-size, size) for _ in range(2)]
            if (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0]) > 2000:
                break
        top = 10.0 ** rnd.uniform(-1, 3)
        rhw = [top, top / 10.0 ** rnd.uniform(0, 1), top / spread]
        small = (n // 4) % 3
        rhw[2], rhw[small] = rhw[small], rhw[2]
        attrs = [[rnd.uniform(-4, 4) for _ in range(4)] for _ in range(3)]
        tris.append((X, Y, rhw, attrs))
    return tris


@cocotb.test()
async def test_spread_random(dut):
    """Random triangles with 1/w spreads of 10^4 to 10^7, the smallest 1/w at each vertex in turn."""
    rnd = random.Random(14)
    tris = spread_triangles(rnd, 24)
    toks, beats, expect = spread_stream(rnd, tris, rnd.getrandbits(32))
    env = Env(dut, 14)
    await env.start()
    await env.run(toks, beats, limit=400000)
    check(dut, env, expect, margin=0.05)
    assert env.checked >= 24 * 4 * 100


# RANGES IN THE RECORD
def word_with_exponent(rnd, exponent, mantissa=None):
    return bits_f32(exponent << 23 | (rnd.getrandbits(23) if mantissa is None else mantissa))


def thin_or_wide(rnd, thin):
    """A triangle of positive area about 60 pixels across, or as long and 1.5 pixels wide."""
    while True:
        x0, y0 = rnd.randrange(1024, 2560), rnd.randrange(1024, 2560)
        if thin:
            length = rnd.randint(600, 1000)
            angle = rnd.uniform(0, 6.2832)
            ux, uy = math.cos(angle), math.sin(angle)
            X = [x0, x0 + round(length * ux), x0 + round(length * ux / 2 - 24 * uy)]
            Y = [y0, y0 + round(length * uy), y0 + round(length * uy / 2 + 24 * ux)]
        else:
            X = [x0] + [x0 + rnd.randint(-960, 960) for _ in range(2)]
            Y = [y0] + [y0 + rnd.randint(-960, 960) for _ in range(2)]
        area2 = (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0])
        if area2 > (4000 if thin else 100000):
            return X, Y


def rotations(X, Y, rhw, attrs):
    """The same triangle with each vertex at v0 in turn, winding kept."""
    for shift in range(3):
        order = [(k + shift) % 3 for k in range(3)]
        yield tuple([seq[k] for k in order] for seq in (X, Y, rhw, attrs))


def step_triangles(rnd, step, count, second=False):
    """Thin and wide triangles with one vertex 1/w exponent step below the largest and the other
    within 3 of it, or with step setting the second smallest, each vertex in turn at v0."""
    tris = []
    for n in range(count):
        top = rnd.randint(120, 136)
        extreme = n % 2 == 1
        high = word_with_exponent(rnd, top, (1 << 23) - 1 if extreme else None)
        if second:
            middle = word_with_exponent(rnd, top - step, 0 if extreme else None)
            low = word_with_exponent(rnd, top - step - rnd.randint(1, 12))
        else:
            low = word_with_exponent(rnd, top - step, 0 if extreme else None)
            middle = word_with_exponent(rnd, rnd.randint(top - 3, top))
        X, Y = thin_or_wide(rnd, thin=(n // 2) % 2 == 0)
        attrs = [[rnd.uniform(-4, 4) for _ in range(4)] for _ in range(3)]
        tris += list(rotations(X, Y, [low, high, middle], attrs))
    return tris


async def run_spread(dut, seed, tris, ranges, kind="tri", margin=0.05, min_checked=1000):
    rnd = random.Random(seed)
    toks, beats, expect = spread_stream(rnd, tris, rnd.getrandbits(32), kind=kind)
    given = sum(p.ranges for p in spread_stream.prims)
    dut._log.info(f"{given} of {len(spread_stream.prims)} records with ranges")
    if ranges is not None:
        assert all(p.ranges == ranges for p in spread_stream.prims)
    env = Env(dut, seed)
    await env.start()
    await env.run(toks, beats, limit=400000)
    check(dut, env, expect, margin=margin)
    dut._log.info(f"{env.checked} attribute values checked, {env.skipped} outside skipped")
    assert env.checked >= min_checked


@cocotb.test()
async def test_spread_two_small(dut):
    """1/w of 1, 1e-5 and 1e-5 in every vertex order, on a wide and a thin triangle."""
    rnd = random.Random(31)
    tris = []
    for thin in (False, True):
        X, Y = thin_or_wide(rnd, thin)
        attrs = [[rnd.uniform(-4, 4) for _ in range(3)] for _ in range(3)]
        for order in vertex_orders():
            verts = [[seq[k] for k in order] for seq in (X, Y, [1.0, 1e-5, 1e-5], attrs)]
            tris.append(tuple(verts))
    await run_spread(dut, 31, tris, ranges=True)


@cocotb.test()
async def test_spread_step_7(dut):
    """One vertex 1/w exponent 7 below the others, the planes' reference, and the vertex probes."""
    await run_spread(dut, 32, step_triangles(random.Random(32), 7, 8), ranges=False)


@cocotb.test()
async def test_spread_step_8(dut):
    """One vertex 1/w exponent 8 below the others."""
    await run_spread(dut, 33, step_triangles(random.Random(33), 8, 8), ranges=False)


@cocotb.test()
async def test_spread_step_9(dut):
    """One vertex 1/w exponent 9 below the others."""
    await run_spread(dut, 34, step_triangles(random.Random(34), 9, 8), ranges=False)


@cocotb.test()
async def test_second_small_3(dut):
    """The second smallest 1/w exponent 3 below the largest, so the clamp takes the vertex probes."""
    await run_spread(dut, 40, step_triangles(random.Random(40), 3, 8, second=True), ranges=False)


@cocotb.test()
async def test_second_small_4(dut):
    """The second smallest 1/w exponent 4 below the largest, the first step with the range in the record."""
    await run_spread(dut, 41, step_triangles(random.Random(41), 4, 8, second=True), ranges=True)


@cocotb.test()
async def test_second_small_5(dut):
    """The second smallest 1/w exponent 5 below the largest, with the range in the record."""
    await run_spread(dut, 42, step_triangles(random.Random(42), 5, 8, second=True), ranges=True)


@cocotb.test()
async def test_spread_lines(dut):
    """Lines in every direction with 1/w exponents 0 to 14 apart, each end the reference in turn, never with the range."""
    rnd = random.Random(35)
    lines = []
    for n in range(32):
        x0, y0 = rnd.randrange(1024, 2560), rnd.randrange(1024, 2560)
        length = rnd.choice([120, 400, 900])
        angle = 2 * math.pi * (n + rnd.random()) / 32
        X = [x0, x0 + round(length * math.cos(angle)), x0]
        Y = [y0, y0 + round(length * math.sin(angle)), y0]
        top = rnd.randint(118, 136)
        rhw = [word_with_exponent(rnd, top), word_with_exponent(rnd, top - n % 15)]
        if n % 2:
            rhw.reverse()
        nattr = 1 + n % 8
        attrs = [[rnd.uniform(-4, 4) for _ in range(nattr)] for _ in range(2)]
        lines.append((X, Y, rhw + rhw[:1], attrs + attrs[:1]))
    await run_spread(dut, 35, lines, ranges=False, kind="line")


def handover_stream(rnd, pairs, txy=(3, 4)):
    """Primitives back to back in one tile with one draw state, each with up to four quads near it."""
    tile = pack_tile(*txy, 0)
    draw = pack_draw(msaa4=1, centroid=0, shade_ext=1, sample_pos=rnd.getrandbits(32))
    toks = [RTOK.pack(kind=TOK_TILE_BEGIN, data=tile), RTOK.pack(kind=TOK_DRAW, data=draw)]
    expect = [("tok", TOK_TILE_BEGIN, tile), ("tok", TOK_DRAW, draw)]
    beats, prims = [], []
    for n, (ranged, nattr) in enumerate(pairs):
        while True:
            X = [512 * txy[0] + rnd.randrange(16, 496) for _ in range(3)]
            Y = [512 * txy[1] + rnd.randrange(16, 496) for _ in range(3)]
            if (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0]) > 20000:
                break
        top = rnd.randint(124, 136)
        second = rnd.randint(4, 12) if ranged else rnd.randint(0, 3)
        rhw = [word_with_exponent(rnd, top), word_with_exponent(rnd, top - second),
               word_with_exponent(rnd, top - second - rnd.randint(1, 12))]
        rnd.shuffle(rhw)
        scale = rnd.choice([0.5, 4.0, 50.0])
        attrs = [[rnd.uniform(-scale, scale) for _ in range(nattr)] for _ in range(3)]
        prim = Prim(rnd, txy, draw, ext=1, kind=0, nattr=nattr, persp_kind="tri", verts=(X, Y),
                    values=(rhw, attrs), seq=n)
        assert prim.ranges == ranged
        prims.append(prim)
        toks.append(prim.token())
        expect.append(("tok", 2, prim.info()))
        beats += [(b, i == len(prim.beats) - 1) for i, b in enumerate(prim.beats)]
        near = [(qx, qy) for qy in range(16) for qx in range(16)
                if prim.persp.near(512 * txy[0] + 32 * qx + 16, 512 * txy[1] + 32 * qy + 16, 0.1)]
        for qx, qy in rnd.sample(near, min(len(near), rnd.randint(0, 4))):
            toks.append(prim.quad(qx, qy, 0xFFFF))
            expect.append(("quad", prim, qx, qy, 0xFFFF))
    toks.append(RTOK.pack(kind=TOK_TILE_END, data=tile))
    expect.append(("tok", TOK_TILE_END, tile))
    return toks, beats, expect, prims


def handover_pairs(rnd):
    """Each count of 1 to 8 with the range, then one without at once, and the reverse, then runs of each."""
    pairs = []
    for nattr in range(1, 9):
        pairs += [(True, nattr), (False, rnd.randint(1, 8))]
    for nattr in range(1, 9):
        pairs += [(False, nattr), (True, rnd.randint(1, 8))]
    for _ in range(24):
        pairs.append((rnd.random() < 0.5, rnd.randint(1, 8)))
    return pairs


@cocotb.test()
async def test_range_handover(dut):
    """Primitives with and without the range back to back, 1 to 8 attributes, at full rate."""
    rnd = random.Random(36)
    toks, beats, expect, prims = handover_stream(rnd, handover_pairs(rnd))
    env = Env(dut, 36)
    await env.start()
    await env.run(toks, beats, limit=100000)
    check(dut, env, expect, margin=0.05)
    dut._log.info(f"{env.checked} attribute values checked, {env.skipped} outside skipped")
    assert env.checked >= 1000


@cocotb.test()
async def test_range_handover_stalls(dut):
    """The same with stalls on every port, so records wait on their beats and slots."""
    rnd = random.Random(37)
    toks, beats, expect, prims = handover_stream(rnd, handover_pairs(rnd))
    env = Env(dut, 37, in_rate=0.8, plane_rate=0.6, out_rate=0.7, attr_rate=0.6)
    await env.start()
    await env.run(toks, beats, limit=100000)
    check(dut, env, expect, margin=0.05)
    assert env.checked >= 1000


@cocotb.test()
async def test_range_record_rate(dut):
    """Back-to-back triangles with one attribute and the range, one quad each, within 6 cycles a primitive and 1 a quad."""
    rnd = random.Random(38)
    toks, beats, expect, prims = handover_stream(rnd, [(True, 1)] * 64)
    count = sum(1 for e in expect if e[0] == "quad")
    env = Env(dut, 38)
    await env.start()
    await env.run(toks, beats, limit=100000)
    check(dut, env, expect, margin=0.05)
    span = env.out_cycles[-1] - env.out_cycles[2]
    dut._log.info(f"FIGURE {span} cycles for 64 primitives with the range and {count} quads, "
                  f"{span / 64:.2f} a primitive")
    assert span <= 6 * 64 + count


# Single pixels of top-level perspective cases: snapped vertices, 1/w, attributes, then
# the draw (msaa4, centroid, sample positions) and the pixels (tile, quad, coverage)
TOP_CASES = [
    dict(X=(174, 368, 307), Y=(62, 249, 289),
         rhw=(5.955989837646484, 5.226914882659912, 4.1364983189851046e-06),
         attrs=((1.52597487, 9.343083382, 0.800168991, 1.996829629),
                (-1.192367077, 163.797744751, 0.892476618, 390474.8125),
                (1.076785088, -41.781932831, 0.463601381, 5.407472134)),
         draw=(0, 0, 0x88888888), quads=[((0, 0), (5, 2), 0x000F), ((0, 0), (8, 7), 0x000F)]),
    dict(X=(454, 483, 448), Y=(456, 454, 489),
         rhw=(1.9466423988342285, 2.405015707015991, 1.5357043594121933e-05),
         attrs=((2.019500017, 7.245935917, 0.897378147),
                (-3.385439157, -175.282333374, 0.39556852),
                (0.810340643, -222.210021973, 0.587398052)),
         draw=(1, 0, 0x88888888), quads=[((0, 0), (14, 14), 0xF000)]),
    dict(X=(999, 1712, 687), Y=(-478, 130, 515),
         rhw=(2.458896233292762e-07, 1.6492551565170288, 3.0376057225112163e-07),
         attrs=((-3.020008087, 56.224163055, 0.677811742, -2519.608886719),
                (-3.616005421, -50.300476074, 0.678820908, 11315.850585938),
                (3.204531908, -42.599887848, 0.068214461, 5.0463e-05)),
         draw=(0, 0, 0x88888888), quads=[((1, 0), (8, 7), 0x000F)]),
    dict(X=(723, 874, 861), Y=(231, 524, 530),
         rhw=(0.6709718108177185, 8.504517609253526e-05, 9.24009145819582e-05),
         attrs=((-0.29182905, -250.434402466, 0.562377512, 850.977905273),
                (1.571307778, -31.810918808, 0.402629346, 14066.567382812),
                (3.389672279, 140.469985962, 0.953035891, 45.95375824)),
         draw=(1, 1, 0x0000000F), quads=[((1, 1), (10, 0), 0x1000), ((1, 1), (11, 0), 0x0200)]),
    dict(X=(578, 94, 229), Y=(275, 48, 36),
         rhw=(762.38916015625, 0.004404312931001186, 0.012373482808470726),
         attrs=((-3.4642887, 1.3378614, -3.1731079, 2.9970121),
                (-0.2759144, -0.2622689, -2.9877992, -0.2840778),
                (3.8398655, -0.8090583, 1.8767105, -3.2168050)),
         draw=(1, 1, 0x88888888), quads=[((0, 0), (5, 1), 0x0090)]),
]


@cocotb.test()
async def test_top_cases(dut):
    """Pixels of the top-level perspective cases on planes rounded once from double precision, the last on the edge between two small 1/w."""
    rnd = random.Random(39)
    toks, beats, expect = [], [], []
    for n, case in enumerate(TOP_CASES):
        msaa4, centroid, sample_pos = case["draw"]
        draw = pack_draw(msaa4=msaa4, centroid=centroid, shade_ext=1, sample_pos=sample_pos)
        for txy, (qx, qy), cov in case["quads"]:
            tile = pack_tile(*txy, 0)
            prim = Prim(rnd, txy, draw, ext=1, kind=0, nattr=len(case["attrs"][0]), persp_kind="tri",
                        verts=(list(case["X"]), list(case["Y"])),
                        values=(list(case["rhw"]), [list(a) for a in case["attrs"]]), seq=n)
            toks += [RTOK.pack(kind=TOK_TILE_BEGIN, data=tile), RTOK.pack(kind=TOK_DRAW, data=draw),
                     prim.token(), prim.quad(qx, qy, cov), RTOK.pack(kind=TOK_TILE_END, data=tile)]
            expect += [("tok", TOK_TILE_BEGIN, tile), ("tok", TOK_DRAW, draw), ("tok", 2, prim.info()),
                       ("quad", prim, qx, qy, cov), ("tok", TOK_TILE_END, tile)]
            beats += [(b, i == len(prim.beats) - 1) for i, b in enumerate(prim.beats)]
    env = Env(dut, 39)
    await env.start()
    await env.run(toks, beats, limit=20000)
    check(dut, env, expect, margin=1e9)
    quads = [e for e in expect if e[0] == "quad"]
    for (_, prim, qx, qy, cov), got in zip(quads, env.attr):
        values = words(got, 32, 32)
        for p in range(4):
            if (cov >> 4 * p) & 0xF:
                x, y = prim.eval_point(qx, qy, cov, p)
                for i in range(prim.nattr):
                    want, scale = prim.persp.expected(x, y, i)
                    err = abs(bits_f32(values[8 * p + i]) - want) / scale / 2.0 ** -12
                    dut._log.info(f"case {prim.seq} at ({x}, {y}) attribute {i}: "
                                  f"{bits_f32(values[8 * p + i])!r}, expected {want!r}, {err:.3f} of the bound")
    assert env.checked == 8 + 3 + 4 + 8 + 4


# SCALED RECORDS
# Setup scales the 1/w of a primitive by one power of two that brings the largest into
# [2^-24, 2^-23), or, past a spread of 90 binades, the smallest into [2^-114, 2^-113)
# (fp_model.persp_shift). The records below take their planes from exact arithmetic on the scaled
# vertex values, each word rounded once and flushed below 2^-126 as setup flushes it.
PERSP_TOP = fp_model.PERSP_TOP
FLT_MAX = bits_f32(0x7F7FFFFF)


def exact(word):
    value = fp_model.decode(word)
    assert value != fp_model.NAN and not (isinstance(value, tuple) and value[0] == "inf")
    return Fraction(0) if isinstance(value, tuple) else value


def scale_words(rhw):
    """1/w words multiplied by the power of two of setup, flushed below 2^-126."""
    shift = fp_model.persp_shift(*rhw)
    out = []
    for w in rhw:
        biased = ((w >> 23) & 0xFF) + shift
        out.append(w & 0x807FFFFF | biased << 23 if biased > 0 else 0)
    return out


def plane_words(persp):
    """Planes of 1/w and of each attribute times 1/w, and how many gradients flushed to zero."""
    X, Y = persp.X, persp.Y
    dx1, dy1, dx2, dy2 = X[1] - X[0], Y[1] - Y[0], X[2] - X[0], Y[2] - Y[0]
    planes, flushed = [], 0
    for p in range(9):
        scale = [Fraction(1) if p == 0 else Fraction(persp.a[k][p - 1]) for k in range(3)]
        q = [exact(fp_model.encode(Fraction(persp.w[k]) * scale[k])) for k in range(3)]
        d1, d2 = q[1] - q[0], q[2] - q[0]
        if persp.kind == "tri":
            grads = ((d1 * dy2 - d2 * dy1) / persp.area2, (d2 * dx1 - d1 * dx2) / persp.area2)
        elif persp.kind == "line":
            length = dx1 * dx1 + dy1 * dy1
            grads = (d1 * dx1 / length, d1 * dy1 / length)
        else:
            grads = (Fraction(0), Fraction(0))
        gx, gy = (fp_model.encode(g) for g in grads)
        flushed += sum(1 for g, word in zip(grads, (gx, gy)) if g != 0 and not word & 0x7F800000)
        planes.append((fp_model.encode(q[persp.ref]), gx, gy))
    return planes, flushed


def ranges_rule(X, Y, rhw):
    """The specification's rule for a triangle record with its range."""
    area2 = (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0])
    exps = sorted((f32_bits(w) >> 23) & 0xFF for w in rhw)
    size = (max(X) - min(X)).bit_length() + (max(Y) - min(Y)).bit_length() - abs(area2).bit_length()
    return size + exps[2] - exps[1] >= 6


def use_planes(prim, planes, ranges):
    """Puts the plane words and the range flag into the record of a primitive."""
    persp = prim.persp
    persp.planes = [tuple(bits_f32(w) for w in plane) for plane in planes]
    persp.ranges = ranges
    nplanes = prim.nattr + 1
    bits, width = persp.plane_bits(nplanes), 96 * nplanes
    if ranges:
        bits |= persp.range_bits(prim.nattr) << width
        width += 64 * prim.nattr
    prim.beats = prim.beats[:1] + words(bits, (width + 127) // 128, 128)
    prim.ranges = int(ranges)
    prim.hdr = prim.hdr & ~(1 << 3 | 0xF << 9) | put(int(ranges), 3, 1) | put(2 + len(prim.beats), 9, 4)


def scaled_stream(rnd, prims, msaa4=1, centroid=0, band=48, margin=0.1):
    """Scaled records and the quads near each primitive in every tile its box meets.

    prims holds (kind, X, Y, rhw words, attributes), the 1/w already scaled."""
    toks, beats, expect = [], [], []
    stats = dict(records=0, ranges=0, flushed=0)
    for n, (kind, X, Y, rhw, attrs) in enumerate(prims):
        draw = pack_draw(msaa4=msaa4, centroid=centroid, shade_ext=1, sample_pos=rnd.getrandbits(32))
        verts = 3 if kind == "tri" else 2 if kind == "line" else 1
        X3, Y3 = (list(X) + list(X[:1]) * 2)[:3], (list(Y) + list(Y[:1]) * 2)[:3]
        rhw3 = [bits_f32(w) for w in (list(rhw) + list(rhw[:1]) * 2)[:3]]
        attrs3 = [list(a) for a in (list(attrs) + list(attrs[:1]) * 2)[:3]]
        ranges = kind == "tri" and ranges_rule(X3, Y3, rhw3)
        lo = [max(0, min(X3) // 512 - 1), max(0, min(Y3) // 512 - 1)]
        hi = [min(127, max(X3) // 512 + 1), min(127, max(Y3) // 512 + 1)]
        for ty in range(lo[1], hi[1] + 1):
            for tx in range(lo[0], hi[0] + 1):
                txy = (tx, ty)
                prim = Prim(rnd, txy, draw, ext=1, kind=0 if kind == "tri" else 1, nattr=len(attrs[0]),
                            persp_kind=kind, verts=(X3, Y3), values=(rhw3, attrs3), seq=n)
                planes, flushed = plane_words(prim.persp)
                use_planes(prim, planes, ranges)
                quads = []
                for qy in range(16):
                    for qx in range(16):
                        cx, cy = 512 * tx + 32 * qx + 16, 512 * ty + 32 * qy + 16
                        if kind == "point":
                            close = max(abs(cx - X3[0]), abs(cy - Y3[0])) <= 64
                        else:
                            close = prim.persp.near(cx, cy, margin)
                            if kind == "line":
                                close = close and line_distance(X3, Y3, cx, cy) < band
                        if close:
                            quads.append((qx, qy))
                if not quads:
                    continue
                stats["records"] += 1
                stats["ranges"] += int(ranges)
                stats["flushed"] += flushed
                tile = pack_tile(tx, ty, n % 2)
                toks += [RTOK.pack(kind=TOK_TILE_BEGIN, data=tile), RTOK.pack(kind=TOK_DRAW, data=draw),
                         prim.token()]
                expect += [("tok", TOK_TILE_BEGIN, tile), ("tok", TOK_DRAW, draw), ("tok", 2, prim.info())]
                beats += [(b, i == len(prim.beats) - 1) for i, b in enumerate(prim.beats)]
                for qx, qy in quads:
                    cov = 0xFFFF if not (msaa4 and centroid) else rnd.choice([0xFFFF, rnd.getrandbits(16)])
                    toks.append(prim.quad(qx, qy, cov))
                    expect.append(("quad", prim, qx, qy, cov))
                toks.append(RTOK.pack(kind=TOK_TILE_END, data=tile))
                expect.append(("tok", TOK_TILE_END, tile))
    assert len(prims) == 0 or stats["records"] > 0
    return toks, beats, expect, stats


def check_range(dut, env, expect):
    """Every covered value, near the primitive or not, is finite and within the vertex range:
    exactly so with the range in the record, and within the bound of it with the probes."""
    quads = [e for e in expect if e[0] == "quad"]
    assert len(env.attr) == len(quads), f"{len(env.attr)} attribute entries, {len(quads)} expected"
    bad = checked = 0
    for (_, prim, qx, qy, cov), got in zip(quads, env.attr):
        values = words(got, 32, 32)
        for p in range(4):
            if not (cov >> 4 * p) & 0xF:
                continue
            for i in range(prim.nattr):
                vertex = [prim.persp.a[k][i] for k in range(prim.persp.verts)]
                slack = 0.0 if prim.ranges else BOUND * max(1.0, max(abs(v) for v in vertex))
                word = values[8 * p + i]
                value = bits_f32(word)
                checked += 1
                if (word >> 23) & 0xFF == 0xFF or not min(vertex) - slack <= value <= max(vertex) + slack:
                    bad += 1
                    if bad < 5:
                        x, y = prim.eval_point(qx, qy, cov, p)
                        dut._log.error(f"primitive {prim.seq} at ({x}, {y}) attribute {i}: {value!r} "
                                       f"outside {min(vertex)!r} to {max(vertex)!r}")
    dut._log.info(f"{checked} values against the vertex range")
    assert bad == 0, f"{bad} values outside the vertex range"
    return checked


async def run_scaled(dut, seed, prims, tolerance=True, min_checked=1000, min_flushed=0, **stream_args):
    rnd = random.Random(seed)
    toks, beats, expect, stats = scaled_stream(rnd, prims, **stream_args)
    dut._log.info(f"{stats['records']} records, {stats['ranges']} with the range, "
                  f"{stats['flushed']} gradients flushed to zero")
    assert stats["flushed"] >= min_flushed
    env = Env(dut, seed)
    await env.start()
    await env.run(toks, beats, limit=400000)
    if tolerance:
        check(dut, env, expect, margin=stream_args.get("margin", 0.1))
        assert env.checked >= min_checked
    else:
        assert len(env.out) == len(expect)
    assert check_range(dut, env, expect) >= min_checked


def fair_triangle(rnd, centre=False, size=(60, 600)):
    """A triangle whose area is at least a quarter of its box, vertices at pixel centres or anywhere."""
    while True:
        x0, y0 = rnd.randrange(1024, 2560), rnd.randrange(1024, 2560)
        extent = rnd.randint(*size)
        X = [x0] + [x0 + rnd.randint(-extent, extent) for _ in range(2)]
        Y = [y0] + [y0 + rnd.randint(-extent, extent) for _ in range(2)]
        if centre:
            X = [16 * (x // 16) + 8 for x in X]
            Y = [16 * (y // 16) + 8 for y in Y]
        area2 = (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0])
        if area2 > 0 and 4 * area2 >= (max(X) - min(X)) * (max(Y) - min(Y)) > 0:
            return X, Y


def attribute_sets(rnd, count, verts):
    """Attributes of every magnitude from 2^-60 to 2^126, one magnitude per attribute."""
    mags = [rnd.choice([1.0, 2.0 ** -60, 2.0 ** 30, 2.0 ** 60, 2.0 ** 126]) for _ in range(count)]
    return [[rnd.uniform(-m, m) for m in mags] for _ in range(verts)]


# Primitives whose planes flushed before setup scaled them: a triangle with 1/w near 2^-112,
# and lines near 2^-121 and from 2^-126
FLUSHED_TRI = dict(X=(994, 476, -88), Y=(412, 959, 600), rhw=(1.94652704e-34, 2.87196527e-34, 2.36949608e-34),
                   attrs=((0.762375712,), (0.389383644,), (0.077174753,)))
FLUSHED_LINES = [
    dict(X=(308, 462), Y=(699, 145), rhw=(3.76158192e-37, 7.14700556e-37), attrs=((0.1, 0.5), (0.9, -2.0))),
    dict(X=(382, 267), Y=(455, 414), rhw=(1.17549435e-38, 2.23343924e-38), attrs=((0.1, 0.5), (0.9, -2.0))),
]


@cocotb.test()
async def test_scaled_fair(dut):
    """Scaled records of fair triangles, lines and points, with attributes up to 2^126."""
    rnd = random.Random(50)
    prims = []
    for case in [FLUSHED_TRI] + FLUSHED_LINES:
        kind = "tri" if len(case["X"]) == 3 else "line"
        rhw = scale_words([f32_bits(w) for w in case["rhw"]])
        prims.append((kind, case["X"], case["Y"], rhw, case["attrs"]))
    # Unscaled 1/w of 2^96 to 2^111 with an attribute of up to 2^30 overflowed
    for n in range(6):
        X, Y = fair_triangle(rnd)
        rhw = scale_words([f32_bits(word_with_exponent(rnd, rnd.randint(223, 238))) for _ in range(3)])
        attrs = [[rnd.uniform(-2.0 ** 30, 2.0 ** 30), rnd.uniform(-1, 1)] for _ in range(3)]
        prims.append(("tri", X, Y, rhw, attrs))
    for n in range(12):
        X, Y = fair_triangle(rnd, centre=n % 2 == 1)
        rhw = [f32_bits(word_with_exponent(rnd, rnd.choice([PERSP_TOP, PERSP_TOP - 1]))) for _ in range(3)]
        rhw[n % 3] = f32_bits(word_with_exponent(rnd, PERSP_TOP))
        prims.append(("tri", X, Y, rhw, attribute_sets(rnd, 1 + n % 8, 3)))
    for n in range(8):
        x0, y0 = rnd.randrange(1024, 2560), rnd.randrange(1024, 2560)
        length, angle = rnd.choice([100, 400, 900]), 2 * math.pi * rnd.random()
        X = [x0, x0 + round(length * math.cos(angle))]
        Y = [y0, y0 + round(length * math.sin(angle))]
        rhw = [f32_bits(word_with_exponent(rnd, PERSP_TOP)), f32_bits(word_with_exponent(rnd, PERSP_TOP - 1))]
        rnd.shuffle(rhw)
        prims.append(("line", X, Y, rhw, attribute_sets(rnd, 1 + n % 8, 2)))
    for n in range(4):
        X, Y = [rnd.randrange(1024, 2560)], [rnd.randrange(1024, 2560)]
        prims.append(("point", X, Y, [f32_bits(word_with_exponent(rnd, PERSP_TOP))], attribute_sets(rnd, 8, 1)))
    await run_scaled(dut, 50, prims, msaa4=1, centroid=1, min_checked=20000)


def spread_prims(rnd, count, low=(27, 90)):
    """Fair triangles with one 1/w between 2^-100 and 2^-37 and two in [2^-27, 2^-23), and lines
    with one end as low: horizontal, vertical, diagonal, at slopes of 2 and 1/2 and at 5:3. Half
    of them have their vertices at pixel centres."""
    prims = []
    for n in range(count):
        centre = n % 2 == 1
        X, Y = fair_triangle(rnd, centre=centre)
        rhw = [word_with_exponent(rnd, PERSP_TOP), word_with_exponent(rnd, rnd.randint(PERSP_TOP - 3, PERSP_TOP)),
               word_with_exponent(rnd, rnd.randint(*low))]
        small = n % 3
        rhw[2], rhw[small] = rhw[small], rhw[2]
        prims.append(("tri", X, Y, [f32_bits(w) for w in rhw], attribute_sets(rnd, 1 + n % 8, 3)))
    for n in range(count):
        x0, y0 = 16 * rnd.randrange(64, 160) + 8, 16 * rnd.randrange(64, 160) + 8
        if n % 2:
            x0, y0 = x0 + rnd.randrange(16), y0 + rnd.randrange(16)
        run = 16 * rnd.choice([5, 20, 50])
        dx, dy = [(1, 0), (0, 1), (1, 1), (1, -1), (2, 1), (1, 2), (-2, 1), (3, 5)][n % 8]
        sign = rnd.choice([1, -1])
        X, Y = [x0, x0 + sign * dx * run], [y0, y0 + sign * dy * run]
        rhw = [f32_bits(word_with_exponent(rnd, rnd.randint(*low))), f32_bits(word_with_exponent(rnd, PERSP_TOP))]
        if n % 3 == 0:
            rhw.reverse()
        prims.append(("line", X, Y, rhw, attribute_sets(rnd, 1 + n % 4, 2)))
    return prims


@cocotb.test()
async def test_scaled_spread(dut):
    """One 1/w down to 2^-100 against the largest at 2^-24, pixels at and around the reference vertex."""
    rnd = random.Random(51)
    await run_scaled(dut, 51, spread_prims(rnd, 24), msaa4=1, centroid=0, band=64, margin=0.05,
                     min_checked=30000)


@cocotb.test()
async def test_scaled_spread_centroid(dut):
    """The same spread at the centroid of partly covered 4x pixels, so lanes meet the vertex at its samples."""
    rnd = random.Random(52)
    await run_scaled(dut, 52, spread_prims(rnd, 16, low=(27, 60)), msaa4=1, centroid=1, band=64, margin=0.05,
                     min_checked=15000)


@cocotb.test()
async def test_scaled_two_small(dut):
    """Two 1/w of 2^-100 to 2^-39, within 2^8 of each other, against one at 2^-24: a second small 1/w,
    where only the vertex range holds."""
    rnd = random.Random(53)
    prims = []
    for n in range(16):
        X, Y = fair_triangle(rnd, centre=n % 2 == 1)
        low = rnd.randint(27, 80)
        rhw = [word_with_exponent(rnd, PERSP_TOP), word_with_exponent(rnd, low + rnd.randint(0, 8)),
               word_with_exponent(rnd, low)]
        rnd.shuffle(rhw)
        prims.append(("tri", X, Y, [f32_bits(w) for w in rhw], attribute_sets(rnd, 1 + n % 8, 3)))
    await run_scaled(dut, 53, prims, tolerance=False, margin=0.3, min_checked=20000)


def flat_prims(rnd, count):
    """Equal 1/w on every vertex, so the 1/w plane is flat, with attributes whose planes are flat
    or whose gradients fall below 2^-126: equal, below 2^-100, or near 2^-76 and a few units in
    the last place apart."""
    prims = []
    for n in range(count):
        X, Y = fair_triangle(rnd, centre=n % 2 == 1, size=(200, 900))
        rhw = f32_bits(word_with_exponent(rnd, PERSP_TOP))
        base = [rnd.choice([1.0, -1.0]) * 2.0 ** rnd.randint(-80, -72) for _ in range(4)]
        attrs = []
        for k in range(3):
            attrs.append([rnd.uniform(-4, 4) if k == 0 else None,
                          rnd.uniform(-2.0 ** -100, 2.0 ** -100)] +
                         [b * (1 + rnd.randint(-3, 3) * 2.0 ** -23) for b in base])
        attrs[1][0] = attrs[2][0] = attrs[0][0]
        kind = "tri" if n % 4 else "line"
        verts = 3 if kind == "tri" else 2
        prims.append((kind, X[:verts], Y[:verts], [rhw] * verts, attrs[:verts]))
    return prims


@cocotb.test()
async def test_scaled_flat(dut):
    """Flat planes of equal 1/w at 2^-24, with attribute gradients below 2^-126 that setup flushes to zero."""
    rnd = random.Random(54)
    await run_scaled(dut, 54, flat_prims(rnd, 16), msaa4=1, centroid=1, min_checked=20000, min_flushed=40)


@cocotb.test()
async def test_scaled_top_binade(dut):
    """Attributes at the top of binary32, up to the largest finite value, with and without the range."""
    rnd = random.Random(55)
    prims = []
    for n in range(18):
        X, Y = fair_triangle(rnd, centre=n % 2 == 1)
        rhw = [word_with_exponent(rnd, PERSP_TOP), word_with_exponent(rnd, rnd.randint(PERSP_TOP - 3, PERSP_TOP)),
               word_with_exponent(rnd, rnd.randint(PERSP_TOP - 9, PERSP_TOP) if n % 2 else 60)]
        attrs = [[FLT_MAX, -FLT_MAX, bits_f32(0x7F7F0000 | rnd.getrandbits(16)), rnd.uniform(-FLT_MAX, FLT_MAX)]
                 for _ in range(3)]
        attrs[n % 3][2] = bits_f32(0x7F000000)
        prims.append(("tri", X, Y, [f32_bits(w) for w in rhw], attrs))
    await run_scaled(dut, 55, prims, margin=0.05, min_checked=10000)
