"""Token streams into the interpolator, their expected outputs, and the cocotb driver that runs them."""
import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import interp_ref as ref
from interp_pack import (QUAD, TOK_DRAW, TOK_PRIM, TOK_QUAD, TOK_TILE_BEGIN, TOK_TILE_END, Layout,
                         join, pack_draw, pack_hdr, pack_tile, put, words)

RTOK = Layout(("kind", 3), ("data", 256))
PRIM_DATA = Layout(("geom", 128), ("hdr", 128))
FRAG_QUAD = Layout(("ext", 1), ("color", 128), ("z", 384), ("quad", QUAD.width))
FTOK = Layout(("kind", 3), ("data", FRAG_QUAD.width))
PRIM_INFO = Layout(("rec_kind", 2), ("front", 1), ("draw_idx", 8), ("seq", 16))
PLANE_BEAT = Layout(("data", 128), ("last", 1))


def f32(value):
    return struct.unpack("<f", struct.pack("<f", value))[0]


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def biased_exponent(value):
    return (f32_bits(value) >> 23) & 0xFF


def sample_xy(sample_pos, s):
    byte = (sample_pos >> 8 * s) & 0xFF
    return byte & 0xF, byte >> 4


class Persp:
    """Vertices with 1/w and attributes, and the binary32 planes that setup would write."""

    def __init__(self, rnd, kind, x0, y0, nattr, size=None, scale=None, verts=None, values=None):
        self.kind, self.nattr = kind, nattr
        while verts is None:
            size = size or rnd.choice([20, 200, 1500])
            X = [x0] + [x0 + rnd.randint(-size, size) for _ in range(2)]
            Y = [y0] + [y0 + rnd.randint(-size, size) for _ in range(2)]
            if kind == "line":
                X[2], Y[2] = X[0], Y[0]
                if (X[1], Y[1]) == (X[0], Y[0]):
                    continue
            if kind == "point":
                X, Y = [x0] * 3, [y0] * 3
            area2 = (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0])
            if kind != "tri" or area2 > 0:
                verts = (X, Y)
        X, Y = verts
        area2 = (X[1] - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (Y[1] - Y[0])
        self.X, self.Y, self.area2 = X, Y, area2
        self.w = [f32(rnd.uniform(0.02, 1.0)) for _ in range(3)]
        scale = scale or rnd.choice([1.0, 100.0, 0.01])
        self.a = [[f32(rnd.uniform(-scale, scale)) for _ in range(8)] for _ in range(3)]
        if values is not None:
            self.w = [f32(w) for w in values[0]]
            self.a = [[f32(v) for v in attrs] + [0.0] * (8 - len(attrs)) for attrs in values[1]]
        if kind == "point":
            self.w = [self.w[0]] * 3
            self.a = [self.a[0]] * 3
        # Planes are relative to the vertex with the smallest 1/w, the lowest-numbered of equal
        # ones. The stream gives a triangle its vertex range when its second smallest 1/w lies 4 or
        # more exponents below its largest. This is stimulus only, since the interpolator must take
        # a record with or without ranges, and it is not the rule by which setup sets the flag.
        self.verts = 3 if kind == "tri" else 2 if kind == "line" else 1
        self.ref = min(range(self.verts), key=lambda k: (self.w[k], k))
        exponents = sorted(biased_exponent(w) for w in self.w[:self.verts])
        self.ranges = kind == "tri" and exponents[2] - exponents[1] >= 4
        self.planes = []
        dx1, dy1 = X[1] - X[0], Y[1] - Y[0]
        dx2, dy2 = X[2] - X[0], Y[2] - Y[0]
        for p in range(9):
            q = [self.w[k] if p == 0 else self.a[k][p - 1] * self.w[k] for k in range(3)]
            d1, d2 = q[1] - q[0], q[2] - q[0]
            if kind == "tri":
                gx = (d1 * dy2 - d2 * dy1) / area2
                gy = (d2 * dx1 - d1 * dx2) / area2
            elif kind == "line":
                length = dx1 * dx1 + dy1 * dy1
                gx, gy = d1 * dx1 / length, d1 * dy1 / length
            else:
                gx = gy = 0.0
            self.planes.append((f32(q[self.ref]), f32(gx), f32(gy)))

    def plane_bits(self, nplanes):
        bits = 0
        for p, (v0, gx, gy) in enumerate(self.planes[:nplanes]):
            bits |= (f32_bits(v0) | f32_bits(gx) << 32 | f32_bits(gy) << 64) << (96 * p)
        return bits

    def range_bits(self, nattr):
        bits = 0
        for i in range(nattr):
            values = [self.a[k][i] for k in range(self.verts)]
            pair = f32_bits(min(values)) | f32_bits(max(values)) << 32
            bits |= pair << (64 * i)
        return bits

    def geom_bits(self):
        X, Y = self.X, self.Y
        if self.kind == "tri":
            return join([v for k in range(3) for v in (X[k] & 0xFFFFF, Y[k] & 0xFFFFF)], 20)
        bits = join([X[0] & 0xFFFFF, Y[0] & 0xFFFFF, X[1] & 0xFFFFF, Y[1] & 0xFFFFF], 20)
        return bits | (1 << 92 if self.kind == "point" else 0)

    def expected(self, x, y, attr):
        """Exact perspective-correct value at subpixel (x, y) in double precision, clamped, and its bound."""
        values = [self.a[k][attr] for k in range(self.verts)]
        X, Y = self.X, self.Y
        if self.kind == "tri":
            l1 = ((x - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (y - Y[0])) / self.area2
            l2 = ((X[1] - X[0]) * (y - Y[0]) - (x - X[0]) * (Y[1] - Y[0])) / self.area2
            lam = [1 - l1 - l2, l1, l2]
        elif self.kind == "line":
            dx1, dy1 = X[1] - X[0], Y[1] - Y[0]
            t = ((x - X[0]) * dx1 + (y - Y[0]) * dy1) / (dx1 * dx1 + dy1 * dy1)
            lam = [1 - t, t, 0.0]
        else:
            lam = [1.0, 0.0, 0.0]
        num = sum(lam[k] * self.a[k][attr] * self.w[k] for k in range(3))
        den = sum(lam[k] * self.w[k] for k in range(3))
        value = num / den
        return min(max(value, min(values)), max(values)), max(1.0, max(abs(v) for v in values))

    def quad_inside(self, rnd, txy):
        """A quad of the tile holding a point of the primitive, or any quad when none is found."""
        X, Y = self.X, self.Y
        for _ in range(20):
            l1, l2 = rnd.random(), rnd.random()
            if self.kind == "tri" and l1 + l2 > 1:
                l1, l2 = 1 - l1, 1 - l2
            if self.kind != "tri":
                l2 = 0.0
            if self.kind == "point":
                l1 = 0.0
            x = X[0] + l1 * (X[1] - X[0]) + l2 * (X[2] - X[0]) - 512 * txy[0]
            y = Y[0] + l1 * (Y[1] - Y[0]) + l2 * (Y[2] - Y[0]) - 512 * txy[1]
            if 0 <= x < 512 and 0 <= y < 512:
                return int(x) // 32, int(y) // 32
        return rnd.randrange(16), rnd.randrange(16)

    def near(self, x, y, margin=0.05):
        """True at (x, y) inside the primitive or just outside it, where the bound is checked."""
        X, Y = self.X, self.Y
        if self.kind == "tri":
            l1 = ((x - X[0]) * (Y[2] - Y[0]) - (X[2] - X[0]) * (y - Y[0])) / self.area2
            l2 = ((X[1] - X[0]) * (y - Y[0]) - (x - X[0]) * (Y[1] - Y[0])) / self.area2
            return min(1 - l1 - l2, l1, l2) >= -margin
        if self.kind == "line":
            dx1, dy1 = X[1] - X[0], Y[1] - Y[0]
            t = ((x - X[0]) * dx1 + (y - Y[0]) * dy1) / (dx1 * dx1 + dy1 * dy1)
            return -margin <= t <= 1 + margin
        return True


class Prim:
    """One record: header, geometry, plane beats and the quads that follow it."""

    def __init__(self, rnd, txy, draw, ext=0, flat=None, kind=0, big=False, near=True,
                 nattr=8, persp_kind=None, seq=0, verts=None, values=None):
        self.txy, self.draw = txy, draw
        self.msaa4 = (draw >> 5) & 1
        self.centroid = (draw >> 7) & 1
        self.sample_pos = (draw >> 96) & 0xFFFFFFFF
        self.ext = ext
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
        self.flat = flat
        self.persp = None
        ranges = 0
        beats = [self.zp[0] | put(self.zp[1], 24, 40) | put(self.zp[2], 64, 40)]
        if ext:
            if persp_kind is None:
                persp_kind = "tri" if kind == 0 else rnd.choice(["line", "point"])
            if near:
                self.x0 = 512 * tx + rnd.randint(-100, 600)
                self.y0 = 512 * ty + rnd.randint(-100, 600)
            if verts is not None:
                self.x0, self.y0 = verts[0][0], verts[1][0]
            self.persp = Persp(rnd, persp_kind, self.x0, self.y0, nattr, verts=verts, values=values)
            kind = 0 if persp_kind == "tri" else 1
            nplanes = nattr + 1
            bits, width = self.persp.plane_bits(nplanes), 96 * nplanes
            if self.persp.ranges:
                ranges = 1
                bits |= self.persp.range_bits(nattr) << width
                width += 64 * nattr
            beats += words(bits, (width + 127) // 128, 128)
            if ranges:
                assert len(beats) + 2 == 3 + (32 * (5 * nattr + 3) + 127) // 128
            color_flat = 0
        elif flat is None:
            pair = join([c0 | put(gx, 8, 28) | put(gy, 36, 28) for c0, gx, gy in self.cps], 64)
            beats += words(pair, 2, 128)
            nplanes, color_flat = 0, 0
        else:
            nplanes, color_flat = 0, 1
        self.kind, self.nattr = kind, nattr if ext else 0
        self.beats = beats
        aux = flat if (flat is not None and kind == 0) else 0
        self.front = rnd.getrandbits(1)
        self.draw_idx = rnd.getrandbits(8)
        self.seq = seq & 0xFFFF
        self.ranges = ranges
        self.hdr = pack_hdr(kind=kind, front=self.front, color_flat=color_flat, nplanes=nplanes,
                            length=2 + len(beats), draw_idx=self.draw_idx, seq=self.seq, aux=aux)
        self.hdr |= put(ranges, 3, 1) | put(self.persp.ref if self.persp else 0, 85, 2)
        if self.persp is not None:
            self.geom = self.persp.geom_bits()
        elif kind == 0:
            self.geom = put(self.x0, 0, 20) | put(self.y0, 20, 20)
        else:
            self.geom = put(self.x0, 0, 20) | put(self.y0, 20, 20) | put(flat or 0, 96, 32)

    def token(self):
        return RTOK.pack(kind=TOK_PRIM, data=PRIM_DATA.pack(hdr=self.hdr, geom=self.geom))

    def info(self):
        return PRIM_INFO.pack(rec_kind=self.kind, front=self.front, draw_idx=self.draw_idx,
                              seq=self.seq)

    def quad(self, qx, qy, cov):
        return RTOK.pack(kind=TOK_QUAD, data=QUAD.pack(smooth=0, cov=cov, qx=qx, qy=qy))

    def eval_point(self, qx, qy, cov, p):
        tx, ty = self.txy
        px = 32 * tx + 2 * qx + (p & 1)
        py = 32 * ty + 2 * qy + (p >> 1)
        ex, ey = ref.eval_point(cov, p, self.msaa4, self.centroid, self.sample_pos)
        return 16 * px + ex, 16 * py + ey

    def expect(self, qx, qy, cov):
        tx, ty = self.txy
        z = ref.quad_depth(self.zp, self.x0, self.y0, tx, ty, qx, qy, self.msaa4, self.sample_pos)
        if self.ext:
            color = None
        elif self.flat is not None:
            color = [self.flat] * 4
        else:
            color = ref.quad_color(self.cps, self.x0, self.y0, tx, ty, qx, qy, cov, self.msaa4,
                                   self.centroid, self.sample_pos)
        return z, color


def make_stream(rnd, tiles=3, prims=6, quads=(1, 10), ext_rate=0.0, flat_rate=0.2, big=0.3,
                centroid=0.5, nattr=None, near_quads=False, kinds=(0, 0, 1),
                nattr_choices=(0, 1, 3, 8, 8)):
    """Tokens for the input, beats for the side stream, and what each output should be."""
    toks, beats, expect = [], [], []
    seq = 0
    for t in range(tiles):
        txy = (rnd.randrange(128), rnd.randrange(128))
        tile = pack_tile(*txy, t % 2)
        toks.append(RTOK.pack(kind=TOK_TILE_BEGIN, data=tile))
        expect.append(("tok", TOK_TILE_BEGIN, tile))
        for _ in range(prims):
            msaa4 = rnd.getrandbits(1)
            cen = int(rnd.random() < centroid)
            ext = int(rnd.random() < ext_rate)
            sample_pos = rnd.getrandbits(32)
            draw = pack_draw(msaa4=msaa4, centroid=cen, shade_ext=ext, sample_pos=sample_pos,
                             attr_count=8)
            toks.append(RTOK.pack(kind=TOK_DRAW, data=draw))
            expect.append(("tok", TOK_DRAW, draw))
            flat = rnd.getrandbits(32) if rnd.random() < flat_rate else None
            n = nattr if nattr is not None else rnd.choice(nattr_choices)
            p = Prim(rnd, txy, draw, ext=ext, flat=flat, kind=rnd.choice(kinds),
                     big=rnd.random() < big, near=rnd.random() < 0.8, nattr=n, seq=seq)
            seq += 1
            toks.append(p.token())
            expect.append(("tok", TOK_PRIM, p.info()))
            beats += [(b, i == len(p.beats) - 1) for i, b in enumerate(p.beats)]
            for _ in range(rnd.randint(*quads)):
                if near_quads and p.persp is not None:
                    qx, qy = p.persp.quad_inside(rnd, txy)
                else:
                    qx, qy = rnd.randrange(16), rnd.randrange(16)
                cov = rnd.choice([0xFFFF, rnd.getrandbits(16), rnd.getrandbits(16) & 0x1111])
                toks.append(p.quad(qx, qy, cov))
                expect.append(("quad", p, qx, qy, cov))
        toks.append(RTOK.pack(kind=TOK_TILE_END, data=tile))
        expect.append(("tok", TOK_TILE_END, tile))
    return toks, beats, expect


class Env:
    """Drives tokens and plane beats with random stalls and collects both output streams."""

    def __init__(self, dut, seed, in_rate=1.0, plane_rate=1.0, out_rate=1.0, attr_rate=1.0):
        self.dut = dut
        self.rnd = random.Random(seed)
        self.in_rate, self.plane_rate = in_rate, plane_rate
        self.out_rate, self.attr_rate = out_rate, attr_rate
        self.out, self.out_cycles, self.attr, self.attr_cycles = [], [], [], []
        self.cycle = 0
        self.hold_attr = False
        self.checked = self.skipped = 0
        self.toks, self.beats = deque(), deque()
        self.tok = self.beat = None

    async def start(self, clock=True):
        d = self.dut
        if clock:
            cocotb.start_soon(Clock(d.clk_i, 10, unit="ns").start())
        else:
            await FallingEdge(d.clk_i)
        d.rst_ni.value = 0
        for name in ("tok_valid_i", "tok_i", "plane_valid_i", "plane_i", "out_ready_i",
                     "attr_ready_i"):
            getattr(d, name).value = 0
        await ClockCycles(d.clk_i, 3)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        await ClockCycles(d.clk_i, 2)

    def chance(self, p):
        return p >= 1.0 or self.rnd.random() < p

    async def run(self, toks, beats, limit=60000, stop_after=None):
        """Runs until everything offered so far drains, or until cycle stop_after; a later call goes on."""
        d = self.dut
        self.toks.extend(toks)
        self.beats.extend(beats)
        quiet = 0
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            if stop_after is not None and self.cycle >= stop_after:
                return
            if self.tok is None and self.toks and self.chance(self.in_rate):
                self.tok = self.toks.popleft()
            if self.beat is None and self.beats and self.chance(self.plane_rate):
                self.beat = self.beats.popleft()
            tok, beat = self.tok, self.beat
            d.tok_valid_i.value = int(tok is not None)
            d.tok_i.value = tok or 0
            d.plane_valid_i.value = int(beat is not None)
            d.plane_i.value = PLANE_BEAT.pack(data=beat[0], last=int(beat[1])) if beat else 0
            d.out_ready_i.value = int(self.chance(self.out_rate))
            d.attr_ready_i.value = int(self.chance(self.attr_rate) and not self.hold_attr)
            await ReadOnly()
            if tok is not None and d.tok_ready_o.value:
                self.tok = None
            if beat is not None and d.plane_ready_o.value:
                self.beat = None
            if d.out_valid_o.value and d.out_ready_i.value:
                self.out.append(int(d.out_o.value))
                self.out_cycles.append(self.cycle)
            if d.attr_valid_o.value and d.attr_ready_i.value:
                self.attr.append(int(d.attr_o.value))
                self.attr_cycles.append(self.cycle)
            busy = (self.tok is not None or self.beat is not None or self.toks or self.beats or
                    not d.idle_o.value)
            quiet = 0 if busy else quiet + 1
            if quiet > 4:
                return
            assert self.cycle < limit, "interpolator did not drain"


def check(dut, env, expect, exact_attr=False, margin=0.05):
    """Compares every token, the depth and color of every quad, and one attribute entry per external quad."""
    out, attrs = env.out, env.attr
    assert len(out) == len(expect), f"{len(out)} tokens out, {len(expect)} expected"
    bad = 0
    worst = 0.0
    ext_quads = []
    for n, (got, want) in enumerate(zip(out, expect)):
        tok = FTOK.unpack(got)
        if want[0] == "tok":
            assert tok["kind"] == want[1], f"token {n}: kind {tok['kind']}, expected {want[1]}"
            assert tok["data"] == want[2], f"token {n}: payload {tok['data']:#x}, expected {want[2]:#x}"
            continue
        _, prim, qx, qy, cov = want
        assert tok["kind"] == TOK_QUAD, f"token {n}: kind {tok['kind']}, expected a quad"
        frag = FRAG_QUAD.unpack(tok["data"])
        quad = QUAD.unpack(frag["quad"])
        assert (quad["qx"], quad["qy"], quad["cov"]) == (qx, qy, cov), f"token {n}: quad {quad}"
        assert frag["ext"] == prim.ext, f"token {n}: ext {frag['ext']}"
        z_want, c_want = prim.expect(qx, qy, cov)
        z_got = words(frag["z"], 16, 24)
        c_got = words(frag["color"], 4, 32)
        if z_got != z_want or (c_want is not None and c_got != c_want):
            bad += 1
            if bad < 5:
                dut._log.error(f"quad {n}: z {z_got} want {z_want}, color {c_got} want {c_want}")
        if prim.ext:
            ext_quads.append((n, prim, qx, qy, cov))
    assert len(attrs) == len(ext_quads), f"{len(attrs)} attribute entries, {len(ext_quads)} expected"
    for (n, prim, qx, qy, cov), got in zip(ext_quads, attrs):
        values = words(got, 32, 32)
        for p in range(4):
            for i in range(8):
                word = values[8 * p + i]
                if i >= prim.nattr:
                    if word != 0:
                        bad += 1
                        if bad < 5:
                            dut._log.error(f"quad {n} pixel {p} attribute {i}: {word:#x} beyond the count")
                    continue
                if not (cov >> 4 * p) & 0xF:
                    continue
                x, y = prim.eval_point(qx, qy, cov, p)
                if not prim.persp.near(x, y, margin):
                    env.skipped += 1
                    continue
                env.checked += 1
                want, scale = prim.persp.expected(x, y, i)
                gotf = bits_f32(word)
                err = abs(gotf - want) / scale
                worst = max(worst, err)
                if exact_attr:
                    ok = word == f32_bits(f32(want))
                else:
                    ok = err <= 2.0 ** -12
                if not ok:
                    bad += 1
                    if bad < 5:
                        dut._log.error(f"quad {n} pixel {p} attribute {i} at ({x}, {y}): {gotf!r}, "
                                       f"expected {want!r} ({prim.persp.kind})")
    if ext_quads:
        dut._log.info(f"worst attribute error {worst / 2.0 ** -12:.4f} of the bound")
    assert bad == 0, f"{bad} values differ"
    return worst


async def run_case(dut, seed, stream_args, clock=True, **env_args):
    rnd = random.Random(seed)
    toks, beats, expect = make_stream(rnd, **stream_args)
    env = Env(dut, seed, **env_args)
    await env.start(clock=clock)
    await env.run(toks, beats)
    check(dut, env, expect)
    return env, expect
