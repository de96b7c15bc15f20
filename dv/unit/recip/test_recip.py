import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from recip_model import recip

LATENCY = 10


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    dut.stall_i.value = 0
    dut.valid_i.value = 0
    dut.a_i.value = 1
    await ClockCycles(dut.clk_i, 3)
    assert dut.valid_o.value == 0
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def run_stream(dut, values, stall_rate=0.0, rng=None):
    """Drives one value per unstalled cycle and checks every result in order."""
    expected = []
    results = []

    async def monitor():
        while len(results) < len(values):
            await RisingEdge(dut.clk_i)
            if dut.valid_o.value == 1 and dut.stall_i.value == 0:
                results.append((int(dut.r_o.value), int(dut.e_o.value)))

    mon = cocotb.start_soon(monitor())
    index = 0
    cycles = 0
    while index < len(values):
        await FallingEdge(dut.clk_i)
        stall = rng is not None and rng.random() < stall_rate
        dut.stall_i.value = int(stall)
        if not stall:
            dut.valid_i.value = 1
            dut.a_i.value = values[index]
            expected.append(recip(values[index]))
            index += 1
        cycles += 1
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.valid_i.value = 0
    dut.stall_i.value = 0
    await ClockCycles(dut.clk_i, LATENCY + 4)
    mon.cancel()
    assert len(results) == len(values), f"{len(results)} results for {len(values)} inputs"
    for a, got, want in zip(values, results, expected):
        assert got == want, f"a={a:#x}: got r={got[0]:#x} e={got[1]}, want r={want[0]:#x} e={want[1]}"


@cocotb.test()
async def test_edges(dut):
    """Powers of two, their neighbours, 1 and 2^47-1."""
    await start(dut)
    values = [1, 2, 3, 2**47 - 1, 2**48 - 1]
    for e in range(48):
        values += [2**e, 2**e + 1, 2**e - 1 if e else 1, (2**e) * 3 // 2 or 1]
    for index in range(128):
        values.append((128 + index) << 24)
        values.append(((129 + index) << 24) - 1)
    await run_stream(dut, [v for v in values if v >= 1])


@cocotb.test()
async def test_random(dut):
    """Random widths and values, back to back."""
    await start(dut)
    rng = random.Random(7)
    values = [rng.randrange(1, 2 ** rng.randint(1, 48)) for _ in range(3000)]
    await run_stream(dut, values)


@cocotb.test()
async def test_stall(dut):
    """Random stalls freeze the pipeline without losing or repeating a result."""
    await start(dut)
    rng = random.Random(11)
    values = [rng.randrange(1, 2**48) for _ in range(800)]
    await run_stream(dut, values, stall_rate=0.3, rng=rng)


@cocotb.test()
async def test_latency(dut):
    """A lone input in cycle 0 gives its result in cycle LATENCY."""
    await start(dut)
    await FallingEdge(dut.clk_i)
    dut.valid_i.value = 1
    dut.a_i.value = 12345
    for cycle in range(1, LATENCY + 3):
        await FallingEdge(dut.clk_i)
        dut.valid_i.value = 0
        assert int(dut.valid_o.value) == (1 if cycle == LATENCY else 0), f"cycle {cycle}"
        if cycle == LATENCY:
            assert (int(dut.r_o.value), int(dut.e_o.value)) == recip(12345)
