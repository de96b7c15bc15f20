import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import backend_ref as ref
from mdr_pack import (FRAG, FRAG_TOK, QADDR, QUAD, SH_OUT, SH_RET, TB_RD_REQ, TB_RD_RSP,
                      TB_WR_REQ, TILE, TOK_DRAW, TOK_QUAD, TOK_TILE_BEGIN, TOK_TILE_END,
                      draw_get, field, join, pack_draw, pack_hdr, pack_tile, put, words)


def shade(seq, x, y, kill_rate):
    """Deterministic shading result of one quad."""
    rnd = random.Random((seq << 32) | (x << 16) | y)
    color = [rnd.getrandbits(32) for _ in range(4)]
    kill = 0
    for k in range(16):
        if rnd.random() < kill_rate:
            kill |= 1 << k
    return color, kill


# STIMULUS

class Quad:
    def __init__(self, tile, draw, hdr, qx, qy, cov, z, color, smooth):
        self.tile, self.draw, self.hdr = tile, draw, hdr
        self.qx, self.qy, self.cov, self.z, self.color, self.smooth = qx, qy, cov, z, color, smooth

    def attr(self):
        return random.Random((self.hdr << 8) | (self.qx << 4) | self.qy).getrandbits(1024)

    def pack(self):
        quad = QUAD.pack(smooth=join(self.smooth, 8), cov=self.cov, qx=self.qx, qy=self.qy)
        frag = FRAG.pack(attr=self.attr(), color=join(self.color, 32),
                         z=join(self.z, 24), quad=quad)
        return FRAG_TOK.pack(kind=TOK_QUAD, tile=self.tile, draw=self.draw, hdr=self.hdr,
                             frag=frag)


def token(kind, tile, draw=0):
    return FRAG_TOK.pack(kind=kind, tile=tile, draw=draw)


def make_stream(rnd, draws, tiles=2, prims=12, quads=(1, 8), span=3, zlevels=8,
                cov_full=0.5, smooth_rate=0.2):
    """Tiles of primitives whose quads fall on a few shared addresses."""
    stream = []
    seq = 0
    for t in range(tiles):
        tx, ty = rnd.randrange(8), rnd.randrange(8)
        tile = pack_tile(tx, ty, t % 2)
        stream.append(token(TOK_TILE_BEGIN, tile))
        last_draw = None
        for _ in range(prims):
            draw = rnd.choice(draws)
            if draw != last_draw:
                stream.append(token(TOK_DRAW, tile, draw))
                last_draw = draw
            kind = 2 if rnd.random() < smooth_rate else 0
            hdr = pack_hdr(kind=kind, front=rnd.getrandbits(1), draw_idx=rnd.getrandbits(8),
                           seq=seq)
            seq = (seq + 1) & 0xFFFF
            for _ in range(rnd.randint(*quads)):
                cov = 0xFFFF if rnd.random() < cov_full else rnd.getrandbits(16)
                if not draw_get(draw, "msaa4"):
                    cov = sum(0xF << 4 * p for p in range(4) if (cov >> 4 * p) & 1)
                z = [rnd.randrange(zlevels) * ((1 << 24) - 1) // (zlevels - 1) for _ in range(16)]
                stream.append(Quad(tile, draw, hdr, rnd.randrange(span), rnd.randrange(span),
                                   cov, z, [rnd.getrandbits(32) for _ in range(4)],
                                   [rnd.getrandbits(8) for _ in range(4)]))
        stream.append(token(TOK_TILE_END, tile))
    return stream


# ENVIRONMENT

class Env:
    def __init__(self, dut, seed, shade_lat=(16, 16), ret_rate=1.0, sh_ready=1.0, tb_ready=1.0,
                 te_ready=1.0, in_rate=1.0, kill_rate=0.2):
        self.dut = dut
        self.rnd = random.Random(seed)
        self.shade_lat, self.ret_rate, self.sh_ready = shade_lat, ret_rate, sh_ready
        self.tb_ready, self.te_ready, self.in_rate = tb_ready, te_ready, in_rate
        self.kill_rate = kill_rate
        self.hold_returns = False
        self.cycle = 0
        init = random.Random(seed + 1)
        self.mem = {}
        for plane in ("z", "c"):
            self.mem[plane] = {(h, x, y): [init.getrandbits(32) for _ in range(16)]
                               for h in range(2) for x in range(16) for y in range(16)}
        self.initial = {p: {a: list(v) for a, v in m.items()} for p, m in self.mem.items()}
        self.rd_pipe = {"z": deque([None, None]), "c": deque([None, None])}
        self.sh_queue = deque()
        self.sh_sent = []
        self.tile_ends = []
        self.tb_reads_after_abort = 0
        self.abort = False
        self.accepted = 0
        self.first_accept = None
        self.last_tile_end = None

    async def start(self, clock=True):
        if clock:
            cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        else:
            await FallingEdge(self.dut.clk_i)
        d = self.dut
        d.rst_ni.value = 0
        d.abort_i.value = 0
        d.tok_valid_i.value = 0
        d.tok_i.value = 0
        d.sh_out_ready_i.value = 0
        d.sh_ret_valid_i.value = 0
        d.sh_ret_i.value = 0
        d.zb_rd_rsp_i.value = 0
        d.cb_rd_rsp_i.value = 0
        d.zb_wr_ready_i.value = 0
        d.cb_wr_ready_i.value = 0
        d.tile_end_ready_i.value = 0
        await ClockCycles(d.clk_i, 3)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        await ClockCycles(d.clk_i, 2)

    def chance(self, p):
        return p >= 1.0 or self.rnd.random() < p

    async def run(self, stream, limit=20000, abort_at=None):
        d = self.dut
        pending = deque(stream)
        tok = None
        sh_ret = None
        idle_run = 0
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            if abort_at is not None and self.accepted >= abort_at:
                self.abort = True
            d.abort_i.value = int(self.abort)
            # input tokens
            if tok is None and pending and self.chance(self.in_rate):
                item = pending.popleft()
                tok = item.pack() if isinstance(item, Quad) else item
            d.tok_valid_i.value = int(tok is not None)
            d.tok_i.value = tok if tok is not None else 0
            # shading stage
            d.sh_out_ready_i.value = int(self.chance(self.sh_ready))
            if sh_ret is None and self.sh_queue and self.sh_queue[0][0] <= self.cycle \
                    and not self.hold_returns and self.chance(self.ret_rate):
                sh_ret = self.sh_queue.popleft()[1]
            d.sh_ret_valid_i.value = int(sh_ret is not None)
            d.sh_ret_i.value = sh_ret if sh_ret is not None else 0
            # tile buffer
            rd_ready = {}
            for plane, port in (("z", "zb"), ("c", "cb")):
                rd_ready[plane] = self.chance(self.tb_ready)
                data = self.rd_pipe[plane][0]
                getattr(d, f"{port}_rd_rsp_i").value = TB_RD_RSP.pack(
                    ready=int(rd_ready[plane]), data=data if data is not None else 0,
                    data_valid=int(data is not None))
                getattr(d, f"{port}_wr_ready_i").value = int(self.chance(self.tb_ready))
            d.tile_end_ready_i.value = int(self.chance(self.te_ready))

            await ReadOnly()
            if tok is not None and d.tok_ready_o.value:
                if self.first_accept is None:
                    self.first_accept = self.cycle
                tok = None
                self.accepted += 1
            if d.sh_out_valid_o.value and d.sh_out_ready_i.value:
                out = SH_OUT.unpack(int(d.sh_out_o.value))
                color, kill = shade(out["seq"], out["x"], out["y"], self.kill_rate)
                self.sh_sent.append(out)
                lat = self.rnd.randint(*self.shade_lat)
                self.sh_queue.append((self.cycle + lat, SH_RET.pack(kill=kill,
                                                                    color=join(color, 32))))
            if sh_ret is not None and d.sh_ret_ready_o.value:
                sh_ret = None
            for plane, port in (("z", "zb"), ("c", "cb")):
                self.rd_pipe[plane].popleft()
                raw = getattr(d, f"{port}_rd_req_o").value
                snap = None
                if str(raw[0]) == "1" and rd_ready[plane]:
                    req = TB_RD_REQ.unpack(int(raw))
                    a = QADDR.unpack(req["addr"])
                    snap = join(self.mem[plane][(a["half"], a["qx"], a["qy"])], 32)
                    if self.abort:
                        self.tb_reads_after_abort += 1
                self.rd_pipe[plane].append(snap)
                raw = getattr(d, f"{port}_wr_req_o").value
                if str(raw[0]) == "1" and getattr(d, f"{port}_wr_ready_i").value:
                    wr = TB_WR_REQ.unpack(int(raw))
                    a = QADDR.unpack(wr["addr"])
                    samples = self.mem[plane][(a["half"], a["qx"], a["qy"])]
                    for k in range(16):
                        for b in range(4):
                            if (wr["be"] >> (4 * k + b)) & 1:
                                byte = (wr["data"] >> (32 * k + 8 * b)) & 0xFF
                                samples[k] = (samples[k] & ~(0xFF << 8 * b)) | (byte << 8 * b)
            if d.tile_end_valid_o.value and d.tile_end_ready_i.value:
                self.tile_ends.append(int(d.tile_end_o.value))
                self.last_tile_end = self.cycle
            busy = (tok is not None or pending or self.sh_queue or sh_ret is not None
                    or not d.depth_idle_o.value or not d.color_idle_o.value)
            idle_run = 0 if busy else idle_run + 1
            if idle_run > 4:
                return
            assert self.cycle < limit, "no progress: stream did not drain"


def expected(env, stream):
    """Reference planes, tile ends and shaded quads for the stream, in order."""
    be = ref.Backend({a: list(v) for a, v in env.initial["z"].items()},
                     {a: list(v) for a, v in env.initial["c"].items()})
    tile_ends = []
    sh_out = []
    for item in stream:
        if isinstance(item, Quad):
            if item.cov == 0:
                continue
            t = TILE.unpack(item.tile)
            addr = (t["half"], item.qx, item.qy)
            src, kill = item.color, 0
            ext = draw_get(item.draw, "shade_ext")
            if ext:
                x = 32 * t["tx"] + 2 * item.qx
                y = 32 * t["ty"] + 2 * item.qy
                src, kill = shade(field(item.hdr, 21, 16), x, y, env.kill_rate)
            passed, _ = be.quad(item.draw, item.hdr & 3, addr, item.cov, item.z, src, kill,
                                item.smooth)
            # early draws go to shading with the coverage left by the test
            sent = item.cov if draw_get(item.draw, "late_z") else passed
            if ext and sent:
                sh_out.append(dict(attr=item.attr(), front=field(item.hdr, 2, 1),
                                   seq=field(item.hdr, 21, 16), draw_idx=field(item.hdr, 13, 8),
                                   cov=sent, y=y, x=x))
        elif FRAG_TOK.get(item, "kind") == TOK_TILE_END:
            tile_ends.append(FRAG_TOK.get(item, "tile"))
    return be, tile_ends, sh_out


def check(env, stream):
    be, tile_ends, sh_out = expected(env, stream)
    bad = 0
    for plane, want in (("z", be.depth), ("c", be.color)):
        for addr, samples in want.items():
            if env.mem[plane][addr] != samples:
                bad += 1
                if bad < 6:
                    got = [f"{v:08x}" for v in env.mem[plane][addr]]
                    exp = [f"{v:08x}" for v in samples]
                    env.dut._log.error(f"{plane} {addr}: got {got} want {exp}")
    assert bad == 0, f"{bad} quads differ"
    assert env.tile_ends == tile_ends, "tile ends differ"
    assert len(env.sh_sent) == len(sh_out), f"{len(env.sh_sent)} quads shaded, {len(sh_out)} expected"
    for n, (got, want) in enumerate(zip(env.sh_sent, sh_out)):
        assert got == want, f"sh_out quad {n}: seq {got['seq']} cov {got['cov']:04x}, " \
                            f"expected seq {want['seq']} cov {want['cov']:04x}"


def draw_set(rnd, count, **fixed):
    draws = []
    for _ in range(count):
        f = dict(msaa4=rnd.getrandbits(1), shade_ext=rnd.getrandbits(1),
                 late_z=rnd.getrandbits(1), depth_en=rnd.getrandbits(1),
                 depth_func=rnd.randrange(8), depth_write=rnd.getrandbits(1),
                 stencil_en=rnd.getrandbits(1), stencil_func=rnd.randrange(8),
                 stencil_sfail=rnd.randrange(8), stencil_zfail=rnd.randrange(8),
                 stencil_zpass=rnd.randrange(8), stencil_ref=rnd.getrandbits(8),
                 stencil_read_mask=rnd.choice([0xFF, rnd.getrandbits(8)]),
                 stencil_write_mask=rnd.choice([0xFF, rnd.getrandbits(8)]),
                 color_mask=rnd.choice([0xF, rnd.getrandbits(4)]),
                 blend_en=rnd.getrandbits(1), logic_en=int(rnd.random() < 0.2),
                 logic_op=rnd.randrange(16), blend_src_rgb=rnd.randrange(13),
                 blend_dst_rgb=rnd.randrange(13), blend_src_a=rnd.randrange(13),
                 blend_dst_a=rnd.randrange(13), blend_eq_rgb=rnd.randrange(5),
                 blend_eq_a=rnd.randrange(5), blend_const=rnd.getrandbits(32))
        f.update(fixed)
        draws.append(pack_draw(**f))
    return draws


async def run_case(dut, seed, stream, clock=True, **env_args):
    env = Env(dut, seed, **env_args)
    await env.start(clock)
    await env.run(stream)
    check(env, stream)
    return env


# TESTS

@cocotb.test()
async def test_compare_stencil(dut):
    """Every compare function and stencil operation, early and late, masks random."""
    rnd = random.Random(11)
    draws = []
    for func in range(8):
        for op in range(8):
            draws += draw_set(rnd, 1, depth_en=1, depth_func=func, stencil_en=1,
                              stencil_func=(func + op) % 8, stencil_sfail=op,
                              stencil_zfail=(op + 3) % 8, stencil_zpass=(op + 5) % 8,
                              blend_en=0, logic_en=0)
    stream = make_stream(rnd, draws, tiles=4, prims=40, span=2)
    await run_case(dut, 1, stream, shade_lat=(4, 30), tb_ready=0.8, sh_ready=0.8)


@cocotb.test()
async def test_blend_logic(dut):
    """Blend factors and equations, logic ops and channel masks on a read-modify-write."""
    rnd = random.Random(12)
    draws = []
    for code in range(13):
        draws += draw_set(rnd, 1, blend_en=1, blend_src_rgb=code, blend_dst_rgb=12 - code,
                          blend_src_a=code, blend_dst_a=(code + 5) % 13,
                          blend_eq_rgb=code % 5, blend_eq_a=(code + 2) % 5, logic_en=0)
    for op in range(16):
        draws += draw_set(rnd, 1, logic_en=1, logic_op=op)
    stream = make_stream(rnd, draws, tiles=4, prims=40, span=3, smooth_rate=0.3)
    await run_case(dut, 2, stream, shade_lat=(2, 20), tb_ready=0.7)


@cocotb.test()
async def test_order_backpressure(dut):
    """Bypass and shaded quads in order under random return latency, kill masks and stalls."""
    rnd = random.Random(13)
    draws = draw_set(rnd, 12)
    stream = make_stream(rnd, draws, tiles=6, prims=30, span=4)
    await run_case(dut, 3, stream, shade_lat=(1, 40), ret_rate=0.5, sh_ready=0.6,
                   tb_ready=0.6, te_ready=0.5, in_rate=0.8, kill_rate=0.3)


@cocotb.test()
async def test_late_early_shared(dut):
    """Late and early draws on shared quads give the same planes at two shading latencies."""
    rnd = random.Random(14)
    early = draw_set(rnd, 3, shade_ext=1, late_z=0, depth_en=1, stencil_en=1)
    late = draw_set(rnd, 3, shade_ext=1, late_z=1, depth_en=1, stencil_en=1)
    bypass = draw_set(rnd, 2, shade_ext=0, depth_en=1)
    stream = make_stream(rnd, early + late + bypass, tiles=3, prims=50, span=2, quads=(1, 4))
    fast = await run_case(dut, 4, stream, shade_lat=(1, 2), kill_rate=0.4)
    slow = await run_case(dut, 4, stream, clock=False, shade_lat=(30, 60), kill_rate=0.4)
    assert fast.mem == slow.mem


@cocotb.test()
async def test_full_tag_fifo(dut):
    """Returns held until every tag is taken, early and late mixed, then released."""
    rnd = random.Random(15)
    draws = draw_set(rnd, 8, shade_ext=1, depth_en=1)
    stream = make_stream(rnd, draws, tiles=2, prims=40, span=3, quads=(2, 6))
    env = Env(dut, 5)
    await env.start()
    env.hold_returns = True

    async def release():
        await ClockCycles(dut.clk_i, 400)
        env.hold_returns = False

    cocotb.start_soon(release())
    await env.run(stream)
    check(env, stream)


@cocotb.test()
async def test_abort(dut):
    """Abort with quads in flight: shaded quads come back, tiles end, no new reads."""
    rnd = random.Random(16)
    draws = draw_set(rnd, 8)
    stream = make_stream(rnd, draws, tiles=4, prims=30, span=3)
    env = Env(dut, 6, shade_lat=(5, 40), ret_rate=0.7)
    await env.start()
    await env.run(stream, abort_at=len(stream) // 3)
    ends = [FRAG_TOK.get(t, "tile") for t in stream
            if not isinstance(t, Quad) and FRAG_TOK.get(t, "kind") == TOK_TILE_END]
    assert env.tile_ends == ends
    assert env.tb_reads_after_abort <= 2 * 4
    assert not env.sh_queue


@cocotb.test()
async def test_rate(dut):
    """A dense stream of distinct quads runs at one quad a clock."""
    rnd = random.Random(17)
    draws = draw_set(rnd, 1, msaa4=1, shade_ext=1, late_z=0, depth_en=1, depth_func=7,
                     depth_write=1, stencil_en=0, blend_en=1, logic_en=0, color_mask=0xF)
    draws += draw_set(rnd, 1, msaa4=1, shade_ext=0, late_z=0, depth_en=1, depth_func=7,
                      depth_write=1, stencil_en=0, blend_en=1, logic_en=0, color_mask=0xF)
    draws += draw_set(rnd, 1, msaa4=1, shade_ext=1, late_z=1, depth_en=1, depth_func=7,
                      depth_write=1, stencil_en=1, blend_en=1, logic_en=0, color_mask=0xF)
    for draw in draws:
        tile = pack_tile(1, 1, 0)
        stream = [token(TOK_TILE_BEGIN, tile), token(TOK_DRAW, tile, draw)]
        hdr = pack_hdr(seq=7)
        for q in range(256):
            stream.append(Quad(tile, draw, hdr, q % 16, q // 16, 0xFFFF, [5] * 16,
                               [0x80402010] * 4, [255] * 4))
        stream.append(token(TOK_TILE_END, tile))
        env = await run_case(dut, 7, stream, clock=draw == draws[0], kill_rate=0.0)
        span = env.last_tile_end - env.first_accept
        dut._log.info(f"shade_ext={draw_get(draw, 'shade_ext')} late_z={draw_get(draw, 'late_z')}: "
                      f"256 quads in {span} cycles")
        assert span <= 256 + 40


@cocotb.test()
async def test_same_quad(dut):
    """Back-to-back accesses to one quad wait for the write before them and stay exact."""
    rnd = random.Random(18)
    draw = draw_set(rnd, 1, msaa4=1, shade_ext=0, late_z=0, depth_en=1, depth_func=7,
                    depth_write=1, stencil_en=1, stencil_func=7, stencil_zpass=6,
                    stencil_write_mask=0xFF, blend_en=1, logic_en=0, color_mask=0xF)[0]
    tile = pack_tile(2, 3, 1)
    stream = [token(TOK_TILE_BEGIN, tile), token(TOK_DRAW, tile, draw)]
    for q in range(64):
        hdr = pack_hdr(seq=q)
        stream.append(Quad(tile, draw, hdr, 5, 5, 0xFFFF, [rnd.getrandbits(24)] * 16,
                           [rnd.getrandbits(32)] * 4, [255] * 4))
    stream.append(token(TOK_TILE_END, tile))
    env = await run_case(dut, 8, stream, kill_rate=0.0)
    span = env.last_tile_end - env.first_accept
    dut._log.info(f"64 quads on one address in {span} cycles")
    assert span <= 64 + 40
    # writes held back by the tile buffer are still forwarded
    await run_case(dut, 9, stream, clock=False, kill_rate=0.0, tb_ready=0.3)
