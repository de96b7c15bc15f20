import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from axi_mem import sig_int
from shading import shade_quad

NOMINAL_LATENCY = 16


class ShadingStage:
    """Shading stage on sh_out and sh_ret: returns every quad in order after a variable latency."""

    def __init__(self, dut, clk, rst, seed=1, kill_rate=0, rng_seed=0, autostart=True):
        self.dut, self.clk, self.rst = dut, clk, rst
        self.seed, self.kill_rate = seed, kill_rate
        self.rng = random.Random(rng_seed)
        # knobs
        self.min_latency = NOMINAL_LATENCY
        self.max_latency = NOMINAL_LATENCY
        self.out_stall = 0.0        # probability of sh_out_ready low
        self.checker = None         # called with every accepted quad
        self.stall_cycles = 0
        self.stall_hooks = []       # called on each stall with its edge, counted from this one
        self.backlog_hooks = []     # called with behind() whenever it changes
        self.reported = None
        self.accepted = 0
        self.returned = 0
        self.ret_waits = 0          # cycles a returned quad waited for sh_ret_ready
        self.max_outstanding = 0
        self.nominal_returned = 0   # quads a nominal stage would have handed back by now
        self.cycle = 0
        self.accept_cycles = []
        self.reset_state()
        if autostart:
            cocotb.start_soon(self._run())

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def reset_state(self):
        self.driven = {}
        self.queue = deque()
        self.nominal_due = deque()
        self.nominal_returned = self.returned
        self.out_ready = 0
        self.presenting = False
        self._drive("sh_out_ready", 0)
        self._drive("sh_ret_valid", 0)
        self._drive("sh_ret_color", 0)
        self._drive("sh_ret_kill", 0)
        self._report_backlog()

    def _read_quad(self):
        d = self.dut
        return dict(x=sig_int(d.sh_out_x), y=sig_int(d.sh_out_y), cov=sig_int(d.sh_out_cov),
                    draw=sig_int(d.sh_out_draw), seq=sig_int(d.sh_out_seq), front=sig_int(d.sh_out_front),
                    attr=sig_int(d.sh_out_attr))

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            self.step()

    def step(self):
        d = self.dut
        self.cycle += 1
        if not sig_int(self.rst, 1):
            self.reset_state()
            return
        now = self.cycle
        stall = False        # sh_out held off at this edge
        late = False         # no quad presented at the next edge where the nominal stage has one

        # the nominal stage presents each quad 16 cycles after it and hands it back on the same ready
        if self.nominal_due and self.nominal_due[0] < now and sig_int(d.sh_ret_ready):
            self.nominal_due.popleft()
            self.nominal_returned += 1

        # returned quad taken
        if self.presenting:
            if sig_int(d.sh_ret_ready):
                self.queue.popleft()
                self.returned += 1
                self.presenting = False
            else:
                self.ret_waits += 1

        # new quad
        if sig_int(d.sh_out_valid):
            if self.out_ready:
                quad = self._read_quad()
                quad["cycle"] = now
                self.accepted += 1
                self.accept_cycles.append(now)
                if self.checker:
                    self.checker(quad)
                color, kill = shade_quad(self.seed, self.kill_rate, quad["x"], quad["y"], quad["seq"],
                                         quad["draw"])
                lat = self.rng.randint(self.min_latency, self.max_latency)
                self.queue.append(dict(due=now + lat, nominal=now + NOMINAL_LATENCY, color=color, kill=kill))
                self.nominal_due.append(now + NOMINAL_LATENCY)
                self.max_outstanding = max(self.max_outstanding, len(self.queue))
            else:
                stall = True

        # present the head
        if self.queue and not self.presenting:
            head = self.queue[0]
            if head["due"] <= now:
                self._drive("sh_ret_color", head["color"])
                self._drive("sh_ret_kill", head["kill"])
                self._drive("sh_ret_valid", 1)
                self.presenting = True
            elif head["nominal"] <= now:
                late = True
        if not self.presenting:
            self._drive("sh_ret_valid", 0)

        self.out_ready = int(self.rng.random() >= self.out_stall)
        self._drive("sh_out_ready", self.out_ready)
        if stall or late:
            self.stall_cycles += 1
        for hook in self.stall_hooks:
            if stall:
                hook(0)
            if late:
                hook(1)
        self._report_backlog()

    def _report_backlog(self):
        value = self.behind()
        if value != self.reported:
            self.reported = value
            for hook in self.backlog_hooks:
                hook(value)

    def behind(self):
        """Quads that a nominal stage would already have handed back and this one still holds."""
        return max(0, self.nominal_returned - self.returned)
