import logging

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from pyuvm import (ConfigDB, uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence, uvm_sequence_item,
                   uvm_sequencer, uvm_subscriber)

from axi_mem import AxiMemory
from monitors import HizMonitor, TileBoundMonitor
from regs import REG_CTRL, REG_IRQ_ENABLE, REG_RING_BASE, REG_RING_RPTR, REG_RING_SIZE, REG_RING_WPTR
from ring import BIN_BASE, RING_BASE, RING_SIZE, VERTEX_BASE
from scoreboard import QuadScoreboard
from shader import ShadingStage


class EnvConfig:
    """Scene and seeds of one test, shared by the env and its agents."""

    def __init__(self, scene, shade_seed=1, kill_rate=0, seed=0, name=""):
        self.scene = scene
        self.shade_seed, self.kill_rate = shade_seed, kill_rate
        self.seed = seed
        self.name = name


def input_spans(scene, whole):
    """Address ranges of the ring and of the vertex and index data, or the whole memory."""
    return [(0, len(scene.mem))] if whole else [(RING_BASE, RING_BASE + RING_SIZE), (VERTEX_BASE, BIN_BASE)]


# HOST AGENT

class FrameItem(uvm_sequence_item):
    """Every ring command a scene holds beyond the write pointer, handed over by one doorbell."""

    def __init__(self, name, scene):
        super().__init__(name)
        self.scene = scene
        self.first = False
        self.rptr = self.wptr = 0
        self.passes = []

    def __str__(self):
        return f"{self.get_name()}: ring {self.rptr:#x}..{self.wptr:#x}, {len(self.passes)} passes"


class FrameSequence(uvm_sequence):
    """One frame item per scene, in the order given."""

    def __init__(self, name, *scenes):
        super().__init__(name)
        self.scenes = scenes
        self.passes = []

    async def body(self):
        for scene in self.scenes:
            frame = FrameItem("frame", scene)
            await self.start_item(frame)
            await self.finish_item(frame)
            self.passes += frame.passes


class HostDriver(uvm_driver):
    """Places a frame's ring commands in memory, programs the ring on the first frame and rings the doorbell."""

    def build_phase(self):
        dut = cocotb.top
        self.lite = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        logging.getLogger(f"{dut._log.name}.s_axil").setLevel(logging.WARNING)
        self.memory = None         # AxiMemory of the memory agent
        self.predictor = None      # called with each frame before its doorbell
        self.wptr = 0
        self.started = False
        self.doorbell = 0          # memory cycle of the last doorbell write
        self.irq_enable = 0x3F

    async def run_phase(self):
        while True:
            frame = await self.seq_item_port.get_next_item()
            await self.drive(frame)
            self.seq_item_port.item_done()

    async def drive(self, frame):
        scene = frame.scene
        frame.first, frame.rptr = not self.started, self.wptr
        mem = self.memory.mem
        for lo, hi in input_spans(scene, frame.first):
            mem[lo:hi] = scene.mem[lo:hi]
        frame.wptr = scene.finish()
        mem[scene.ring_base:scene.ring_base + scene.ring_size] = \
            scene.mem[scene.ring_base:scene.ring_base + scene.ring_size]
        self.predictor(frame)

        if frame.first:
            await self.lite.write_dword(REG_RING_BASE, scene.ring_base)
            await self.lite.write_dword(REG_RING_SIZE, scene.ring_size)
            await self.lite.write_dword(REG_RING_RPTR, self.wptr)
            await self.lite.write_dword(REG_IRQ_ENABLE, self.irq_enable)
            await self.lite.write_dword(REG_CTRL, 1)
            self.started = True

        self.doorbell = self.memory.cycle
        await self.lite.write_dword(REG_RING_WPTR, frame.wptr)
        self.wptr = frame.wptr


class HostAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = HostDriver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


# MEMORY AGENT

class MemoryAgent(uvm_agent):
    """AXI4 memory of the m_axi port with its rule checker, stepped on every rising clock edge."""

    def build_phase(self):
        dut = cocotb.top
        cfg = ConfigDB().get(self, "", "cfg")
        self.clk = dut.clk_i
        self.memory = AxiMemory(dut, dut.clk_i, dut.rst_ni, bytearray(cfg.scene.mem), seed=cfg.seed + 1,
                                autostart=False)

    async def run_phase(self):
        while True:
            await RisingEdge(self.clk)
            self.memory.step()


# SHADING-STAGE AGENT

class ShadingAgent(uvm_agent):
    """Drives sh_out_ready and sh_ret, and publishes every quad accepted on sh_out."""

    def build_phase(self):
        dut = cocotb.top
        cfg = ConfigDB().get(self, "", "cfg")
        self.clk = dut.clk_i
        self.shader = ShadingStage(dut, dut.clk_i, dut.rst_ni, seed=cfg.shade_seed, kill_rate=cfg.kill_rate,
                                   rng_seed=cfg.seed + 2, autostart=False)
        self.ap = uvm_analysis_port("ap", self)
        self.shader.checker = self.ap.write

    async def run_phase(self):
        while True:
            await RisingEdge(self.clk)
            self.shader.step()


# TILE-BOUND MONITOR

class BoundMonitor(uvm_monitor):
    """Tile render windows, the gaps between them and each render phase against the bound."""

    def build_phase(self):
        dut = cocotb.top
        cfg = ConfigDB().get(self, "", "cfg")
        self.clk = dut.clk_i
        self.bound = TileBoundMonitor(dut, dut.clk_i, dut.rst_ni, None, None, dut._log, autostart=False)
        self.bound.test_name = cfg.name

    def connect_models(self, memory, shader):
        """The stall counts of both port models are added to every window's allowance."""
        self.bound.memory, self.bound.shader = memory, shader
        self.bound.attach(memory)

    async def run_phase(self):
        if not self.bound.available:
            return
        while True:
            await RisingEdge(self.clk)
            self.bound.step()


# HIERARCHICAL-DEPTH MONITOR

class HizAgent(uvm_monitor):
    """Dropped blocks and HIZ_DROPPED at every pass end."""

    def build_phase(self):
        dut = cocotb.top
        self.clk = dut.clk_i
        self.hiz = HizMonitor(dut, dut.rst_ni, dut._log)

    async def run_phase(self):
        if self.hiz.missing:
            return
        while True:
            await FallingEdge(self.clk)
            self.hiz.step()


# QUAD SCOREBOARD

class QuadChecker(uvm_subscriber):
    """Checks the sh_out quads of the shading agent against the model's quads."""

    def build_phase(self):
        self.board = QuadScoreboard(cocotb.top._log)

    def write(self, quad):
        self.board.check(quad)

    def check_phase(self):
        self.board.finish()
