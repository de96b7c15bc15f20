from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from cmd_bench import (
    CNT_CULL, CNT_REJECT, CTRL, ERR_ADDR, ERR_INFO, ID, IRQ_BUS, IRQ_CMD, IRQ_ENABLE, IRQ_FENCE,
    IRQ_PASS, IRQ_POOL, IRQ_STATUS, IRQ_TIME, LAST_TILE, PASS_COUNT, POOL_EXT_ARM, POOL_EXT_BASE,
    POOL_EXT_END, RING_BASE, RING_RPTR, RING_SIZE, RING_WPTR, STATUS, TIME_LIMIT, VERSION,
    SIG_0, SIG_FIRST, SIG_MISMATCH, SIG_PASS, SIG_STATUS, HIZ_DROPPED,
    BUS_ERROR, CMD_ERROR, DONE, HOST_ABORT, RING_ERROR, TIME_LIMIT_ST, DRAW_STATES,
    FENCE_CLIENT, IRQ_SIG, OP_SIGNATURE, Bench, Reference, SigConfig, begin_pass, command, draw, end_pass,
    expected_layout, fence, layout_with, nop, random_layout, random_state, set_state,
    hiz_dropped, sig_record, sig_values_word, signature_off, val)

FENCE_BASE = 0x80000


def fence_records(bench):
    return [(addr, words) for _, addr, words in bench.fence_writes]


def check_draws(bench, ref):
    assert len(bench.draws) == len(ref.draws), f"{len(bench.draws)} draws, expected {len(ref.draws)}"
    for k, (got, exp) in enumerate(zip(bench.draws, ref.draws)):
        assert got == exp, f"draw {k}: got {got}, expected {exp}"
    assert bench.slot_writes == ref.slots, "draw-state table writes differ"


def random_pass(rng, draws, states, fence_value):
    cmds = [begin_pass(random_layout(rng))]
    for k in range(draws):
        if k < states:
            cmds.append(set_state(random_state(rng)))
        cmds.append(draw(topology=rng.randint(0, 5), index_type=rng.randint(0, 2),
                         restart=rng.getrandbits(1), vbase=rng.getrandbits(32),
                         stride=rng.getrandbits(12), ibase=rng.getrandbits(32),
                         first=rng.getrandbits(32), count=rng.getrandbits(32),
                         restart_index=rng.getrandbits(32)))
        if rng.random() < 0.3:
            cmds.append(nop())
    cmds += [end_pass(), fence(FENCE_BASE + 16 * fence_value, fence_value)]
    return cmds


async def wait_fences(bench, count, limit=20000):
    await bench.wait_for(lambda: len(bench.fence_writes) >= count and not bench.fence_b,
                         limit=limit, text=f"{count} fences")


@cocotb.test()
async def test_registers(dut):
    """Every register: reset values, byte strobes, read-only and write-one-to-clear bits, SLVERR."""
    bench = Bench(dut, seed=1)
    await bench.start()
    assert await bench.read(ID) == 0x4D445231
    assert await bench.read(VERSION) == 0x00010200
    for addr in (CTRL, IRQ_STATUS, IRQ_ENABLE, RING_BASE, RING_SIZE, RING_RPTR, RING_WPTR,
                 TIME_LIMIT, ERR_ADDR, ERR_INFO, POOL_EXT_BASE, POOL_EXT_END, POOL_EXT_ARM,
                 CNT_REJECT, CNT_CULL, LAST_TILE, PASS_COUNT, SIG_STATUS, SIG_PASS, SIG_MISMATCH,
                 SIG_FIRST, HIZ_DROPPED) + tuple(SIG_0 + 4 * r for r in range(8)):
        assert await bench.read(addr) == 0, f"register {addr:#x} not zero after reset"
    assert await bench.read(STATUS) == 1

    for addr in (RING_SIZE, RING_WPTR, TIME_LIMIT, POOL_EXT_BASE, POOL_EXT_END, CNT_REJECT,
                 CNT_CULL):
        assert await bench.write(addr, 0x12345678) == 0
        assert await bench.read(addr) == 0x12345678
        assert await bench.write(addr, 0xAABBCCDD, strb=0b0101, order="aw_first") == 0
        assert await bench.read(addr) == 0x12BB56DD
        assert await bench.write(addr, 0xFFFF0000, strb=0b1000, order="w_first") == 0
        assert await bench.read(addr) == 0xFFBB56DD
    await bench.write(RING_SIZE, 1024)
    await bench.write(RING_WPTR, 0)
    await bench.write(RING_BASE, 0xFFFFFFFF)
    assert await bench.read(RING_BASE) == 0xFFFFFFF0
    await bench.write(IRQ_ENABLE, 0xFFFFFFFF)
    assert await bench.read(IRQ_ENABLE) == 0x7F
    await bench.write(CTRL, 0xFFFFFFFD)
    assert await bench.read(CTRL) == 1
    await bench.write(CTRL, 0x2)
    assert await bench.read(CTRL) == 0

    # read-only registers ignore writes
    for addr in (ID, VERSION, STATUS, ERR_ADDR, ERR_INFO, LAST_TILE, PASS_COUNT, SIG_STATUS,
                 SIG_PASS, SIG_MISMATCH, SIG_FIRST,
                 HIZ_DROPPED) + tuple(SIG_0 + 4 * r for r in range(8)):
        before = await bench.read(addr)
        assert await bench.write(addr, 0x5A5A5A5A) == 0
        assert await bench.read(addr) == before, f"register {addr:#x} changed"

    # RING_RPTR only while disabled or halted
    await bench.write(RING_SIZE, 1024)
    await bench.write(RING_WPTR, 0)
    await bench.write(RING_RPTR, 0x40)
    assert await bench.read(RING_RPTR) == 0x40
    await bench.write(RING_RPTR, 0)
    await bench.write(CTRL, 1)
    await bench.write(RING_RPTR, 0x80)
    assert await bench.read(RING_RPTR) == 0
    await bench.write(CTRL, 0)

    # unmapped addresses
    for addr in (0x084, 0x100, 0xFFC):
        assert (await bench.read_resp(addr))[1] == 2
        assert await bench.write(addr, 1) == 2

    # pool interrupt, write-one-to-clear and irq_o
    await bench.write(IRQ_ENABLE, 0)
    dut.pool_stall.value = 1
    await ClockCycles(dut.clk_i, 3)
    assert await bench.read(IRQ_STATUS) == IRQ_POOL
    assert await bench.read(STATUS) & 0x4
    assert val(dut.irq) == 0
    await bench.write(IRQ_ENABLE, IRQ_POOL)
    await ClockCycles(dut.clk_i, 3)
    assert val(dut.irq) == 1
    await bench.write(IRQ_STATUS, ~IRQ_POOL & 0x3F)
    assert await bench.read(IRQ_STATUS) == IRQ_POOL
    await bench.write(IRQ_STATUS, IRQ_POOL)
    assert await bench.read(IRQ_STATUS) == 0
    await ClockCycles(dut.clk_i, 3)
    assert val(dut.irq) == 0
    dut.pool_stall.value = 0


@cocotb.test()
async def test_access_after_reset(dut):
    """An AXI4-Lite read and write presented in the first cycle after reset ends complete."""
    bench = Bench(dut, seed=2)
    bench.drive_idle_inputs()
    from cocotb.clock import Clock
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    assert val(dut.s_axil_awready) == 0 and val(dut.s_axil_arready) == 0
    assert val(dut.s_axil_wready) == 0 and val(dut.ring_ar_valid) == 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.s_axil_awaddr.value = TIME_LIMIT
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0xCAFE
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_araddr.value = ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    got_b = got_r = False
    aw_done = w_done = ar_done = False
    for _ in range(10):
        await ReadOnly()
        aw_done |= bool(val(dut.s_axil_awready))
        w_done |= bool(val(dut.s_axil_wready))
        ar_done |= bool(val(dut.s_axil_arready))
        if val(dut.s_axil_bvalid):
            assert val(dut.s_axil_bresp) == 0
            got_b = True
        if val(dut.s_axil_rvalid):
            assert val(dut.s_axil_rdata) == 0x4D445231
            got_r = True
        await FallingEdge(dut.clk_i)
        dut.s_axil_awvalid.value = int(not aw_done)
        dut.s_axil_wvalid.value = int(not w_done)
        dut.s_axil_arvalid.value = int(not ar_done)
    assert got_b and got_r
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0
    cocotb.start_soon(bench.run())
    assert await bench.read(TIME_LIMIT) == 0xCAFE


@cocotb.test()
async def test_ring_passes(dut):
    """Three passes over a wrapping ring: draws, slots, layouts, eop, render start and fences."""
    bench = Bench(dut, seed=3)
    await bench.start()
    await bench.write(IRQ_ENABLE, 0x3F)
    await bench.setup_ring(base=0x10F00, size=1024)
    ref = Reference()
    rng = bench.rng
    for p in range(3):
        cmds = random_pass(rng, draws=6, states=4, fence_value=p + 1)
        for words in cmds:
            ref.run(words)
        await bench.feed(cmds)
        await wait_fences(bench, p + 1)
    await bench.wait_idle()
    check_draws(bench, ref)
    assert bench.layouts == [expected_layout(w) for w in ref.passes]
    assert await bench.read(PASS_COUNT) == 3
    assert fence_records(bench) == [(FENCE_BASE + 16 * (p + 1), [p + 1, DONE, 0, 0])
                                    for p in range(3)]
    assert await bench.read(IRQ_STATUS) == IRQ_FENCE | IRQ_PASS
    assert val(dut.irq) == 1

    # event order: pass start before draws, eop, geometry done, render start, fence
    kinds = [e[1] for e in bench.events if e[1] != "draw" or e[2] == 0]
    order = [k for k in kinds if k in ("pass_start", "geom_done", "render_start", "fence")]
    assert order == ["pass_start", "geom_done", "render_start", "fence"] * 3, order
    eops = [k for k, e in enumerate(bench.events) if e[1] == "draw" and e[2] == 1]
    geoms = [k for k, e in enumerate(bench.events) if e[1] == "geom_done"]
    assert all(e < g for e, g in zip(eops, geoms))

    # ring reads never cross the ring end or a 4 KB page
    for addr, beats in bench.ring_ars:
        off = addr - bench.ring_base
        assert 0 <= off and off + 16 * beats <= bench.ring_size
        assert (addr & 0xFFF) + 16 * beats <= 0x1000
    assert any((a & 0xFFF) + 16 * n == 0x1000 for a, n in bench.ring_ars)
    assert await bench.read(RING_RPTR) == bench.wptr


@cocotb.test()
async def test_carried_state(dut):
    """A state carried into the next pass gets its own slot 0 snapshot there."""
    bench = Bench(dut, seed=4)
    await bench.start()
    await bench.setup_ring(base=0x4000, size=4096)
    rng = bench.rng
    cmds = [begin_pass(random_layout(rng))]
    for _ in range(5):
        cmds += [set_state(random_state(rng)), draw(count=rng.getrandbits(16))]
    cmds += [end_pass(), begin_pass(random_layout(rng)), draw(count=7), draw(count=8),
             end_pass(), fence(FENCE_BASE, 9)]
    ref = Reference()
    for words in cmds:
        ref.run(words)
    await bench.submit(cmds)
    await wait_fences(bench, 1)
    check_draws(bench, ref)
    last_state = bench.slot_writes[4][1]
    assert bench.slot_writes[5] == (0, last_state)
    assert [d.get("draw_idx") for d in bench.draws] == [0, 1, 2, 3, 4, None, 0, 0, None]


@cocotb.test()
async def test_slot_overflow(dut):
    """The DRAW that needs slot 256 is a command error that halts the ring at that DRAW."""
    bench = Bench(dut, seed=5)
    bench.draw_ready_rate = 1.0
    await bench.start()
    await bench.setup_ring(base=0x20000, size=4096)
    rng = bench.rng
    cmds = [begin_pass(random_layout(rng))]
    for k in range(DRAW_STATES):
        cmds += [set_state([k] + [0] * 7), draw(count=k)]
    cmds += [set_state([DRAW_STATES] + [0] * 7)]
    ref = Reference()
    for words in cmds:
        ref.run(words)
    await bench.feed(cmds)
    await bench.wait_for(lambda: len(bench.draws) == DRAW_STATES, limit=20000, text="draws")
    bad = await bench.submit([draw(count=999)])
    tail = await bench.submit([end_pass(), fence(FENCE_BASE, 1)])
    await bench.wait_for(lambda: any(e[1] == "abort_end" for e in bench.events), text="abort")
    status = await bench.read(STATUS)
    assert status & 0x8, "RING_HALT not set"
    assert await bench.read(RING_RPTR) == bad[0]
    assert await bench.read(ERR_ADDR) == bad[0]
    assert await bench.read(ERR_INFO) == CMD_ERROR
    assert await bench.read(IRQ_STATUS) & IRQ_CMD
    check_draws(bench, ref)
    await bench.write(RING_RPTR, tail[0])
    await wait_fences(bench, 1)
    assert fence_records(bench) == [(FENCE_BASE, [1, CMD_ERROR, 0, 0])]
    assert not (await bench.read(STATUS)) & 0x8


async def abort_scenario(bench, trigger, status, skip=True):
    """Pass 1 is aborted while it still has draws to parse, pass 2 runs to its end."""
    rng = bench.rng
    pass1 = [begin_pass(random_layout(rng)), set_state(random_state(rng))]
    pass1 += [draw(count=k) for k in range(8)] + [end_pass(), fence(FENCE_BASE, 1)]
    pass2 = [begin_pass(random_layout(rng)), draw(count=100), end_pass(), fence(FENCE_BASE + 16, 2)]
    bench.draw_ready_rate = 0.05
    bench.idle_hold = 30
    await bench.submit(pass1 + pass2)
    await bench.wait_for(lambda: len(bench.draws) >= 1, text="first draw")
    await trigger()
    await bench.wait_for(lambda: any(e[1] == "abort" for e in bench.events), text="abort")
    bench.draw_ready_rate = 0.6
    await wait_fences(bench, 2)
    first = [d for d in bench.draws if d.get("count") != 100 and not d["eop"]]
    assert len(first) < 8
    tail = bench.draws[len(first):]
    if skip:
        assert [d["eop"] for d in tail] == [0, 1], tail
    assert fence_records(bench) == [(FENCE_BASE, [1, status, 0, 0]),
                                    (FENCE_BASE + 16, [2, DONE, 0, 0])]
    assert await bench.read(PASS_COUNT) == 2
    ab = [e[0] for e in bench.events if e[1] == "abort"]
    ae = [e[0] for e in bench.events if e[1] == "abort_end"]
    assert len(ab) == 1 and len(ae) == 1 and ae[0] - ab[0] >= bench.idle_hold


@cocotb.test()
async def test_host_abort(dut):
    """CTRL.ABORT skips the rest of the pass up to its END_PASS, the fence reports it."""
    bench = Bench(dut, seed=6)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)

    async def trigger():
        await bench.write(CTRL, 3)

    await abort_scenario(bench, trigger, HOST_ABORT)
    assert await bench.read(CTRL) == 1
    assert not (await bench.read(IRQ_STATUS)) & (IRQ_CMD | IRQ_BUS | IRQ_TIME)


@cocotb.test()
async def test_bus_error_abort(dut):
    """A bus error aborts the pass and records its address and client, ring errors excepted."""
    bench = Bench(dut, seed=7)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)

    async def trigger():
        bench.pulse("bus_err_client", 0, length=1)
        bench.pulse("bus_err", 1)
        await ClockCycles(dut.clk_i, 10)
        assert not any(e[1] == "abort" for e in bench.events), "ring bus error aborted the pass"
        bench.report_error(bench.cycle + 3, 0xDEAD0040, 0xA)

    await abort_scenario(bench, trigger, BUS_ERROR)
    assert await bench.read(ERR_ADDR) == 0xDEAD0040
    assert await bench.read(ERR_INFO) == BUS_ERROR | 0x8 | (2 << 4)
    assert await bench.read(IRQ_STATUS) & IRQ_BUS


@cocotb.test()
async def test_time_limit(dut):
    """The render-time limit aborts a long pass; a limit of zero never does."""
    bench = Bench(dut, seed=8)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)
    await bench.write(TIME_LIMIT, 300)
    bench.geom_delay = 2000
    rng = bench.rng
    cmds = [begin_pass(random_layout(rng)), set_state(random_state(rng)), draw(), end_pass(),
            fence(FENCE_BASE, 1)]
    await bench.submit(cmds)
    await wait_fences(bench, 1)
    start = [e[0] for e in bench.events if e[1] == "pass_start"][0]
    abort = [e[0] for e in bench.events if e[1] == "abort"][0]
    assert 295 <= abort - start <= 305, abort - start
    assert fence_records(bench)[-1][1][1] == TIME_LIMIT_ST
    assert await bench.read(IRQ_STATUS) & IRQ_TIME
    assert await bench.read(ERR_INFO) == TIME_LIMIT_ST
    await bench.write(TIME_LIMIT, 0)
    bench.geom_delay = 400
    await bench.submit(cmds[:4] + [fence(FENCE_BASE, 2)])
    await wait_fences(bench, 2)
    assert fence_records(bench)[-1][1][:2] == [2, DONE]
    assert not any(e[1] == "render_start" for e in bench.events[:-1] if e[0] < abort)


@cocotb.test()
async def test_command_errors(dut):
    """Bad opcode, bad length and misplaced commands halt the ring until RING_RPTR is written."""
    bench = Bench(dut, seed=9)
    await bench.start()
    await bench.write(IRQ_ENABLE, IRQ_CMD)
    await bench.setup_ring(base=0x30000, size=1024)
    rng = bench.rng
    cases = [
        ([command(0x09, [])], True),                    # unknown opcode
        ([command(0x03, [1, 2, 3], beats=2)], True),    # DRAW with two beats
        ([begin_pass(random_layout(rng))], True),       # BEGIN_PASS inside a pass
        ([draw()], False),                              # DRAW outside a pass
        ([set_state(random_state(rng))], False),        # SET_STATE outside a pass
    ]
    fences = 0
    for bad, in_pass in cases:
        head = [begin_pass(random_layout(rng)), set_state(random_state(rng)), draw()] if in_pass \
            else [nop()]
        offsets = await bench.submit(head + bad)
        resume = await bench.submit([end_pass(), fence(FENCE_BASE + 16 * fences, fences)])
        await bench.wait_for(lambda: val(dut.abort) == 0 and val(dut.irq) == 1, text="error")
        await ClockCycles(dut.clk_i, 20)
        status = await bench.read(STATUS)
        assert status & 0x8 and not status & 0x2, f"status {status:#x}"
        assert await bench.read(RING_RPTR) == offsets[len(head)]
        assert await bench.read(ERR_ADDR) == offsets[len(head)]
        assert await bench.read(ERR_INFO) == CMD_ERROR
        await bench.write(IRQ_STATUS, 0x3F)
        await bench.write(RING_RPTR, resume[0])
        fences += 1
        await wait_fences(bench, fences)
        # the status of the last pass stays until the next BEGIN_PASS
        expected = CMD_ERROR
        assert fence_records(bench)[-1] == (FENCE_BASE + 16 * (fences - 1),
                                            [fences - 1, expected, 0, 0])


@cocotb.test()
async def test_ring_error(dut):
    """An error beat halts parsing at its command with ring-error status."""
    bench = Bench(dut, seed=10)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)
    rng = bench.rng
    cmds = [begin_pass(random_layout(rng)), set_state(random_state(rng)), draw(), draw(count=5)]
    offsets = bench.place(cmds)
    bench.ring_err_addrs.add(bench.ring_base + offsets[3] + 16)
    resume = bench.place([end_pass(), fence(FENCE_BASE, 1)])
    await bench.write(RING_WPTR, bench.wptr)
    await bench.wait_for(lambda: any(e[1] == "abort_end" for e in bench.events), text="abort")
    await ClockCycles(dut.clk_i, 10)
    assert (await bench.read(STATUS)) & 0x8
    assert await bench.read(RING_RPTR) == offsets[3]
    assert await bench.read(ERR_INFO) == RING_ERROR
    assert await bench.read(IRQ_STATUS) & IRQ_BUS
    await bench.write(RING_RPTR, resume[0])
    await wait_fences(bench, 1)
    assert fence_records(bench) == [(FENCE_BASE, [1, RING_ERROR, 0, 0])]
    assert len([d for d in bench.draws if not d["eop"]]) == 1


@cocotb.test()
async def test_pool_arm(dut):
    """POOL_EXT_ARM pulses only while stalled and never in a cycle that raises an abort."""
    bench = Bench(dut, seed=11)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)
    await bench.write(POOL_EXT_BASE, 0x400000)
    await bench.write(POOL_EXT_END, 0x500000)
    await bench.write(POOL_EXT_ARM, 1)
    await ClockCycles(dut.clk_i, 3)
    assert bench.pool_arms == [], "armed without a stall"

    rng = bench.rng
    bench.draw_ready_rate = 0.0
    await bench.submit([begin_pass(random_layout(rng)), set_state(random_state(rng)), draw(),
                        end_pass(), fence(FENCE_BASE, 1)])
    await bench.wait_for(lambda: val(dut.draw_valid) == 1, text="draw")
    dut.pool_stall.value = 1
    await ClockCycles(dut.clk_i, 2)
    await bench.write(POOL_EXT_ARM, 0)
    await ClockCycles(dut.clk_i, 3)
    assert len(bench.pool_arms) == 1
    assert val(dut.pool_ext_base) == 0x400000 and val(dut.pool_ext_end) == 0x500000

    # a bus error in the cycle of the write wins
    bench.pulse("bus_err_client", 0xA, length=3)
    bench.pulse("bus_err_pending", 1, length=2)
    bench.pulse("bus_err", 1, delay=1)
    await bench.write(POOL_EXT_ARM, 0)
    await ClockCycles(dut.clk_i, 3)
    assert len(bench.pool_arms) == 1, "arm taken in the cycle of an abort"
    assert val(dut.abort) == 1
    await bench.write(POOL_EXT_ARM, 0)
    await ClockCycles(dut.clk_i, 3)
    assert len(bench.pool_arms) == 1, "arm taken during an abort"
    assert (await bench.read(STATUS)) & 0x4
    dut.pool_stall.value = 0
    bench.draw_ready_rate = 0.6
    await wait_fences(bench, 1)
    assert fence_records(bench)[0][1][1] == BUS_ERROR


@cocotb.test()
async def test_counters(dut):
    """Both increment sources count in one cycle, a write wins, LAST_TILE follows the stores."""
    bench = Bench(dut, seed=12)
    await bench.start()
    bench.pulse("reject_inc", 3, length=5)
    bench.pulse("cull_inc", 1, length=3)
    await ClockCycles(dut.clk_i, 10)
    assert await bench.read(CNT_REJECT) == 10
    assert await bench.read(CNT_CULL) == 3
    bench.pulse("cull_inc", 2, length=4)
    await ClockCycles(dut.clk_i, 10)
    assert await bench.read(CNT_CULL) == 7
    bench.pulse("reject_inc", 3, length=1, delay=1)
    await bench.write(CNT_REJECT, 100)
    assert await bench.read(CNT_REJECT) == 100
    bench.pulse("tile_stored_idx", 0x1234, length=2)
    bench.pulse("tile_stored", 1)
    await ClockCycles(dut.clk_i, 4)
    assert await bench.read(LAST_TILE) == 0x1234


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in the middle of a pass returns every register and port to its reset state."""
    bench = Bench(dut, seed=13)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)
    rng = bench.rng
    await bench.write(TIME_LIMIT, 1000)
    await bench.submit(random_pass(rng, draws=8, states=3, fence_value=1))
    await bench.wait_for(lambda: len(bench.draws) >= 2, text="draws")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    bench.ring_bursts.clear()
    bench.fence_b.clear()
    await ReadOnly()
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                 "s_axil_rvalid", "ring_ar_valid", "fence_aw_valid", "fence_w_valid",
                 "draw_valid", "abort", "pass_start", "render_start", "pool_arm", "dst_we", "irq"):
        assert val(getattr(dut, name)) == 0, f"{name} high in reset"
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for addr in (CTRL, RING_BASE, RING_SIZE, RING_RPTR, RING_WPTR, TIME_LIMIT, PASS_COUNT):
        assert await bench.read(addr) == 0
    assert await bench.read(STATUS) == 1
    bench.draws.clear()
    bench.slot_writes.clear()
    bench.layouts.clear()
    await bench.setup_ring(base=0x30000, size=1024)
    cmds = random_pass(rng, draws=3, states=2, fence_value=2)
    ref = Reference()
    for words in cmds:
        ref.run(words)
    await bench.submit(cmds)
    await wait_fences(bench, 1)
    check_draws(bench, ref)


@cocotb.test()
async def test_idle_status(dut):
    """STATUS.IDLE stays low while the ring holds unread commands or a fence is not yet written."""
    bench = Bench(dut, seed=15)
    bench.ring_latency = 60
    bench.render_delay = 80
    await bench.start()
    await bench.setup_ring(base=0x8000, size=1024)
    assert await bench.read(STATUS) & 1, "not idle before the doorbell"
    ref = Reference()
    cmds = random_pass(bench.rng, draws=3, states=2, fence_value=4)
    for words in cmds:
        ref.run(words)
    await bench.submit(cmds)

    # The read pointer only moves towards the write pointer and the fence record lands
    # once, so a state seen after a STATUS read also held while STATUS was sampled.
    checks = 0
    for _ in range(400):
        status = await bench.read(STATUS)
        rptr = await bench.read(RING_RPTR)
        fence_open = not bench.fence_writes or bench.fence_b
        if rptr == bench.wptr and not fence_open:
            break
        checks += 1
        assert status & 1 == 0, (f"idle with read pointer {rptr:#x}, write pointer {bench.wptr:#x}, "
                                 f"{len(bench.fence_writes)} fences written")
    else:
        raise AssertionError("fence never written")
    assert checks > 0
    assert await bench.wait_idle() & 1
    check_draws(bench, ref)
    assert fence_records(bench) == [(FENCE_BASE + 16 * 4, [4, DONE, 0, 0])]


# REGION SIGNATURES
RECORD_BASE = 0x90000


def sig_pass_cmds(rng, store=True, fence_value=None, draws=1):
    cmds = [begin_pass(layout_with(rng, store)), set_state(random_state(rng))]
    cmds += [draw(count=rng.getrandbits(16)) for _ in range(draws)] + [end_pass()]
    if fence_value is not None:
        cmds.append(fence(FENCE_BASE + 16 * fence_value, fence_value))
    return cmds


def set_values(bench, values):
    bench.dut.sig_values.value = sig_values_word(values)


def random_values(rng):
    return [rng.getrandbits(32) for _ in range(8)]


async def wait_records(bench, count, limit=20000):
    await bench.wait_for(lambda: len(bench.record_writes) >= count and not bench.fence_b,
                         limit=limit, text=f"{count} records")


async def read_sig(bench):
    status = await bench.read(SIG_STATUS)
    pass_num = await bench.read(SIG_PASS)
    values = [await bench.read(SIG_0 + 4 * r) for r in range(8)]
    return status, pass_num, values


def sig_view(record, failed=False):
    """SIG_STATUS, SIG_PASS and SIG_0..7 as they show a pass with this record."""
    return record[1] | (int(failed) << 30), record[0], record[2:10]


def event_cycles(bench, kind):
    return [e[0] for e in bench.events if e[1] == kind]


async def start_sig_bench(dut, seed, ring_base=0x30000):
    bench = Bench(dut, seed=seed)
    await bench.start()
    await bench.write(IRQ_ENABLE, 0x7F)
    await bench.setup_ring(base=ring_base, size=4096)
    return bench


@cocotb.test()
async def test_sig_command(dut):
    """SIGNATURE words reach the pass and its record; registers and interrupt follow the pass."""
    bench = await start_sig_bench(dut, seed=40)
    rng = bench.rng
    values = random_values(rng)
    cfg = SigConfig.random(rng, base=RECORD_BASE + 0x1000, slots=4, enable=0b10110101,
                           compare=0b01110011)
    cfg.expected[0] = values[0]                 # compared, matches
    cfg.expected[4] = values[4]                 # compared, matches
    cfg.expected[1] = values[1] ^ 1             # compare set, region off
    cfg.expected[7] = values[7] ^ 0x80000000    # enabled, compare off
    set_values(bench, values)
    assert val(dut.sig_enable) == 0, "a region enabled after reset"
    await bench.submit([cfg.command(rng)] + sig_pass_cmds(rng, fence_value=1))
    await wait_fences(bench, 1)

    record = sig_record(cfg, 1, DONE, True, values)
    assert record[1] & 0xFF == 0b00100000, "model: region 5 alone mismatches"
    assert bench.record_writes[0][1:] == (cfg.address(0), record)
    assert bench.sig_layouts == [cfg.layout()]
    assert val(dut.sig_enable) == cfg.enable, "configuration lost after the pass"
    assert fence_records(bench) == [(FENCE_BASE + 16, [1, DONE, 0, 0])]

    # the pass ends at the record's response, the fence is written after it
    b_cycle = [c for c, addr in bench.b_cycles if addr == cfg.address(0)][0]
    assert bench.fence_writes[0][0] > b_cycle
    assert await bench.read(PASS_COUNT) == 1
    assert await read_sig(bench) == sig_view(record)
    assert await bench.read(SIG_MISMATCH) == 0b00100000
    assert await bench.read(SIG_FIRST) == 1
    assert await bench.read(IRQ_STATUS) == IRQ_FENCE | IRQ_PASS | IRQ_SIG
    assert not (await bench.read(STATUS)) & 0x2


@cocotb.test()
async def test_sig_command_errors(dut):
    """Misaligned base, bad slot counts, bad length and SIGNATURE inside a pass are command errors."""
    bench = await start_sig_bench(dut, seed=41)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    good = SigConfig.random(rng, base=RECORD_BASE, slots=8, enable=0xFF, compare=0)
    await bench.submit([good.command(rng)])
    await ClockCycles(dut.clk_i, 40)
    assert val(dut.sig_enable) == 0xFF

    def bad(**fields):
        cfg = SigConfig.random(rng, base=RECORD_BASE + 0x4000, slots=2, enable=0x0F, compare=0x0F)
        for name, value in fields.items():
            setattr(cfg, name, value)
        return cfg.command(rng)

    cases = [bad(base=RECORD_BASE + 0x4001), bad(base=RECORD_BASE + 0x4020)]
    cases += [bad(slots=n) for n in (0, 3, 6, 257, 384, 511)]
    cases += [bad()[:24]]
    cases[-1][0] = OP_SIGNATURE | (6 << 8)
    passes = 0
    for words in cases:
        offsets = await bench.submit([nop(), words])
        resume = await bench.submit(sig_pass_cmds(rng, fence_value=passes))
        await bench.wait_for(lambda: val(dut.irq) == 1, text="error")
        await ClockCycles(dut.clk_i, 20)
        status = await bench.read(STATUS)
        assert status & 0x8 and not status & 0x2, f"status {status:#x}"
        assert await bench.read(RING_RPTR) == offsets[1]
        assert await bench.read(ERR_ADDR) == offsets[1]
        assert await bench.read(ERR_INFO) == CMD_ERROR
        assert await bench.read(IRQ_STATUS) & IRQ_CMD
        await bench.write(IRQ_STATUS, 0x7F)
        await bench.write(RING_RPTR, resume[0])
        passes += 1
        await wait_fences(bench, passes)
        await bench.write(IRQ_STATUS, 0x7F)

    # every pass kept the good configuration and its slot count ran on
    expected = [(good.address(n), sig_record(good, n + 1, DONE, True, values))
                for n in range(passes)]
    assert [r[1:] for r in bench.record_writes] == expected
    assert bench.sig_layouts == [good.layout()] * passes

    # SIGNATURE inside a pass aborts it, and the aborted pass writes its record
    inside = SigConfig.random(rng, base=RECORD_BASE + 0x8000, slots=1, enable=1)
    cmds = [begin_pass(layout_with(rng)), set_state(random_state(rng)), draw()]
    offsets = await bench.submit(cmds + [inside.command(rng)])
    resume = await bench.submit([end_pass(), fence(FENCE_BASE, 99)])
    await bench.wait_for(lambda: val(dut.abort) == 0 and val(dut.irq) == 1 and
                         len(bench.record_writes) > passes, text="abort")
    await ClockCycles(dut.clk_i, 20)
    assert (await bench.read(STATUS)) & 0x8
    assert await bench.read(ERR_ADDR) == offsets[3]
    assert await bench.read(ERR_INFO) == CMD_ERROR
    await bench.write(RING_RPTR, resume[0])
    await wait_fences(bench, passes + 1)
    assert fence_records(bench)[-1] == (FENCE_BASE, [99, CMD_ERROR, 0, 0])
    assert bench.record_writes[-1][1:] == (good.address(passes),
                                           sig_record(good, passes + 1, CMD_ERROR, True, values))
    assert val(dut.sig_enable) == 0xFF


@cocotb.test()
async def test_sig_skipped(dut):
    """Inside an aborted pass a SIGNATURE is skipped, bad fields included, and the pass's record
    is written once the units are idle, with its abort status and no signature."""
    bench = await start_sig_bench(dut, seed=42)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=2, enable=0x3C, compare=0xFF)
    await bench.submit([cfg.command(rng)])
    bad = SigConfig.random(rng, base=RECORD_BASE + 0x11, slots=5, enable=0xFF)
    other = SigConfig.random(rng, base=RECORD_BASE + 0x2000, slots=1, enable=0xFF)
    pass1 = [begin_pass(layout_with(rng)), set_state(random_state(rng))]
    pass1 += [draw(count=k) for k in range(6)]
    pass1 += [bad.command(rng), other.command(rng), draw(), end_pass(), fence(FENCE_BASE, 1)]
    pass2 = sig_pass_cmds(rng, fence_value=2)
    bench.draw_ready_rate = 0.05
    bench.idle_hold = 40
    await bench.submit(pass1 + pass2)
    await bench.wait_for(lambda: len(bench.draws) >= 1, text="first draw")
    await bench.write(CTRL, 3)
    await bench.wait_for(lambda: any(e[1] == "abort" for e in bench.events), text="abort")
    bench.draw_ready_rate = 0.6
    await wait_fences(bench, 2)

    assert not (await bench.read(IRQ_STATUS)) & IRQ_CMD
    assert fence_records(bench) == [(FENCE_BASE, [1, HOST_ABORT, 0, 0]),
                                    (FENCE_BASE + 32, [2, DONE, 0, 0])]
    records = [r[1:] for r in bench.record_writes]
    assert records == [(cfg.address(0), sig_record(cfg, 1, HOST_ABORT, True, values)),
                       (cfg.address(1), sig_record(cfg, 2, DONE, True, values))]
    assert records[0][1][1] == (0x3C << 8) | (0x3C << 16) | (HOST_ABORT << 24)

    # record after the units went idle, abort raised until the pass end after its response
    abort = event_cycles(bench, "abort")[0]
    abort_end = event_cycles(bench, "abort_end")[0]
    record_cycle = bench.record_writes[0][0]
    b_cycle = [c for c, addr in bench.b_cycles if addr == cfg.address(0)][0]
    assert record_cycle >= abort + bench.idle_hold
    assert b_cycle < abort_end
    assert bench.fence_writes[0][0] > b_cycle
    assert bench.sig_layouts == [cfg.layout()] * 2


@cocotb.test()
async def test_sig_slots(dut):
    """Records go to slot n mod N; a SIGNATURE restarts n, a pass without regions writes nothing."""
    bench = await start_sig_bench(dut, seed=43)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)

    # a pass before any SIGNATURE gives the pass-end timing of a pass without regions
    await bench.submit(sig_pass_cmds(rng, fence_value=0))
    await wait_fences(bench, 1)
    plain = event_cycles(bench, "aw_valid")[0] - event_cycles(bench, "render_done")[0]
    assert bench.record_writes == []
    fences = 1

    cfg = SigConfig.random(rng, base=(RECORD_BASE + 0x3F00) & ~63, slots=4)
    cfg.enable |= 1
    expected = []
    await bench.submit([cfg.command(rng)])
    for n in range(6):
        values = random_values(rng)
        set_values(bench, values)
        await bench.submit(sig_pass_cmds(rng, fence_value=fences))
        fences += 1
        await wait_fences(bench, fences)
        expected.append((cfg.address(n), sig_record(cfg, fences, DONE, True, values)))
    last = expected[-1][1]
    assert [r[1:] for r in bench.record_writes] == expected
    assert [addr - cfg.base for addr, _ in expected] == [0, 64, 128, 192, 0, 64]

    # no region enabled: no record, SIG registers and timing as before
    await bench.submit([signature_off().command(rng)] + sig_pass_cmds(rng, fence_value=fences))
    fences += 1
    await wait_fences(bench, fences)
    assert len(bench.record_writes) == 6
    render_done = event_cycles(bench, "render_done")[-1]
    assert event_cycles(bench, "aw_valid")[-1] - render_done == plain
    assert bench.sig_layouts[-1] == signature_off().layout()
    assert await read_sig(bench) == sig_view(last)
    assert await bench.read(PASS_COUNT) == fences

    # one slot and 256 slots
    for slots in (1, 256):
        cfg = SigConfig.random(rng, slots=slots, enable=0x80)
        cfg.base = (0xFFFFFFFF - 64 * slots + 1) & ~63 if slots == 256 else RECORD_BASE + 0x800
        await bench.submit([cfg.command(rng)])
        for n in range(3):
            await bench.submit(sig_pass_cmds(rng, fence_value=fences))
            fences += 1
            await wait_fences(bench, fences)
            assert bench.record_writes[-1][1:] == (cfg.address(n),
                                                   sig_record(cfg, fences, DONE, True, values))


async def record_response_cycle(bench, count, latency=60):
    """Waits for record number count to be written and returns the cycle of its response."""
    await bench.wait_for(lambda: len(bench.record_writes) >= count, text=f"record {count}")
    cycle = bench.record_writes[count - 1][0]
    assert bench.fence_b and bench.fence_b[0][0] == cycle + latency
    return cycle + latency


@cocotb.test()
async def test_sig_read_latch(dut):
    """A SIG_STATUS read latches SIG_PASS and SIG_0..7; in the cycle of a pass end it sees the
    pass before, one cycle later the new pass."""
    bench = await start_sig_bench(dut, seed=44)
    rng = bench.rng
    bench.record_b_latency = 60
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=2, enable=0xFF, compare=0x00)
    await bench.submit([cfg.command(rng)])
    records = []
    for k, offset in enumerate((None, -1, 0, 1, 2)):
        values = random_values(rng)
        set_values(bench, values)
        await bench.submit(sig_pass_cmds(rng, fence_value=k))
        records.append(sig_record(cfg, k + 1, DONE, True, values))
        b_cycle = await record_response_cycle(bench, k + 1, bench.record_b_latency)
        if offset is None:
            await wait_fences(bench, k + 1)
            assert await read_sig(bench) == sig_view(records[0])
            continue
        # The pass ends (its registers change) at the clock edge after the response, so
        # the read whose AR handshake is at that edge is the one in the same cycle.
        status = await bench.access_at(b_cycle + 1 + offset, SIG_STATUS)
        seen = records[k] if offset > 0 else records[k - 1]
        assert status == seen[1], f"offset {offset}: status {status:#x}"
        await wait_fences(bench, k + 1)
        pass_num = await bench.read(SIG_PASS)
        sigs = [await bench.read(SIG_0 + 4 * r) for r in range(8)]
        assert (pass_num, sigs) == (seen[0], seen[2:10]), f"offset {offset}: latch"
        assert await read_sig(bench) == sig_view(records[k])


@cocotb.test()
async def test_sig_mismatch(dut):
    """SIG_MISMATCH, SIG_FIRST and interrupt bit 6, with clears in the cycle of a pass end."""
    bench = await start_sig_bench(dut, seed=45)
    rng = bench.rng
    bench.record_b_latency = 60
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=16, enable=0b11110111,
                           compare=0b01101110)
    cfg.expected = list(values)
    await bench.submit([cfg.command(rng)])

    def miss(*regions):
        """Sensor values that mismatch the expected ones in the given regions."""
        out = list(values)
        for r in regions:
            out[r] ^= 1 << rng.randrange(32)
        return out

    # (regions changed, write (address, data) and its offset from the pass end, then
    # SIG_MISMATCH, SIG_FIRST and whether interrupt bit 6 is left set)
    steps = [
        ((2,), None, 0x04, 1, True),
        ((5,), (SIG_MISMATCH, 0x04, 0), 0x20, 2, True),        # clear wins only for old bits
        ((2, 5), (IRQ_STATUS, IRQ_SIG, 0), 0x24, 2, True),     # new event keeps bit 6
        ((5,), (SIG_MISMATCH, 0x04, 1), 0x20, 2, True),        # clear after the pass end
        ((2,), (SIG_MISMATCH, 0x20, 0), 0x04, 5, True),        # nothing left: new first pass
        ((2,), (SIG_MISMATCH, 0x04, 0), 0x04, 6, True),        # the pass sets the cleared bit
        ((0, 3, 4), (SIG_MISMATCH, 0xFF, -1), 0x00, 6, False),  # no compare, or region off
    ]
    for k, (regions, write, mismatch, first, irq) in enumerate(steps):
        await bench.write(IRQ_STATUS, IRQ_SIG)
        pass_values = miss(*regions)
        set_values(bench, pass_values)
        await bench.submit(sig_pass_cmds(rng, fence_value=k))
        record = sig_record(cfg, k + 1, DONE, True, pass_values)
        b_cycle = await record_response_cycle(bench, k + 1, bench.record_b_latency)
        if write:
            addr, data, offset = write
            # a write executes one cycle after its AW and W handshake
            assert await bench.access_at(b_cycle + offset, addr, data) == 0
        await wait_fences(bench, k + 1)
        assert bench.record_writes[-1][1:] == (cfg.address(k), record)
        assert await bench.read(SIG_MISMATCH) == mismatch, f"step {k}"
        assert await bench.read(SIG_FIRST) == first, f"step {k}"
        assert bool(await bench.read(IRQ_STATUS) & IRQ_SIG) == irq, f"step {k}"
        assert bool(record[1] & 0xFF) == irq


@cocotb.test()
async def test_sig_abort_after_render(dut):
    """Once the render phase of a pass with regions has ended, host abort, bus error and time
    limit no longer abort it, from the cycle of render done on. A write error reported in that
    cycle was pending before it and still aborts."""
    bench = await start_sig_bench(dut, seed=46)
    rng = bench.rng
    bench.record_b_latency = 40
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=32, enable=0x5A, compare=0x5A)
    cfg.expected = list(values)
    await bench.submit([cfg.command(rng)])

    # (source, cycle of the request relative to render done, status); a bus error is a write
    # error pending from the cycle before its report, so the one at 2 comes from a response in
    # the cycle of render done
    cases = [("host", -1, HOST_ABORT), ("host", 0, DONE), ("host", 1, DONE), ("host", 30, DONE),
             ("bus", -1, BUS_ERROR), ("bus", 0, BUS_ERROR), ("bus", 2, DONE), ("bus", 20, DONE)]
    for k, (source, offset, status) in enumerate(cases):
        await bench.write(IRQ_STATUS, 0x7F)
        await bench.submit(sig_pass_cmds(rng, fence_value=k))
        await bench.wait_for(lambda: len(bench.pending_render) > k, text="render start")
        render_done = bench.pending_render[k]
        if source == "host":
            # CTRL.ABORT acts in the cycle after its AW and W handshake
            await bench.access_at(render_done + offset - 1, CTRL, 3)
        else:
            while bench.cycle < render_done + offset - 3:
                await FallingEdge(dut.clk_i)
            bench.report_error(render_done + offset, 0xBAD00000 + k, 0xA)
        await wait_fences(bench, k + 1)
        text = f"{source} at {offset}"
        assert event_cycles(bench, "render_done")[-1] == render_done, text
        assert fence_records(bench)[-1][1][:2] == [k, status], text
        assert bench.record_writes[-1][1:] == (cfg.address(k),
                                               sig_record(cfg, k + 1, status, True, values)), text
        aborted = [c for c in event_cycles(bench, "abort") if c > render_done - 20]
        assert bool(aborted) == (status != DONE), text
        irq = await bench.read(IRQ_STATUS)
        if source == "bus":
            assert irq & IRQ_BUS, text
            assert await bench.read(ERR_ADDR) == 0xBAD00000 + k, text
        else:
            assert not irq & (IRQ_BUS | IRQ_CMD | IRQ_TIME), text
    assert await bench.read(PASS_COUNT) == len(cases)

    # a time limit that runs out while the record is written is ignored, one that runs out
    # before render done aborts
    bench.record_b_latency = 500
    await bench.write(TIME_LIMIT, 300)
    await bench.write(IRQ_STATUS, 0x7F)
    await bench.submit(sig_pass_cmds(rng, fence_value=20))
    await wait_fences(bench, len(cases) + 1, limit=40000)
    start = event_cycles(bench, "pass_start")[-1]
    assert event_cycles(bench, "render_done")[-1] - start < 290
    assert bench.fence_b == deque() and bench.b_cycles[-2][0] - start > 310
    assert fence_records(bench)[-1][1][:2] == [20, DONE]
    assert not (await bench.read(IRQ_STATUS)) & IRQ_TIME
    bench.record_b_latency = 5
    bench.geom_delay = 2000
    await bench.submit(sig_pass_cmds(rng, fence_value=21))
    await wait_fences(bench, len(cases) + 2, limit=40000)
    assert fence_records(bench)[-1][1][:2] == [21, TIME_LIMIT_ST]
    assert bench.record_writes[-1][2][1] >> 24 == TIME_LIMIT_ST
    assert (await bench.read(IRQ_STATUS)) & IRQ_TIME


@cocotb.test()
async def test_sig_record_error(dut):
    """An error response to the record: bus-error interrupt, ERR_ADDR and ERR_INFO, record-failed
    bit, and neither an abort nor a second write."""
    bench = await start_sig_bench(dut, seed=47)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=4, enable=0xF0, compare=0x30)
    await bench.submit([cfg.command(rng)])
    bench.b_err_addrs.add(cfg.address(0))
    await bench.submit(sig_pass_cmds(rng, fence_value=1))
    await wait_fences(bench, 1)
    await ClockCycles(dut.clk_i, 10)
    record = sig_record(cfg, 1, DONE, True, values)
    assert [r[1:] for r in bench.record_writes] == [(cfg.address(0), record)]
    assert fence_records(bench) == [(FENCE_BASE + 16, [1, DONE, 0, 0])]
    assert event_cycles(bench, "abort") == []
    assert (await bench.read(IRQ_STATUS)) & IRQ_BUS
    assert await bench.read(ERR_ADDR) == cfg.address(0)
    assert await bench.read(ERR_INFO) == BUS_ERROR | 0x8 | (1 << 4)
    assert await read_sig(bench) == sig_view(record, failed=True)
    assert await bench.read(PASS_COUNT) == 1

    # the next pass writes the next slot and clears the failed bit
    await bench.write(IRQ_STATUS, 0x7F)
    await bench.submit(sig_pass_cmds(rng, fence_value=2))
    await wait_fences(bench, 2)
    record = sig_record(cfg, 2, DONE, True, values)
    assert bench.record_writes[-1][1:] == (cfg.address(1), record)
    assert fence_records(bench)[-1] == (FENCE_BASE + 32, [2, DONE, 0, 0])
    assert await read_sig(bench) == sig_view(record)
    assert not (await bench.read(IRQ_STATUS)) & IRQ_BUS


@cocotb.test()
async def test_sig_store_off(dut):
    """A pass with store off writes its record with valid clear, status 0 and no mismatch."""
    bench = await start_sig_bench(dut, seed=48)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=1, enable=0xFF, compare=0xFF)
    await bench.submit([cfg.command(rng)] + sig_pass_cmds(rng, store=False, fence_value=1))
    await wait_fences(bench, 1)
    record = sig_record(cfg, 1, DONE, False, values)
    assert record[1] == (0xFF << 8) | (0xFF << 16) and record[2:10] == [0] * 8
    assert bench.record_writes[0][1:] == (cfg.address(0), record)
    assert await read_sig(bench) == sig_view(record)
    assert await bench.read(SIG_MISMATCH) == 0
    assert not (await bench.read(IRQ_STATUS)) & IRQ_SIG


@cocotb.test()
async def test_sig_behind_pass(dut):
    """A SIGNATURE behind END_PASS waits for that pass's record, also behind the skipped END_PASS
    of an aborted pass that still drains."""
    bench = await start_sig_bench(dut, seed=49)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    first = SigConfig.random(rng, base=RECORD_BASE, slots=8, enable=0x0F, compare=0x0F)
    second = SigConfig.random(rng, base=RECORD_BASE + 0x1000, slots=2, enable=0xF0, compare=0xF0)
    third = SigConfig.random(rng, base=RECORD_BASE + 0x2000, slots=4, enable=0x81, compare=0x81)
    second.expected[4] = values[4]

    # behind a pass still rendering
    bench.render_delay = 200
    await bench.submit([first.command(rng)] + sig_pass_cmds(rng) + [second.command(rng)] +
                       sig_pass_cmds(rng, fence_value=1))
    await wait_fences(bench, 1)
    assert [r[1:] for r in bench.record_writes] == [
        (first.address(0), sig_record(first, 1, DONE, True, values)),
        (second.address(0), sig_record(second, 2, DONE, True, values))]
    assert bench.sig_layouts == [first.layout(), second.layout()]
    assert not (await bench.read(IRQ_STATUS)) & IRQ_CMD

    # behind the skipped END_PASS of a pass that drains after a host abort
    bench.render_delay = 25
    bench.draw_ready_rate = 0.0
    bench.idle_hold = 150
    cmds = [begin_pass(layout_with(rng)), set_state(random_state(rng)), draw(), draw(), end_pass()]
    offsets = await bench.submit(cmds + [third.command(rng)] + sig_pass_cmds(rng, fence_value=2))
    await bench.wait_for(lambda: val(dut.draw_valid) == 1, text="draw")
    await ClockCycles(dut.clk_i, 60)
    await bench.write(CTRL, 3)
    bench.draw_ready_rate = 1.0
    await bench.wait_for(lambda: any(c > 0 for c in event_cycles(bench, "abort")), text="abort")
    await ClockCycles(dut.clk_i, 60)
    status = await bench.read(STATUS)
    assert status & 0x2 and not status & 0x8, f"status {status:#x}"
    assert await bench.read(RING_RPTR) == offsets[5], "SIGNATURE not waiting at its header"
    await wait_fences(bench, 2)
    assert [r[1:] for r in bench.record_writes[2:]] == [
        (second.address(1), sig_record(second, 3, HOST_ABORT, True, values)),
        (third.address(0), sig_record(third, 4, DONE, True, values))]
    assert bench.sig_layouts[2:] == [second.layout(), third.layout()]
    assert not (await bench.read(IRQ_STATUS)) & IRQ_CMD
    assert fence_records(bench)[-1] == (FENCE_BASE + 32, [2, DONE, 0, 0])


@cocotb.test()
async def test_sig_reset(dut):
    """A reset in a pass with regions writes no record and clears configuration and registers."""
    bench = await start_sig_bench(dut, seed=50)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=2, enable=0x11, compare=0x11)
    await bench.submit([cfg.command(rng)] + sig_pass_cmds(rng, fence_value=1))
    await wait_fences(bench, 1)
    assert await bench.read(SIG_PASS) == 0
    assert await bench.read(SIG_STATUS) != 0
    bench.render_delay = 100
    await bench.submit(sig_pass_cmds(rng, fence_value=2))
    await bench.wait_for(lambda: len(event_cycles(bench, "render_start")) == 2, text="render")
    await ClockCycles(dut.clk_i, 20)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    bench.fence_b.clear()
    bench.fence_open = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)
    assert val(dut.sig_enable) == 0 and val(dut.sig_rect) == 0
    for addr in (SIG_STATUS, SIG_PASS, SIG_MISMATCH, SIG_FIRST, IRQ_STATUS, PASS_COUNT):
        assert await bench.read(addr) == 0
    assert await bench.read(SIG_STATUS) == 0
    assert [await bench.read(SIG_0 + 4 * r) for r in range(8)] == [0] * 8

    bench.pending_render.clear()
    await ClockCycles(dut.clk_i, 200)
    assert len(bench.record_writes) == 1
    await bench.setup_ring(base=0x30000, size=4096)
    await bench.submit(sig_pass_cmds(rng, fence_value=3))
    await wait_fences(bench, 2)
    assert len(bench.record_writes) == 1
    assert bench.sig_layouts[-1] == signature_off().layout()


# COMMANDS BEHIND A SKIPPED END_PASS
async def abort_source(bench, source, k):
    """Aborts the running pass by a host write, a store error or the time limit."""
    if source == "host":
        await bench.write(CTRL, 3)
    elif source == "bus":
        bench.report_error(bench.cycle + 4, 0xBAD10000 + 64 * k, 0xA)
    await bench.wait_for(lambda: len(event_cycles(bench, "abort")) > k, text=f"abort {k}")
    if source == "time":
        await bench.write(TIME_LIMIT, 0)


@cocotb.test()
async def test_behind_skipped_end_pass(dut):
    """A command right behind the skipped END_PASS of an aborted pass waits at its header while
    the units drain, and runs as a command outside a pass once that pass has ended."""
    bench = await start_sig_bench(dut, seed=51)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=16, enable=0x33, compare=0x33)
    cfg.expected = list(values)
    status_of = {"host": HOST_ABORT, "bus": BUS_ERROR, "time": TIME_LIMIT_ST}

    # (command behind END_PASS, abort source, regions enabled)
    cases = [("begin", "host", False), ("begin", "bus", True), ("begin", "time", False),
             ("begin", "host", True), ("set_state", "host", False), ("draw", "bus", True),
             ("end_pass", "time", False), ("fence", "host", True), ("nop", "bus", False),
             ("signature", "time", True)]
    passes = fences = records = 0
    for k, (kind, source, regions) in enumerate(cases):
        text = f"{kind} behind a pass aborted by {source}"
        await bench.submit([(cfg if regions else signature_off()).command(rng)])
        slot = 0
        await bench.write(IRQ_STATUS, 0x7F)
        await bench.write(IRQ_ENABLE, IRQ_CMD)
        await bench.write(TIME_LIMIT, 250 if source == "time" else 0)
        bench.draw_ready_rate = 0.0
        bench.idle_hold = 150
        fence_value = 0x40 + k
        behind = {"begin": sig_pass_cmds(rng, fence_value=fence_value),
                  "set_state": [set_state(random_state(rng)), fence(FENCE_BASE + 16 * fence_value,
                                                                    fence_value)],
                  "draw": [draw(count=77), fence(FENCE_BASE + 16 * fence_value, fence_value)],
                  "end_pass": [end_pass(), fence(FENCE_BASE + 16 * fence_value, fence_value)],
                  "fence": [fence(FENCE_BASE + 16 * fence_value, fence_value)],
                  "nop": [nop(), fence(FENCE_BASE + 16 * fence_value, fence_value)],
                  "signature": [signature_off().command(rng),
                                fence(FENCE_BASE + 16 * fence_value, fence_value)]}[kind]
        head = [begin_pass(layout_with(rng)), set_state(random_state(rng)), draw(), draw(),
                end_pass()]
        offsets = await bench.submit(head + behind)
        draws_before = len(bench.draws)
        await bench.wait_for(lambda: val(dut.draw_valid) == 1, text="draw")
        await ClockCycles(dut.clk_i, 40)
        await abort_source(bench, source, k)
        abort = event_cycles(bench, "abort")[-1]
        bench.draw_ready_rate = 1.0
        passes += 1

        # the pass drains with the command waiting at its header
        await ClockCycles(dut.clk_i, 60)
        status = await bench.read(STATUS)
        assert status & 0x2 and not status & 0x8, f"{text}: status {status:#x} while draining"
        assert all(c < abort for c in event_cycles(bench, "abort_end")), f"{text}: pass ended"
        assert await bench.read(RING_RPTR) == offsets[5], f"{text}: command not waiting"
        assert not (await bench.read(IRQ_STATUS)) & IRQ_CMD, f"{text}: command error in the drain"
        await bench.write(IRQ_STATUS, 0x7F)   # so ERR_ADDR can take a later error
        await bench.wait_for(lambda: any(c > abort for c in event_cycles(bench, "abort_end")),
                             text="pass end")
        end = event_cycles(bench, "abort_end")[-1]
        if regions:
            records += 1
            await bench.wait_for(lambda: len(bench.record_writes) == records, text="record")
            assert bench.record_writes[-1][1:] == (
                cfg.address(slot), sig_record(cfg, passes, status_of[source], True, values))
            slot += 1
        fence_status = status_of[source]

        if kind in ("set_state", "draw"):
            # outside a pass: a command error once the pass has ended, and no abort
            await bench.wait_for(lambda: any(c > abort for c in event_cycles(bench, "irq")),
                                 text="error")
            assert event_cycles(bench, "irq")[-1] > end, f"{text}: error before the pass end"
            status = await bench.read(STATUS)
            assert status & 0x8 and not status & 0x2, f"{text}: status {status:#x}"
            assert await bench.read(RING_RPTR) == offsets[5]
            assert await bench.read(ERR_ADDR) == offsets[5]
            assert await bench.read(ERR_INFO) == CMD_ERROR
            await bench.write(RING_RPTR, offsets[6])
        elif kind == "begin":
            # a new pass that runs to its end
            passes += 1
            fence_status = DONE
            if regions:
                records += 1
        fences += 1
        await wait_fences(bench, fences)
        assert fence_records(bench)[-1] == (FENCE_BASE + 16 * fence_value,
                                            [fence_value, fence_status, 0, 0]), text
        assert bench.fence_writes[-1][0] > end, f"{text}: fence before the pass end"
        assert await bench.read(PASS_COUNT) == passes, text
        assert event_cycles(bench, "abort")[-1] == abort, f"{text}: a second abort"
        if kind != "begin":
            assert event_cycles(bench, "pass_start")[-1] < abort, f"{text}: a pass started"
        if kind in ("set_state", "draw"):
            assert (await bench.read(IRQ_STATUS)) & IRQ_CMD, text
        else:
            assert not (await bench.read(IRQ_STATUS)) & IRQ_CMD, f"{text}: command error"
            assert not (await bench.read(STATUS)) & 0x8, f"{text}: ring halted"

        # draws after the abort: the one in flight, then those of a new pass only
        late = bench.draws[draws_before:]
        if kind == "begin":
            assert [d["eop"] for d in late][-2:] == [0, 1], f"{text}: draws {late}"
            assert event_cycles(bench, "pass_start")[-1] > end, f"{text}: pass started early"
            assert len(bench.record_writes) == records, text
            if regions:
                assert bench.record_writes[-1][1:] == (
                    cfg.address(slot), sig_record(cfg, passes, DONE, True, values)), text
                assert bench.record_writes[-2][0] < event_cycles(bench, "pass_start")[-1], text
        else:
            assert all(not d["eop"] and d["count"] != 77 for d in late), f"{text}: draws {late}"
        if kind == "signature":
            assert val(dut.sig_enable) == 0, f"{text}: SIGNATURE not taken after the pass"
            assert bench.sig_layouts[-1] == cfg.layout()
    await bench.write(IRQ_ENABLE, 0x7F)


# ERROR RESPONSE TO THE LAST STORE
@cocotb.test()
async def test_store_error_after_render_done(dut):
    """An error response to the last store burst aborts the pass with a bus error, whether the
    arbiter reports it before render done or, held back by read errors, up to four cycles after
    it. The store's last response reaches the store four cycles before render done."""
    bench = await start_sig_bench(dut, seed=52)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=32, enable=0xC3, compare=0xC3)
    cfg.expected = list(values)
    plain = signature_off()
    response = -4    # the last store response at its client, from render done
    k = records = 0
    for regions in (True, False):
        await bench.submit([(cfg if regions else plain).command(rng)])
        slot = 0
        for report in (-2, -1, 0, 1, 2, 3, 4):
            text = f"report {report:+d} from render done, regions {regions}"
            held = report - response - 2
            await bench.write(IRQ_STATUS, 0x7F)
            await bench.submit(sig_pass_cmds(rng, fence_value=k))
            await bench.wait_for(lambda: len(bench.pending_render) > k, text="render start")
            render_done = bench.pending_render[k]
            while bench.cycle < render_done - 12:
                await FallingEdge(dut.clk_i)
            addr = 0xBAD20000 + 64 * k
            bench.report_error(render_done + report, addr, 0xA, held=held)
            await wait_fences(bench, k + 1)
            k += 1
            assert event_cycles(bench, "render_done")[-1] == render_done, text
            reported = [c for c in event_cycles(bench, "bus_err") if c > render_done - 20]
            assert reported == [render_done + report], f"{text}: reported at {reported}"
            assert fence_records(bench)[-1][1][:2] == [k - 1, BUS_ERROR], text
            assert [c for c in event_cycles(bench, "abort") if c > render_done - 20], text
            assert (await bench.read(IRQ_STATUS)) & IRQ_BUS, text
            assert await bench.read(ERR_ADDR) == addr, text
            assert await bench.read(ERR_INFO) == BUS_ERROR | 0x8 | (2 << 4), text
            if regions:
                records += 1
                assert bench.record_writes[-1][1:] == (
                    cfg.address(slot), sig_record(cfg, k, BUS_ERROR, True, values)), text
                slot += 1
                assert await read_sig(bench) == sig_view(bench.record_writes[-1][2])
                assert await bench.read(SIG_MISMATCH) == 0, text
            assert len(bench.record_writes) == records, text
            assert await bench.read(PASS_COUNT) == k, text

    # without an error the same passes complete
    for regions in (True, False):
        await bench.submit([(cfg if regions else plain).command(rng)] +
                           sig_pass_cmds(rng, fence_value=k))
        await wait_fences(bench, k + 1)
        k += 1
        assert fence_records(bench)[-1][1][:2] == [k - 1, DONE]
        if regions:
            records += 1
            assert bench.record_writes[-1][1:] == (cfg.address(0),
                                                   sig_record(cfg, k, DONE, True, values))
    assert len(bench.record_writes) == records


# REFUSED COMMANDS
async def wait_halt(bench, limit=5000):
    for _ in range(limit // 10):
        if (await bench.read(STATUS)) & 0x8:
            return
        await ClockCycles(bench.clk, 10)
    raise AssertionError("ring never halted")


@cocotb.test()
async def test_refused_command_changes_nothing(dut):
    """A SET_STATE outside a pass and a SIGNATURE with a misaligned base are refused at their
    header and change neither the draw state nor the signature configuration."""
    bench = await start_sig_bench(dut, seed=53)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE + 0x2000, slots=4, enable=0x5A, compare=0x0F)
    cfg.expected[1] = values[1]
    kept = random_state(rng)
    refused = [~word & 0xFFFFFFFF for word in kept]

    # the first pass sets the draw state and takes slot 0
    await bench.submit([cfg.command(rng), begin_pass(layout_with(rng)), set_state(kept),
                        draw(count=11), end_pass(), fence(FENCE_BASE + 16, 1)])
    await wait_fences(bench, 1)

    # SET_STATE outside a pass, then a pass with a draw after the restart
    offsets = await bench.submit([nop(), set_state(refused), begin_pass(layout_with(rng)),
                                  draw(count=22), end_pass(), fence(FENCE_BASE + 32, 2)])
    await wait_halt(bench)
    assert await bench.read(RING_RPTR) == offsets[1]
    assert await bench.read(ERR_ADDR) == offsets[1]
    assert await bench.read(ERR_INFO) == CMD_ERROR
    assert not (await bench.read(STATUS)) & 0x2, "a pass is active"
    await bench.write(IRQ_STATUS, 0x7F)
    await bench.write(RING_RPTR, offsets[2])
    await wait_fences(bench, 2)
    draws = [d for d in bench.draws if not d["eop"]]
    assert [d["count"] for d in draws] == [11, 22]
    assert bench.slot_writes == [(0, kept), (0, kept)], "refused SET_STATE reached the table"
    assert draws[1]["state"] == kept and draws[1]["draw_idx"] == 0
    assert fence_records(bench)[-1] == (FENCE_BASE + 32, [2, DONE, 0, 0])

    # SIGNATURE with a misaligned base and every other field changed
    bad = SigConfig.random(rng, base=RECORD_BASE + 0x8020, slots=2, enable=0xA5, compare=0xF0)
    offsets = await bench.submit([bad.command(rng), begin_pass(layout_with(rng)), draw(count=33),
                                  end_pass(), fence(FENCE_BASE + 48, 3)])
    await wait_halt(bench)
    assert await bench.read(RING_RPTR) == offsets[0]
    assert await bench.read(ERR_ADDR) == offsets[0]
    assert await bench.read(ERR_INFO) == CMD_ERROR
    assert val(dut.sig_enable) == cfg.enable, "refused SIGNATURE changed the enables"
    await bench.write(IRQ_STATUS, 0x7F)
    await bench.write(RING_RPTR, offsets[1])
    await wait_fences(bench, 3)

    # the third pass takes slot 2 of the first configuration, with its regions and values
    records = [(cfg.address(n), sig_record(cfg, n + 1, DONE, True, values)) for n in range(3)]
    assert [r[1:] for r in bench.record_writes] == records
    assert bench.sig_layouts == [cfg.layout()] * 3
    assert bench.slot_writes == [(0, kept)] * 3
    assert fence_records(bench)[-1] == (FENCE_BASE + 48, [3, DONE, 0, 0])
    assert await read_sig(bench) == sig_view(records[2][1])
    assert await bench.read(PASS_COUNT) == 3


# CUT-OFF SIGNATURE
@cocotb.test()
async def test_sig_cut_off(dut):
    """A SIGNATURE cut off after its second or its sixth beat, by a new read pointer or by a ring
    read error, leaves no region enabled: the pass behind it writes no record and leaves the SIG
    registers as they were. A complete SIGNATURE then takes effect with its record at slot 0."""
    bench = await start_sig_bench(dut, seed=54)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)

    # two passes under a complete configuration
    cfg = SigConfig.random(rng, base=RECORD_BASE + 0x1000, slots=4, enable=0x3C, compare=0x0C)
    await bench.submit([cfg.command(rng)])
    fences = 0
    for n in range(2):
        fences += 1
        await bench.submit(sig_pass_cmds(rng, fence_value=fences))
        await wait_fences(bench, fences)
    records = [(cfg.address(n), sig_record(cfg, n + 1, DONE, True, values)) for n in range(2)]
    assert [r[1:] for r in bench.record_writes] == records
    last = records[-1][1]

    # (how the command is cut off, beats taken before the cut)
    cases = [("restart", 2), ("error", 2), ("restart", 6), ("error", 6)]
    for how, taken in cases:
        text = f"{how} after {taken} beats"
        await bench.write(IRQ_STATUS, 0x7F)
        cut = SigConfig.random(rng, base=RECORD_BASE + 0x8000, slots=2, enable=0xFF, compare=0xFF)
        start = bench.place([cut.command(rng)])[0]
        resume = bench.wptr
        if how == "restart":
            # The write pointer covers the first beats only. The host then stops the ring and
            # points both pointers past the command, because a read pointer ahead of the write
            # pointer would mark the rest of the ring as written.
            await bench.write(RING_WPTR, start + 16 * taken)
            await ClockCycles(dut.clk_i, 200)
            assert await bench.read(RING_RPTR) == start, text
            await bench.write(CTRL, 0)
            await bench.write(RING_WPTR, resume)
            await bench.write(RING_RPTR, resume)
            assert await bench.read(RING_RPTR) == resume, text
            await bench.write(CTRL, 1)
        else:
            bench.ring_err_addrs.add(bench.ring_base + start + 16 * taken)
            await bench.write(RING_WPTR, resume)
            await wait_halt(bench)
            assert await bench.read(RING_RPTR) == start, text
            assert await bench.read(ERR_INFO) == RING_ERROR, text
            await bench.write(RING_RPTR, resume)
        assert val(dut.sig_enable) == 0, f"{text}: a region enabled"

        # the pass behind it has no region
        fences += 1
        await bench.submit(sig_pass_cmds(rng, fence_value=fences))
        await wait_fences(bench, fences)
        assert fence_records(bench)[-1] == (FENCE_BASE + 16 * fences, [fences, DONE, 0, 0]), text
        assert len(bench.record_writes) == 2, f"{text}: record written"
        assert bench.sig_layouts[-1][0] == 0, f"{text}: pass with regions"
        assert await read_sig(bench) == sig_view(last), text
        assert await bench.read(PASS_COUNT) == fences, text
        bench.ring_err_addrs.clear()

    # a complete SIGNATURE starts again at slot 0
    await bench.write(IRQ_STATUS, 0x7F)
    final = SigConfig.random(rng, base=RECORD_BASE + 0x4000, slots=8, enable=0x81, compare=0x01)
    fences += 1
    await bench.submit([final.command(rng)] + sig_pass_cmds(rng, fence_value=fences))
    await wait_fences(bench, fences)
    record = sig_record(final, fences, DONE, True, values)
    assert bench.record_writes[-1][1:] == (final.address(0), record)
    assert bench.sig_layouts[-1] == final.layout()
    assert await read_sig(bench) == sig_view(record)


@cocotb.test()
async def test_write_error_before_next_pass(dut):
    """An error response to a fence or a region record, with its delay swept around the
    BEGIN_PASS behind it, is reported before that pass starts and never aborts it."""
    bench = await start_sig_bench(dut, seed=53)
    rng = bench.rng
    values = random_values(rng)
    set_values(bench, values)
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=1, enable=0x81, compare=0)
    passes = 0
    gaps = {}

    # A fence inside the first pass, a fence between the passes, or the first pass's record.
    # NOPs behind the first END_PASS move the BEGIN_PASS against the response.
    cases = [("inside", delay, nops) for delay in (1, 6, 16) for nops in range(0, 14)]
    cases += [(kind, delay, 0) for kind in ("outside", "record") for delay in range(1, 25, 3)]
    for kind, delay, nops in cases:
        text = f"{kind}, response after {delay} cycles, {nops} NOPs"
        bench.b_latency = delay if kind != "record" else 5
        bench.record_b_latency = delay if kind == "record" else 5
        err_addr = cfg.address(0) if kind == "record" else FENCE_BASE + 0x4000 + 16 * delay
        bench.b_err_addrs = {err_addr}
        ok_value = 0x100 + delay
        first = sig_pass_cmds(rng)
        if kind == "inside":
            first.insert(-1, fence(err_addr, delay))
        first = [(cfg if kind == "record" else signature_off()).command(rng)] + first
        first += [nop()] * nops
        second = sig_pass_cmds(rng) + [fence(FENCE_BASE + 16 * ok_value, ok_value)]
        await bench.write(IRQ_STATUS, 0x7F)
        fences = len(bench.fence_writes)
        if kind == "outside":
            await bench.submit(first)
            await bench.wait_idle()
            first = [fence(err_addr, delay)]
        start = len(bench.events)
        await bench.submit(first + second)
        passes += 2
        await wait_fences(bench, fences + (1 if kind == "record" else 2))
        await bench.wait_idle()

        events = bench.events[start:]
        assert [e for e in events if e[1] == "abort"] == [], text
        errors = [e for e in events if e[1] == "bus_err"]
        reports = 2 if kind == "record" else 1
        assert [e[2] for e in errors] == [8 | FENCE_CLIENT] * reports, f"{text}: {errors}"
        response = [c for c, addr in bench.b_cycles if addr == err_addr][-reports]
        last_start = [e[0] for e in events if e[1] == "pass_start"][-1]
        assert errors[0][0] < last_start, f"{text}: reported in cycle {errors[0][0]}, " \
            f"next pass started in cycle {last_start}"
        gaps.setdefault(kind, []).append(last_start - response)
        assert fence_records(bench)[-1] == (FENCE_BASE + 16 * ok_value,
                                            [ok_value, DONE, 0, 0]), text
        assert (await bench.read(IRQ_STATUS)) & IRQ_BUS, text
        assert await bench.read(ERR_ADDR) == err_addr, text
        assert await bench.read(ERR_INFO) == BUS_ERROR | 0x8 | (FENCE_CLIENT << 4), text
        assert await bench.read(PASS_COUNT) == passes, text
    dut._log.info(f"cycles from the error response to the next pass start: {gaps}")

    # The earliest start is 4 cycles after the response, when the BEGIN_PASS waited for the
    # report. Later starts show the response ahead of the BEGIN_PASS.
    assert 4 in gaps["inside"] and max(gaps["inside"]) > 8, gaps


# HIERARCHICAL DEPTH
def hiz_pass(rng, flags, fence_value=None):
    layout = random_layout(rng)
    layout[8] = flags
    cmds = [begin_pass(layout), set_state(random_state(rng)), draw(), end_pass()]
    if fence_value is not None:
        cmds.append(fence(FENCE_BASE + 16 * fence_value, fence_value))
    return cmds


def check_hiz_edges(bench):
    """HIZ_DROPPED moves only at pass-end edges, to the count of the pass that ended there."""
    assert bench.hiz_moved == [], f"HIZ_DROPPED moved outside a pass-end edge: {bench.hiz_moved}"
    assert len(bench.hiz_after) == len(bench.drop_counts)


@cocotb.test()
async def test_hiz_flag(dut):
    """BEGIN_PASS word 9 bit 2 reaches the pass layout as hiz_en, and bits above it are ignored."""
    bench = Bench(dut, seed=60)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=4096)
    rng = bench.rng
    flags = [0, 4, 3, 7, 1, 5, 2, 6] + [rng.getrandbits(32) for _ in range(6)]
    words = []
    for k, flag in enumerate(flags):
        cmds = hiz_pass(rng, flag, fence_value=k + 1)
        words.append(cmds[0][1:26])
        await bench.feed(cmds)
    await wait_fences(bench, len(flags))
    assert bench.layouts == [expected_layout(w) for w in words]
    assert [layout[8] >> 2 for layout in bench.layouts] == [(f >> 2) & 1 for f in flags]


@cocotb.test()
async def test_hiz_dropped_count(dut):
    """HIZ_DROPPED counts the hiz_drop pulses of a completed pass with its valid bit set, also 0
    with no drop, and changes at the pass-end edge together with PASS_COUNT."""
    bench = await start_sig_bench(dut, seed=61)
    rng = bench.rng
    set_values(bench, random_values(rng))
    await bench.write(IRQ_STATUS, 0x7F)
    passes = 0
    for rate in (0.3, 0.0, 1.0, 0.05):
        bench.drop_rate = rate
        await bench.submit(hiz_pass(rng, 4 * rng.getrandbits(1), fence_value=passes + 1))
        passes += 1
        await wait_fences(bench, passes)
        count = bench.drop_counts[-1]
        assert (count > 0) == (rate > 0)
        assert await bench.read(HIZ_DROPPED) == hiz_dropped(count, True), f"rate {rate}"
        assert bench.hiz_after[-1] == hiz_dropped(count, True)
    assert await bench.read(PASS_COUNT) == passes

    # A read whose AR handshake is at the pass-end edge sees the pass before, as for PASS_COUNT
    bench.record_b_latency = 60
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=4, enable=0x01, compare=0)
    await bench.submit([cfg.command(rng)])
    for k, (addr, offset) in enumerate(((HIZ_DROPPED, 0), (HIZ_DROPPED, 1), (PASS_COUNT, 0),
                                        (PASS_COUNT, 1))):
        bench.drop_rate = 0.5
        before = await bench.read(addr)
        await bench.submit(hiz_pass(rng, 4, fence_value=passes + 1))
        passes += 1
        b_cycle = await record_response_cycle(bench, k + 1, bench.record_b_latency)
        got = await bench.access_at(b_cycle + 1 + offset, addr)
        await wait_fences(bench, passes)
        after = hiz_dropped(bench.drop_counts[-1], True) if addr == HIZ_DROPPED else passes
        assert after != before
        assert got == (before if offset == 0 else after), f"{addr:#x} at offset {offset}: {got:#x}"
        assert await bench.read(addr) == after
        pass_end = event_cycles(bench, "pass_end")[-1]
        assert pass_end == b_cycle + 1, (pass_end, b_cycle)
    check_hiz_edges(bench)
    assert bench.hiz_after == [hiz_dropped(n, True) for n in bench.drop_counts]


@cocotb.test()
async def test_hiz_dropped_saturates(dut):
    """The count of a pass holds at 2^31 - 1."""
    bench = Bench(dut, seed=62)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)
    rng = bench.rng
    bench.drop_rate = 1.0
    bench.geom_delay = 60
    await bench.submit(hiz_pass(rng, 4, fence_value=1))
    await bench.wait_for(lambda: bench.drops >= 5, text="drops")
    await FallingEdge(dut.clk_i)
    dut.u_dut.u_regs.hiz_count_q.value = (1 << 31) - 3
    await wait_fences(bench, 1)
    assert bench.drop_counts[0] > 20
    assert await bench.read(HIZ_DROPPED) == 0xFFFFFFFF
    await bench.submit(hiz_pass(rng, 4, fence_value=2))
    await wait_fences(bench, 2)
    assert await bench.read(HIZ_DROPPED) == hiz_dropped(bench.drop_counts[1], True)
    check_hiz_edges(bench)


@cocotb.test()
async def test_hiz_dropped_abort(dut):
    """A pass ended by a host abort, a bus error, the time limit or a command error leaves the
    valid bit clear with the blocks it dropped, and the next completed pass sets it again."""
    bench = Bench(dut, seed=63)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=4096)
    rng = bench.rng
    bench.drop_rate = 0.4
    bench.geom_delay = 300
    bench.idle_hold = 60
    expected = []
    for k, source in enumerate(("host", "bus", "time", "command", None)):
        await bench.write(IRQ_STATUS, 0x7F)
        await bench.write(TIME_LIMIT, 150 if source == "time" else 0)
        cmds = hiz_pass(rng, 4)
        if source == "command":
            cmds.insert(3, command(0x7F, [], beats=1))
        await bench.submit(cmds)
        await bench.wait_for(lambda: len(event_cycles(bench, "pass_start")) > k, text="pass start")
        await bench.wait_for(lambda: bench.drops >= 10 or bench.drop_counts[k:], text="drops")
        if source == "host":
            await bench.write(CTRL, 3)
        elif source == "bus":
            bench.report_error(bench.cycle + 4, 0xBAD00000, 8 | 2)
        await bench.wait_for(lambda: bench.drop_counts[k:], text="pass end")
        if source == "command":
            await bench.write(RING_RPTR, bench.wptr)
        await bench.submit([fence(FENCE_BASE + 16 * (k + 1), k + 1)])
        await wait_fences(bench, k + 1)
        status = {"host": HOST_ABORT, "bus": BUS_ERROR, "time": TIME_LIMIT_ST,
                  "command": CMD_ERROR, None: DONE}[source]
        assert fence_records(bench)[-1][1][1] == status, source
        expected.append(hiz_dropped(bench.drop_counts[-1], source is None))
        assert await bench.read(HIZ_DROPPED) == expected[-1], source
    assert bench.hiz_after == expected
    assert all(n >= 10 for n in bench.drop_counts)
    check_hiz_edges(bench)


@cocotb.test()
async def test_hiz_dropped_reset(dut):
    """A reset in mid-pass clears HIZ_DROPPED, which a read in the first cycle after reset shows,
    and the next pass counts from 0."""
    bench = Bench(dut, seed=64)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=1024)
    rng = bench.rng
    bench.drop_rate = 0.5
    bench.geom_delay = 200
    await bench.submit(hiz_pass(rng, 4, fence_value=1))
    await wait_fences(bench, 1)
    assert await bench.read(HIZ_DROPPED) == hiz_dropped(bench.drop_counts[0], True) != 0
    await bench.submit(hiz_pass(rng, 4, fence_value=2))
    await bench.wait_for(lambda: len(event_cycles(bench, "pass_start")) == 2, text="pass start")
    await bench.wait_for(lambda: bench.drops >= 20, text="drops")
    assert val(dut.u_dut.pass_active) == 1

    # reset with drops going on, then a read in the first cycle after it
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    bench.ring_bursts.clear()
    bench.fence_b.clear()
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.s_axil_araddr.value = HIZ_DROPPED
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    bench.lite_busy = True
    result = None
    for _ in range(10):
        await ReadOnly()
        taken = val(dut.s_axil_arready)
        if val(dut.s_axil_rvalid):
            result = (val(dut.s_axil_rdata), val(dut.s_axil_rresp))
        await FallingEdge(dut.clk_i)
        if taken:
            dut.s_axil_arvalid.value = 0
        if result is not None:
            break
    assert result == (0, 0), f"read after reset gave {result}"
    dut.s_axil_rready.value = 0
    bench.lite_busy = False
    bench.drop_on = False

    bench.hiz_moved.clear()
    bench.drop_counts.clear()
    bench.hiz_after.clear()
    bench.fence_writes.clear()
    await bench.setup_ring(base=0x30000, size=1024)
    await bench.submit(hiz_pass(rng, 0, fence_value=3))
    await wait_fences(bench, 1)
    assert await bench.read(HIZ_DROPPED) == hiz_dropped(bench.drop_counts[0], True)
    assert await bench.read(PASS_COUNT) == 1
    check_hiz_edges(bench)


# FENCES INSIDE A PASS
def fence_pass(rng, first, count, tail=True):
    """A pass with a DRAW and a FENCE count times, then END_PASS and one more FENCE."""
    cmds = [begin_pass(layout_with(rng)), set_state(random_state(rng))]
    for k in range(first, first + count):
        cmds += [draw(count=3), fence(FENCE_BASE + 16 * k, k)]
    cmds.append(end_pass())
    if tail:
        cmds.append(fence(FENCE_BASE + 16 * (first + count), first + count))
    return cmds


def fence_list(values, status):
    return [(FENCE_BASE + 16 * k, [k, status, 0, 0]) for k in values]


@cocotb.test()
async def test_fences_in_pass(dut):
    """Five and sixteen FENCEs inside a pass are written in ring order with status 0 once the pass
    has ended, also while the fences of the pass before still wait at its BEGIN_PASS."""
    bench = Bench(dut, seed=70)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=4096)
    rng = bench.rng
    await bench.submit(fence_pass(rng, 0, 5))
    await wait_fences(bench, 6)
    await bench.wait_idle()
    assert fence_records(bench) == fence_list(range(6), DONE)
    assert await bench.read(RING_RPTR) == bench.wptr
    assert await bench.read(PASS_COUNT) == 1

    # slow responses keep the sixteen fences of one pass queued behind the next BEGIN_PASS
    bench.b_latency = 150
    await bench.submit(fence_pass(rng, 6, 16, tail=False) + fence_pass(rng, 22, 16))
    await wait_fences(bench, 39, limit=40000)
    await bench.wait_idle()
    assert fence_records(bench) == fence_list(range(39), DONE)
    third = event_cycles(bench, "pass_start")[2]
    assert third > bench.b_cycles[21][0], "BEGIN_PASS did not wait for the fences before it"
    assert await bench.read(PASS_COUNT) == 3
    assert not (await bench.read(IRQ_STATUS)) & IRQ_CMD
    assert await bench.read(RING_RPTR) == bench.wptr


@cocotb.test()
async def test_fence_overflow(dut):
    """The seventeenth FENCE inside a pass is a command error: the ring halts at it and the
    sixteen before it are written with status 1 after the pass end."""
    bench = Bench(dut, seed=71)
    await bench.start()
    await bench.write(IRQ_ENABLE, IRQ_CMD)
    await bench.setup_ring(base=0x30000, size=4096)
    rng = bench.rng
    cmds = fence_pass(rng, 0, 17)
    offsets = await bench.submit(cmds)
    bad = offsets[2 + 2 * 16 + 1]
    await wait_halt(bench)
    await bench.wait_for(lambda: len(bench.fence_writes) >= 16 and not bench.fence_b,
                         text="16 fences")
    await ClockCycles(dut.clk_i, 50)
    status = await bench.read(STATUS)
    assert status & 0x8 and not status & 0x2, f"status {status:#x}"
    assert await bench.read(RING_RPTR) == bad
    assert await bench.read(ERR_ADDR) == bad
    assert await bench.read(ERR_INFO) == CMD_ERROR
    assert await bench.read(IRQ_STATUS) & IRQ_CMD
    assert fence_records(bench) == fence_list(range(16), CMD_ERROR)
    assert len([d for d in bench.draws if not d["eop"]]) == 17
    assert await bench.read(PASS_COUNT) == 1

    # resumed behind the refused FENCE, the END_PASS is outside a pass and the last fence
    # reports the aborted pass
    await bench.write(RING_RPTR, offsets[-2])
    await wait_fences(bench, 17)
    assert fence_records(bench) == fence_list(range(16), CMD_ERROR) + fence_list([17], CMD_ERROR)
    assert not (await bench.read(STATUS)) & 0x8


@cocotb.test()
async def test_fences_in_aborted_pass(dut):
    """FENCEs taken before a host abort are written with its status after the pass end. Those in
    the skipped rest of the pass are skipped and do not count, so twenty in the pass are no
    command error."""
    bench = Bench(dut, seed=72)
    await bench.start()
    await bench.setup_ring(base=0x30000, size=4096)
    rng = bench.rng
    bench.draw_ready_rate = 0.0
    bench.idle_hold = 300
    cmds = [begin_pass(layout_with(rng)), set_state(random_state(rng))]
    cmds += [fence(FENCE_BASE + 16 * k, k) for k in range(12)] + [draw()]
    cmds += [fence(FENCE_BASE + 16 * k, k) for k in range(12, 20)]
    cmds += [end_pass(), fence(FENCE_BASE + 16 * 20, 20)]
    offsets = await bench.submit(cmds)
    await bench.wait_for(lambda: val(dut.draw_valid) == 1, text="draw")
    await ClockCycles(dut.clk_i, 20)
    await bench.write(CTRL, 3)
    bench.draw_ready_rate = 1.0
    await bench.wait_for(lambda: val(dut.abort) == 1, text="abort")
    await ClockCycles(dut.clk_i, 100)
    assert val(dut.abort) == 1
    assert await bench.read(RING_RPTR) == offsets[-1], "last FENCE not waiting for the pass end"
    await wait_fences(bench, 13)
    await bench.wait_idle()
    assert fence_records(bench) == fence_list(list(range(12)) + [20], HOST_ABORT)
    assert not (await bench.read(STATUS)) & 0x8
    assert not (await bench.read(IRQ_STATUS)) & IRQ_CMD
    assert await bench.read(RING_RPTR) == bench.wptr


# DRAW STATE AFTER RESET
def draw_state_seen(dut):
    value = dut.draw_state.value
    return int(value) if value.is_resolvable else None


@cocotb.test()
async def test_draw_before_state(dut):
    """A DRAW before any SET_STATE since reset uses the all-zero draw state, after power-up and
    after a reset that follows a pass with its own state."""
    bench = Bench(dut, seed=73)
    bench.draw_ready_rate = 1.0
    await bench.start()
    rng = bench.rng
    ring = [begin_pass(layout_with(rng)), draw(stride=48), end_pass(), fence(FENCE_BASE, 1)]
    ref = Reference()
    for words in ring:
        ref.run(words)
    assert ref.slots == [(0, [0] * 8)]

    async def run_ring():
        states = []
        bench.draws.clear()
        bench.slot_writes.clear()
        bench.fence_writes.clear()
        await bench.setup_ring(base=0x30000, size=1024)
        await bench.submit(ring)
        await bench.wait_for(lambda: val(dut.draw_valid) == 1, text="draw")
        await ReadOnly()
        states.append(draw_state_seen(dut))
        await wait_fences(bench, 1)
        check_draws(bench, ref)
        assert fence_records(bench) == [(FENCE_BASE, [1, DONE, 0, 0])]
        return states

    assert await run_ring() == [0], "draw state after power-up"

    # a pass with a state of its own, then a reset between passes
    await bench.submit([begin_pass(layout_with(rng)), set_state(random_state(rng)), draw(),
                        end_pass(), fence(FENCE_BASE + 16, 2)])
    await wait_fences(bench, 2)
    await bench.wait_idle()
    assert any(bench.slot_writes[-1][1]), "the state of the second pass is zero"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    assert await run_ring() == [0], "draw state after reset"


# SIGNATURE RECORD BEATS
@cocotb.test()
async def test_record_beats_registered(dut):
    """The record's write beats come from the signatures that the signature unit takes at the
    record's start, with the record's AW and first W two cycles after render done and its four
    beats back to back."""
    bench = await start_sig_bench(dut, seed=74)
    rng = bench.rng
    sig = dut.u_dut.u_sig
    beats = []
    mismatched = []

    async def watch():
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if val(sig.record_open_o) and val(dut.fence_w_valid):
                if val(sig.rec_values_q) != val(sig.values):
                    mismatched.append(bench.cycle)
                beats.append((bench.cycle, val(dut.fence_w_ready)))

    watcher = cocotb.start_soon(watch())
    cfg = SigConfig.random(rng, base=RECORD_BASE, slots=4, enable=0xFF, compare=0x3C)
    await bench.submit([cfg.command(rng)])
    for k, store in enumerate((True, False, True)):
        values = random_values(rng)
        set_values(bench, values)
        beats.clear()
        await bench.submit(sig_pass_cmds(rng, store=store, fence_value=k))
        await wait_fences(bench, k + 1)
        assert bench.record_writes[-1][1:] == (cfg.address(k),
                                               sig_record(cfg, k + 1, DONE, store, values))
        done = event_cycles(bench, "render_done")[-1]
        aw = [c for c, kind, addr in bench.events if kind == "aw_valid" and addr == cfg.address(k)]
        assert aw[-1] == done + 2, f"pass {k}: AW valid {aw[-1] - done} cycles after render done"
        cycles = [c for c, _ in beats]
        assert cycles[0] == done + 2 and cycles == list(range(cycles[0], cycles[0] + len(cycles)))
        assert sum(ready for _, ready in beats) == 4
    watcher.cancel()
    assert mismatched == [], f"record signatures differ from the live ones in cycles {mismatched}"
