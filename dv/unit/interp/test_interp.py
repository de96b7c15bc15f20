import os
import random
import struct
import sys
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "depth_color"))

import interp_ref as ref  # noqa: E402
from mdr_pack import (FRAG, FRAG_TOK, QUAD, RASTER_TOK, TOK_DRAW, TOK_PRIM,  # noqa: E402
                      TOK_QUAD, TOK_TILE_BEGIN, TOK_TILE_END, join, pack_draw, pack_hdr,
                      pack_tile, put, words)


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class Prim:
    """One record: header, geometry, plane beats and the quads that follow it."""

    def __init__(self, rnd, tile, txy, draw, msaa4, centroid, ext=0, flat=None, kind=0,
                 big=False, near=True):
        self.tile, self.txy, self.draw = tile, txy, draw
        self.msaa4, self.centroid, self.ext = msaa4, centroid, ext
        tx, ty = txy
        if near:
            self.x0 = 512 * tx + rnd.randint(-600, 1100)
            self.y0 = 512 * ty + rnd.randint(-600, 1100)
        else:
            self.x0 = rnd.randint(-(1 << 19), (1 << 19) - 1)
            self.y0 = rnd.randint(-(1 << 19), (1 << 19) - 1)
        zmag = 38 if big else 20
        self.zp = (rnd.getrandbits(24), rnd.randint(-(1 << rnd.randint(0, zmag)), 1 << zmag),
                   rnd.randint(-(1 << rnd.randint(0, zmag)), 1 << zmag))
        cmag = 26 if big else 16
        self.cps = [(rnd.getrandbits(8), rnd.randint(-(1 << rnd.randint(0, cmag)), 1 << cmag),
                     rnd.randint(-(1 << rnd.randint(0, cmag)), 1 << cmag)) for _ in range(4)]
        self.kind = kind
        self.flat = flat
        beats = [self.zp[0] | put(self.zp[1], 24, 40) | put(self.zp[2], 64, 40)]
        self.attrs = []
        if ext:
            self.attrs = [rnd.uniform(-4, 4) for _ in range(8)]
            planes = [(f32(1.0), 0, 0)] + [(f32(a), 0, 0) for a in self.attrs]
            bits = join([p[0] | p[1] << 32 | p[2] << 64 for p in planes], 96)
            beats += words(bits, (96 * len(planes) + 127) // 128, 128)
            nplanes, color_flat = len(planes), 0
        elif flat is None:
            pair = join([c0 | put(gx, 8, 28) | put(gy, 36, 28) for c0, gx, gy in self.cps], 64)
            beats += words(pair, 2, 128)
            nplanes, color_flat = 0, 0
        else:
            nplanes, color_flat = 0, 1
        self.beats = beats
        aux = flat if (flat is not None and kind == 0) else 0
        self.hdr = pack_hdr(kind=kind, color_flat=color_flat, nplanes=nplanes,
                            length=2 + len(beats), aux=aux)
        if kind == 0:
            self.geom = put(self.x0, 0, 20) | put(self.y0, 20, 20)
        else:
            self.geom = put(self.x0, 0, 20) | put(self.y0, 20, 20) | put(flat or 0, 96, 32)

    def token(self):
        return RASTER_TOK.pack(kind=TOK_PRIM, tile=self.tile, draw=self.draw, hdr=self.hdr,
                               geom=self.geom)

    def quad(self, qx, qy, cov):
        q = QUAD.pack(smooth=0, cov=cov, qx=qx, qy=qy)
        return RASTER_TOK.pack(kind=TOK_QUAD, tile=self.tile, draw=self.draw, hdr=self.hdr,
                               geom=self.geom, quad=q)

    def expect(self, qx, qy, cov):
        tx, ty = self.txy
        sample_pos = (self.draw >> 96) & 0xFFFFFFFF
        z = ref.quad_depth(self.zp, self.x0, self.y0, tx, ty, qx, qy, self.msaa4, sample_pos)
        if self.ext:
            color = None
        elif self.flat is not None:
            color = [self.flat] * 4
        else:
            color = ref.quad_color(self.cps, self.x0, self.y0, tx, ty, qx, qy, cov, self.msaa4,
                                   self.centroid, sample_pos)
        return z, color


def make_stream(rnd, tiles=3, prims=6, quads=(1, 10), ext_rate=0.0, flat_rate=0.2, big=0.3,
                centroid=0.5):
    """Tokens for the input, beats for the side stream, expectations per output quad."""
    toks, beats, expect = [], [], []
    for t in range(tiles):
        txy = (rnd.randrange(128), rnd.randrange(128))
        tile = pack_tile(*txy, t % 2)
        toks.append(RASTER_TOK.pack(kind=TOK_TILE_BEGIN, tile=tile))
        expect.append(("tok", TOK_TILE_BEGIN))
        for _ in range(prims):
            msaa4 = rnd.getrandbits(1)
            cen = int(rnd.random() < centroid)
            ext = int(rnd.random() < ext_rate)
            sample_pos = rnd.getrandbits(32)
            draw = pack_draw(msaa4=msaa4, centroid=cen, shade_ext=ext, sample_pos=sample_pos)
            toks.append(RASTER_TOK.pack(kind=TOK_DRAW, tile=tile, draw=draw))
            expect.append(("tok", TOK_DRAW))
            flat = rnd.getrandbits(32) if rnd.random() < flat_rate else None
            p = Prim(rnd, tile, txy, draw, msaa4, cen, ext=ext, flat=flat,
                     kind=rnd.choice([0, 0, 1]), big=rnd.random() < big,
                     near=rnd.random() < 0.8)
            toks.append(p.token())
            beats += [(b, i == len(p.beats) - 1) for i, b in enumerate(p.beats)]
            for _ in range(rnd.randint(*quads)):
                qx, qy = rnd.randrange(16), rnd.randrange(16)
                cov = rnd.choice([0xFFFF, rnd.getrandbits(16)])
                toks.append(p.quad(qx, qy, cov))
                expect.append(("quad", p, qx, qy, cov))
        toks.append(RASTER_TOK.pack(kind=TOK_TILE_END, tile=tile))
        expect.append(("tok", TOK_TILE_END))
    return toks, beats, expect


class Env:
    def __init__(self, dut, seed, in_rate=1.0, plane_rate=1.0, out_rate=1.0):
        self.dut = dut
        self.rnd = random.Random(seed)
        self.in_rate, self.plane_rate, self.out_rate = in_rate, plane_rate, out_rate
        self.out = []
        self.out_cycles = []
        self.cycle = 0

    async def start(self, clock=True):
        d = self.dut
        if clock:
            cocotb.start_soon(Clock(d.clk_i, 10, unit="ns").start())
        else:
            await FallingEdge(d.clk_i)
        d.rst_ni.value = 0
        d.tok_valid_i.value = 0
        d.tok_i.value = 0
        d.plane_valid_i.value = 0
        d.plane_i.value = 0
        d.out_ready_i.value = 0
        await ClockCycles(d.clk_i, 3)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        await ClockCycles(d.clk_i, 2)

    def chance(self, p):
        return p >= 1.0 or self.rnd.random() < p

    async def run(self, toks, beats, limit=50000):
        d = self.dut
        toks, beats = deque(toks), deque(beats)
        tok = beat = None
        quiet = 0
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            if tok is None and toks and self.chance(self.in_rate):
                tok = toks.popleft()
            if beat is None and beats and self.chance(self.plane_rate):
                beat = beats.popleft()
            d.tok_valid_i.value = int(tok is not None)
            d.tok_i.value = tok or 0
            d.plane_valid_i.value = int(beat is not None)
            d.plane_i.value = (beat[0] << 1 | int(beat[1])) if beat else 0
            d.out_ready_i.value = int(self.chance(self.out_rate))
            await ReadOnly()
            if tok is not None and d.tok_ready_o.value:
                tok = None
            if beat is not None and d.plane_ready_o.value:
                beat = None
            if d.out_valid_o.value and d.out_ready_i.value:
                # fields of a token other than a quad may be unknown
                bits = str(d.out_o.value).lower().replace("x", "0").replace("z", "0")
                self.out.append(int(bits, 2))
                self.out_cycles.append(self.cycle)
            busy = tok is not None or beat is not None or toks or beats or not d.idle_o.value
            quiet = 0 if busy else quiet + 1
            if quiet > 4:
                return
            assert self.cycle < limit, "interpolator did not drain"


def check(dut, out, expect):
    assert len(out) == len(expect), f"{len(out)} tokens out, {len(expect)} expected"
    bad = 0
    for n, (got, want) in enumerate(zip(out, expect)):
        tok = FRAG_TOK.unpack(got)
        if want[0] == "tok":
            assert tok["kind"] == want[1], f"token {n}: kind {tok['kind']}"
            continue
        _, prim, qx, qy, cov = want
        assert tok["kind"] == TOK_QUAD
        frag = FRAG.unpack(tok["frag"])
        quad = QUAD.unpack(frag["quad"])
        assert (quad["qx"], quad["qy"], quad["cov"]) == (qx, qy, cov)
        assert tok["hdr"] == prim.hdr and tok["draw"] == prim.draw
        z_want, c_want = prim.expect(qx, qy, cov)
        z_got = words(frag["z"], 16, 24)
        c_got = words(frag["color"], 4, 32)
        if z_got != z_want or (c_want is not None and c_got != c_want):
            bad += 1
            if bad < 5:
                dut._log.error(f"quad {n}: z {z_got} want {z_want}, color {c_got} want {c_want}")
        if prim.ext:
            attr = words(frag["attr"], 32, 32)
            for p in range(4):
                if (cov >> 4 * p) & 0xF:
                    got_a = attr[8 * p:8 * p + 8]
                    want_a = [f32(a) for a in prim.attrs]
                    if got_a != want_a:
                        bad += 1
                        if bad < 5:
                            dut._log.error(f"quad {n} pixel {p}: attr {got_a} want {want_a}")
    assert bad == 0, f"{bad} quads differ"


async def run_case(dut, seed, stream_args, **env_args):
    rnd = random.Random(seed)
    toks, beats, expect = make_stream(rnd, **stream_args)
    env = Env(dut, seed, **env_args)
    await env.start()
    await env.run(toks, beats)
    check(dut, env.out, expect)
    return env, expect


# TESTS

@cocotb.test()
async def test_depth_gouraud(dut):
    """Depth per sample and Gouraud color per pixel, 1x and 4x, centre and centroid."""
    await run_case(dut, 21, dict(tiles=4, prims=12, quads=(1, 12), big=0.0))


@cocotb.test()
async def test_clamps(dut):
    """Far planes and steep gradients hit the overflow and underflow clamps."""
    env, expect = await run_case(dut, 22, dict(tiles=4, prims=12, quads=(4, 12), big=1.0,
                                               flat_rate=0.0))
    z = [v for o in env.out if FRAG_TOK.get(o, "kind") == TOK_QUAD
         for v in words(FRAG.get(FRAG_TOK.get(o, "frag"), "z"), 16, 24)]
    c = [(v >> 8 * k) & 0xFF for o in env.out if FRAG_TOK.get(o, "kind") == TOK_QUAD
         for v in words(FRAG.get(FRAG_TOK.get(o, "frag"), "color"), 4, 32) for k in range(4)]
    assert 0 in z and (1 << 24) - 1 in z and 0 in c and 255 in c
    assert any(0 < v < (1 << 24) - 1 for v in z)


@cocotb.test()
async def test_backpressure_attr(dut):
    """Stalls on every port, perspective primitives mixed in, attributes aligned to quads."""
    await run_case(dut, 23, dict(tiles=3, prims=10, quads=(0, 8), ext_rate=0.5),
                   in_rate=0.7, plane_rate=0.6, out_rate=0.6)


@cocotb.test()
async def test_rate(dut):
    """A dense stream of quads leaves at one a clock; short primitives cost a few cycles."""
    rnd = random.Random(24)
    toks, beats, expect = make_stream(rnd, tiles=1, prims=1, quads=(256, 256), ext_rate=1.0)
    env = Env(dut, 24)
    await env.start()
    await env.run(toks, beats)
    check(dut, env.out, expect)
    quad_cycles = env.out_cycles[2:-1]
    span = quad_cycles[-1] - quad_cycles[0] + 1
    dut._log.info(f"256 quads in {span} cycles")
    assert span == 256


@cocotb.test()
async def test_prim_rate(dut):
    """Primitives of one quad each, each after a draw token: flat, Gouraud and eight attributes."""
    for name, args in (("flat", dict(flat_rate=1.0)), ("gouraud", dict(flat_rate=0.0)),
                       ("attr8", dict(ext_rate=1.0))):
        rnd = random.Random(25)
        toks, beats, expect = make_stream(rnd, tiles=1, prims=64, quads=(1, 1), **args)
        env = Env(dut, 25)
        await env.start(clock=name == "flat")
        await env.run(toks, beats)
        check(dut, env.out, expect)
        span = env.out_cycles[-2] - env.out_cycles[1]
        per_prim = span / 63
        dut._log.info(f"{name}: {per_prim:.2f} cycles per primitive")
        # draw token, two cycles of setup or the record beats, one quad
        assert per_prim <= {"flat": 4.1, "gouraud": 5.1, "attr8": 10.2}[name]
