import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import backend_ref as ref
from mdr_pack import (DEPTH_QUAD, DTOK, PRIM_INFO, QADDR, QUAD, SH_OUT, SH_RET, TB_RD_REQ,
                      TB_RD_RSP, TB_WR_REQ, TILE, TOK_DRAW, TOK_PRIM, TOK_QUAD, TOK_TILE_BEGIN,
                      TOK_TILE_END, draw_get, join, pack_draw, pack_tile)

SHADE_IN_FLIGHT = 64
REC_SMOOTH = 2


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

class Tok:
    def __init__(self, kind, data):
        self.kind, self.data = kind, data

    def pack(self):
        return DTOK.pack(kind=self.kind, data=self.data)


class Quad:
    """A quad as the rasterizer made it, before the depth unit."""

    def __init__(self, tile, draw, prim, qx, qy, cov, z, color, smooth):
        self.tile, self.draw, self.prim = tile, draw, prim
        self.qx, self.qy, self.cov, self.z, self.color, self.smooth = qx, qy, cov, z, color, smooth
        t = TILE.unpack(tile)
        self.addr = (t["half"], qx, qy)
        self.x, self.y = 32 * t["tx"] + 2 * qx, 32 * t["ty"] + 2 * qy
        self.ext = draw_get(draw, "shade_ext")
        self.late = int(draw_get(draw, "late_z") and cov != 0)
        # filled by the plan
        self.depth_cov = cov
        self.late_cov = 0
        self.kill = 0

    def attr(self):
        return random.Random((self.prim["seq"] << 16) | (self.x << 8) | self.y).getrandbits(1024)

    def pack(self, abort=False):
        """The depth unit's output. During an abort it clears coverage and marks nothing late."""
        cov = 0 if abort else self.depth_cov
        late = 0 if abort else self.late
        quad = QUAD.pack(smooth=join(self.smooth, 8), cov=cov, qx=self.qx, qy=self.qy)
        data = DEPTH_QUAD.pack(ext=self.ext, late=late, color=join(self.color, 32), quad=quad)
        return DTOK.pack(kind=TOK_QUAD, data=data)


def make_stream(rnd, draws, tiles=2, prims=12, quads=(1, 8), span=3, zlevels=8,
                cov_full=0.5, smooth_rate=0.2):
    """Tiles of primitives whose quads fall on a few shared addresses."""
    stream = []
    seq = 0
    for t in range(tiles):
        tx, ty = rnd.randrange(8), rnd.randrange(8)
        tile = pack_tile(tx, ty, t % 2)
        stream.append(Tok(TOK_TILE_BEGIN, tile))
        last_draw = None
        for _ in range(prims):
            draw = rnd.choice(draws)
            if draw != last_draw:
                stream.append(Tok(TOK_DRAW, draw))
                last_draw = draw
            prim = dict(rec_kind=REC_SMOOTH if rnd.random() < smooth_rate else 0,
                        front=rnd.getrandbits(1), draw_idx=rnd.getrandbits(8), seq=seq)
            stream.append(Tok(TOK_PRIM, PRIM_INFO.pack(**prim)))
            seq = (seq + 1) & 0xFFFF
            for _ in range(rnd.randint(*quads)):
                cov = 0xFFFF if rnd.random() < cov_full else rnd.getrandbits(16)
                if not draw_get(draw, "msaa4"):
                    cov = sum(0xF << 4 * p for p in range(4) if (cov >> 4 * p) & 1)
                z = [rnd.randrange(zlevels) * ((1 << 24) - 1) // (zlevels - 1) for _ in range(16)]
                stream.append(Quad(tile, draw, prim, rnd.randrange(span), rnd.randrange(span),
                                   cov, z, [rnd.getrandbits(32) for _ in range(4)],
                                   [rnd.getrandbits(8) for _ in range(4)]))
        stream.append(Tok(TOK_TILE_END, tile))
    return stream


class Plan:
    """Expected results of a stream, from the reference back end in stream order."""

    def __init__(self, stream, depth, color, kill_rate):
        self.be = ref.Backend({a: list(v) for a, v in depth.items()},
                              {a: list(v) for a, v in color.items()})
        self.tile_ends = []
        self.sh_out = []
        self.attrs = []
        for item in stream:
            if isinstance(item, Quad):
                self.quad(item, kill_rate)
            elif item.kind == TOK_TILE_END:
                self.tile_ends.append(item.data)

    def quad(self, q, kill_rate):
        if q.ext:
            self.attrs.append(q.attr())
        src, q.kill = q.color, 0
        if q.ext:
            src, q.kill = shade(q.prim["seq"], q.x, q.y, kill_rate)
        passed, _ = self.be.quad(q.draw, q.prim["rec_kind"], q.addr, q.cov, q.z, src, q.kill,
                                 q.smooth)
        # an early quad leaves the depth unit with the coverage left by its test
        if q.late:
            q.late_cov = passed
        else:
            q.depth_cov = passed
        if q.ext and q.depth_cov:
            self.sh_out.append(dict(attr=q.attr(), front=q.prim["front"], seq=q.prim["seq"],
                                    draw_idx=q.prim["draw_idx"], cov=q.depth_cov, y=q.y, x=q.x))


# ENVIRONMENT

class Env:
    def __init__(self, dut, seed, shade_lat=(16, 16), ret_rate=1.0, sh_ready=1.0, tb_ready=1.0,
                 te_ready=1.0, in_rate=1.0, kill_rate=0.2, attr_rate=1.0, late_ready=1.0,
                 late_lat=(5, 8), late_rate=1.0, wr_ready=None):
        self.dut = dut
        self.rnd = random.Random(seed)
        self.shade_lat, self.ret_rate, self.sh_ready = shade_lat, ret_rate, sh_ready
        self.tb_ready, self.te_ready, self.in_rate = tb_ready, te_ready, in_rate
        self.wr_ready = tb_ready if wr_ready is None else wr_ready
        self.kill_rate, self.attr_rate = kill_rate, attr_rate
        self.late_ready, self.late_lat, self.late_rate = late_ready, late_lat, late_rate
        self.hold_returns = False
        self.cycle = 0
        init = random.Random(seed + 1)
        self.mem = {}
        for plane in ("z", "c"):
            self.mem[plane] = {(h, x, y): [init.getrandbits(32) for _ in range(16)]
                               for h in range(2) for x in range(16) for y in range(16)}
        self.initial = {p: {a: list(v) for a, v in m.items()} for p, m in self.mem.items()}
        self.rd_pipe = deque([None, None])
        self.sh_queue = deque()
        self.sh_sent = []
        self.sh_outstanding = 0
        self.sh_most = 0
        self.late_fed = deque()
        self.late_queue = deque()
        self.late_requests = 0
        self.late_kill_bad = 0
        self.tile_ends = []
        self.tb_reads_after_abort = 0
        self.abort = False
        self.accepted = 0
        self.first_accept = None
        self.last_tile_end = None

    async def start(self, clock=True, settle=2):
        if clock:
            cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        else:
            await FallingEdge(self.dut.clk_i)
        d = self.dut
        d.rst_ni.value = 0
        d.abort_i.value = 0
        d.tok_valid_i.value = 0
        d.tok_i.value = 0
        d.attr_valid_i.value = 0
        d.attr_i.value = 0
        d.sh_out_ready_i.value = 0
        d.sh_ret_valid_i.value = 0
        d.sh_ret_i.value = 0
        d.late_ready_i.value = 0
        d.late_in_valid_i.value = 0
        d.late_in_cov_i.value = 0
        d.cb_rd_rsp_i.value = 0
        d.cb_wr_ready_i.value = 0
        d.tile_end_ready_i.value = 0
        await ClockCycles(d.clk_i, 3)
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        if settle:
            await ClockCycles(d.clk_i, settle)

    def chance(self, p):
        return p >= 1.0 or self.rnd.random() < p

    async def run(self, stream, plan, limit=20000, abort_at=None, stop_at=None):
        d = self.dut
        pending = deque(stream)
        attrs = deque(plan.attrs)
        tok = None
        tok_item = None
        sh_ret = None
        late_rsp = None
        attr_offer = False
        idle_run = 0
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            if stop_at is not None and self.cycle >= stop_at:
                return
            if abort_at is not None and self.accepted >= abort_at:
                self.abort = True
            d.abort_i.value = int(self.abort)
            # depth unit output
            if tok is None and pending and self.chance(self.in_rate):
                tok_item = pending.popleft()
                tok = tok_item.pack(self.abort) if isinstance(tok_item, Quad) else tok_item.pack()
            d.tok_valid_i.value = int(tok is not None)
            d.tok_i.value = tok if tok is not None else 0
            # attribute stream, ahead of its quads or behind them; an offer stays until taken
            attr_offer = bool(attrs) and (attr_offer or self.chance(self.attr_rate))
            d.attr_valid_i.value = int(attr_offer)
            d.attr_i.value = attrs[0] if attr_offer else 0
            # shading stage
            d.sh_out_ready_i.value = int(self.chance(self.sh_ready))
            if sh_ret is None and self.sh_queue and self.sh_queue[0][0] <= self.cycle \
                    and not self.hold_returns and self.chance(self.ret_rate):
                sh_ret = self.sh_queue.popleft()[1]
            d.sh_ret_valid_i.value = int(sh_ret is not None)
            d.sh_ret_i.value = sh_ret if sh_ret is not None else 0
            # late lane of the depth unit
            d.late_ready_i.value = int(self.chance(self.late_ready))
            if late_rsp is None and self.late_queue and self.late_queue[0][0] <= self.cycle \
                    and self.chance(self.late_rate):
                late_rsp = self.late_queue.popleft()[1]
            d.late_in_valid_i.value = int(late_rsp is not None)
            d.late_in_cov_i.value = late_rsp if late_rsp is not None else 0
            # tile buffer
            rd_ready = self.chance(self.tb_ready)
            data = self.rd_pipe[0]
            d.cb_rd_rsp_i.value = TB_RD_RSP.pack(ready=int(rd_ready),
                                                 data=data if data is not None else 0,
                                                 data_valid=int(data is not None))
            d.cb_wr_ready_i.value = int(self.chance(self.wr_ready))
            d.tile_end_ready_i.value = int(self.chance(self.te_ready))

            await ReadOnly()
            if tok is not None and d.tok_ready_o.value:
                if self.first_accept is None:
                    self.first_accept = self.cycle
                if isinstance(tok_item, Quad) and DEPTH_QUAD.get(DTOK.get(tok, "data"), "late"):
                    self.late_fed.append(tok_item)
                tok = None
                self.accepted += 1
            if attr_offer and d.attr_ready_o.value:
                attrs.popleft()
                attr_offer = False
            if d.sh_out_valid_o.value and d.sh_out_ready_i.value:
                out = SH_OUT.unpack(int(d.sh_out_o.value))
                color, kill = shade(out["seq"], out["x"], out["y"], self.kill_rate)
                self.sh_sent.append(out)
                self.sh_outstanding += 1
                self.sh_most = max(self.sh_most, self.sh_outstanding)
                lat = self.rnd.randint(*self.shade_lat)
                self.sh_queue.append((self.cycle + lat, SH_RET.pack(kill=kill,
                                                                    color=join(color, 32))))
            if sh_ret is not None and d.sh_ret_ready_o.value:
                sh_ret = None
                self.sh_outstanding -= 1
            if d.late_valid_o.value and d.late_ready_i.value:
                assert self.late_fed, "late request without a late quad"
                q = self.late_fed.popleft()
                kill = int(d.late_kill_o.value)
                if not self.abort and kill != q.kill:
                    self.late_kill_bad += 1
                    d._log.error(f"late kill {kill:04x}, expected {q.kill:04x} at {q.addr}")
                self.late_requests += 1
                lat = self.rnd.randint(*self.late_lat)
                self.late_queue.append((self.cycle + lat, 0 if self.abort else q.late_cov))
            if late_rsp is not None and d.late_in_ready_o.value:
                late_rsp = None
            self.rd_pipe.popleft()
            raw = d.cb_rd_req_o.value
            snap = None
            if str(raw[0]) == "1" and rd_ready:
                req = TB_RD_REQ.unpack(int(raw))
                a = QADDR.unpack(req["addr"])
                snap = join(self.mem["c"][(a["half"], a["qx"], a["qy"])], 32)
                if self.abort:
                    self.tb_reads_after_abort += 1
            self.rd_pipe.append(snap)
            raw = d.cb_wr_req_o.value
            if str(raw[0]) == "1" and d.cb_wr_ready_i.value:
                wr = TB_WR_REQ.unpack(int(raw))
                a = QADDR.unpack(wr["addr"])
                samples = self.mem["c"][(a["half"], a["qx"], a["qy"])]
                for k in range(16):
                    for b in range(4):
                        if (wr["be"] >> (4 * k + b)) & 1:
                            byte = (wr["data"] >> (32 * k + 8 * b)) & 0xFF
                            samples[k] = (samples[k] & ~(0xFF << 8 * b)) | (byte << 8 * b)
            if d.tile_end_valid_o.value and d.tile_end_ready_i.value:
                self.tile_ends.append(int(d.tile_end_o.value))
                self.last_tile_end = self.cycle
            busy = (tok is not None or pending or self.sh_queue or sh_ret is not None
                    or self.late_queue or late_rsp is not None or not d.idle_o.value)
            idle_run = 0 if busy else idle_run + 1
            if idle_run > 4:
                self.attrs_left = len(attrs)
                return
            assert self.cycle < limit, "no progress: stream did not drain"


def check(env, plan):
    bad = 0
    for addr, samples in plan.be.color.items():
        if env.mem["c"][addr] != samples:
            bad += 1
            if bad < 6:
                got = [f"{v:08x}" for v in env.mem["c"][addr]]
                exp = [f"{v:08x}" for v in samples]
                env.dut._log.error(f"color {addr}: got {got} want {exp}")
    assert bad == 0, f"{bad} quads differ"
    assert env.tile_ends == plan.tile_ends, "tile ends differ"
    assert len(env.sh_sent) == len(plan.sh_out), \
        f"{len(env.sh_sent)} quads shaded, {len(plan.sh_out)} expected"
    for n, (got, want) in enumerate(zip(env.sh_sent, plan.sh_out)):
        assert got == want, f"sh_out quad {n}: seq {got['seq']} cov {got['cov']:04x}, " \
                            f"expected seq {want['seq']} cov {want['cov']:04x}"
    assert env.late_kill_bad == 0, f"{env.late_kill_bad} late requests with a wrong kill mask"
    assert not env.late_fed, f"{len(env.late_fed)} late quads without a late request"
    assert env.attrs_left == 0, f"{env.attrs_left} attribute entries not taken"
    assert env.sh_most <= SHADE_IN_FLIGHT, f"{env.sh_most} quads at shading"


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


async def run_case(dut, seed, stream, clock=True, settle=2, **env_args):
    env = Env(dut, seed, **env_args)
    plan = Plan(stream, env.initial["z"], env.initial["c"], env.kill_rate)
    await env.start(clock, settle)
    await env.run(stream, plan)
    check(env, plan)
    return env


# TESTS

@cocotb.test()
async def test_compare_stencil(dut):
    """Coverage left by every compare function and stencil operation, early and late."""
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
                   tb_ready=0.6, te_ready=0.5, in_rate=0.8, kill_rate=0.3, attr_rate=0.7,
                   late_ready=0.6, late_lat=(2, 20), late_rate=0.7)


@cocotb.test()
async def test_late_early_shared(dut):
    """Late and early draws on shared quads give the same plane at two shading latencies."""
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
    plan = Plan(stream, env.initial["z"], env.initial["c"], env.kill_rate)
    await env.start()
    env.hold_returns = True

    async def release():
        await ClockCycles(dut.clk_i, 400)
        env.hold_returns = False

    # The backlog output follows the count of the cycle before: more than half the entries
    backlog_wrong = []
    backlog_seen = set()

    async def watch():
        count_before = 0
        while True:
            await ReadOnly()
            count = int(dut.u_color.u_dispatch.count.value)
            backlog = int(dut.backlog_o.value)
            env.tags_most = max(env.tags_most, count)
            if backlog != int(count_before > SHADE_IN_FLIGHT // 2):
                backlog_wrong.append((env.cycle, count_before, backlog))
            backlog_seen.add(backlog)
            count_before = count
            await FallingEdge(dut.clk_i)

    env.tags_most = 0
    cocotb.start_soon(release())
    cocotb.start_soon(watch())
    await env.run(stream, plan)
    check(env, plan)
    assert env.tags_most == SHADE_IN_FLIGHT, f"at most {env.tags_most} entries held"
    assert not backlog_wrong, f"backlog (cycle, count the cycle before, backlog) {backlog_wrong[:4]}"
    assert backlog_seen == {0, 1}, f"backlog only ever {backlog_seen}"


@cocotb.test()
async def test_abort(dut):
    """Abort with quads in flight: shaded quads come back, late quads get their request, tiles end."""
    rnd = random.Random(16)
    draws = draw_set(rnd, 8)
    stream = make_stream(rnd, draws, tiles=4, prims=30, span=3)
    env = Env(dut, 6, shade_lat=(5, 40), ret_rate=0.7, late_lat=(3, 12))
    plan = Plan(stream, env.initial["z"], env.initial["c"], env.kill_rate)
    await env.start()
    await env.run(stream, plan, abort_at=len(stream) // 3)
    ends = [t.data for t in stream if isinstance(t, Tok) and t.kind == TOK_TILE_END]
    assert env.tile_ends == ends
    assert env.tb_reads_after_abort == 0
    assert not env.sh_queue and env.sh_outstanding == 0
    assert not env.late_fed and not env.late_queue
    assert env.attrs_left == 0
    assert env.late_requests > 0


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
        prim = dict(rec_kind=0, front=1, draw_idx=3, seq=7)
        stream = [Tok(TOK_TILE_BEGIN, tile), Tok(TOK_DRAW, draw),
                  Tok(TOK_PRIM, PRIM_INFO.pack(**prim))]
        for q in range(256):
            stream.append(Quad(tile, draw, prim, q % 16, q // 16, 0xFFFF, [5] * 16,
                               [0x80402010] * 4, [255] * 4))
        stream.append(Tok(TOK_TILE_END, tile))
        env = await run_case(dut, 7, stream, clock=draw == draws[0], kill_rate=0.0,
                             late_lat=(6, 6))
        span = env.last_tile_end - env.first_accept
        dut._log.info(f"shade_ext={draw_get(draw, 'shade_ext')} late_z={draw_get(draw, 'late_z')}: "
                      f"256 quads in {span} cycles")
        assert span <= 256 + 40


@cocotb.test()
async def test_queue_drain_gaps(dut):
    """Bypass quads with a primitive between every eight queue up behind a shaded quad that comes
    back late. From its return on, the in-order queue offers an item every clock until it runs
    low, also while it takes new items."""
    rnd = random.Random(24)
    fixed = dict(msaa4=1, late_z=0, depth_en=0, stencil_en=0, blend_en=0, logic_en=0,
                 color_mask=0xF)
    shaded = draw_set(rnd, 1, shade_ext=1, **fixed)[0]
    bypass = draw_set(rnd, 1, shade_ext=0, **fixed)[0]
    tile = pack_tile(1, 1, 0)
    first = dict(rec_kind=0, front=1, draw_idx=0, seq=0)
    stream = [Tok(TOK_TILE_BEGIN, tile), Tok(TOK_DRAW, shaded),
              Tok(TOK_PRIM, PRIM_INFO.pack(**first)),
              Quad(tile, shaded, first, 0, 0, 0xFFFF, [5] * 16, [0x80402010] * 4, [255] * 4),
              Tok(TOK_DRAW, bypass)]
    for p in range(28):
        prim = dict(rec_kind=0, front=1, draw_idx=1, seq=p + 1)
        stream.append(Tok(TOK_PRIM, PRIM_INFO.pack(**prim)))
        for k in range(8):
            q = 8 * p + k + 1
            stream.append(Quad(tile, bypass, prim, q % 16, q // 16 % 16, 0xFFFF, [5] * 16,
                               [rnd.getrandbits(32)] * 4, [255] * 4))
    stream.append(Tok(TOK_TILE_END, tile))
    env = Env(dut, 24, shade_lat=(48, 48), kill_rate=0.0)
    plan = Plan(stream, env.initial["z"], env.initial["c"], env.kill_rate)
    await env.start()
    gaps = []

    async def watch():
        while True:
            await ReadOnly()
            if env.sh_outstanding == 0 and int(dut.u_color.u_dispatch.count.value) > 4 \
                    and not dut.u_color.queue_valid.value:
                gaps.append(env.cycle)
            await FallingEdge(dut.clk_i)

    cocotb.start_soon(watch())
    await env.run(stream, plan)
    check(env, plan)
    dut._log.info(f"{len(stream)} items, the in-order queue held back its head in {len(gaps)} cycles")
    assert not gaps, f"the in-order queue held back its head in cycles {gaps[:8]}"


@cocotb.test()
async def test_same_quad(dut):
    """Back-to-back blends of one quad merge the writes before them and stay exact."""
    rnd = random.Random(18)
    draw = draw_set(rnd, 1, msaa4=1, shade_ext=0, late_z=0, depth_en=1, depth_func=7,
                    depth_write=1, stencil_en=1, stencil_func=7, stencil_zpass=6,
                    stencil_write_mask=0xFF, blend_en=1, logic_en=0, color_mask=0xF,
                    blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1, blend_dst_a=9,
                    blend_eq_rgb=0, blend_eq_a=0)[0]
    tile = pack_tile(2, 3, 1)
    prim = dict(rec_kind=0, front=1, draw_idx=0, seq=4)
    stream = [Tok(TOK_TILE_BEGIN, tile), Tok(TOK_DRAW, draw), Tok(TOK_PRIM, PRIM_INFO.pack(**prim))]
    for _ in range(64):
        stream.append(Quad(tile, draw, prim, 5, 5, 0xFFFF, [rnd.getrandbits(24)] * 16,
                           [rnd.getrandbits(32)] * 4, [255] * 4))
    stream.append(Tok(TOK_TILE_END, tile))
    env = await run_case(dut, 8, stream, kill_rate=0.0)
    span = env.last_tile_end - env.first_accept
    dut._log.info(f"64 quads on one address in {span} cycles")
    assert span <= 64 + 40
    # writes held back by the tile buffer are still merged
    await run_case(dut, 9, stream, clock=False, kill_rate=0.0, tb_ready=0.3)


@cocotb.test()
async def test_history_depth(dut):
    """Single-sample xor writes cycling over four samples of one quad while writes are held back."""
    rnd = random.Random(23)
    draw = draw_set(rnd, 1, msaa4=1, shade_ext=0, late_z=0, depth_en=0, stencil_en=0,
                    blend_en=0, logic_en=1, logic_op=6, color_mask=0xF)[0]
    tile = pack_tile(0, 0, 0)
    prim = dict(rec_kind=0, front=1, draw_idx=0, seq=1)
    stream = [Tok(TOK_TILE_BEGIN, tile), Tok(TOK_DRAW, draw), Tok(TOK_PRIM, PRIM_INFO.pack(**prim))]
    for q in range(200):
        stream.append(Quad(tile, draw, prim, 2, 3, 1 << (q % 4), [0] * 16,
                           [rnd.getrandbits(32)] * 4, [255] * 4))
    stream.append(Tok(TOK_TILE_END, tile))
    for seed, wr_ready in ((15, 0.1), (16, 0.3), (17, 0.6)):
        await run_case(dut, seed, stream, clock=seed == 15, kill_rate=0.0, wr_ready=wr_ready)


@cocotb.test()
async def test_same_quad_mixed(dut):
    """Alternating shaded, late and bypass blends of two quads, with the tile buffer stalling."""
    rnd = random.Random(19)
    draws = draw_set(rnd, 6, msaa4=1, depth_en=0, stencil_en=0, blend_en=1, logic_en=0,
                     color_mask=0xF)
    stream = make_stream(rnd, draws, tiles=2, prims=60, span=1, quads=(1, 3), smooth_rate=0.3)
    await run_case(dut, 10, stream, shade_lat=(1, 6), tb_ready=0.5, kill_rate=0.3,
                   late_lat=(1, 4))


@cocotb.test()
async def test_attr_lag(dut):
    """Attributes that come late and in bursts delay only sh_out, and each is taken once."""
    rnd = random.Random(20)
    draws = draw_set(rnd, 6, shade_ext=1) + draw_set(rnd, 2, shade_ext=0)
    stream = make_stream(rnd, draws, tiles=3, prims=30, span=4)
    await run_case(dut, 11, stream, attr_rate=0.2, shade_lat=(4, 20))


@cocotb.test()
async def test_late_backpressure(dut):
    """Late requests held back and slow late responses fill the order queue without a loss."""
    rnd = random.Random(21)
    draws = draw_set(rnd, 6, late_z=1, depth_en=1) + draw_set(rnd, 2, late_z=0)
    stream = make_stream(rnd, draws, tiles=3, prims=40, span=3)
    await run_case(dut, 12, stream, late_ready=0.2, late_lat=(10, 60), late_rate=0.5,
                   shade_lat=(1, 10))


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic, then a new stream offered in the first cycle after reset."""
    rnd = random.Random(22)
    draws = draw_set(rnd, 8)
    first = make_stream(rnd, draws, tiles=3, prims=30, span=3)
    second = make_stream(rnd, draws, tiles=2, prims=20, span=3)
    env = Env(dut, 13, shade_lat=(5, 30))
    plan = Plan(first, env.initial["z"], env.initial["c"], env.kill_rate)
    await env.start()
    await env.run(first, plan, stop_at=300)
    assert env.accepted > 0 and not dut.idle_o.value, "reset did not land in traffic"
    await run_case(dut, 14, second, clock=False, settle=0, shade_lat=(5, 30))
