from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time


class EdgeCounter:
    """Numbers the clock edges of a pin watcher, whose own loop advances cycle and step_time."""

    def __init__(self, env):
        self.env, self.dut = env, env.dut
        self.cycle = 0
        self.step_time = None

    def tick(self):
        self.cycle += 1
        self.step_time = get_sim_time()

    def edge(self):
        """Number of the clock edge in progress, whether or not the watcher's loop has seen it yet."""
        return self.cycle if self.step_time == get_sim_time() else self.cycle + 1

    async def wait_edge(self, edge):
        while self.edge() < edge:
            await RisingEdge(self.dut.clk_i)

    async def wait_for(self, find, limit, what=None):
        """Waits until find() gives a value, for at most limit edges, and fails the test on a time-out
        when what names the awaited event."""
        end = self.edge() + limit
        while self.edge() < end:
            found = find()
            if found is not None:
                return found
            await RisingEdge(self.dut.clk_i)
        if what is not None:
            self.env._fail(f"{what}: not seen within {limit} cycles")
        return None
