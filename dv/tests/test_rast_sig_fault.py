import os
import random
import struct
import sys
import zlib

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from edges import EdgeCounter  # noqa: E402
from mdr_model import Model  # noqa: E402
from regs import (IRQ_SIG, RECORD_AFTER_STORE, REG_CTRL, REG_ERR_ADDR, REG_ERR_INFO,  # noqa: E402
                  REG_IRQ_STATUS, REG_PASS_COUNT, REG_RING_BASE, REG_SIG_0, REG_SIG_FIRST, REG_SIG_MISMATCH,
                  REG_SIG_PASS, REG_SIG_STATUS, REG_STATUS, REG_TIME_LIMIT, REG_VERSION, VERSION)
from ring import FENCE_BASE, TARGET_BASE, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from sys_env import (IRQ_BUS, IRQ_FENCE, IRQ_PASS, IRQ_TIME, PASS_BUS_ERROR, PASS_HOST_ABORT,  # noqa: E402
                     PASS_TIME_LIMIT, ST_IDLE, SysTest, fill_background)

TILE = 32
REGIONS = 8
RECORD_BASE = 0x8000
FRAME_CYCLES = 60_000
# rst_ni rises behind edge 0, the synchronizer releases the block at edge 2, and an access waiting since
# reset must be taken by the edge after the first one that samples the block out of reset
FIRST_ACCESS = 4

# AXI IDS
FENCE_ID, STORE_ID, LOAD_ID = 1, 2, 5

POS4 = ((6, 2), (14, 6), (2, 10), (10, 14))


# SCENES

def colour(rgba):
    return tuple(((rgba >> (8 * k)) & 0xFF) / 255.0 for k in range(4))


def flat_triangle(points, rgba):
    return [Vtx(x, y, attrs=colour(rgba)) for x, y in points]


def random_triangles(rng, width, height, count, size=24):
    out = []
    for _ in range(count):
        cx, cy = rng.uniform(0, width), rng.uniform(0, height)
        points = [(cx + rng.uniform(-size, size), cy + rng.uniform(-size, size)) for _ in range(3)]
        out.append([Vtx(x, y, attrs=colour(rng.getrandbits(32) | 0xFF000000)) for x, y in points])
    return out


def draw_pass(sc, layout, triangles, state=None):
    sc.begin_pass(layout)
    sc.set_state(state or DrawState())
    sc.draw(TOPO_TRIS, [v for tri in triangles for v in tri])
    sc.end_pass()


def fill_colour(mem, layout, rgba):
    row = struct.pack("<I", rgba) * layout.width
    for y in range(layout.height):
        a = layout.target_base + y * layout.stride
        mem[a:a + len(row)] = row


def target_at(k, width, height, **kw):
    return PassLayout(width=width, height=height, target_base=TARGET_BASE + 0x10000 * k, **kw)


# SIGNATURES OF A MEMORY IMAGE

def region_crc(mem, layout, rect, per_tile=False):
    """CRC-32 of a region over a pass that stored every tile, chained in walk order, or the XOR of one CRC
    per tile."""
    width, height = layout.width, layout.height
    x0, y0, x1, y1 = rect
    x1, y1 = min(x1, width), min(y1, height)
    if x0 >= x1 or y0 >= y1:
        return 0
    chained = combined = 0
    for ty in range(-(-height // TILE)):
        for tx in range(-(-width // TILE)):
            part = bytearray()
            for y in range(TILE * ty, min(TILE * ty + TILE, height)):
                if not y0 <= y < y1:
                    continue
                for beat in range(TILE // 4):
                    xs = [TILE * tx + 4 * beat + k for k in range(4)]
                    if xs[0] >= width or not any(x0 <= x < x1 for x in xs):
                        continue
                    data = bytearray(16)
                    for k, x in enumerate(xs):
                        if x < width and x0 <= x < x1:
                            a = layout.target_base + y * layout.stride + 4 * x
                            data[4 * k:4 * k + 4] = mem[a:a + 4]
                    part += data
            if part:
                chained = zlib.crc32(part, chained)
                combined ^= zlib.crc32(part)
    return combined if per_tile else chained


def record_of(number, status, enable, compare, values, expected):
    """The 16 words of the record of a pass with store on."""
    valid = status == 0
    compare &= enable
    values = [values[r] if valid and enable >> r & 1 else 0 for r in range(REGIONS)]
    expected = list(expected) + [0] * (REGIONS - len(expected))
    mismatch = sum(1 << r for r in range(REGIONS) if valid and compare >> r & 1 and values[r] != expected[r])
    word = mismatch | enable << 8 | compare << 16 | status << 24 | int(valid) << 31
    return [number, word] + values + [0] * 5 + [number]


def read_record(env, addr):
    return list(struct.unpack_from("<16I", env.memory.mem, addr))


def in_tile(layout, tile, addr):
    """Whether a target address lies in tile (tx, ty)."""
    tx, ty = tile
    offset = addr - layout.target_base
    if not 0 <= offset < layout.stride * layout.height:
        return False
    x, y = offset % layout.stride // 4, offset // layout.stride
    return x // TILE == tx and y // TILE == ty


def image_of(env, layout):
    lo = layout.target_base
    return bytes(env.memory.mem[lo:lo + layout.stride * layout.height])


# PORT EVENTS

class PortWatch(EdgeCounter):
    """Handshakes on s_axil and m_axi and the rises of irq_o, each stamped with the number of its clock edge."""

    def __init__(self, env):
        super().__init__(env)
        self.lite_aw, self.lite_w, self.lite_ar = [], [], []   # (edge, address or data)
        self.lite_valid = []                                   # (edge, awvalid, arvalid) while offered
        self.aw, self.w, self.b, self.r = [], [], [], []       # (edge, id, address)
        self.irq_rises = []
        self.irq = 0
        env.memory.event_hooks.append(self._on_memory)
        cocotb.start_soon(self._run())

    def _on_memory(self, channel, aid, addr):
        getattr(self, channel).append((self.edge(), aid, addr))

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            self.tick()
            if sig_int(d.s_axil_awvalid) and sig_int(d.s_axil_awready):
                self.lite_aw.append((self.cycle, sig_int(d.s_axil_awaddr)))
            if sig_int(d.s_axil_wvalid) and sig_int(d.s_axil_wready):
                self.lite_w.append((self.cycle, sig_int(d.s_axil_wdata)))
            if sig_int(d.s_axil_awvalid) or sig_int(d.s_axil_arvalid):
                self.lite_valid.append((self.cycle, sig_int(d.s_axil_awvalid), sig_int(d.s_axil_arvalid)))
            if sig_int(d.s_axil_arvalid) and sig_int(d.s_axil_arready):
                self.lite_ar.append((self.cycle, sig_int(d.s_axil_araddr)))
            irq = sig_int(d.irq_o)
            if irq and not self.irq:
                self.irq_rises.append(self.cycle)
            self.irq = irq

    def write_edge(self, reg, since):
        """Edge of the later of the AW and W handshakes of the first write of reg since an edge."""
        aw = next((k for k, (c, a) in enumerate(self.lite_aw) if c >= since and a == reg), None)
        if aw is None:
            return None
        earlier = sum(1 for c, _ in self.lite_aw[:aw] if c >= since)
        data = [c for c, _ in self.lite_w if c >= since]
        return max(self.lite_aw[aw][0], data[earlier]) if len(data) > earlier else None

    def read_edge(self, reg, since):
        return next((c for c, a in self.lite_ar if c >= since and a == reg), None)

    def stores(self, layout, since, until=None):
        """Edges of the store bursts on a target since an edge."""
        return [c for c, aid, a in self.aw if aid == STORE_ID and c >= since and (until is None or c <= until)
                and layout.target_base <= a < layout.target_base + layout.stride * layout.height]

    def last_store_response(self, since, until):
        bs = [c for c, aid, _ in self.b if aid == STORE_ID and since <= c <= until]
        return max(bs) if bs else None

    def record_write(self, addr, since):
        """Edges of the AW handshake and the B handshake of the record burst at addr since an edge."""
        aw = next((c for c, aid, a in self.aw if aid == FENCE_ID and a == addr and c >= since), None)
        if aw is None:
            return None, None
        # responses of one ID come in order, so the record's follows those of the bursts still open before it
        issued = sum(1 for c, aid, _ in self.aw if aid == FENCE_ID and since <= c < aw)
        answered = sum(1 for c, aid, _ in self.b if aid == FENCE_ID and since <= c < aw)
        responses = [c for c, aid, _ in self.b if aid == FENCE_ID and c >= aw]
        waiting = issued - answered
        return aw, (responses[waiting] if len(responses) > waiting else None)


class Timed:
    """Register writes and reads placed on a chosen clock edge, from the latency of the host port."""

    def __init__(self, env, watch):
        self.env, self.watch = env, watch
        self.write_latency = self.read_latency = None

    async def calibrate(self):
        w = self.watch
        start = w.edge()
        await self.env.wr(REG_SIG_MISMATCH, 0)
        self.write_latency = w.write_edge(REG_SIG_MISMATCH, start) - start
        start = w.edge()
        await self.env.rd(REG_VERSION)
        self.read_latency = w.read_edge(REG_VERSION, start) - start
        self.env.log.info(f"host port: a write's handshakes {self.write_latency} edges after the call, a read's "
                          f"{self.read_latency}")

    async def write(self, reg, value, edge):
        """Writes reg so that its later handshake falls on edge; returns the edge it fell on."""
        w = self.watch
        await w.wait_edge(edge - self.write_latency)
        start = w.edge()
        await self.env.wr(reg, value)
        return w.write_edge(reg, start)

    def read_soon(self, reg, edge, out):
        """Starts a read of reg whose AR handshake falls on edge, without waiting for the data."""
        async def body():
            await self.watch.wait_edge(edge - self.read_latency)
            start = self.watch.edge()
            out.append(await self.env.rd(reg))
            out.append(self.watch.read_edge(reg, start))
        return cocotb.start_soon(body())


# FAULTS ON THE MEMORY PORT

class WriteFaults:
    """Answers chosen write bursts of the memory model with SLVERR."""

    def __init__(self, memory):
        self.memory = memory
        self.faults = []       # dict(id, addr, left)
        self.hits = []         # (cycle, id, burst address)
        write_beat, step = memory._w_beat, memory.step

        def faulty_beat(now):
            burst = memory.writes[0] if memory.writes else None
            count = len(memory.bq)
            write_beat(now)
            if burst is None or len(memory.bq) == count:
                return
            for fault in self.faults:
                if fault["left"] and fault["id"] == burst["id"] and fault["addr"] == burst["addr"]:
                    fault["left"] -= 1
                    memory.bq[-1]["bad"] = True
                    self.hits.append((now, burst["id"], burst["addr"]))

        def faulty_step():
            step()
            if memory.b_cur is not None and memory.b_cur.get("bad"):
                memory._drive("bresp", 2)

        memory._w_beat = faulty_beat
        memory.step = faulty_step


# TILE-BUFFER SRAM MODELS

class ColorPlane:
    """Storage words of the tile buffer's color plane, through the simulator's handles on the SRAM models.

    Every word of mdr_ram_sp's behavioral array (mem_q) is read and written as a simulator object, so a
    fault is placed in the stored bits and never through a port or switch of the design.
    """

    def __init__(self, dut):
        bank = dut.u_tile_buf.u_color_plane.u_bank
        self.rams = [[half.g_bank[b].u_ram for b in range(len(list(half.g_bank)))] for half in
                     (bank.g_half[h] for h in range(2))]
        ram = self.rams[0][0]
        self.words, self.width = int(ram.Words.value), int(ram.Width.value)
        self.lanes = self.width // 32

    def read(self, half, bank, word):
        return int(self.rams[half][bank].mem_q[word].value)

    def write(self, half, bank, word, value):
        self.rams[half][bank].mem_q[word].value = value

    def find(self, pixel):
        """Every (half, bank, word, lane) whose 32-bit lane holds the pixel value."""
        out = []
        for half, banks in enumerate(self.rams):
            for bank in range(len(banks)):
                for word in range(self.words):
                    try:
                        value = self.read(half, bank, word)
                    except ValueError:
                        continue
                    for lane in range(self.lanes):
                        if (value >> (32 * lane)) & 0xFFFFFFFF == pixel:
                            out.append((half, bank, word, lane))
        return out


class StuckBit:
    """Holds one bit of every 32-bit lane of one half's color words at 1, whatever is written.

    Each write seen at a rising edge is patched at the falling edge behind it, so the next read of that
    word already sees the stuck bit.
    """

    def __init__(self, dut, plane, half, bit):
        self.dut, self.plane, self.half = dut, plane, half
        self.mask = sum(1 << (32 * lane + bit) for lane in range(plane.lanes))
        self.running = False
        self.patched = 0

    def _stick(self, bank, word):
        ram = self.plane.rams[self.half][bank]
        try:
            value = int(ram.mem_q[word].value)
        except ValueError:
            return
        if value | self.mask != value:
            ram.mem_q[word].value = value | self.mask
            self.patched += 1

    async def run(self):
        self.running = True
        banks = self.plane.rams[self.half]
        for bank in range(len(banks)):
            for word in range(self.plane.words):
                self._stick(bank, word)
        pending = []
        while self.running:
            await FallingEdge(self.dut.clk_i)
            for bank, word in pending:
                self._stick(bank, word)
            pending = []
            for bank, ram in enumerate(banks):
                if sig_int(ram.req_i) and sig_int(ram.we_i):
                    pending.append((bank, sig_int(ram.addr_i)))

    def stop(self):
        self.running = False


# BASE TEST

class SigFaultTest(SysTest):
    kill_rate = 0

    def configure(self, env):
        env.host.driver.irq_enable = 0x7F
        self.watch = PortWatch(env)
        self.timed = Timed(env, self.watch)
        self.faults = WriteFaults(env.memory)

    async def sig_regs(self, env):
        """SIG_STATUS, then the latched pass number and signatures, SIG_MISMATCH and SIG_FIRST."""
        status = await env.rd(REG_SIG_STATUS)
        number = await env.rd(REG_SIG_PASS)
        values = [await env.rd(REG_SIG_0 + 4 * r) for r in range(REGIONS)]
        mismatch = await env.rd(REG_SIG_MISMATCH)
        first = await env.rd(REG_SIG_FIRST)
        return dict(status=status, number=number, values=values, mismatch=mismatch, first=first)

    async def frame(self, env, sc, check=True):
        """Runs the scene's new commands as one frame; None when its last fence never came."""
        errors = len(env.errors)
        passes = await env.run_frame(sc, max_cycles=FRAME_CYCLES, check=check)
        return None if any(e.startswith("watchdog") for e in env.errors[errors:]) else passes

    def check_words(self, env, tag, got, want):
        if got != want:
            bad = [k for k in range(16) if got[k] != want[k]]
            env._fail(f"{tag}: words {bad} are {[hex(got[k]) for k in bad]}, expected {[hex(want[k]) for k in bad]}")
            return False
        return True

    async def check_latched(self, env, tag, record, failed=False):
        """The SIG registers against one record."""
        regs = await self.sig_regs(env)
        want = record[1] | int(failed) << 30
        if regs["status"] != want or regs["number"] != record[0] or regs["values"] != record[2:10]:
            env._fail(f"{tag}: SIG_STATUS {regs['status']:#x} SIG_PASS {regs['number']} SIG_r "
                      f"{[hex(v) for v in regs['values']]}, expected {want:#x}, {record[0]}, "
                      f"{[hex(v) for v in record[2:10]]}")
        return regs

    def entry_of(self, env, addr):
        """The model's latest record entry at a record address."""
        entries = [e for e in env.model.sig_records if e["address"] == addr]
        return entries[-1] if entries else None

    def settle_aborted(self, env, addr, status, fence_addr):
        """Moves the model to an abort that the block took after the model had predicted a completed pass
        whose every tile was stored."""
        entry = self.entry_of(env, addr)
        entry["status"], entry["valid"] = status, False
        env.model.settle_signatures(entry, [0] * REGIONS)
        env.model.wr32(fence_addr + 4, status)


# 1. HOST ABORT IN MID-RENDER

REGIONS_128 = [(0, 0, 128, 64), (20, 10, 90, 50), (31, 31, 33, 33), (100, 40, 200, 100)]


@pyuvm.test()
class test_sig_abort_render(SigFaultTest):
    # A host abort while the second tile is stored: the record carries status 3 with valid clear and no
    # signature, the fence reports the abort, and the same pass then runs to its end.
    def make_scene(self):
        self.rng = random.Random(5101)
        return Scene()

    def add_pass(self, sc, k, value):
        layout = target_at(k, 128, 64, clear_color=0xFF102030)
        draw_pass(sc, layout, random_triangles(random.Random(5101), 128, 64, 20))
        fence = (sc.fence_ptr, value)
        sc.fence(value)
        return layout, fence

    async def scenario(self, env):
        sc, w = self.scene, self.watch
        sc.signature(RECORD_BASE, 4, 0x0F, compare=0x01, rects=REGIONS_128, expected=[0] * REGIONS)
        layout, fence = self.add_pass(sc, 0, 0x5101)
        env.model.abort_plan[env.model.begin_count] = PASS_HOST_ABORT
        start = w.edge()
        passes = await env.start_frame(sc)
        tile1 = layout.target_base + 4 * TILE
        found = await w.wait_for(lambda: next((c for c, aid, a in w.aw if c >= start and aid == STORE_ID
                                               and a == tile1), None), 60_000, "store of tile 1")
        if found is None:
            return
        await env.wr(REG_CTRL, 3)
        env.log.info(f"abort written {w.edge() - found} edges after the first store burst of tile 1")
        if not await env.wait_fence_or_fail(*fence, 40_000, "abort in mid-render"):
            return
        await env.check_abort(passes[0], fence, PASS_HOST_ABORT, 0, render=True)

        # the record of the aborted pass and the registers that took it
        number = await env.rd(REG_PASS_COUNT)
        record = read_record(env, RECORD_BASE)
        self.check_words(env, "record of the aborted pass", record,
                         record_of(number, PASS_HOST_ABORT, 0x0F, 0x01, [0] * REGIONS, [0] * REGIONS))
        regs = await self.check_latched(env, "registers after the abort", record)
        if regs["mismatch"]:
            env._fail(f"SIG_MISMATCH {regs['mismatch']:#x} after an aborted pass")
        if await env.rd(REG_IRQ_STATUS) & IRQ_SIG:
            env._fail("mismatch interrupt set by an aborted pass")

        # the same pass to its end, in the next slot
        layout, fence = self.add_pass(sc, 1, 0x5102)
        if await self.frame(env, sc) is None:
            return
        record = read_record(env, RECORD_BASE + 64)
        values = [region_crc(env.memory.mem, layout, rect) for rect in REGIONS_128] + [0] * 4
        self.check_words(env, "record of the pass after the abort", record,
                         record_of(number + 1, 0, 0x0F, 0x01, values, [0] * REGIONS))


# 2. ABORT SWEEP ACROSS THE STATUS FIX

SWEEP_REGIONS = [(0, 0, 64, 32), (10, 4, 50, 30)]


@pyuvm.test()
class test_sig_abort_sweep(SigFaultTest):
    # The host abort is swept in single cycles across the last store response of a signature pass and
    # across its record write. An abort takes effect up to a fixed cycle and is ignored from then on, and
    # the fence, record, registers and interrupts agree on every run. A time limit that fires while the
    # record is written is ignored too.
    coarse = (-40, -32, -24, -18, -14)
    fine = range(-12, 9)

    def make_scene(self):
        return Scene()

    def add_frame(self, sc, k, with_b=True):
        """Signature pass A, its fence, then a SIGNATURE that turns the regions off and a one-tile pass B."""
        base = RECORD_BASE + 64 * k
        # region 0 is compared with 0, so a valid record always sets its mismatch bit
        sc.signature(base, 1, 0x03, compare=0x01, rects=SWEEP_REGIONS, expected=[0] * REGIONS)
        layout = target_at(0, 64, 32, clear_color=0xFF203040)
        draw_pass(sc, layout, random_triangles(random.Random(5201), 64, 32, 6, 16))
        fence_a = (sc.fence_ptr, 0x5200 + k)
        sc.fence(0x5200 + k)
        if not with_b:
            return dict(base=base, layout=layout, fence_a=fence_a, fence_b=None)
        sc.signature(RECORD_BASE + 0x4000, 1, 0)
        small = target_at(1, 32, 32, clear_color=0xFF000000 | k)
        draw_pass(sc, small, random_triangles(random.Random(5202 + k), 32, 32, 2, 12))
        fence_b = (sc.fence_ptr, 0x5280 + k)
        sc.fence(0x5280 + k)
        return dict(base=base, layout=layout, fence_a=fence_a, fence_b=fence_b)

    async def run_point(self, env, k, abort=None, limit=None, limit_plan=False, with_b=True):
        """One frame; abort is the edge offset from the last store burst of pass A at which to write
        CTRL.ABORT. Returns the frame's events."""
        sc, w = self.scene, self.watch
        frame = self.add_frame(sc, k, with_b)
        if limit is not None:
            await env.wr(REG_TIME_LIMIT, limit)
        if limit_plan:
            env.model.abort_plan[env.model.begin_count] = PASS_TIME_LIMIT
        await env.wr(REG_IRQ_STATUS, 0x7F)
        env.model.clear_sig_irq()
        start = w.edge()
        frame["passes"] = await env.start_frame(sc)
        frame["start"] = start
        layout = frame["layout"]

        # the limit is for pass A only
        if limit is not None:
            await w.wait_for(lambda: next((c for c, aid, _ in w.aw if aid == 0 and c >= start), None), 20_000,
                             "binner write of pass A")
            await env.wr(REG_TIME_LIMIT, 0)

        if abort is not None:
            anchor = await w.wait_for(lambda: self._last_store_burst(layout, start), 60_000, "last store of pass A")
            if anchor is not None:
                frame["abort"] = await self.timed.write(REG_CTRL, 3, anchor + abort)
        if not await env.wait_fence_or_fail(*(frame["fence_b"] or frame["fence_a"]), 60_000, f"frame {k}"):
            return None
        await env.wait_quiet()
        until = w.record_write(frame["base"], start)[0]
        frame["record_aw"], frame["record_b"] = w.record_write(frame["base"], start)
        frame["last_store_b"] = w.last_store_response(start, until if until is not None else w.edge())
        frame["bursts"] = w.stores(layout, start, until)
        frame["status"] = struct.unpack_from("<I", env.memory.mem, frame["fence_a"][0] + 4)[0]
        frame["irq_rises"] = [c for c in w.irq_rises if c >= start]
        return frame

    def _last_store_burst(self, layout, start):
        bursts = self.watch.stores(layout, start)
        return bursts[self.store_bursts - 1] if len(bursts) >= self.store_bursts else None

    async def check_point(self, env, frame, tag):
        """Fence, record, registers and interrupts of one frame agree on completed or aborted."""
        status = frame["status"]
        if status not in (0, PASS_HOST_ABORT, PASS_TIME_LIMIT):
            env._fail(f"{tag}: fence of pass A reports status {status}")
            return
        valid = status == 0
        number = await env.rd(REG_PASS_COUNT) - (1 if frame["fence_b"] else 0)
        record = read_record(env, frame["base"])
        values = [region_crc(env.memory.mem, frame["layout"], rect) for rect in SWEEP_REGIONS] + [0] * 6
        self.check_words(env, f"{tag}: record of pass A", record,
                         record_of(number, status, 0x03, 0x01, values, [0] * REGIONS))
        regs = await self.check_latched(env, f"{tag}: registers", record)
        if regs["mismatch"] != int(valid) or (valid and regs["first"] != number):
            env._fail(f"{tag}: SIG_MISMATCH {regs['mismatch']:#x} SIG_FIRST {regs['first']} with a "
                      f"{'valid' if valid else 'not valid'} record of pass {number}")
        fence_b = struct.unpack_from("<I", env.memory.mem, frame["fence_b"][0] + 4)[0] if frame["fence_b"] else 0
        if fence_b != 0:
            env._fail(f"{tag}: pass B behind pass A reports status {fence_b}, a command was skipped")
        irq = await env.rd(REG_IRQ_STATUS)
        want = IRQ_FENCE | IRQ_PASS | (IRQ_SIG if valid else 0) | (IRQ_TIME if status == PASS_TIME_LIMIT else 0)
        if irq & 0x7F != want or not sig_int(env.dut.irq_o):
            env._fail(f"{tag}: IRQ_STATUS {irq:#x} irq_o {sig_int(env.dut.irq_o)}, expected {want:#x} for "
                      f"status {status}")
        if await env.rd(REG_STATUS) & 0x7F != ST_IDLE:
            env._fail(f"{tag}: not idle after the frame")

    async def settle(self, env, frame):
        """Brings the model to the block's outcome and runs the frame checks."""
        if frame["status"] == PASS_HOST_ABORT:
            self.settle_aborted(env, frame["base"], PASS_HOST_ABORT, frame["fence_a"][0])
        await env.check_frame()
        await env.clear_sig_mismatch(0xFF)

    async def scenario(self, env):
        w = self.watch
        await self.timed.calibrate()

        # reference: pass A to its end
        self.store_bursts = 1 << 30
        frame = await self.run_point(env, 0)
        if frame is None:
            return
        bursts, last_b = frame["bursts"], frame["last_store_b"]
        record_aw, record_b = frame["record_aw"], frame["record_b"]
        if not bursts or None in (last_b, record_aw, record_b) or frame["status"]:
            env._fail(f"reference frame: {len(bursts)} store bursts, last store response {last_b}, record "
                      f"{record_aw}..{record_b}, status {frame['status']}")
            return
        self.store_bursts = len(bursts)
        to_b = last_b - bursts[-1]
        env.log.info(f"reference: {len(bursts)} store bursts of pass A, the last {to_b} edges before the last "
                     f"store response; record AW {record_aw - last_b} and B {record_b - last_b} edges after it")
        await self.check_point(env, frame, "reference")
        await self.settle(env, frame)
        span = dict(record_aw=record_aw - last_b, record_b=record_b - last_b, start=last_b - frame["start"])

        # HOST ABORT SWEEP
        offsets = list(self.coarse) + list(self.fine)
        offsets += [span["record_aw"] + d for d in (-2, -1, 0, 1, 2)]
        offsets += [(span["record_aw"] + span["record_b"]) // 2, span["record_b"] - 4]
        results = []
        for k, offset in enumerate(offsets, start=1):
            frame = await self.run_point(env, k, abort=to_b + offset)
            if frame is None:
                return
            if frame.get("abort") is None or frame["last_store_b"] is None:
                env._fail(f"abort {offset:+d}: write or last store response not seen")
                continue
            last = frame["last_store_b"]
            actual = frame["abort"] - last
            tag = f"abort at {actual:+d}"
            env.log.info(f"{tag} (aimed at {offset:+d}): pass A status {frame['status']}, record AW "
                         f"{frame['record_aw'] - last:+d}, B {frame['record_b'] - last:+d}")
            results.append((actual, frame["status"]))
            await self.check_point(env, frame, tag)
            await self.settle(env, frame)

        results.sort()
        outcomes = [status for _, status in results]
        changes = sum(1 for a, b in zip(outcomes, outcomes[1:]) if a != b)
        taken = [offset for offset, status in results if status == PASS_HOST_ABORT]
        if changes != 1 or outcomes[0] != PASS_HOST_ABORT or outcomes[-1] != 0:
            env._fail(f"abort outcomes by offset {results}: expected aborts up to one offset and completions "
                      f"after it")
        if taken:
            env.figure("abort_last_offset", max(taken), "cycles", None,
                       "latest later-of-AW-and-W handshake of CTRL.ABORT that still aborted the pass, counted from "
                       "the B handshake of its last tile-store response")
        record_points = [status for offset, status in results if offset >= span["record_aw"] - 2]
        if any(record_points):
            env._fail(f"an abort during the record write took effect: {results}")

        # TIME LIMIT WHILE THE RECORD IS WRITTEN
        # A limit that fires in mid-render gives the edge of the limit in the pass through irq_o. The
        # limit of the next run is set from it to fire ten edges after the record's AW handshake.
        calibration = span["start"] - 150
        frame = await self.run_point(env, len(offsets) + 1, limit=calibration, limit_plan=True, with_b=False)
        if frame is None:
            return
        if frame["status"] != PASS_TIME_LIMIT or not frame["irq_rises"]:
            env._fail(f"time limit {calibration}: pass A status {frame['status']}, irq_o rises "
                      f"{frame['irq_rises']}")
            return
        fired = frame["irq_rises"][0] - frame["start"]
        await self.check_point(env, frame, f"time limit {calibration}")
        await env.check_abort(frame["passes"][0], frame["fence_a"], PASS_TIME_LIMIT, IRQ_TIME, render=True)
        await env.clear_sig_mismatch(0xFF)

        limit = calibration + span["start"] + span["record_aw"] + 10 - fired
        err = (await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO))
        frame = await self.run_point(env, len(offsets) + 2, limit=limit)
        if frame is None:
            return
        tag = f"time limit {limit}"
        env.log.info(f"{tag}: aimed at {span['record_aw'] + 10:+d} edges after the last store response, the record "
                     f"written from {frame['record_aw'] - frame['last_store_b']:+d} to "
                     f"{frame['record_b'] - frame['last_store_b']:+d}")
        if frame["status"] != 0:
            env._fail(f"{tag}: a time limit firing while the record is written gave pass status {frame['status']}")
        await self.check_point(env, frame, tag)
        after = (await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO))
        if after != err:
            env._fail(f"{tag}: ERR_ADDR and ERR_INFO {[hex(v) for v in after]} after an ignored time limit, "
                      f"before {[hex(v) for v in err]}")
        await self.settle(env, frame)


# 3. ERROR RESPONSE ON A STORE

@pyuvm.test()
class test_sig_store_error(SigFaultTest):
    # SLVERR on the first store burst of tile 2 aborts the signature pass with a bus error. Its record has
    # valid clear and status 2, and the same pass then runs to its end.
    def make_scene(self):
        sc = Scene()
        for k in range(2):
            fill_background(sc.mem, target_at(k, 128, 64), 5301)
        return sc

    def add_pass(self, sc, k, value):
        layout = target_at(k, 128, 64, clear_color=0xFF302010)
        draw_pass(sc, layout, random_triangles(random.Random(5301), 128, 64, 20))
        fence = (sc.fence_ptr, value)
        sc.fence(value)
        return layout, fence

    async def scenario(self, env):
        sc = self.scene
        sc.signature(RECORD_BASE, 2, 0x0F, compare=0x0F, rects=REGIONS_128, expected=[0] * REGIONS)
        layout, fence = self.add_pass(sc, 0, 0x5301)
        burst = layout.target_base + 2 * 4 * TILE
        self.faults.faults.append(dict(id=STORE_ID, addr=burst, left=1))
        env.model.abort_plan[env.model.begin_count] = PASS_BUS_ERROR
        passes = await env.start_frame(sc)
        if not await env.wait_fence_or_fail(*fence, 60_000, "store error"):
            return
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        if not self.faults.hits:
            env._fail(f"the store burst at {burst:#x} was never written")
        elif err_addr != burst or err_info & 0x7F != PASS_BUS_ERROR | 8 | STORE_ID << 4:
            env._fail(f"ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {burst:#x} and "
                      f"{PASS_BUS_ERROR | 8 | STORE_ID << 4:#x}")
        await env.check_abort(passes[0], fence, PASS_BUS_ERROR, IRQ_BUS, render=True)
        number = await env.rd(REG_PASS_COUNT)
        record = read_record(env, RECORD_BASE)
        self.check_words(env, "record of the pass with a store error", record,
                         record_of(number, PASS_BUS_ERROR, 0x0F, 0x0F, [0] * REGIONS, [0] * REGIONS))
        await self.check_latched(env, "registers after the store error", record)

        # the same pass to its end
        layout, fence = self.add_pass(sc, 1, 0x5302)
        if await self.frame(env, sc) is None:
            return
        record = read_record(env, RECORD_BASE + 64)
        values = [region_crc(env.memory.mem, layout, rect) for rect in REGIONS_128] + [0] * 4
        self.check_words(env, "record of the pass after the store error", record,
                         record_of(number + 1, 0, 0x0F, 0x0F, values, [0] * REGIONS))


# 4. ERROR RESPONSE ON THE RECORD

@pyuvm.test()
class test_sig_record_error(SigFaultTest):
    # SLVERR on the record write: the bus-error interrupt and ERR_ADDR report it and SIG_STATUS has bit
    # 30, but the pass keeps status 0, the record is not written again and the fence behind reports 0.
    def make_scene(self):
        return Scene()

    def add_pass(self, sc, k, value):
        layout = target_at(k, 64, 64, clear_color=0xFF405060)
        draw_pass(sc, layout, random_triangles(random.Random(5401 + k), 64, 64, 10))
        fence = (sc.fence_ptr, value)
        sc.fence(value)
        return layout, fence

    async def scenario(self, env):
        sc, w = self.scene, self.watch
        rects = [(0, 0, 64, 64), (8, 40, 60, 70)]
        sc.signature(RECORD_BASE, 2, 0x03, rects=rects)
        layout, fence = self.add_pass(sc, 0, 0x5401)
        self.faults.faults.append(dict(id=FENCE_ID, addr=RECORD_BASE, left=1))
        start = w.edge()
        if await self.frame(env, sc, check=False) is None:
            return
        await env.wait_quiet()
        number = await env.rd(REG_PASS_COUNT)
        words = struct.unpack_from("<4I", env.memory.mem, fence[0])
        if words[1] != 0:
            env._fail(f"fence behind the pass whose record failed reports status {words[1]}")
        bursts = [c for c, aid, a in w.aw if aid == FENCE_ID and a == RECORD_BASE and c >= start]
        if len(self.faults.hits) != 1 or len(bursts) != 1:
            env._fail(f"record burst answered with an error {len(self.faults.hits)} times, written {len(bursts)} "
                      f"times, expected once each")
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        want_info = PASS_BUS_ERROR | 8 | FENCE_ID << 4
        if err_addr != RECORD_BASE or err_info & 0x7F != want_info:
            env._fail(f"ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {RECORD_BASE:#x} and "
                      f"{want_info:#x}")
        values = [region_crc(env.memory.mem, layout, rect) for rect in rects] + [0] * 6
        record = record_of(number, 0, 0x03, 0, values, [])
        self.check_words(env, "record answered with an error", read_record(env, RECORD_BASE), record)
        regs = await self.check_latched(env, "registers after the record error", record, failed=True)
        if not regs["status"] >> 30 & 1:
            env._fail(f"SIG_STATUS {regs['status']:#x} without the record-failed bit")
        env.model.mark_record_failed(number)
        await env.check_image()
        if await env.rd(REG_STATUS) & 0x7F != ST_IDLE:
            env._fail("not idle after the record error")
        await env.check_irq(IRQ_FENCE | IRQ_PASS | IRQ_BUS)

        # the next pass and its fence, in the next slot
        start = w.edge()
        layout, fence = self.add_pass(sc, 1, 0x5402)
        if await self.frame(env, sc) is None:
            return
        values = [region_crc(env.memory.mem, layout, rect) for rect in rects] + [0] * 6
        record = record_of(number + 1, 0, 0x03, 0, values, [])
        self.check_words(env, "record of the next pass", read_record(env, RECORD_BASE + 64), record)
        await self.check_latched(env, "registers of the next pass", record)
        bursts = [c for c, aid, a in w.aw if aid == FENCE_ID and a in (RECORD_BASE, RECORD_BASE + 64) and c >= start]
        if len(bursts) != 1:
            env._fail(f"{len(bursts)} record bursts in the next pass, expected one")


# 5. SIG_STATUS READS ACROSS PASS ENDS

LATCH_REGIONS = [(0, 0, 32, 32), (3, 5, 17, 29), (16, 0, 32, 16), (30, 30, 40, 40)]


@pyuvm.test()
class test_sig_reg_latch(SigFaultTest):
    # A host reads SIG_STATUS, SIG_PASS and SIG_0 to SIG_7 in a loop while short signature passes end back
    # to back. Each group must describe one pass, the one whose record SIG_PASS names. Then single groups,
    # and single reads of PASS_COUNT, are placed on edges around each pass end, one of them in the cycle of
    # the pass end.
    passes_free = 8
    offsets = range(-4, 5)

    def make_scene(self):
        return Scene()

    def add_passes(self, sc, first, count, base):
        sc.signature(base, 32, 0x0F, rects=LATCH_REGIONS)
        layouts = []
        for k in range(first, first + count):
            layout = PassLayout(width=32, height=32, target_base=TARGET_BASE + 0x1000 * k,
                                clear_color=0xFF000000 | (0x102030 * k) & 0xFFFFFF)
            rng = random.Random(5500 + k)
            draw_pass(sc, layout, random_triangles(rng, 32, 32, 2, 14))
            layouts.append(layout)
        sc.fence(0x5500 + first)
        return layouts

    def records(self, env, base, count):
        out = {}
        for slot in range(count):
            words = read_record(env, base + 64 * slot)
            out[words[0]] = words
        return out

    def check_group(self, env, tag, group, records):
        status, number, values = group
        if number == 0 and status == 0 and values == [0] * REGIONS:
            return True
        record = records.get(number)
        if record is None:
            env._fail(f"{tag}: SIG_PASS {number} names no record")
            return False
        if status != record[1] or values != record[2:10]:
            env._fail(f"{tag}: SIG_STATUS {status:#x} and signatures {[hex(v) for v in values]} are not those of "
                      f"pass {number} ({record[1]:#x}, {[hex(v) for v in record[2:10]]})")
            return False
        return True

    async def group(self, env):
        status = await env.rd(REG_SIG_STATUS)
        number = await env.rd(REG_SIG_PASS)
        return status, number, [await env.rd(REG_SIG_0 + 4 * r) for r in range(REGIONS)]

    async def scenario(self, env):
        sc, w = self.scene, self.watch
        await self.timed.calibrate()

        # continuous reads
        base = RECORD_BASE
        self.add_passes(sc, 0, self.passes_free, base)
        fence = sc.fences[-1]
        await env.start_frame(sc)
        groups = []
        end = w.edge() + FRAME_CYCLES
        while env.fence_seen.get(fence[0]) != fence[1] and w.edge() < end:
            groups.append(await self.group(env))
        if not await env.wait_fence_or_fail(*fence, 20_000, "continuous reads"):
            return
        records = self.records(env, base, self.passes_free)
        numbers = [g[1] for g in groups]
        for k, g in enumerate(groups):
            self.check_group(env, f"group {k}", g, records)
        if numbers != sorted(numbers) or len(set(numbers) - {0}) < self.passes_free // 2:
            env._fail(f"groups saw passes {numbers}")
        env.log.info(f"{len(groups)} groups while {self.passes_free} passes ended: passes {sorted(set(numbers))}")
        await env.check_frame()

        # single reads around each pass end, placed from the pass's last store burst
        base = RECORD_BASE + 0x1000
        plan = [(REG_SIG_STATUS, offset) for offset in self.offsets] + [(REG_PASS_COUNT, offset) for offset in
                                                                         self.offsets]
        count = 1 + len(plan)
        layouts = self.add_passes(sc, self.passes_free, count, base)
        fence = sc.fences[-1]
        await env.wr(REG_IRQ_STATUS, 0x7F)
        start = w.edge()
        await env.start_frame(sc)
        first = layouts[0]
        anchor = await w.wait_for(lambda: (w.stores(first, start) or [None])[0], 30_000, "first store")
        rise = await w.wait_for(lambda: next((c for c in w.irq_rises if c > anchor), None), 30_000,
                                "end of the first pass")
        if rise is None:
            return
        bursts = len(w.stores(first, start))
        end_after = rise - w.stores(first, start)[-1]
        env.log.info(f"first pass: {bursts} store bursts, irq_o rises {end_after} edges after the last")
        await env.wr(REG_IRQ_STATUS, 0x7F)
        placed = []
        for k, (layout, (reg, offset)) in enumerate(zip(layouts[1:], plan), start=1):
            anchor = await w.wait_for(lambda: (w.stores(layout, start)[bursts - 1:] or [None])[0], 30_000,
                                      f"last store of pass {k}")
            if anchor is None:
                return
            out = []
            await self.timed.read_soon(reg, anchor + end_after + offset, out)
            group = None
            if reg == REG_SIG_STATUS:
                number = await env.rd(REG_SIG_PASS)
                group = (out[0], number, [await env.rd(REG_SIG_0 + 4 * r) for r in range(REGIONS)])
            rise = await w.wait_for(lambda: next((c for c in w.irq_rises if c > anchor), None), 30_000,
                                    f"end of pass {k}")
            if rise is None:
                return
            placed.append((reg, out[1] - rise, out[0], group, self.passes_free + 1 + k))
            await env.wr(REG_IRQ_STATUS, 0x7F)
        if not await env.wait_fence_or_fail(*fence, 20_000, "placed reads"):
            return
        records = self.records(env, RECORD_BASE, self.passes_free)
        records.update(self.records(env, base, count))

        # each read sees the pass before or the new pass, switching at one edge
        switch = {}
        for reg, name in ((REG_SIG_STATUS, "SIG_STATUS"), (REG_PASS_COUNT, "PASS_COUNT")):
            seen = []
            for _, offset, value, group, newest in sorted(p for p in placed if p[0] == reg):
                tag = f"{name} read {offset:+d} edges from the rise of irq_o"
                ok = group is None or self.check_group(env, tag, group, records)
                number = group[1] if group else value
                age = "new" if number == newest else "old" if number == newest - 1 else "other"
                if ok and age == "other":
                    env._fail(f"{tag}: pass {number}, expected {newest - 1} or {newest}")
                seen.append((offset, age))
            ages = [age for _, age in seen]
            env.log.info(f"{name} reads by edge from the rise of irq_o: {seen}")
            if "old" not in ages or "new" not in ages or sum(1 for a, b in zip(ages, ages[1:]) if a != b) != 1:
                env._fail(f"{name} reads {seen}: expected the earlier pass up to one edge and the new pass after it")
            else:
                switch[name] = max(offset for offset, age in seen if age == "old")

        # Both reads pass the same register port, so a SIG_STATUS read in the cycle of the pass end, which
        # must see the earlier pass, is the one at the last edge at which PASS_COUNT still reads its old count.
        if len(switch) == 2 and switch["SIG_STATUS"] != switch["PASS_COUNT"]:
            env._fail(f"last read edge that saw the earlier pass: {switch}")
        await env.check_image()


# 6. W1C IN THE CYCLE OF A NEW MISMATCH

@pyuvm.test()
class test_sig_mismatch_clear(SigFaultTest):
    # Pass A sets mismatch bits 0 and 1, pass B bits 1 and 2. A write of SIG_MISMATCH, or of IRQ_STATUS,
    # is swept across the end of pass B. Regions 0 to 2 are empty, so their signature is 0, and the
    # expected values choose the mismatches.
    offsets = range(-5, 4)
    variants = (("SIG_MISMATCH", REG_SIG_MISMATCH, 0xFF), ("SIG_MISMATCH bit 0", REG_SIG_MISMATCH, 0x01),
                ("IRQ_STATUS bits 5 and 6", REG_IRQ_STATUS, 0x60), ("IRQ_STATUS bit 6", REG_IRQ_STATUS, 0x40))

    def make_scene(self):
        return Scene()

    def add_frame(self, sc, k):
        rects = [(0, 0, 0, 0), (5, 5, 5, 9), (40, 0, 60, 10), (0, 0, 32, 32)]
        base = RECORD_BASE + 128 * k
        frame = dict(base_a=base, base_b=base + 64)
        sc.signature(base, 1, 0x0F, compare=0x07, rects=rects, expected=[1, 1, 0])
        draw_pass(sc, PassLayout(width=32, height=32, clear_color=0xFF001020),
                  random_triangles(random.Random(5600 + k), 32, 32, 2, 12))
        sc.signature(base + 64, 1, 0x0F, compare=0x07, rects=rects, expected=[0, 1, 1])
        draw_pass(sc, PassLayout(width=32, height=32, target_base=TARGET_BASE + 0x1000, clear_color=0xFF201000),
                  random_triangles(random.Random(5650 + k), 32, 32, 2, 12))
        frame["fence"] = (sc.fence_ptr, 0x5600 + k)
        sc.fence(0x5600 + k)
        return frame

    def place_event(self, env, frame, event, before_b):
        """Puts a host clear before or after pass B's record in the model's register events."""
        events = env.model.sig_events
        entry = self.entry_of(env, frame["base_b"])
        at = next(k for k, (kind, arg) in enumerate(events) if kind == "record" and arg is entry)
        events.insert(at if before_b else at + 1, event)

    async def run_point(self, env, k, variant=None, offset=0):
        sc, w = self.scene, self.watch
        await env.clear_sig_mismatch(0xFF)
        await env.wr(REG_IRQ_STATUS, 0x7F)
        env.model.clear_sig_irq()
        frame = self.add_frame(sc, k)
        start = w.edge()
        await env.start_frame(sc)

        # pass A ends: its interrupt bits are cleared so that the end of pass B raises irq_o again
        rise = await w.wait_for(lambda: next((c for c in w.irq_rises if c > start), None), 30_000, "end of pass A")
        if rise is None:
            return None
        await env.wr(REG_IRQ_STATUS, 0x7F)
        self.place_event(env, frame, ("clear_irq", 0), True)

        anchor = await w.wait_for(lambda: w.record_write(frame["base_b"], start)[0], 30_000, "record of pass B")
        if anchor is None:
            return None
        if variant is not None:
            _, reg, value = variant
            frame["write"] = await self.timed.write(reg, value, anchor + self.end_after + offset)
        if not await env.wait_fence_or_fail(*frame["fence"], 30_000, f"point {k}"):
            return None
        frame["rise"] = next((c for c in w.irq_rises if c > anchor), None)
        frame["mismatch"] = await env.rd(REG_SIG_MISMATCH)
        frame["first"] = await env.rd(REG_SIG_FIRST)
        frame["irq"] = await env.rd(REG_IRQ_STATUS)
        frame["number_b"] = await env.rd(REG_PASS_COUNT)
        frame["anchor"] = anchor
        return frame

    async def scenario(self, env):
        await self.timed.calibrate()
        frame = await self.run_point(env, 0)
        if frame is None or frame["rise"] is None:
            env._fail("calibration frame: no rise of irq_o at the end of pass B")
            return
        self.end_after = frame["rise"] - frame["anchor"]
        env.log.info(f"irq_o rises {self.end_after} edges after the AW handshake of pass B's record")
        await self.finish_point(env, frame, None, False)

        boundaries = {}
        k = 1
        for variant in self.variants:
            name, reg, value = variant
            seen = []
            for offset in self.offsets:
                frame = await self.run_point(env, k, variant, offset)
                k += 1
                if frame is None:
                    return
                when = frame["write"] - frame["rise"]
                kept = self.classify(env, frame, variant, when)
                if kept is None:
                    continue
                seen.append((when, kept))
                await self.finish_point(env, frame, variant, kept)
            seen.sort()
            env.log.info(f"{name}: bits kept by write edge from the rise of irq_o {seen}")
            flags = [kept for _, kept in seen]
            changes = sum(1 for a, b in zip(flags, flags[1:]) if a != b)
            if value == 0x01:
                continue
            if not flags or changes != 1 or not flags[0] or flags[-1]:
                env._fail(f"{name}: outcome by write edge {seen}, expected the bits kept up to one edge and "
                          f"cleared after it")
            else:
                boundaries[name] = max(when for when, kept in seen if kept)
        env.log.info(f"last write edge that left the new bits set, from the rise of irq_o: {boundaries}")

        # All writes pass the same register port. The last edge at which a W1C leaves the pass-end bit 5 set
        # puts the write in the cycle of the pass end, and there the new mismatch bits must stay as well.
        if len(set(boundaries.values())) != 1 or len(boundaries) != 3:
            env._fail(f"last write edge that left the new bits set differs between the registers: {boundaries}")

    def classify(self, env, frame, variant, when):
        """Whether the new bits survived the write; None, with a failure, for a mix of outcomes."""
        name, reg, value = variant
        number_b = frame["number_b"]
        number_a = number_b - 1
        mismatch, first, irq = frame["mismatch"] & 0xFF, frame["first"], frame["irq"] & 0x7F
        tag = f"{name} at {when:+d}"
        if reg == REG_SIG_MISMATCH and value == 0xFF:
            outcomes = {(0b110, number_b, True): True, (0, number_a, True): False}
            got = (mismatch, first, bool(irq & IRQ_SIG))
        elif reg == REG_SIG_MISMATCH:
            outcomes = {(0b110, number_a, True): True}
            got = (mismatch, first, bool(irq & IRQ_SIG))
        elif value == 0x60:
            outcomes = {(0b111, number_a, 1, 1): True, (0b111, number_a, 0, 0): False}
            got = (mismatch, first, irq >> 5 & 1, irq >> 6 & 1)
        else:
            outcomes = {(0b111, number_a, 1, 1): True, (0b111, number_a, 1, 0): False}
            got = (mismatch, first, irq >> 5 & 1, irq >> 6 & 1)
        if got not in outcomes:
            env._fail(f"{tag}: SIG_MISMATCH {mismatch:#x} SIG_FIRST {first} IRQ_STATUS {irq:#x} (pass A {number_a}, "
                      f"B {number_b}) is neither the write before the mismatch nor after it")
            return None
        return outcomes[got]

    async def finish_point(self, env, frame, variant, kept):
        if variant is not None:
            _, reg, value = variant
            event = ("clear_mismatch", value) if reg == REG_SIG_MISMATCH else ("clear_irq", 0)
            # a write that left the new bits set counts before pass B, where the model's rule gives the same
            self.place_event(env, frame, event, kept)
        await env.check_signatures()
        await env.wr(REG_IRQ_STATUS, 0x7F)
        env.model.clear_sig_irq()


# 7. RESET IN MID-PASS

@pyuvm.test()
class test_sig_reset_mid_pass(SigFaultTest):
    # Reset alone while a signature pass renders. No record follows, every register is back at reset, and
    # a pass without SIGNATURE writes no record. A second reset ends with a SIG_STATUS read and the first
    # write of a new ring waiting, and that ring starts with SIGNATURE.
    rects = [(0, 0, 64, 64), (10, 20, 30, 40)]

    def make_scene(self):
        return Scene()

    async def reset_block(self, env, pending):
        """Reset of the block with its memory, host port and shading stage. The accesses in pending are started
        in reset, so that each waits for the first cycle after it."""
        env.rst.value = 0
        await ClockCycles(env.clk, 4)
        env.records.reset()
        tasks = [cocotb.start_soon(p()) for p in pending]
        self.rise = self.watch.edge()
        env.rst.value = 1
        for task in tasks:
            await task

    def offered(self, channel):
        """First edge after rst_ni rose at which the host offered a read or a write address."""
        column = 2 if channel == "ar" else 1
        return next((c - self.rise for c, *valid in self.watch.lite_valid if c > self.rise and valid[column - 1]),
                    None)

    def fresh(self, env):
        env.model = Model(env.memory.mem, env.shade_seed, env.kill_rate)
        env.wptr, env.started = 0, False
        env.quads.passes, env.bound.passes = [], []
        env.quads.drop_partial()
        sc = Scene()
        sc.mem[:] = env.memory.mem
        sc.fence_ptr = FENCE_BASE + 0x400
        return sc

    async def check_reset_values(self, env, tag):
        regs = await self.sig_regs(env)
        values = dict(VERSION=await env.rd(REG_VERSION), PASS_COUNT=await env.rd(REG_PASS_COUNT),
                      IRQ_STATUS=await env.rd(REG_IRQ_STATUS), TIME_LIMIT=await env.rd(REG_TIME_LIMIT),
                      ERR_ADDR=await env.rd(REG_ERR_ADDR), SIG_STATUS=regs["status"], SIG_PASS=regs["number"],
                      SIG_MISMATCH=regs["mismatch"], SIG_FIRST=regs["first"])
        values.update({f"SIG_{r}": v for r, v in enumerate(regs["values"])})
        want = {name: 0 for name in values}
        want["VERSION"] = VERSION
        bad = {name: hex(v) for name, v in values.items() if v != want[name]}
        if bad:
            env._fail(f"{tag}: registers not at their reset values: {bad}")
        status = await env.rd(REG_STATUS)
        if status & 0x7F != ST_IDLE:
            env._fail(f"{tag}: STATUS {status:#x}")

    async def scenario(self, env):
        sc, w = self.scene, self.watch
        layout = target_at(0, 64, 64, clear_color=0xFF112233)
        sc.signature(RECORD_BASE, 4, 0x03, compare=0x03, rects=self.rects, expected=[1, 1])
        draw_pass(sc, layout, random_triangles(random.Random(5701), 64, 64, 12))
        sc.fence(0x5701)
        start = w.edge()
        await env.start_frame(sc)
        anchor = await w.wait_for(lambda: (w.stores(layout, start) or [None])[0], 40_000, "first store")
        if anchor is None:
            return

        # reset with a VERSION read waiting
        got = {}

        async def version():
            got["version"] = await env.rd(REG_VERSION)
            got["edge"] = w.read_edge(REG_VERSION, self.rise) - self.rise

        await self.reset_block(env, [version])
        env.log.info(f"reset {self.rise - anchor} edges after the first store burst; VERSION {got['version']:#x} "
                     f"read at edge {got['edge']} after rst_ni rose, offered from edge {self.offered('ar')}")
        if got["version"] != VERSION or got["edge"] > FIRST_ACCESS:
            env._fail(f"VERSION read after reset: {got['version']:#x} taken {got['edge']} edges after rst_ni rose")
        await self.check_reset_values(env, "after reset in mid-pass")
        quiet = w.edge()
        await ClockCycles(env.clk, 600)
        writes = [(c, aid, hex(a)) for c, aid, a in w.aw if c >= quiet]
        if writes or read_record(env, RECORD_BASE) != [0] * 16:
            env._fail(f"writes after reset {writes[:4]}, record slot {read_record(env, RECORD_BASE)[:2]}")

        # no region is enabled after reset
        sc = self.fresh(env)
        plain = target_at(1, 64, 32, clear_color=0xFF445566)
        draw_pass(sc, plain, random_triangles(random.Random(5702), 64, 32, 6))
        sc.fence(0x5702)
        start = w.edge()
        if await self.frame(env, sc) is None:
            return
        records = [(c, hex(a)) for c, aid, a in w.aw if aid == FENCE_ID and c >= start
                   and not FENCE_BASE <= a < RECORD_BASE]
        if records:
            env._fail(f"fence-client bursts {records} in a pass without SIGNATURE after reset")
        await self.check_reset_values_after_pass(env)

        # reset again, with a register read and the first write of a new ring waiting
        sc = self.fresh(env)
        sc.signature(RECORD_BASE + 0x400, 2, 0x03, rects=self.rects)
        again = target_at(2, 64, 64, clear_color=0xFF778899)
        draw_pass(sc, again, random_triangles(random.Random(5703), 64, 64, 12))
        sc.fence(0x5703)
        got = {}

        async def status():
            got["status"] = await env.rd(REG_SIG_STATUS)
            got["read"] = w.read_edge(REG_SIG_STATUS, self.rise) - self.rise

        async def ring():
            await env.start_frame(sc)

        await self.reset_block(env, [status, ring])
        ring_base = w.write_edge(REG_RING_BASE, self.rise)
        got["write"] = None if ring_base is None else ring_base - self.rise
        env.log.info(f"second reset: SIG_STATUS read at edge {got['read']}, RING_BASE written at edge "
                     f"{got['write']} after rst_ni rose, offered from edges {self.offered('ar')} and "
                     f"{self.offered('aw')}")
        if got["status"] != 0 or got["read"] > FIRST_ACCESS or got["write"] is None or got["write"] > FIRST_ACCESS:
            env._fail(f"accesses after the second reset: SIG_STATUS {got['status']:#x} read at edge {got['read']}, "
                      f"RING_BASE written at edge {got['write']}")
        fence = sc.fences[-1]
        if await env.wait_fence_or_fail(*fence, 60_000, "ring after reset"):
            await env.check_frame()
        values = [region_crc(env.memory.mem, again, rect) for rect in self.rects] + [0] * 6
        record = record_of(1, 0, 0x03, 0, values, [])
        self.check_words(env, "first record after reset", read_record(env, RECORD_BASE + 0x400), record)
        await self.check_latched(env, "registers of the first pass after reset", record)

    async def check_reset_values_after_pass(self, env):
        regs = await self.sig_regs(env)
        if any([regs["status"], regs["number"], regs["mismatch"], regs["first"]] + regs["values"]):
            env._fail(f"SIG registers changed by a pass without SIGNATURE: {regs}")


# 8. BIT FLIP IN THE TILE BUFFER

FLIP_REGIONS = [(0, 0, 64, 64), (16, 16, 48, 48), (40, 0, 64, 24)]


@pyuvm.test()
class test_sig_bit_flip(SigFaultTest):
    """A bit of one color word of the tile buffer is flipped in mid-pass.

    The testbench writes the SRAM model's storage word (mem_q of mdr_ram_sp under
    u_tile_buf.u_color_plane.u_bank) through the simulator's object handles, after the tile's load has
    placed the pixel there and before its store. A reference run of the same color-load pass without the
    fault gives the expected signatures, which the faulty pass compares.
    """
    tile = 3

    def make_scene(self):
        sc = Scene()
        for k in range(2):
            fill_background(sc.mem, target_at(k, 64, 64), 5801)
        return sc

    def add_pass(self, sc, k, sig_base, compare, expected):
        layout = target_at(k, 64, 64, color_load=1)
        sc.signature(sig_base, 1, 0x07, compare=compare, rects=FLIP_REGIONS, expected=expected)
        state = DrawState(msaa4=1, sample_pos=POS4)
        draw_pass(sc, layout, random_triangles(random.Random(5801), 64, 64, 8, 14), state)
        sc.fence(0x5800 + k)
        return layout

    def pick_pixel(self, env, reference):
        """A pixel of the tile that the pass leaves at its loaded value, inside regions 0 and 1 only."""
        background = bytearray(len(env.memory.mem))
        fill_background(background, reference, 5801)
        tx, ty = self.tile % 2, self.tile // 2
        for y in range(TILE * ty + 4, TILE * ty + 16):
            for x in range(TILE * tx + 2, TILE * tx + 14):
                a = reference.target_base + y * reference.stride + 4 * x
                if env.memory.mem[a:a + 4] == background[a:a + 4] and 16 <= x < 40 and 16 <= y < 48:
                    return x, y, struct.unpack_from("<I", background, a)[0]
        return None

    async def scenario(self, env):
        sc, w = self.scene, self.watch
        reference = self.add_pass(sc, 0, RECORD_BASE, 0, [])
        if await self.frame(env, sc) is None:
            return
        expected = read_record(env, RECORD_BASE)[2:2 + len(FLIP_REGIONS)]
        pixel = self.pick_pixel(env, reference)
        if pixel is None:
            env._fail("no pixel of the tile keeps its loaded value")
            return
        x, y, value = pixel

        # the same pass on a second target, with the fault
        plane = ColorPlane(env.dut)
        faulty = self.add_pass(sc, 1, RECORD_BASE + 64, 0x07, expected)
        start = w.edge()
        await env.start_frame(sc)
        entry = self.entry_of(env, RECORD_BASE + 64)
        entry["tolerance"] = set(range(REGIONS))
        tile = (self.tile % 2, self.tile // 2)

        def loaded():
            beats = [c for c, aid, a in w.r if aid == LOAD_ID and c >= start and in_tile(faulty, tile, a)]
            return beats[-1] if len(beats) == TILE * TILE // 4 else None

        done = await w.wait_for(loaded, 60_000, f"load of tile {self.tile}")
        flipped = None
        while done is not None and w.edge() < done + 200:
            if any(c >= start and aid == STORE_ID and in_tile(faulty, tile, a) for c, aid, a in w.aw):
                break
            places = plane.find(value)
            if places:
                half, bank, word, lane = places[0]
                old = plane.read(half, bank, word)
                plane.write(half, bank, word, old ^ 1 << (32 * lane + 6))
                flipped = (w.edge() - done, places)
                break
            await RisingEdge(env.clk)
        if flipped is None:
            env._fail(f"pixel ({x}, {y}) value {value:#010x} not found in the color plane before tile "
                      f"{self.tile} was stored")
            return
        env.log.info(f"flipped red bit 6 of pixel ({x}, {y}) in half {flipped[1][0][0]} bank {flipped[1][0][1]} "
                     f"word {flipped[1][0][2]} lane {flipped[1][0][3]}, {flipped[0]} edges after the tile's "
                     f"last load beat ({len(flipped[1])} lanes held the pixel)")
        if not await env.wait_fence_or_fail(*sc.fences[-1], 60_000, "pass with the flipped bit"):
            return

        # the stored image changed at that pixel alone
        ref_image, got_image = image_of(env, reference), image_of(env, faulty)
        changed = [(k % faulty.stride // 4, k // faulty.stride) for k in range(0, len(got_image), 4)
                   if got_image[k:k + 4] != ref_image[k:k + 4]]
        if changed != [(x, y)]:
            env._fail(f"pixels changed against the reference run: {changed[:8]}, expected ({x}, {y}) only")
            return

        # the record is that of the faulty image, differs from the reference and reports the mismatch
        record = read_record(env, RECORD_BASE + 64)
        values = [region_crc(env.memory.mem, faulty, rect) for rect in FLIP_REGIONS]
        inside = [r for r, (x0, y0, x1, y1) in enumerate(FLIP_REGIONS) if x0 <= x < x1 and y0 <= y < y1]
        self.check_words(env, "record of the faulty pass", record,
                         record_of(await env.rd(REG_PASS_COUNT), 0, 0x07, 0x07, values + [0] * 5, expected))
        for r in range(len(FLIP_REGIONS)):
            if (record[2 + r] != expected[r]) != (r in inside):
                env._fail(f"region {r}: signature {record[2 + r]:#010x}, reference {expected[r]:#010x}")
        if record[1] & 0xFF != sum(1 << r for r in inside):
            env._fail(f"mismatch mask {record[1] & 0xFF:#x}, expected regions {inside}")
        irq = await env.rd(REG_IRQ_STATUS)
        if not irq & IRQ_SIG or not sig_int(env.dut.irq_o):
            env._fail(f"IRQ_STATUS {irq:#x} irq_o {sig_int(env.dut.irq_o)} without the mismatch interrupt")

        # the model takes the faulty pixel, then the frame checks
        a = faulty.target_base + y * faulty.stride + 4 * x
        env.model.mem[a:a + 4] = env.memory.mem[a:a + 4]
        await env.check_frame()


# 9. STUCK BIT IN ONE HALF

STUCK_REGIONS = [(0, 0, 128, 32), (0, 0, 96, 32), (32, 0, 128, 32)]


@pyuvm.test()
class test_sig_stuck_bit(SigFaultTest):
    """Red bit 2 of every color word of one half of the tile buffer is held at 1 for a whole pass.

    The testbench patches the SRAM model's storage words (mem_q of mdr_ram_sp under
    u_tile_buf.u_color_plane.u_bank.g_half[0]) through the simulator's object handles, at the start of the
    pass and behind every write. Every pixel of the four tiles in a row has red bit 2 clear, so the two
    tiles of the stuck half get the same error although their content differs. The CRC chained over the
    region must change where per-tile CRCs combined by XOR would not.
    """
    half = 0
    bit = 2
    background = 0xFF603040                                   # red 0x40
    colours = (0xFF1888C8, 0xFF30A010, 0xFF5060C0, 0xFF908848)   # red bit 2 clear in each

    def make_scene(self):
        sc = Scene()
        for k in range(2):
            fill_colour(sc.mem, target_at(k, 128, 32), self.background)
        return sc

    def add_pass(self, sc, k, sig_base, compare, expected):
        layout = target_at(k, 128, 32, color_load=1)
        sc.signature(sig_base, 1, 0x07, compare=compare, rects=STUCK_REGIONS, expected=expected)
        rng = random.Random(5901)
        triangles = []
        for t, rgba in enumerate(self.colours):
            points = [(TILE * t + rng.uniform(2, 30), rng.uniform(2, 30)) for _ in range(3)]
            triangles.append(flat_triangle(points, rgba))
        draw_pass(sc, layout, triangles)
        sc.fence(0x5900 + k)
        return layout

    async def scenario(self, env):
        sc = self.scene
        reference = self.add_pass(sc, 0, RECORD_BASE, 0, [])
        if await self.frame(env, sc) is None:
            return
        expected = read_record(env, RECORD_BASE)[2:2 + len(STUCK_REGIONS)]

        # the same pass on a second target with the bit stuck
        plane = ColorPlane(env.dut)
        stuck = StuckBit(env.dut, plane, self.half, self.bit)
        task = cocotb.start_soon(stuck.run())
        faulty = self.add_pass(sc, 1, RECORD_BASE + 64, 0x07, expected)
        await env.start_frame(sc)
        entry = self.entry_of(env, RECORD_BASE + 64)
        entry["tolerance"] = set(range(REGIONS))
        ok = await env.wait_fence_or_fail(*sc.fences[-1], 60_000, "pass with the stuck bit")
        stuck.stop()
        await task
        if not ok:
            return

        # the stored image changed by the stuck bit on two tiles of one half
        ref_image, got_image = image_of(env, reference), image_of(env, faulty)
        diffs = {}
        for k in range(0, len(got_image), 4):
            a = struct.unpack_from("<I", ref_image, k)[0]
            b = struct.unpack_from("<I", got_image, k)[0]
            if a != b:
                diffs[(k % faulty.stride // 4, k // faulty.stride)] = a ^ b
        tiles = sorted({x // TILE for x, _ in diffs})
        env.log.info(f"{stuck.patched} words patched; {len(diffs)} pixels changed in tiles {tiles}")
        if not diffs:
            env._fail("the stuck bit left the stored image unchanged")
            return
        if set(diffs.values()) != {1 << self.bit} or len(tiles) != 2 or tiles[1] - tiles[0] != 2:
            env._fail(f"changes {sorted(set(hex(v) for v in diffs.values()))} in tiles {tiles}, expected red bit "
                      f"{self.bit} in two tiles of one half")
            return

        # the chained CRC changed, the per-tile XOR would not have
        record = read_record(env, RECORD_BASE + 64)
        for r, rect in enumerate(STUCK_REGIONS):
            chained = region_crc(env.memory.mem, faulty, rect)
            held = [t for t in tiles if rect[0] < TILE * t + TILE and rect[2] > TILE * t]
            xor_faulty = region_crc(env.memory.mem, faulty, rect, per_tile=True)
            xor_reference = region_crc(env.memory.mem, reference, rect, per_tile=True)
            env.log.info(f"region {r} {rect} holds changed tiles {held}: chained {chained:#010x} against "
                         f"{expected[r]:#010x}, per-tile XOR {xor_faulty:#010x} against {xor_reference:#010x}")
            if record[2 + r] != chained:
                env._fail(f"region {r}: record {record[2 + r]:#010x}, crc32 of the memory image {chained:#010x}")
            if chained == expected[r]:
                env._fail(f"region {r}: the chained signature did not change")
            if len(held) == 2 and (xor_faulty != xor_reference or xor_reference == 0):
                env._fail(f"region {r}: per-tile CRCs combined by XOR changed, so the case does not show "
                          f"their cancellation")
        if not any(len([t for t in tiles if rect[0] < TILE * t + TILE and rect[2] > TILE * t]) == 2
                   and rect[2] - rect[0] == 3 * TILE for rect in STUCK_REGIONS):
            env._fail("no region of three tiles holds both changed tiles")
        irq = await env.rd(REG_IRQ_STATUS)
        if not irq & IRQ_SIG:
            env._fail(f"IRQ_STATUS {irq:#x} without the mismatch interrupt")

        # the model takes the faulty image, then the frame checks
        lo = faulty.target_base
        env.model.mem[lo:lo + len(got_image)] = got_image
        await env.check_frame()


# 10. RECORD TIME

@pyuvm.test()
class test_sig_record_time(SigFaultTest):
    # The pass end and the record's response after the last store response, for a clearing pass and a
    # color-load pass whose regions hold tiles without primitives. Those tiles are loaded and stored and
    # count in the render-phase bound like any other.
    def make_scene(self):
        sc = Scene()
        fill_background(sc.mem, target_at(1, 128, 64), 6002)
        return sc

    async def measure(self, env, sc, layout, base, name):
        w = self.watch
        await env.wr(REG_IRQ_STATUS, 0x7F)
        env.model.clear_sig_irq()
        start = w.edge()
        passes = await self.frame(env, sc)
        if passes is None:
            return None
        record_aw, record_b = w.record_write(base, start)
        last_b = w.last_store_response(start, record_aw if record_aw else w.edge())
        rise = next((c for c in w.irq_rises if last_b is not None and c > last_b), None)
        if None in (record_aw, record_b, last_b, rise):
            env._fail(f"{name}: last store response {last_b}, record {record_aw}..{record_b}, irq_o rise {rise}")
            return passes
        end, response = rise - last_b, record_b - last_b
        env.figure(f"{name}_pass_end", end, "cycles", RECORD_AFTER_STORE,
                   "from the B handshake of the last tile-store response to the rise of irq_o at the pass end")
        env.figure(f"{name}_record_response", response, "cycles", None,
                   "from the B handshake of the last tile-store response to that of the record")
        if end > RECORD_AFTER_STORE:
            env._fail(f"{name}: the pass ends {end} cycles after its last store response, bound {RECORD_AFTER_STORE}")
        return passes

    async def scenario(self, env):
        sc, w = self.scene, self.watch
        rects = [(0, 0, 64, 64), (5, 50, 70, 70)]
        sc.signature(RECORD_BASE, 2, 0x03, rects=rects)
        layout = target_at(0, 64, 64, clear_color=0xFF336699)
        draw_pass(sc, layout, random_triangles(random.Random(6001), 64, 64, 10))
        sc.fence(0x6001)
        if await self.measure(env, sc, layout, RECORD_BASE, "clear") is None:
            return

        # color-load pass: primitives in tiles 0 and 5 only, regions over empty tiles 2, 3 and 6
        loaded = target_at(1, 128, 64, color_load=1)
        regions = [(70, 2, 120, 30), (64, 40, 90, 60), (4, 4, 20, 20)]
        sc.signature(RECORD_BASE + 0x400, 1, 0x07, rects=regions)
        triangles = [flat_triangle([(4, 4), (26, 8), (10, 27)], 0xFF2040F0),
                     flat_triangle([(36, 36), (60, 42), (44, 61)], 0xFFF04020)]
        draw_pass(sc, loaded, triangles)
        sc.fence(0x6002)
        start = w.edge()
        passes = await self.measure(env, sc, loaded, RECORD_BASE + 0x400, "color_load")
        if not passes:
            return
        info = passes[0]
        binned = [t for t, bins in enumerate(info["bins"]) if bins]
        region_tiles = [2, 3, 6]
        if binned != [0, 5] or info.get("rendered") != [0, 2, 3, 5, 6]:
            env._fail(f"the case needs binned tiles [0, 5] and rendered [0, 2, 3, 5, 6]; model has {binned} and "
                      f"{info.get('rendered')}")
        stored = env.stored_tiles(info, env.doorbell)
        read = env.target_tiles(info, env.doorbell, "ar", LOAD_ID)
        if sorted(stored) != [0, 2, 3, 5, 6] or sorted(read) != [0, 2, 3, 5, 6]:
            env._fail(f"tiles loaded {sorted(read)} and stored {sorted(stored)}, expected [0, 2, 3, 5, 6]")

        # every tile of the pass had its window, and the render phase was checked against its bound
        env.bound.finish()
        windows = sorted(win["tile"] for win in env.bound.windows if win["info"] is info)
        keys = {(win["epoch"], win["pass_index"]) for win in env.bound.windows if win["info"] is info}
        phases = [(measured, bound) for key, measured, bound in env.bound.phases if key in keys]
        env.log.info(f"color-load pass: windows of tiles {windows}, region tiles {region_tiles}, render phase "
                     f"{phases}")
        if windows != [0, 2, 3, 5, 6] or len(phases) != 1:
            env._fail(f"windows of tiles {windows} and {len(phases)} render phases checked, expected tiles "
                      f"[0, 2, 3, 5, 6] and one phase")
        elif phases[0][0] > phases[0][1]:
            env._fail(f"render phase of the color-load pass {phases[0][0]} cycles, bound {phases[0][1]}")
