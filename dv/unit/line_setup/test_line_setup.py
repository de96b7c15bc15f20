"""Line setup records against the Python model of the specification."""

import os
import random
import struct
import sys
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "prim_asm"))

from line_model import LineSetupModel, f32, persp_shift, signed, snap  # noqa: E402
from mdr_types import EDGE, HDR, LINE_GEOM, PRIM, SETUP_REC, VERTEX, Z_PLANE, pack_state, pack_vertex  # noqa: E402

WIDTH, HEIGHT = 640, 480
MAX_BEATS = 14
HANDSHAKE_LIMIT = 5000  # cycles a primitive may wait for ready
FLUSH = 2.0**-126        # results below the normal range are flushed to zero


def fbits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def random_vertex(rng, far=False):
    if far and rng.randrange(2):
        x = rng.choice([-1, 1]) * rng.randrange(16384 * 256 + 1, 16384 * 256 + 5000)
    else:
        x = rng.randrange(-60 * 256, (WIDTH + 60) * 256)
    y = rng.randrange(-60 * 256, (HEIGHT + 60) * 256)
    if rng.randrange(8) == 0:
        x = rng.randrange(-16384 * 256, 16384 * 256 + 1)
    attrs = [fbits(rng.choice([0.0, 1.0, 0.5, rng.uniform(-0.2, 1.2)])) for _ in range(8)]
    return {"x": x & 0xFFFFFFFF, "y": y & 0xFFFFFFFF, "z": rng.randrange(1 << 24),
            "edge_flag": rng.randrange(2), "rhw": fbits(rng.uniform(0.1, 2.0)), "attr": attrs}


def model_vertex(v, attr_count):
    attrs = v["attr"][:attr_count] + [0] * (8 - attr_count)
    return {"x": v["x"], "y": v["y"], "z": v["z"], "edge_flag": v["edge_flag"], "rhw": v["rhw"],
            "attr": sum(a << (32 * k) for k, a in enumerate(attrs))}


def random_state(rng, kind):
    return {"fill": 2 if kind == 2 else rng.randrange(2), "cull": rng.randrange(3), "front_cw": rng.randrange(2),
            "shade_ext": rng.randrange(2), "line_mode": rng.randrange(3), "attr_count": rng.randrange(9),
            "line_width": rng.choice([0, 1, 2, 16, 24, 40, rng.randrange(0, 300)]),
            "point_size": rng.choice([0, 1, 16, 32, rng.randrange(0, 200)])}


def pack_prim(kind, verts, strip_cont, draw_idx, state):
    vword = 0
    for k, v in enumerate(verts + [None] * (3 - len(verts))):
        if v is not None:
            vword |= pack_vertex(v["x"], v["y"], v["z"], v["edge_flag"], v["rhw"], v["attr"]) << (VERTEX.width * k)
    return PRIM.pack(kind=kind, v=vword, strip_cont=strip_cont, draw_idx=draw_idx,
                     state=pack_state(**state), eop=0)


def make_stream(rng, count, kinds=(0, 1, 2), far_pct=5, strip_pct=40):
    prims = []
    prev = None
    for n in range(count):
        kind = rng.choice(kinds)
        state = random_state(rng, kind)
        # Vertices carry only the attributes of their draw
        far = rng.randrange(100) < far_pct
        verts = [random_vertex(rng, far) for _ in range(3)]
        strip_cont = 0
        if kind == 1 and prev is not None and rng.randrange(100) < strip_pct:
            verts[0] = prev["verts"][1]
            state = prev["state"]
            strip_cont = 1
        for v in verts:
            v["attr"] = v["attr"][:state["attr_count"]] + [0] * (8 - state["attr_count"])
        if kind == 1 and rng.randrange(20) == 0:
            verts[1] = dict(verts[0])
        used = {0: 1, 1: 2, 2: 3}[kind]
        prim = {"kind": kind, "verts": verts[:used], "strip_cont": strip_cont, "draw_idx": rng.randrange(256),
                "state": state}
        prims.append(prim)
        prev = prim if kind == 1 else None
    return prims


def decode_record(word):
    rec = SETUP_REC.unpack(word)
    beats = [(rec["beat"] >> (128 * k)) & ((1 << 128) - 1) for k in range(MAX_BEATS)]
    edges = [EDGE.unpack((rec["edges"] >> (EDGE.width * k)) & ((1 << EDGE.width) - 1)) for k in range(4)]
    return rec, beats, edges


def close(got, want):
    if want == 0.0:
        return got == 0.0
    return abs(got - want) <= 2.0**-14 * abs(want) + FLUSH


def check_token(n, word, exp):
    rec, beats, edges = decode_record(word)
    where = f"token {n}"
    assert rec["present"] == exp["present"], f"{where} present {rec['present']} != {exp['present']}"
    assert rec["prim_last"] == exp["prim_last"], f"{where} prim_last"
    assert rec["eop"] == 0, f"{where} eop"
    if not exp["present"]:
        return
    hdr = HDR.unpack(beats[0])
    for key in ("kind", "color_flat", "nplanes", "len", "draw_idx"):
        assert hdr[key] == exp[key], f"{where} header {key}: {hdr[key]} != {exp[key]}"
    assert hdr["front"] == 1 and hdr["seq"] == 0, f"{where} front or seq"
    assert hdr["ranges"] == 0, f"{where} a line with ranges"
    assert hdr["persp_ref"] == exp["persp_ref"], f"{where} reference {hdr['persp_ref']} != {exp['persp_ref']}"
    box = [hdr["xmin"], hdr["xmax"], hdr["ymin"], hdr["ymax"]]
    assert box == exp["box"], f"{where} box {box} != {exp['box']}"
    assert hdr["aux"] & 0xFFFF == exp["s0"], f"{where} s0 {hdr['aux'] & 0xFFFF} != {exp['s0']}"
    if exp["smooth"]:
        mant, shift = (hdr["aux"] >> 16) & 0xFFFF, hdr["aux"] >> 32
        assert 2**15 <= mant < 2**16, f"{where} inverse length mantissa {mant:#x}"
        inv = mant * 2.0**-shift
        assert abs(inv * exp["length2"] ** 0.5 - 1) <= 2.0**-15, f"{where} inverse length {inv}"
    else:
        assert hdr["aux"] >> 16 == 0, f"{where} aux"
    geom = LINE_GEOM.unpack(beats[1])
    for key, value in exp["geom"].items():
        got = signed(geom[key], 20) if key in ("x0", "y0", "x1", "y1") else geom[key]
        assert got == value, f"{where} geometry {key}: {got} != {value}"
    z = Z_PLANE.unpack(beats[2])
    got_z = (z["z0"], signed(z["gx"], 40), signed(z["gy"], 40))
    assert got_z == exp["z"], f"{where} depth plane {got_z} != {exp['z']}"
    if exp["colors"] is not None:
        pair = beats[3] | (beats[4] << 128)
        for k, (c0, gx, gy) in enumerate(exp["colors"]):
            chan = (pair >> (64 * k)) & ((1 << 64) - 1)
            got_c = (chan & 0xFF, signed(chan >> 8, 28), signed(chan >> 36, 28))
            assert got_c == (c0, gx, gy), f"{where} color {k}: {got_c} != {(c0, gx, gy)}"
    elif exp["persp"] is None:
        assert all(b == 0 for b in beats[3:]), f"{where} beats after the depth plane"
    if exp["persp"] is not None:
        planes = sum(b << (128 * k) for k, b in enumerate(beats[3:]))
        for p, (q0, gx, gy) in enumerate(exp["persp"]):
            bits = (planes >> (96 * p)) & ((1 << 96) - 1)
            got = (f32(bits), f32(bits >> 32), f32(bits >> 64))
            assert bits & 0xFFFFFFFF == fbits(q0), f"{where} plane {p} v0 {got[0]} != {q0}"
            assert close(got[1], gx) and close(got[2], gy), f"{where} plane {p} gradient {got[1:]} != {(gx, gy)}"
        assert planes >> (96 * len(exp["persp"])) == 0, f"{where} bits after the planes"
    assert rec["edge_en"] == exp["edge_en"], f"{where} edge_en"
    for k, (a, b, c, incl) in enumerate(exp["edges"]):
        got = (signed(edges[k]["a"], 22), signed(edges[k]["b"], 22), signed(edges[k]["c"], 48), edges[k]["incl_zero"])
        assert got == (a, b, c, incl), f"{where} edge {k}: {got} != {(a, b, c, incl)}"


class Bench:
    def __init__(self, dut, seed, ready_pct=80, valid_pct=80):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ready_pct = ready_pct
        self.valid_pct = valid_pct
        self.tokens = []
        self.rejects = 0
        self.culls = 0
        self.accept_cycles = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        dut.abort_i.value = 0
        dut.prim_valid_i.value = 0
        dut.prim_i.value = 0
        dut.rec_ready_i.value = 0
        dut.target_w_i.value = WIDTH
        dut.target_h_i.value = HEIGHT
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        assert int(dut.prim_ready_o.value) == 0 and int(dut.rec_valid_o.value) == 0
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.collect())

    async def collect(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            ready = int(self.rng.randrange(100) < self.ready_pct)
            if ready and int(dut.rec_valid_o.value):
                self.tokens.append(int(dut.rec_o.value))
            self.rejects += int(dut.reject_o.value)
            self.culls += int(dut.cull_o.value)
            dut.rec_ready_i.value = ready

    async def drive(self, prims):
        dut = self.dut
        for prim in prims:
            word = pack_prim(prim["kind"], prim["verts"], prim["strip_cont"], prim["draw_idx"], prim["state"])
            while self.rng.randrange(100) >= self.valid_pct:
                await FallingEdge(dut.clk_i)
            dut.prim_i.value = word
            dut.prim_valid_i.value = 1
            for _ in range(HANDSHAKE_LIMIT):
                taken = int(dut.prim_ready_o.value)
                await RisingEdge(dut.clk_i)
                await FallingEdge(dut.clk_i)
                if taken:
                    self.accept_cycles.append(self.cycle)
                    break
            else:
                raise AssertionError(f"primitive not taken in {HANDSHAKE_LIMIT} cycles")
            dut.prim_valid_i.value = 0

    async def wait_idle(self):
        for _ in range(20000):
            await FallingEdge(self.dut.clk_i)
            if int(self.dut.idle_o.value):
                return
        raise AssertionError("line setup never went idle")


def expected_tokens(prims):
    model = LineSetupModel(WIDTH, HEIGHT)
    tokens = []
    for prim in prims:
        state = prim["state"]
        verts = [model_vertex(v, state["attr_count"]) for v in prim["verts"]]
        tokens += model.prim({"kind": prim["kind"], "v": verts, "strip_cont": prim["strip_cont"],
                              "draw_idx": prim["draw_idx"]}, state)
    return tokens, model


async def run_stream(dut, seed, prims, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    await bench.start()
    await bench.drive(prims)
    await bench.wait_idle()
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    exp, model = expected_tokens(prims)
    assert len(bench.tokens) == len(exp), f"{len(bench.tokens)} tokens, expected {len(exp)}"
    for n, (word, want) in enumerate(zip(bench.tokens, exp)):
        check_token(n, word, want)
    assert bench.rejects == model.rejects, f"rejects {bench.rejects} != {model.rejects}"
    assert bench.culls == model.culls, f"culls {bench.culls} != {model.culls}"
    return bench


@cocotb.test()
async def test_lines_points(dut):
    rng = random.Random(11)
    await run_stream(dut, 11, make_stream(rng, 300, kinds=(0, 1)))


@cocotb.test()
async def test_outline(dut):
    rng = random.Random(12)
    prims = make_stream(rng, 200, kinds=(2,), far_pct=3)
    await run_stream(dut, 12, prims)


@cocotb.test()
async def test_mixed_backpressure(dut):
    rng = random.Random(13)
    await run_stream(dut, 13, make_stream(rng, 300), ready_pct=40, valid_pct=60)


@cocotb.test()
async def test_line_rate(dut):
    rng = random.Random(14)
    prims = make_stream(rng, 120, kinds=(1,), far_pct=0, strip_pct=0)
    for prim in prims:
        prim["state"]["shade_ext"] = 0
    bench = await run_stream(dut, 14, prims, ready_pct=100, valid_pct=100)
    span = bench.accept_cycles[-1] - bench.accept_cycles[10]
    rate = span / (len(bench.accept_cycles) - 11)
    dut._log.info("lines: %.2f cycles per line", rate)
    assert rate <= 4.0, f"{rate:.2f} cycles per line"


@cocotb.test()
async def test_abort(dut):
    rng = random.Random(15)
    prims = make_stream(rng, 40)
    bench = Bench(dut, 15)
    await bench.start()
    task = cocotb.start_soon(bench.drive(prims))
    for _ in range(60):
        await FallingEdge(dut.clk_i)
    dut.abort_i.value = 1
    await task
    await bench.wait_idle()
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.abort_i.value = 0
    lasts = [SETUP_REC.get(t, "prim_last") for t in bench.tokens]
    assert sum(lasts) == len(prims), f"{sum(lasts)} primitives closed, {len(prims)} sent"


@cocotb.test()
async def test_line_rate_planes(dut):
    rng = random.Random(16)
    prims = make_stream(rng, 80, kinds=(1,), far_pct=0, strip_pct=0)
    for prim in prims:
        prim["state"]["shade_ext"] = 1
        prim["state"]["attr_count"] = 8
        for v in prim["verts"]:
            v["attr"] = [fbits(rng.uniform(-2.0, 2.0)) for _ in range(8)]
    bench = await run_stream(dut, 16, prims, ready_pct=100, valid_pct=100)
    span = bench.accept_cycles[-1] - bench.accept_cycles[10]
    rate = span / (len(bench.accept_cycles) - 11)
    dut._log.info("lines with nine planes: %.2f cycles per line", rate)
    assert rate <= 4.0, f"{rate:.2f} cycles per line"


def tag_reuse_stream(rng):
    # Points of one slot and lines of two turn the eight tags over fastest
    prims = make_stream(rng, 160, kinds=(0, 0, 1, 2), far_pct=0, strip_pct=20)
    for prim in prims:
        if prim["kind"] == 0 and rng.randrange(2):
            prim["state"]["shade_ext"] = 0
        for v in prim["verts"]:
            v["edge_flag"] = 1
    return prims


@cocotb.test()
async def test_tag_reuse(dut):
    # Idle cycles between primitives present first slots that are not valid
    rng = random.Random(17)
    await run_stream(dut, 17, tag_reuse_stream(rng), ready_pct=100, valid_pct=85)


@cocotb.test()
async def test_tag_reuse_backpressure(dut):
    # A slow binner side holds the front end on a tag whose record has not left
    rng = random.Random(18)
    await run_stream(dut, 18, tag_reuse_stream(rng), ready_pct=30, valid_pct=100)


# OUTLINE STIPPLE ACROSS TRIANGLES
OUTLINE_STATE = {"fill": 2, "cull": 1, "front_cw": 0, "shade_ext": 0, "line_mode": 0, "attr_count": 4,
                 "line_width": 0, "point_size": 0}
FRONT_A = ((4.5, 4.5), (20.5, 4.5), (4.5, 12.5))      # edges of 16, 16 and 8 pixels
FRONT_B = ((30.5, 4.5), (46.5, 4.5), (30.5, 12.5))
FRONT_C = ((50.5, 20.5), (60.5, 20.5), (50.5, 27.5))  # edges of 10, 10 and 7 pixels
BACK = ((4.5, 20.5), (4.5, 28.5), (20.5, 20.5))       # culled as a back face
FAR = ((4.5, 4.5), (20000.5, 4.5), (4.5, 12.5))       # outside the guard band


def outline_tri(corners, strip_cont, draw_idx=3, flags=(1, 1, 1)):
    verts = [{"x": int(x * 256) & 0xFFFFFFFF, "y": int(y * 256) & 0xFFFFFFFF, "z": 0x400000, "edge_flag": flag,
              "rhw": fbits(1.0), "attr": [fbits(1.0)] * 4 + [0] * 4} for (x, y), flag in zip(corners, flags)]
    return {"kind": 2, "verts": verts, "strip_cont": strip_cont, "draw_idx": draw_idx, "state": dict(OUTLINE_STATE)}


def strip_line(start, end, strip_cont, draw_idx=3):
    verts = [{"x": int(x * 256) & 0xFFFFFFFF, "y": int(y * 256) & 0xFFFFFFFF, "z": 0, "edge_flag": 0,
              "rhw": fbits(1.0), "attr": [fbits(1.0)] * 4 + [0] * 4} for x, y in (start, end)]
    return {"kind": 1, "verts": verts, "strip_cont": strip_cont, "draw_idx": draw_idx,
            "state": dict(OUTLINE_STATE)}


def present_s0(prims):
    tokens, _ = expected_tokens(prims)
    return [t["s0"] for t in tokens if t["present"]]


@cocotb.test()
async def test_outline_stipple_carry(dut):
    prims = [
        # Two triangles of one draw
        outline_tri(FRONT_A, 0),
        outline_tri(FRONT_B, 1),
        # Three, with a culled and a rejected one between
        outline_tri(FRONT_A, 0),
        outline_tri(BACK, 1),
        outline_tri(FRONT_B, 1),
        outline_tri(FAR, 1),
        outline_tri(FRONT_C, 1),
        # A strip leaves a count, then a draw on the same slot whose first triangles draw no edge
        strip_line((2.5, 40.5), (30.5, 40.5), 0),
        strip_line((30.5, 40.5), (50.5, 44.5), 1),
        outline_tri(BACK, 0),
        outline_tri(FRONT_A, 1, flags=(0, 0, 0)),
        outline_tri(FRONT_B, 1),
        # Edge flags of the first triangle leave out its second edge
        outline_tri(FRONT_A, 0, flags=(1, 0, 1)),
        outline_tri(FRONT_C, 1),
        # A new draw on the same slot starts again at 0
        outline_tri(FRONT_C, 0),
    ]
    want = [0, 16, 32, 40, 56, 72,
            0, 16, 32, 40, 56, 72, 80, 90, 100,
            0, 28,
            0, 16, 32,
            0, 16, 24, 34, 44,
            0, 10, 20]
    got = present_s0(prims)
    assert got == want, f"model stipple starts {got} != {want}"
    await run_stream(dut, 19, prims, ready_pct=70, valid_pct=90)


def outline_runs(rng, count):
    prims = make_stream(rng, count, kinds=(2,), far_pct=3)
    run = None
    for prim in prims:
        if run is None or rng.randrange(5) == 0:
            run = prim
            continue
        prim["strip_cont"] = 1
        prim["state"] = run["state"]
        prim["draw_idx"] = run["draw_idx"]
        for v in prim["verts"]:
            v["attr"] = v["attr"][:run["state"]["attr_count"]] + [0] * (8 - run["state"]["attr_count"])
    return prims


@cocotb.test()
async def test_outline_stipple_runs(dut):
    rng = random.Random(20)
    await run_stream(dut, 20, outline_runs(rng, 200), ready_pct=60, valid_pct=80)


# PERSPECTIVE REFERENCE
# Record lengths of the specification for 0 to 8 attributes
LEN_PLANES = [4, 5, 6, 6, 7, 8, 9, 9, 10]


def ref_prim(rng, kind, rhws, attr_count, line_mode):
    start = (rng.randrange(20, 300) * 256 + rng.randrange(256), rng.randrange(20, 200) * 256 + rng.randrange(256))
    ends = [start, (start[0] + rng.randrange(-90, 200) * 256 + 37, start[1] + rng.randrange(-10, 160) * 256 + 11),
            (start[0] + rng.randrange(-90, 90) * 256, start[1] + rng.randrange(100, 200) * 256)]
    verts = []
    for k in range(3):
        words = [fbits(rng.uniform(-50.0, 50.0)) for _ in range(attr_count)] + [0] * (8 - attr_count)
        verts.append({"x": ends[k][0] & 0xFFFFFFFF, "y": ends[k][1] & 0xFFFFFFFF, "z": rng.randrange(1 << 24),
                      "edge_flag": 1, "rhw": fbits(rhws[k]), "attr": words})
    state = {"fill": 2 if kind == 2 else 0, "cull": 0, "front_cw": 0, "shade_ext": 1, "line_mode": line_mode,
             "attr_count": attr_count, "line_width": rng.choice([2, 16, 40]), "point_size": 16}
    used = {0: 1, 1: 2, 2: 3}[kind]
    return {"kind": kind, "verts": verts[:used], "strip_cont": 0, "draw_idx": attr_count, "state": state}


def check_lengths(bench):
    for n, word in enumerate(bench.tokens):
        rec, beats, _ = decode_record(word)
        if not rec["present"]:
            continue
        hdr = HDR.unpack(beats[0])
        if hdr["nplanes"]:
            assert hdr["len"] == LEN_PLANES[hdr["nplanes"] - 1], f"token {n}: length {hdr['len']}"


@cocotb.test()
async def test_persp_reference(dut):
    """Aliased, wide and anti-aliased lines with the smaller rhw at either end, ties, 0 to 8 attributes."""
    rng = random.Random(31)
    prims = []
    wants = []
    count = 0
    for line_mode in range(3):
        for ratio in (2.0**-20, 2.0**-4, 0.999, 1.0, 1.5, 2.0**9):
            rhws = [1.25, 1.25 * ratio, 1.0]
            prims.append(ref_prim(rng, 1, rhws, count, line_mode))
            wants.append(int(ratio < 1.0))
            count = (count + 1) % 9
    exp, _ = expected_tokens(prims)
    assert [t.get("persp_ref") for t in exp] == wants, "model references"
    bench = await run_stream(dut, 31, prims, ready_pct=70, valid_pct=90)
    refs = [HDR.unpack(decode_record(t)[1][0])["persp_ref"] for t in bench.tokens]
    assert refs == wants, f"references {refs}"
    check_lengths(bench)


@cocotb.test()
async def test_persp_reference_outline_points(dut):
    """Outline edges take their own smaller end, points never move the reference."""
    rng = random.Random(32)
    prims = []
    for where in range(3):
        rhws = [1.0, 1.0, 1.0]
        rhws[where] = 2.0**-12
        prims.append(ref_prim(rng, 2, rhws, rng.randrange(1, 9), rng.randrange(3)))
    for rhws in ([2.0**-20, 1.0, 1.0], [1.0, 2.0**-20, 1.0]):
        prims.append(ref_prim(rng, 0, rhws, rng.randrange(0, 9), 0))
    bench = await run_stream(dut, 32, prims, ready_pct=60, valid_pct=80)
    check_lengths(bench)


@cocotb.test()
async def test_persp_reference_random(dut):
    """Random lines, points and outline triangles with rhw spread over 2^-24 to 2^8."""
    rng = random.Random(34)
    prims = make_stream(rng, 200, far_pct=2)
    for prim in prims:
        prim["state"]["shade_ext"] = int(rng.randrange(5) > 0)
        for v in prim["verts"]:
            v["rhw"] = fbits(rng.uniform(1.0, 2.0) * 2.0 ** rng.randint(-24, 8))
    bench = await run_stream(dut, 34, prims, ready_pct=50, valid_pct=80)
    check_lengths(bench)


# ABORT UNDER BACKPRESSURE
@cocotb.test()
async def test_abort_held_record(dut):
    """An abort that rises while a record waits on a stalled binner side leaves that record offered as it was."""
    rng = random.Random(35)
    prims = [ref_prim(rng, 1, [1.0, 1.0, 1.0], count, mode) for count, mode in ((0, 0), (4, 1), (8, 2), (2, 0))]
    exp, _ = expected_tokens(prims)
    assert all(t["present"] for t in exp), "a line of this test is dropped by the model"
    bench = Bench(dut, 35, ready_pct=0, valid_pct=100)
    await bench.start()
    await bench.drive(prims)
    for _ in range(HANDSHAKE_LIMIT):
        await FallingEdge(dut.clk_i)
        if int(dut.rec_valid_o.value):
            break
    else:
        raise AssertionError("no record offered")
    held = int(dut.rec_o.value)
    check_token(0, held, exp[0])

    # Abort with the binner side still stalled
    dut.abort_i.value = 1
    for cycle in range(4):
        await FallingEdge(dut.clk_i)
        assert int(dut.rec_valid_o.value) == 1, f"record withdrawn {cycle + 1} cycles into the abort"
        assert int(dut.rec_o.value) == held, f"record changed {cycle + 1} cycles into the abort"
    bench.ready_pct = 100
    await bench.wait_idle()
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    dut.abort_i.value = 0
    assert bench.tokens and bench.tokens[0] == held, "the held record was not the first taken"
    lasts = [SETUP_REC.get(t, "prim_last") for t in bench.tokens]
    assert sum(lasts) == len(prims), f"{sum(lasts)} primitives closed, {len(prims)} sent"


# PERSPECTIVE SCALE
# Lines with rhw near the bottom of the normal range: ends in subpixels, rhw, a pixel and its exact attribute 0
LOW_LINES = [((308, 699), (462, 145), (3.76158192e-37, 7.14700556e-37), (28, 10), 0.882249083),
             ((382, 455), (267, 414), (2.0**-126, 2.23343924e-38), (18, 26), 0.77992415)]
LOW_ATTRS = [[fbits(0.1), fbits(0.9)], [fbits(0.9), fbits(0.1)]]  # attributes 0 and 1 of each end


def persp_prim(kind, ends, rhws, attrs, line_mode=0, line_width=0, point_size=16):
    """External shading from subpixel positions, rhw words and the attribute words of each vertex."""
    verts = [{"x": (16 * x) & 0xFFFFFFFF, "y": (16 * y) & 0xFFFFFFFF, "z": 0x123456, "edge_flag": 1, "rhw": rhw,
              "attr": list(words) + [0] * (8 - len(words))} for (x, y), rhw, words in zip(ends, rhws, attrs)]
    state = {"fill": 2 if kind == 2 else 0, "cull": 0, "front_cw": 0, "shade_ext": 1, "line_mode": line_mode,
             "attr_count": len(attrs[0]), "line_width": line_width, "point_size": point_size}
    return {"kind": kind, "verts": verts, "strip_cont": 0, "draw_idx": 7, "state": state}


def low_lines(modes, widths):
    return [persp_prim(1, (p0, p1), [fbits(r) for r in rhws], LOW_ATTRS, mode, width)
            for p0, p1, rhws, _, _ in LOW_LINES for mode in modes for width in widths]


def plane_words(word):
    """Header and the (v0, gx, gy) words of each perspective plane of a record."""
    _, beats, _ = decode_record(word)
    hdr = HDR.unpack(beats[0])
    planes = sum(b << (128 * k) for k, b in enumerate(beats[3:]))
    return hdr, [tuple((planes >> (96 * p + 32 * w)) & 0xFFFFFFFF for w in range(3)) for p in range(hdr["nplanes"])]


def exact(bits):
    return Fraction(f32(bits))


def line_ends(prim):
    return [(snap(v["x"]), snap(v["y"])) for v in prim["verts"]]


def exact_value(prim, pixel, attr):
    """Perspective-correct attribute at a pixel centre, exact, from the ends of a line."""
    (x0, y0), (x1, y1) = line_ends(prim)
    va, vb = prim["verts"]
    dx, dy = x1 - x0, y1 - y0
    t = Fraction((16 * pixel[0] + 8 - x0) * dx + (16 * pixel[1] + 8 - y0) * dy, dx * dx + dy * dy)
    r0, r1 = exact(va["rhw"]), exact(vb["rhw"])
    q0, q1 = exact(va["attr"][attr]) * r0, exact(vb["attr"][attr]) * r1
    return (q0 + t * (q1 - q0)) / (r0 + t * (r1 - r0))


def record_value(word, prim, pixel, attr):
    """The same from the record's binary32 planes, evaluated exactly."""
    hdr, planes = plane_words(word)
    ref = line_ends(prim)[hdr["persp_ref"]]
    offset = (16 * pixel[0] + 8 - ref[0], 16 * pixel[1] + 8 - ref[1])

    def at(plane):
        v0, gx, gy = (exact(w) for w in planes[plane])
        return v0 + gx * offset[0] + gy * offset[1]

    return at(attr + 1) / at(0)


def check_exact_planes(n, word, prim):
    """Every plane word non-zero and near the exact plane of the rhw scaled by 2^s."""
    hdr, planes = plane_words(word)
    va, vb = prim["verts"]
    (x0, y0), (x1, y1) = line_ends(prim)
    dx, dy = x1 - x0, y1 - y0
    length2 = dx * dx + dy * dy
    scale = Fraction(2) ** persp_shift(va["rhw"], vb["rhw"])
    for p, words in enumerate(planes):
        q = [exact(v["rhw"]) * scale * (1 if p == 0 else exact(v["attr"][p - 1])) for v in (va, vb)]
        want = (q[hdr["persp_ref"]], (q[1] - q[0]) * dx / length2, (q[1] - q[0]) * dy / length2)
        tols = (Fraction(1, 2**24), Fraction(1, 2**14), Fraction(1, 2**14))
        for name, bits, value, tol in zip(("v0", "gx", "gy"), words, want, tols):
            got = exact(bits)
            assert got != 0 and abs(got - value) <= tol * abs(value), \
                f"token {n} plane {p} {name}: {float(got)} against exact {float(value)}"


@cocotb.test()
async def test_persp_scale_low(dut):
    """Lines with rhw near 2^-126: non-zero planes within tolerance of the exact scaled planes, and the
    attribute that they give at a pixel of the line within the bound of the exact value."""
    prims = low_lines(range(3), (0, 48))
    bench = await run_stream(dut, 41, prims, ready_pct=70, valid_pct=90)
    for n, (word, prim) in enumerate(zip(bench.tokens, prims)):
        check_exact_planes(n, word, prim)
        _, _, _, pixel, value = LOW_LINES[n // 6]
        want = exact_value(prim, pixel, 0)
        assert abs(float(want) - value) < 1e-8, f"exact value {float(want)} != {value}"
        got = record_value(word, prim, pixel, 0)
        assert abs(got - want) <= Fraction(1, 2**12), f"token {n}: attribute 0 {float(got)} against {value}"


def with_rhw_shift(prim, k):
    verts = [dict(v, rhw=v["rhw"] + (k << 23)) for v in prim["verts"]]
    return dict(prim, verts=verts, state=dict(prim["state"]))


def rhw_shifts(rng, prim):
    """Powers of two that keep every rhw of a primitive normal: both limits, 0 and two between."""
    expos = [(v["rhw"] >> 23) & 0xFF for v in prim["verts"]]
    low, high = 1 - min(expos), 254 - max(expos)
    return sorted({low, high, 0, rng.randint(low, high), rng.randint(low, high)})


def random_ends(rng, count):
    start = (rng.randrange(320, 9600), rng.randrange(320, 7000))
    return [start] + [(start[0] + rng.randrange(-2400, 2400), start[1] + rng.randrange(-2400, 2400))
                      for _ in range(count - 1)]


def random_attr(rng):
    choice = rng.randrange(4)
    if choice == 0:
        return 0
    if choice == 1:
        return fbits(rng.uniform(-4.0, 4.0))
    return (rng.randrange(2) << 31) | ((127 + rng.randint(-40, 40)) << 23) | rng.getrandbits(23)


@cocotb.test()
async def test_persp_scale_invariant(dut):
    """Every rhw of a primitive times 2^k, over the whole normal range, gives the same record bit for bit."""
    rng = random.Random(42)
    bases = low_lines((0, 2), (0, 48))
    for n in range(36):
        kind = n % 3
        used = kind + 1
        top = rng.randint(30, 220)
        spread = rng.choice([0, 1, 4, 20, 60, 110])
        rhws = [(min(top, max(1, top - rng.randint(0, spread))) << 23) | rng.getrandbits(23) for _ in range(used)]
        attr_count = rng.randint(0, 8)
        attrs = [[random_attr(rng) for _ in range(attr_count)] for _ in range(used)]
        bases.append(persp_prim(kind, random_ends(rng, used), rhws, attrs, rng.randrange(3),
                                rng.choice([0, 16, 48])))
    prims = []
    groups = []
    for base in bases:
        shifts = rhw_shifts(rng, base)
        prims += [with_rhw_shift(base, k) for k in shifts]
        groups.append(len(shifts))
    bench = await run_stream(dut, 42, prims, ready_pct=80, valid_pct=90)
    counts = [len(expected_tokens([prim])[0]) for prim in prims]
    records = []
    for count in counts:
        records.append(bench.tokens[sum(len(r) for r in records):][:count])
    first = 0
    for base, size in enumerate(groups):
        for k in range(1, size):
            assert records[first + k] == records[first], f"primitive {base}: records change with the rhw scale"
        first += size


def big_attr(rng):
    return (rng.randrange(2) << 31) | ((127 + rng.randint(0, 126)) << 23) | rng.getrandbits(23)


@cocotb.test()
async def test_persp_scale_high(dut):
    """rhw of 2^96 to 2^127 with attributes up to 2^126: no plane word is infinite or NaN."""
    rng = random.Random(43)
    prims = []
    overflows = 0
    for n in range(60):
        kind = (0, 1, 1, 2)[n % 4]
        used = kind + 1
        rhws = [((127 + rng.randint(96, 127)) << 23) | rng.getrandbits(23) for _ in range(used)]
        attr_count = rng.randint(1, 8)
        attrs = [[big_attr(rng) for _ in range(attr_count)] for _ in range(used)]
        overflows += sum(abs(f32(a) * f32(r)) >= 2.0**128 for r, words in zip(rhws, attrs) for a in words)
        prims.append(persp_prim(kind, random_ends(rng, used), rhws, attrs, rng.randrange(3),
                                rng.choice([0, 16, 48])))
    assert overflows > 0, "no attribute times rhw leaves the binary32 range"
    bench = await run_stream(dut, 43, prims, ready_pct=60, valid_pct=90)
    for n, word in enumerate(bench.tokens):
        if not SETUP_REC.get(word, "present"):
            continue
        _, planes = plane_words(word)
        for p, words in enumerate(planes):
            assert all((w >> 23) & 0xFF != 0xFF for w in words), f"token {n} plane {p}: {[hex(w) for w in words]}"
