import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from cmd_bench import (
    CNT_CULL, CNT_REJECT, CTRL, ERR_ADDR, ERR_INFO, ID, IRQ_BUS, IRQ_CMD, IRQ_ENABLE, IRQ_FENCE,
    IRQ_PASS, IRQ_POOL, IRQ_STATUS, IRQ_TIME, LAST_TILE, PASS_COUNT, POOL_EXT_ARM, POOL_EXT_BASE,
    POOL_EXT_END, RING_BASE, RING_RPTR, RING_SIZE, RING_WPTR, STATUS, TIME_LIMIT, VERSION,
    BUS_ERROR, CMD_ERROR, DONE, HOST_ABORT, RING_ERROR, TIME_LIMIT_ST, DRAW_STATES,
    Bench, Reference, begin_pass, command, draw, end_pass, expected_layout, fence, nop,
    random_layout, random_state, set_state, val)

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
    assert await bench.read(VERSION) == 0x00010000
    for addr in (CTRL, IRQ_STATUS, IRQ_ENABLE, RING_BASE, RING_SIZE, RING_RPTR, RING_WPTR,
                 TIME_LIMIT, ERR_ADDR, ERR_INFO, POOL_EXT_BASE, POOL_EXT_END, POOL_EXT_ARM,
                 CNT_REJECT, CNT_CULL, LAST_TILE, PASS_COUNT):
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
    assert await bench.read(IRQ_ENABLE) == 0x3F
    await bench.write(CTRL, 0xFFFFFFFD)
    assert await bench.read(CTRL) == 1
    await bench.write(CTRL, 0x2)
    assert await bench.read(CTRL) == 0

    # read-only registers ignore writes
    for addr in (ID, VERSION, STATUS, ERR_ADDR, ERR_INFO, LAST_TILE, PASS_COUNT):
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
    for addr in (0x050, 0x100, 0xFFC):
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
        bench.pulse("bus_err_addr", 0xDEAD0040, length=2)
        bench.pulse("bus_err_client", 0xA, length=2)
        bench.pulse("bus_err", 1)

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
