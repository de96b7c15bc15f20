import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from interp_stream import (FRAG_QUAD, FTOK, TOK_QUAD, Env, check, make_stream, run_case,
                           words)


@cocotb.test()
async def test_depth_gouraud(dut):
    """Depth per sample and Gouraud color per pixel, 1x and 4x, centre and centroid."""
    await run_case(dut, 21, dict(tiles=4, prims=12, quads=(1, 12), big=0.0))


@cocotb.test()
async def test_clamps(dut):
    """Far planes and steep gradients hit the overflow and underflow clamps."""
    env, expect = await run_case(dut, 22, dict(tiles=4, prims=12, quads=(4, 12), big=1.0,
                                               flat_rate=0.0))
    frags = [FRAG_QUAD.unpack(FTOK.get(o, "data")) for o in env.out
             if FTOK.get(o, "kind") == TOK_QUAD]
    z = [v for f in frags for v in words(f["z"], 16, 24)]
    c = [(v >> 8 * k) & 0xFF for f in frags for v in words(f["color"], 4, 32) for k in range(4)]
    assert 0 in z and (1 << 24) - 1 in z and 0 in c and 255 in c
    assert any(0 < v < (1 << 24) - 1 for v in z)


@cocotb.test()
async def test_backpressure_attr(dut):
    """Stalls on every port, perspective primitives mixed in, one attribute entry per external quad."""
    env, _ = await run_case(dut, 23, dict(tiles=4, prims=16, quads=(0, 8), ext_rate=0.6,
                                          near_quads=True),
                            in_rate=0.7, plane_rate=0.6, out_rate=0.6, attr_rate=0.5)
    dut._log.info(f"{env.checked} attribute pixels checked, {env.skipped} far outside skipped")
    assert env.checked > 500


@cocotb.test()
async def test_rate(dut):
    """A dense stream of external-shading quads leaves at one a clock on both streams."""
    rnd = random.Random(24)
    toks, beats, expect = make_stream(rnd, tiles=1, prims=1, quads=(256, 256), ext_rate=1.0,
                                      near_quads=True)
    env = Env(dut, 24)
    await env.start()
    await env.run(toks, beats)
    check(dut, env, expect)
    quad_cycles = env.out_cycles[3:-1]
    span = quad_cycles[-1] - quad_cycles[0] + 1
    attr_span = env.attr_cycles[-1] - env.attr_cycles[0] + 1
    dut._log.info(f"256 quads in {span} cycles, their attributes in {attr_span}")
    assert span == 256 and attr_span == 256


@cocotb.test()
async def test_prim_rate(dut):
    """Primitives of one quad each, each after a draw token: flat, Gouraud and eight attributes."""
    for name, args in (("flat", dict(flat_rate=1.0)), ("gouraud", dict(flat_rate=0.0)),
                       ("attr8", dict(ext_rate=1.0, nattr=8, near_quads=True))):
        rnd = random.Random(25)
        toks, beats, expect = make_stream(rnd, tiles=1, prims=64, quads=(1, 1), **args)
        env = Env(dut, 25)
        await env.start(clock=name == "flat")
        await env.run(toks, beats)
        check(dut, env, expect)
        span = env.out_cycles[-2] - env.out_cycles[1]
        per_prim = span / 63
        dut._log.info(f"{name}: {per_prim:.2f} cycles per primitive")
        # draw token, primitive and quad; the record's beats for eight attributes
        assert per_prim <= {"flat": 3.1, "gouraud": 3.1, "attr8": 8.5}[name]


@cocotb.test()
async def test_attr_queue_full(dut):
    """With the attribute stream held, the head stops at 64 external quads and loses nothing."""
    rnd = random.Random(26)
    toks, beats, expect = make_stream(rnd, tiles=2, prims=6, quads=(20, 30), ext_rate=1.0,
                                      near_quads=True)
    env = Env(dut, 26)
    await env.start()
    env.hold_attr = True
    await env.run(toks, beats, stop_after=400)
    quads_out = sum(1 for o in env.out if FTOK.get(o, "kind") == TOK_QUAD)
    dut._log.info(f"{quads_out} quads passed with the attribute stream held")
    assert quads_out == 64 and not env.attr
    env.hold_attr = False
    await env.run([], [])
    check(dut, env, expect)


@cocotb.test()
async def test_attr_queue_dense(dut):
    """A full attribute queue drains at one entry a clock while quads with gaps push into it."""
    rnd = random.Random(30)
    toks, beats, expect = make_stream(rnd, tiles=1, prims=1, quads=(320, 320), ext_rate=1.0,
                                      nattr=8, near_quads=True)
    env = Env(dut, 30, in_rate=0.9)
    await env.start()
    env.hold_attr = True
    await env.run(toks, beats, stop_after=200)
    quads_out = sum(1 for o in env.out if FTOK.get(o, "kind") == TOK_QUAD)
    assert quads_out == 64 and not env.attr

    # Quads offered to the head and refused, from the release of the attribute stream
    refused = []

    async def watch_head():
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if dut.tok_valid_i.value and not dut.tok_ready_o.value:
                refused.append(env.cycle)

    release = env.cycle + 1
    watcher = cocotb.start_soon(watch_head())
    env.hold_attr = False
    await env.run([], [])
    watcher.cancel()
    check(dut, env, expect)

    # Pushes go on with gaps, so they meet reads in both RAMs, and the queue never runs dry
    popped = set(env.attr_cycles)
    gaps = [c for c in range(env.attr_cycles[0], env.attr_cycles[-1]) if c not in popped]
    dut._log.info(f"320 entries from cycle {release} to {env.attr_cycles[-1]}, "
                  f"{len(gaps)} cycles without one, {len(refused)} refused quads")
    assert env.attr_cycles[0] == release and not gaps
    assert not [c for c in refused if c > release]


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic empties the unit, and a token offered in the first cycle after it is taken."""
    rnd = random.Random(27)
    toks, beats, _ = make_stream(rnd, tiles=2, prims=8, quads=(2, 10), ext_rate=0.5,
                                 near_quads=True)
    env = Env(dut, 27, out_rate=0.5, attr_rate=0.5)
    await env.start()
    await env.run(toks, beats, stop_after=120)
    assert not dut.idle_o.value

    # Reset with the inputs still offered
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    await ReadOnly()
    assert not dut.tok_ready_o.value and not dut.plane_ready_o.value
    assert not dut.out_valid_o.value and not dut.attr_valid_o.value
    await FallingEdge(dut.clk_i)
    for name in ("tok_valid_i", "plane_valid_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 1

    rnd = random.Random(28)
    toks, beats, expect = make_stream(rnd, tiles=2, prims=8, quads=(2, 10), ext_rate=0.5,
                                      near_quads=True)
    env = Env(dut, 28, out_rate=0.7, attr_rate=0.7)
    await env.run(toks, beats)
    check(dut, env, expect)


@cocotb.test()
async def test_idle(dut):
    """Idle only with nothing held: a record waiting for its primitive keeps it busy."""
    rnd = random.Random(29)
    toks, beats, expect = make_stream(rnd, tiles=1, prims=2, quads=(1, 2), flat_rate=0.0)
    env = Env(dut, 29)
    await env.start()
    await ReadOnly()
    assert dut.idle_o.value
    # Beats alone: the records wait for their primitives
    await env.run([], beats, stop_after=40)
    assert not dut.idle_o.value
    await env.run(toks, [])
    assert dut.idle_o.value
    check(dut, env, expect)
