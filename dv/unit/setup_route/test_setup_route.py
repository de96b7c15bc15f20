"""Setup router: destination of each primitive and in-order merge of the tokens."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

HANDSHAKE_LIMIT = 5000  # cycles a primitive may wait for ready


def to_line(kind, fill, eop):
    return not eop and (kind != 2 or fill == 2)


class SetupUnit:
    """A setup unit that answers each primitive with tokens after a random delay."""

    def __init__(self, dut, name, rng):
        self.dut, self.name, self.rng = dut, name, rng
        self.queue = deque()
        self.received = []
        self.cycle = 0

    def sig(self, suffix):
        return getattr(self.dut, f"{self.name}_{suffix}")

    async def run(self):
        """Drives at the falling edge and samples the handshakes a nanosecond later."""
        self.sig("ready_i").value = 0
        self.sig("rec_valid_i").value = 0
        pending = deque()
        held = False
        while True:
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            while pending and pending[0][0] <= self.cycle:
                _, tag = pending.popleft()
                self.queue.extend(self.tokens(tag))
            ready = int(self.rng.randrange(100) < 70)
            self.sig("ready_i").value = ready
            # A token once offered stays offered until taken
            valid = int(bool(self.queue) and (held or self.rng.randrange(100) < 80))
            held = False
            if valid:
                flags, token_tag = self.queue[0]
                self.sig("rec_flags_i").value = flags
                self.sig("rec_tag_i").value = token_tag
            self.sig("rec_valid_i").value = valid
            await Timer(1, "ns")
            if ready and int(self.sig("valid_o").value):
                tag = int(self.sig("tag_o").value)
                self.received.append(tag)
                pending.append((self.cycle + self.rng.randrange(1, 8), tag))
            if valid and int(self.sig("rec_ready_o").value):
                self.queue.popleft()
            elif valid:
                held = True

    def tokens(self, tag):
        eop = tag >= 0xF0
        if eop:
            return [(0b011, tag << 8)]
        count = tag % 4
        out = []
        for n in range(count + 1):
            present = int(n < count and (tag + n) % 3 != 0)
            out.append(((present << 2) | (int(n == count) << 1), (tag << 8) | n))
        return out

@cocotb.test()
async def test_route_merge(dut):
    rng = random.Random(21)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    dut.prim_valid_i.value = 0
    dut.rec_ready_i.value = 0
    for name in ("tri", "line"):
        getattr(dut, f"{name}_ready_i").value = 0
        getattr(dut, f"{name}_rec_valid_i").value = 0
        getattr(dut, f"{name}_rec_flags_i").value = 0
        getattr(dut, f"{name}_rec_tag_i").value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    assert int(dut.prim_ready_o.value) == 0
    dut.rst_ni.value = 1
    units = {"tri": SetupUnit(dut, "tri", rng), "line": SetupUnit(dut, "line", rng)}
    for unit in units.values():
        cocotb.start_soon(unit.run())

    prims = []
    for n in range(300):
        eop = rng.randrange(15) == 0
        tag = 0xF0 + n % 16 if eop else n % 0xF0
        prims.append((rng.randrange(3), rng.randrange(3), int(eop), tag))

    out = []

    async def sink():
        while True:
            await FallingEdge(dut.clk_i)
            ready = int(rng.randrange(100) < 70)
            dut.rec_ready_i.value = ready
            await Timer(1, "ns")
            if ready and int(dut.rec_valid_o.value):
                out.append((int(dut.rec_flags_o.value), int(dut.rec_tag_o.value)))

    cocotb.start_soon(sink())
    for kind, fill, eop, tag in prims:
        await FallingEdge(dut.clk_i)
        dut.prim_kind_i.value = kind
        dut.prim_fill_i.value = fill
        dut.prim_eop_i.value = eop
        dut.prim_tag_i.value = tag
        dut.prim_valid_i.value = 1
        for _ in range(HANDSHAKE_LIMIT):
            await Timer(1, "ns")
            taken = int(dut.prim_ready_o.value)
            await RisingEdge(dut.clk_i)
            if taken:
                break
            await FallingEdge(dut.clk_i)
        else:
            raise AssertionError(f"primitive {tag:#x} not taken in {HANDSHAKE_LIMIT} cycles")
    await FallingEdge(dut.clk_i)
    dut.prim_valid_i.value = 0
    for _ in range(2000):
        await FallingEdge(dut.clk_i)
        if int(dut.idle_o.value) and not units["tri"].queue and not units["line"].queue:
            break
    else:
        raise AssertionError("router never went idle")

    expected = []
    exp_tri, exp_line = [], []
    for kind, fill, eop, tag in prims:
        unit = units["line"] if to_line(kind, fill, eop) else units["tri"]
        (exp_line if unit is units["line"] else exp_tri).append(tag)
        expected += [t for t in unit.tokens(tag) if t[0] & 0b101]
    assert units["tri"].received == exp_tri, "triangle setup got other primitives"
    assert units["line"].received == exp_line, "line setup got other primitives"
    assert out == expected, f"merged tokens differ at {next(i for i, (a, b) in enumerate(zip(out, expected)) if a != b) if out[:len(expected)] != expected[:len(out)] else min(len(out), len(expected))}"
