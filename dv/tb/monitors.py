import cocotb
from cocotb.triggers import RisingEdge

from axi_mem import sig_int
from known_bound import KNOWN_OVER_BOUND


class TileBoundMonitor:
    """Measures each tile's render window against 64 + 6*p + q plus the stall cycles of the models."""

    def __init__(self, dut, clk, rst, memory, shader, log, autostart=True):
        self.dut, self.clk, self.rst = dut, clk, rst
        self.memory, self.shader, self.log = memory, shader, log
        self.test_name = ""
        self.passes = []           # expected [p, q] per tile, one list per pass
        self.results = []          # (pass, tile, cycles, allowance, p, q, stalls)
        self.errors = []
        self.available = hasattr(dut, "tile_win_open") and hasattr(dut, "tile_win_close")
        self.first_open = None
        self.last_close = None
        self.reset_state()
        if self.available and autostart:
            cocotb.start_soon(self._run())

    def reset_state(self):
        self.open = {}
        self.pass_index = 0
        self.prev_open_idx = -1
        self.cycle = 0

    def expect(self, tile_pq):
        self.passes.append(tile_pq)

    def resync(self):
        """Starts the next pass's windows on the next expected pass, after a pass that may have opened none."""
        self.pass_index = len(self.passes) - 1
        self.prev_open_idx = 1 << 30
        self.open = {}

    def _stalls(self):
        return self.memory.stall_cycles + self.shader.stall_cycles

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            self.step()

    def step(self):
        d = self.dut
        self.cycle += 1
        if not sig_int(self.rst, 1):
            self.reset_state()
            self.passes = []
            return
        if sig_int(d.tile_win_open):
            idx = sig_int(d.tile_win_open_idx)
            if idx <= self.prev_open_idx:
                self.pass_index += 1
            self.prev_open_idx = idx
            self.open[idx] = (self.cycle, self._stalls(), self.pass_index)
            if self.first_open is None:
                self.first_open = self.cycle
        if sig_int(d.tile_win_close):
            idx = sig_int(d.tile_win_close_idx)
            self.last_close = self.cycle
            if idx not in self.open:
                self.errors.append(f"tile {idx} closed without opening")
                return
            start, stalls, pidx = self.open.pop(idx)
            cycles = self.cycle - start
            stall = self._stalls() - stalls
            if pidx < len(self.passes) and idx < len(self.passes[pidx]):
                p, q = self.passes[pidx][idx]
            else:
                self.errors.append(f"tile {idx} of pass {pidx} has no expected counts")
                return
            allowance = 64 + 6 * p + q + stall
            self.results.append((pidx, idx, cycles, allowance, p, q, stall, start))
            if cycles > allowance:
                msg = f"tile {idx} pass {pidx}: window {cycles} cycles > {allowance} (p {p} q {q} stall {stall})"
                if (self.test_name, idx) in KNOWN_OVER_BOUND or (self.test_name, None) in KNOWN_OVER_BOUND:
                    self.log.warning("known: " + msg)
                else:
                    self.errors.append(msg)

    def summary(self):
        if not self.results:
            return "no tile windows seen"
        worst = max(self.results, key=lambda r: r[2] - r[3])
        # the same windows, each started no earlier than the previous tile's close
        margins, prev_close = [], None
        for pidx, idx, cycles, allowance, p, q, stall, start in sorted(self.results, key=lambda r: r[7] + r[2]):
            begin = start if prev_close is None else max(start, prev_close)
            margins.append(allowance - (start + cycles - begin))
            prev_close = start + cycles
        return (f"{len(self.results)} tile windows, worst margin {worst[3] - worst[2]} cycles "
                f"(tile {worst[1]}: {worst[2]} of {worst[3]}, p {worst[4]} q {worst[5]}); "
                f"from the previous tile's close, worst margin {min(margins)} cycles")
