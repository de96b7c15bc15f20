import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

SEED_OFFSET = int(os.environ.get("MDR_SEED", "0"))
WIDTH = 24
QUEUES = {"a": (8, 4), "b": (16, 3)}   # depth, read-ahead entries


def val(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


class Port:
    """One queue against a deque: order, count and the held pushes."""

    def __init__(self, dut, name, rng):
        self.dut = dut
        self.name = name
        self.depth, self.ahead = QUEUES[name]
        self.rng = rng
        self.push_prob = 0.0
        self.pop_prob = 0.0
        self.model = deque()
        self.next_data = 0
        self.push = 0
        self.ready = 0
        self.outs = []        # (cycle, data)
        self.valid_cycles = []
        self.held = 0
        self.pushes = 0

    def sig(self, name):
        return getattr(self.dut, f"{self.name}_{name}")

    def quiet(self):
        self.sig("in_valid_i").value = 0
        self.sig("in_data_i").value = 0
        self.sig("out_ready_i").value = 0

    def drive(self):
        # Pushes are admitted against the count, as the units do with their credits
        room = len(self.model) < self.depth
        self.push = int(room and self.rng.random() < self.push_prob)
        self.ready = int(self.rng.random() < self.pop_prob)
        self.sig("in_valid_i").value = self.push
        if self.push:
            self.sig("in_data_i").value = self.next_data
        else:
            self.sig("in_data_i").value = self.rng.getrandbits(WIDTH)
        self.sig("out_ready_i").value = self.ready

    def sample(self, cycle):
        count = val(self.sig("count_o"))
        assert count == len(self.model), \
            f"queue {self.name} cycle {cycle}: count {count}, {len(self.model)} entries held"
        valid = val(self.sig("out_valid_o"))
        assert valid is not None, f"queue {self.name} cycle {cycle}: unknown out_valid"
        if valid:
            self.valid_cycles.append(cycle)
            data = val(self.sig("out_data_o"))
            assert self.model, f"queue {self.name} cycle {cycle}: valid with nothing held"
            assert data == self.model[0], \
                f"queue {self.name} cycle {cycle}: head {data}, expected {self.model[0]}"
            if self.ready:
                self.outs.append((cycle, self.model.popleft()))
        if self.push:
            self.model.append(self.next_data)
            self.next_data = (self.next_data + 1) % (1 << WIDTH)
            self.pushes += 1
        self.held += int(val(self.sig("held_o")) == 1)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cycle = 0
        self.ports = {name: Port(dut, name, self.rng) for name in QUEUES}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        await self.reset()

    async def reset(self):
        if self.cycle:
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        for port in self.ports.values():
            port.quiet()
            port.model.clear()
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def rates(self, push_prob, pop_prob):
        for port in self.ports.values():
            port.push_prob = push_prob
            port.pop_prob = pop_prob

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        for port in self.ports.values():
            port.drive()
        await ReadOnly()
        for port in self.ports.values():
            port.sample(self.cycle)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=200):
        self.rates(0.0, 1.0)
        for _ in range(limit):
            if all(not port.model for port in self.ports.values()):
                break
            await self.step()
        await self.run(5)
        for port in self.ports.values():
            assert not port.model, f"queue {port.name}: {len(port.model)} entries never left"
            assert not val(port.sig("out_valid_o")), f"queue {port.name}: valid when empty"


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# TESTS
@cocotb.test()
async def test_order_random(dut):
    """Random pushes and pops at many rates: order, count and the head held while not taken."""
    bench = await setup(dut, 1)
    for _ in range(60):
        bench.rates(bench.rng.choice((0.2, 0.5, 0.8, 0.95, 1.0)),
                    bench.rng.choice((0.1, 0.4, 0.7, 1.0)))
        await bench.run(bench.rng.randrange(20, 200))
    await bench.drain()
    for port in bench.ports.values():
        dut._log.info(f"queue {port.name}: {port.pushes} pushes, {port.held} held")
        assert port.held > 0, f"queue {port.name}: no push met a read in its RAM"


@cocotb.test()
async def test_full(dut):
    """The queue takes exactly its depth, then gives every entry back in order."""
    bench = await setup(dut, 2)
    bench.rates(1.0, 0.0)
    await bench.run(40)
    for port in bench.ports.values():
        assert len(port.model) == port.depth
        assert val(port.sig("count_o")) == port.depth
    await bench.drain()
    for port in bench.ports.values():
        assert [data for _, data in port.outs] == list(range(port.depth))


@cocotb.test()
async def test_push_and_pop_together(dut):
    """A full queue with a pop every cycle takes a push in the same cycle, every cycle."""
    bench = await setup(dut, 3)
    bench.rates(1.0, 0.0)
    await bench.run(40)
    bench.rates(1.0, 1.0)
    start = bench.cycle
    await bench.run(100)
    for port in bench.ports.values():
        taken = [cycle for cycle, _ in port.outs if cycle >= start]
        # the first pop frees the room of the second push
        assert len(taken) >= 99, f"queue {port.name}: {len(taken)} pops in 100 cycles"
    await bench.drain()


@cocotb.test()
async def test_dense_with_gaps(dut):
    """With a backlog, the head leaves every cycle while the input has gaps."""
    bench = await setup(dut, 4)
    for push_prob in (0.6, 0.8, 0.9, 1.0):
        # a full queue, then a pop every cycle
        bench.rates(1.0, 0.0)
        while any(len(port.model) < port.depth for port in bench.ports.values()):
            await bench.step()
        bench.rates(0.0, 0.0)
        await bench.run(8)
        bench.rates(push_prob, 1.0)
        start = bench.cycle
        ends = {}
        for _ in range(300):
            await bench.step()
            for name, port in bench.ports.items():
                # The window closes once fewer entries are held than the read-ahead and its
                # read in flight could hide.
                if name not in ends and len(port.model) <= port.ahead + 1:
                    ends[name] = bench.cycle
        for name, port in bench.ports.items():
            end = ends.get(name, bench.cycle)
            valid = set(port.valid_cycles)
            gaps = [c for c in range(start, end) if c not in valid]
            dut._log.info(f"queue {name} at push rate {push_prob}: {end - start} cycles, "
                          f"{len(gaps)} cycles without a head")
            assert not gaps, f"queue {name}: no head in cycles {gaps[:8]}"
        await bench.drain()


@cocotb.test()
async def test_held_push(dut):
    """Pushes that meet a read in their RAM wait a cycle, and their entries keep their place."""
    bench = await setup(dut, 5)
    held = {name: 0 for name in QUEUES}
    for _ in range(20):
        bench.rates(1.0, 0.0)
        await bench.run(bench.rng.randrange(2, 12))
        bench.rates(bench.rng.choice((0.5, 1.0)), 1.0)
        await bench.run(bench.rng.randrange(4, 30))
    await bench.drain()
    for name, port in bench.ports.items():
        held[name] = port.held
        assert [data for _, data in port.outs] == list(range(port.pushes))
        assert held[name] >= 10, f"queue {name}: only {held[name]} held pushes"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset with entries held and pushes held empties the queue, which then runs normally."""
    bench = await setup(dut, 6)
    bench.rates(0.9, 0.6)
    await bench.run(57)
    await bench.reset()
    for port in bench.ports.values():
        port.outs = []
        port.pushes = 0
        port.next_data = 0
    await bench.step()
    for port in bench.ports.values():
        assert val(port.sig("count_o")) == 0
        assert not val(port.sig("out_valid_o"))
    bench.rates(0.7, 0.7)
    await bench.run(300)
    await bench.drain()
    for port in bench.ports.values():
        assert [data for _, data in port.outs] == list(range(port.pushes))
