import os
import random
import struct
import sys

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from edges import EdgeCounter  # noqa: E402
from mdr_model import PASS_FENCES, Model  # noqa: E402
from regs import (REG_CTRL, REG_ERR_ADDR, REG_ERR_INFO, REG_IRQ_STATUS, REG_LAST_TILE, REG_RING_RPTR,  # noqa: E402
                  REG_CNT_CULL, REG_CNT_REJECT, REG_STATUS)
from ring import BIN_BASE, POOL_BASE, TARGET_BASE, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from scoreboard import QuadScoreboard  # noqa: E402
from sys_env import (IRQ_BUS, IRQ_CMD, IRQ_FENCE, IRQ_PASS, IRQ_TIME, PASS_BUS_ERROR, PASS_CMD_ERROR,  # noqa: E402
                     PASS_HOST_ABORT, ST_IDLE, ST_RING_HALT, SysTest, command_offset, fill_background)
from test_rast_feat import POS4, check_behind, ext_vertex, inside_triangles, rgba  # noqa: E402
from test_rast_flow import StallProbe  # noqa: E402

TILE = 32
RECORD_BASE = 0xC000
FRAME_CYCLES = 100_000

# AXI IDS
RING_ID, VERTEX_ID = 0, 2
FENCE_ID, STORE_ID = 1, 2

# NOMINAL PASS END, IN EDGES AFTER THE LAST STORE RESPONSE
IRQ_AFTER_STORE = 10
RECORD_AW_AFTER_STORE = 10
RENDER_DONE_AFTER_STORE = 6

# The arbiter reports a write error two cycles after the response reaches its client, which for the last
# store is four cycles before render done reaches the command processor.
REPORT_BEFORE_RENDER_DONE = 2


# PORT EVENTS

class Ports(EdgeCounter):
    """Handshakes on m_axi with their responses, and the rises of irq_o, each stamped with its clock edge."""

    def __init__(self, env):
        super().__init__(env)
        self.ar, self.aw = [], []                    # (edge, id, address)
        self.r, self.b = [], []                      # (edge, id, response)
        self.irq_rises = []
        self.irq = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            self.tick()
            now = self.cycle
            if sig_int(d.m_axi_arvalid) and sig_int(d.m_axi_arready):
                self.ar.append((now, sig_int(d.m_axi_arid), sig_int(d.m_axi_araddr)))
            if sig_int(d.m_axi_awvalid) and sig_int(d.m_axi_awready):
                self.aw.append((now, sig_int(d.m_axi_awid), sig_int(d.m_axi_awaddr)))
            if sig_int(d.m_axi_rvalid) and sig_int(d.m_axi_rready):
                self.r.append((now, sig_int(d.m_axi_rid), sig_int(d.m_axi_rresp)))
            if sig_int(d.m_axi_bvalid) and sig_int(d.m_axi_bready):
                self.b.append((now, sig_int(d.m_axi_bid), sig_int(d.m_axi_bresp)))
            irq = sig_int(d.irq_o)
            if irq and not self.irq:
                self.irq_rises.append(now)
            self.irq = irq

    def first(self, events, since, aid, addr=None):
        return next((e for e in events if e[0] >= since and e[1] == aid and (addr is None or e[2] == addr)), None)


# FAULTS AND RESPONSE TIMES OF THE MEMORY MODEL

class MemoryFaults:
    """SLVERR on chosen write bursts, with a chosen response time, and ring reads held back and answered
    with SLVERR until released."""

    def __init__(self, memory):
        self.memory = memory
        self.writes = []          # dict(id, addr, left, delay, on_last)
        self.hold = None          # (id, lowest address) of the reads to hold
        self.held = []            # bursts held, in the memory model's read list
        self.seen = 0
        take_beat, step = memory._w_beat, memory.step

        def beat(now):
            burst = memory.writes[0] if memory.writes else None
            queued = len(memory.bq)
            take_beat(now)
            if burst is None or len(memory.bq) == queued:
                return
            for fault in self.writes:
                if fault["left"] and fault["id"] == burst["id"] and fault["addr"] == burst["addr"]:
                    fault["left"] -= 1
                    response = memory.bq[-1]
                    response["slverr"] = True
                    if fault.get("delay") is not None:
                        response["due"] = now + fault["delay"]
                    if fault.get("on_last"):
                        fault["on_last"](now)

        # the response is driven after the model's own OKAY, so that the last value wins
        def step_with_faults():
            step()
            self._hold_reads()
            if memory.b_cur is not None and memory.b_cur.get("slverr"):
                memory._drive("bresp", 2)

        memory._w_beat = beat
        memory.step = step_with_faults

    def _hold_reads(self):
        log = self.memory.log["ar"]
        fresh, self.seen = log[self.seen:], len(log)
        if self.hold is None or not fresh:
            return
        aid, lowest = self.hold
        for burst in self.memory.reads:
            if burst["seq"] > self.seen - len(fresh) and burst["id"] == aid and burst["addr"] >= lowest:
                burst["due"] = 1 << 40
                burst["bad"] = set(range(burst["beats"]))
                self.held.append(burst)

    def release(self, due):
        """Lets the held reads return from cycle due on, beat by beat, each beat with SLVERR."""
        for burst in self.held:
            burst["due"] = due
        self.hold = None


class HeldReturns:
    """Holds the return of chosen sh_out quads, counted from the first quad after reset, for extra cycles."""

    def __init__(self, shader):
        self.holds = {}
        step = shader.step

        def step_with_holds():
            before = shader.accepted
            step()
            if shader.accepted > before and before in self.holds:
                shader.queue[-1]["due"] += self.holds.pop(before)

        shader.step = step_with_holds


# SCENES

def flat(points, rgba_value):
    return [Vtx(x, y, attrs=rgba_value) for x, y in points]


def square(x0, y0, x1, y1, rgba_value):
    return flat(((x0, y0), (x1, y0), (x0, y1), (x1, y0), (x1, y1), (x0, y1)), rgba_value)


def small_pass(sc, rng, layout, count):
    sc.begin_pass(layout)
    sc.set_state(DrawState())
    sc.draw(TOPO_TRIS, inside_triangles(rng, count, layout.width, layout.height, 8.0))
    sc.end_pass()


# BASE TEST

class PassTest(SysTest):
    kill_rate = 0
    irq_enable = 0x7F

    def configure(self, env):
        env.host.driver.irq_enable = self.irq_enable
        self.ports = Ports(env)
        self.faults = MemoryFaults(env.memory)

    def settle_failed(self, env, layout, fence):
        """Takes a pass that the block aborted where the model completed it from the block's image, so that
        the points after it are judged on their own."""
        model, mem = env.model, env.memory.mem
        lo, hi = layout.target_base, layout.target_base + layout.stride * layout.height
        model.mem[lo:hi] = mem[lo:hi]
        model.mem[fence:fence + 16] = mem[fence:fence + 16]


# 1. ERROR RESPONSE TO A FENCE WITH THE NEXT PASS BEHIND IT

@pyuvm.test()
class test_pass_fence_error(PassTest):
    # SLVERR on the fence behind a pass, with the BEGIN_PASS of the next pass right behind the fence, and the
    # fence's response delayed by 1 to 120 cycles. The next pass starts only after the response, completes
    # and renders in full, and ERR_ADDR, ERR_INFO and the bus-error interrupt report the fence.
    seed = 3101
    delays = tuple(range(1, 64, 2)) + (80, 120)

    def make_scene(self):
        self.rng = random.Random(3101)
        sc = Scene()
        for k in range(len(self.delays)):
            fill_background(sc.mem, self.layout_b(k), 3101 + k)
        return sc

    @staticmethod
    def layout_a(k):
        return PassLayout(width=32, height=32, target_base=TARGET_BASE + 0x3000 * k, clear_color=0xFF203040)

    @staticmethod
    def layout_b(k):
        return PassLayout(width=64, height=32, target_base=TARGET_BASE + 0x3000 * k + 0x1000,
                          clear_color=0xFF000000 | 0x10203 * (k + 1))

    async def scenario(self, env):
        points = []
        for k, delay in enumerate(self.delays):
            point = await self.point(env, k, delay)
            if point is None:
                return
            points.append(point)
        rel = sorted({p["vertex"] - p["response"] for p in points if p["vertex"] is not None})
        env.log.info(f"first vertex read of the next pass after the fence's error response: {rel} edges")

    async def point(self, env, k, delay):
        sc, ports = self.scene, self.ports
        tag = f"fence response {delay} cycles after its data"
        small_pass(sc, self.rng, self.layout_a(k), 2)
        fence_a = (sc.fence_ptr, 0x3100 + k)
        sc.fence(fence_a[1])
        small_pass(sc, self.rng, self.layout_b(k), 6)
        fence_b = (sc.fence_ptr, 0x3180 + k)
        sc.fence(fence_b[1])

        fault = dict(id=FENCE_ID, addr=fence_a[0], left=1, delay=delay)
        self.faults.writes.append(fault)
        start = ports.edge()
        await env.start_frame(sc)
        if not await env.wait_fence_or_fail(*fence_b, FRAME_CYCLES, tag):
            return None
        await env.wait_quiet()
        self.faults.writes.remove(fault)

        aw = ports.first(ports.aw, start, FENCE_ID, fence_a[0])
        response = next((e for e in ports.b if aw and e[0] > aw[0] and e[1] == FENCE_ID), None)
        vertex = ports.first(ports.ar, aw[0] if aw else start, VERTEX_ID)
        if aw is None or response is None or response[2] != 2:
            env._fail(f"{tag}: fence write {aw}, its response {response}, expected one SLVERR")
            return None
        point = dict(response=response[0] - aw[0], vertex=vertex[0] - aw[0] if vertex else None)
        if vertex is None or vertex[0] <= response[0]:
            env._fail(f"{tag}: the next pass read its first vertex at {vertex}, before the fence's response at "
                      f"edge {response[0]}")

        words = env.fence_record(fence_b[0])
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        env.log.info(f"{tag}: fence AW at edge {aw[0]}, SLVERR at +{point['response']}, first vertex read of the "
                     f"next pass at +{point['vertex']}, next fence {[hex(w) for w in words]}, ERR_ADDR "
                     f"{err_addr:#x} ERR_INFO {err_info:#x}")
        want_info = PASS_BUS_ERROR | 8 | FENCE_ID << 4
        if err_addr != fence_a[0] or err_info & 0x7F != want_info:
            env._fail(f"{tag}: ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {fence_a[0]:#x} and "
                      f"{want_info:#x}")
        a_words = env.fence_record(fence_a[0])
        if a_words[:2] != (fence_a[1], 0):
            env._fail(f"{tag}: fence of the first pass {[hex(w) for w in a_words]}, expected value "
                      f"{fence_a[1]:#x} and status 0")
        if words[:2] != (fence_b[1], 0):
            env._fail(f"{tag}: fence of the next pass {[hex(w) for w in words]}, expected value {fence_b[1]:#x} and "
                      f"status 0")
            self.settle_failed(env, self.layout_b(k), fence_b[0])
            for reg, attr in ((REG_LAST_TILE, "last_tile"), (REG_CNT_CULL, "cnt_cull"),
                              (REG_CNT_REJECT, "cnt_reject")):
                setattr(env.model, attr, await env.rd(reg))
        else:
            await env.check_image()
        await env.check_irq(IRQ_FENCE | IRQ_PASS | IRQ_BUS)
        env.bound.resync()
        return point


@pyuvm.test()
class test_pass_fence_error_held(PassTest):
    # SLVERR on the fence behind a pass while single-beat ring fetches of the commands behind the next pass
    # return SLVERR in consecutive cycles around it, so that the arbiter reports the fence's error up to
    # eight cycles late, after the BEGIN_PASS behind the fence has been taken. The next pass completes, the
    # fence's error shows in ERR_ADDR and ERR_INFO, and the ring halts at the first command fetched with an
    # error once the next pass has ended.
    seed = 3106
    offsets = (-40, -8, -6, -4, -2, -1, 0, 2, 4)
    reads = 8

    def make_scene(self):
        self.rng = random.Random(3106)
        sc = Scene()
        for k in range(len(self.offsets)):
            fill_background(sc.mem, self.layout_b(k), 3106 + k)
        return sc

    @staticmethod
    def layout_a(k):
        return PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x10000 * k, clear_color=0xFF203040)

    @staticmethod
    def layout_b(k):
        return PassLayout(width=64, height=32, target_base=TARGET_BASE + 0x10000 * k + 0x8000,
                          clear_color=0xFF000000 | 0x10203 * (k + 1))

    async def scenario(self, env):
        for k, offset in enumerate(self.offsets):
            if not await self.point(env, k, offset):
                return

    async def point(self, env, k, offset):
        sc, ports, faults = self.scene, self.ports, self.faults
        tag = f"fence error with ring read errors {offset:+d} edges from it"
        small_pass(sc, self.rng, self.layout_a(k), 12)
        fence_a = (sc.fence_ptr, 0x3600 + k)
        sc.fence(fence_a[1])

        def release(now):
            faults.release(now + env.memory.latency + offset)

        fault = dict(id=FENCE_ID, addr=fence_a[0], left=1, on_last=release)
        faults.writes.append(fault)
        start = ports.edge()
        await env.start_frame(sc)
        store = await ports.wait_for(lambda: ports.first(ports.aw, start, STORE_ID), FRAME_CYCLES)
        if store is None:
            env._fail(f"{tag}: no tile store")
            return False

        # the next pass behind the fence, then one NOP a doorbell, each fetched in a burst of its own
        layout = self.layout_b(k)
        sc.begin_pass(layout)
        sc.draw(TOPO_TRIS, inside_triangles(self.rng, 6, layout.width, layout.height, 8.0))
        sc.end_pass()
        fence_b = (sc.fence_ptr, 0x3680 + k)
        sc.fence(fence_b[1])
        await env.start_frame(sc)
        behind = command_offset(sc, len(sc.cmds))
        faults.held = []
        faults.hold = (RING_ID, sc.ring_base + behind)
        env.model.ring_faults = {behind}
        for _ in range(self.reads):
            address = sc.ring_base + command_offset(sc, len(sc.cmds))
            sc.nop()
            await env.start_frame(sc)
            if await ports.wait_for(lambda: ports.first(ports.ar, store[0], RING_ID, address), 400) is None:
                break
        held = len(faults.held)

        if not await env.wait_fence_or_fail(*fence_b, FRAME_CYCLES, tag):
            return False
        halt = await env.wait_status(ST_RING_HALT, ST_RING_HALT, 20_000)
        faults.writes.remove(fault)
        if halt is None or not held:
            env._fail(f"{tag}: STATUS {await env.rd(REG_STATUS):#x}, {held} ring reads held, expected the ring "
                      f"halted by their errors")
            return False

        aw = ports.first(ports.aw, store[0], FENCE_ID, fence_a[0])
        error = next((e for e in ports.b if aw and e[0] > aw[0] and e[1] == FENCE_ID), None)
        vertex = ports.first(ports.ar, aw[0] if aw else store[0], VERTEX_ID)
        if error is None or error[2] != 2 or vertex is None or vertex[0] <= error[0]:
            env._fail(f"{tag}: fence write {aw}, its response {error}, the next pass's first vertex read {vertex}, "
                      f"expected one SLVERR and the next pass after it")
            return False
        b = error[0]
        beats = [e[0] - b for e in ports.r if e[0] > store[0] and e[1] == RING_ID and e[2] == 2]
        words = env.fence_record(fence_b[0])
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        env.log.info(f"{tag}: {held} ring reads held; fence SLVERR at edge {b}, ring read SLVERR beats at {beats}, "
                     f"first vertex read of the next pass at +{vertex[0] - b}; next fence "
                     f"{[hex(w) for w in words]}, ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}")
        want_info = PASS_BUS_ERROR | 8 | FENCE_ID << 4
        if err_addr != fence_a[0] or err_info & 0x7F != want_info:
            env._fail(f"{tag}: ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {fence_a[0]:#x} and "
                      f"{want_info:#x}")
        rptr = await env.rd(REG_RING_RPTR)
        if rptr != behind:
            env._fail(f"{tag}: RING_RPTR {rptr:#x} at the halt, expected the first command fetched with an error "
                      f"at {behind:#x}")
        failed = words[:2] != (fence_b[1], 0)
        if failed:
            env._fail(f"{tag}: fence of the next pass {[hex(w) for w in words]}, expected value {fence_b[1]:#x} and "
                      f"status 0")
            self.settle_failed(env, layout, fence_b[0])
            for reg, attr in ((REG_LAST_TILE, "last_tile"), (REG_CNT_CULL, "cnt_cull"),
                              (REG_CNT_REJECT, "cnt_reject")):
                setattr(env.model, attr, await env.rd(reg))

        # restart the ring at the commands behind
        env.model.ring_faults = set()
        if await env.wait_status(0x7F, ST_IDLE | ST_RING_HALT, 4000) is None:
            env._fail(f"{tag}: STATUS {await env.rd(REG_STATUS):#x}, expected idle with the ring halted")
        await env.check_irq(IRQ_FENCE | IRQ_PASS | IRQ_BUS)
        await env.resume(sc, behind)
        if await env.wait_status(0x7F, ST_IDLE, 20_000) is None:
            env._fail(f"{tag}: not idle after the ring was restarted")
        if not failed:
            await env.check_image()
        env.bound.resync()
        return True


# 2. STORE ERROR HELD BACK BEHIND RING READ ERRORS

STORE_REGIONS = [(0, 0, 96, 64), (40, 20, 90, 60)]


@pyuvm.test()
class test_pass_store_error_held(PassTest):
    # SLVERR on the last store burst of a pass while the ring fetches behind its END_PASS return SLVERR
    # beat by beat around the same cycle, so that the arbiter reports the store's error only after render
    # done has reached the command processor. The pass still ends with a bus error, in a signature pass
    # with its record's valid bit clear, and the ring halts at the first command fetched with an error.
    seed = 3102
    offsets = (-40, -6, -4, -2, -1, 0, 2)
    reads = 8
    irq_enable = IRQ_PASS

    def make_scene(self):
        self.rng = random.Random(3102)
        sc = Scene()
        for k in range(2 * len(self.offsets)):
            fill_background(sc.mem, self.layout(k), 3102 + k)
        return sc

    @staticmethod
    def layout(k):
        return PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x8000 * k, clear_color=0xFF302010 + k)

    async def scenario(self, env):
        k = 0
        for regions in (False, True):
            held = []
            for offset in self.offsets:
                result = await self.point(env, k, offset, regions)
                if result is None:
                    return
                held.append(result)
                k += 1
            if not any(held):
                env._fail(f"{'signature' if regions else 'plain'} passes: read errors never moved the end of the "
                          f"pass by more than {REPORT_BEFORE_RENDER_DONE} cycles, so the store's error was never "
                          f"reported after render done and the case was not built")

    async def point(self, env, k, offset, regions):
        sc, ports, faults = self.scene, self.ports, self.faults
        layout = self.layout(k)
        tag = f"{'signature pass' if regions else 'pass'}, ring read errors {offset:+d} edges from the store's error"
        if regions:
            sc.signature(RECORD_BASE, 2, 0x03, rects=STORE_REGIONS)

        # Rows of 128 bytes at a stride of 384 never cross a 4 KB page, so each is one burst of 8 beats.
        tiles_x = -(-layout.width // TILE)
        burst = layout.target_base + (layout.height - 1) * layout.stride + 4 * TILE * (tiles_x - 1)

        def release(now):
            faults.release(now + env.memory.latency + offset)

        fault = dict(id=STORE_ID, addr=burst, left=1, on_last=release)
        faults.writes.append(fault)
        env.model.abort_plan[env.model.begin_count] = PASS_BUS_ERROR
        sc.begin_pass(layout)
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
        sc.draw(TOPO_TRIS, inside_triangles(self.rng, 16, layout.width, layout.height, 14.0))
        sc.end_pass()
        fence = (sc.fence_ptr, 0x3200 + k)
        sc.fence(fence[1])
        start = ports.edge()
        passes = await env.start_frame(sc)
        info, since = passes[0], env.doorbell

        # commands behind the fence once the tiles are stored, fetched while the pass renders
        store = await ports.wait_for(lambda: ports.first(ports.aw, start, STORE_ID), FRAME_CYCLES)
        if store is None:
            env._fail(f"{tag}: no tile store")
            return None
        # one NOP a doorbell, so that each is fetched in a burst of its own and each error is reported apart
        behind = command_offset(sc, len(sc.cmds))
        faults.held = []
        faults.hold = (RING_ID, sc.ring_base + behind)
        env.model.ring_faults = {behind}
        for _ in range(self.reads):
            address = sc.ring_base + command_offset(sc, len(sc.cmds))
            sc.nop()
            await env.start_frame(sc)
            if await ports.wait_for(lambda: ports.first(ports.ar, store[0], RING_ID, address), 400) is None:
                break

        if not await env.wait_fence_or_fail(*fence, FRAME_CYCLES, tag):
            return None
        halt = await env.wait_status(ST_RING_HALT, ST_RING_HALT, 20_000)
        faults.writes.remove(fault)
        if halt is None or not faults.held:
            env._fail(f"{tag}: STATUS {await env.rd(REG_STATUS):#x}, {len(faults.held)} ring reads held, expected "
                      f"the ring halted by their errors")
            return None

        # the order at the ports
        error = next((e for e in ports.b if e[0] > store[0] and e[1] == STORE_ID and e[2] == 2), None)
        beats = [e[0] for e in ports.r if e[0] > store[0] and e[1] == RING_ID and e[2] == 2]
        rise = next((c for c in ports.irq_rises if error and c > error[0]), None)
        record = ports.first(ports.aw, store[0], FENCE_ID, RECORD_BASE) if regions else None
        if error is None or not beats or rise is None or (regions and record is None):
            env._fail(f"{tag}: store error {error}, ring read error beats {beats}, irq_o rise {rise}")
            return None
        b = error[0]
        run = [c - b for c in beats]
        covered = all(b + d in beats for d in range(RENDER_DONE_AFTER_STORE + 1))
        end = record[0] - b if record else rise - b
        if offset == self.offsets[0]:
            self.baseline = end
        held = end - self.baseline > REPORT_BEFORE_RENDER_DONE
        env.log.info(f"{tag}: {len(faults.held)} ring reads held; store SLVERR at edge {b}; ring read SLVERR beats "
                     f"at {run}; irq_o rises at +{rise - b} (+{IRQ_AFTER_STORE} for a pass that completes), so the "
                     f"pass ends at the command processor at +{rise - b - 3}"
                     + (f"; record AW at +{record[0] - b} (+{RECORD_AW_AFTER_STORE} for a pass that completes)"
                        if record else "")
                     + f"; read errors {'on' if covered else 'not on'} every edge up to render done; the pass ends "
                       f"{end - self.baseline} cycles later than with the read errors long before, so the store's "
                       f"error was reported {'after' if held else 'before'} render done")

        # the pass and its fence
        words = env.fence_record(fence[0])
        last = await env.rd(REG_LAST_TILE)
        stored = sorted(env.stored_tiles(info, since))
        want = [fence[1], PASS_BUS_ERROR, last, info["binned"]]
        if list(words) != want:
            env._fail(f"{tag}: fence {[hex(w) for w in words]}, expected {[hex(w) for w in want]}")
        if stored != list(range(len(info["tile_pq"]))):
            env._fail(f"{tag}: tiles {stored} stored, expected every tile")
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        want_info = PASS_BUS_ERROR | 8 | STORE_ID << 4
        if err_addr != burst or err_info & 0x7F != want_info:
            env._fail(f"{tag}: ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {burst:#x} and {want_info:#x}")
        rptr = await env.rd(REG_RING_RPTR)
        if rptr != behind:
            env._fail(f"{tag}: RING_RPTR {rptr:#x} at the halt, expected the first command fetched with an error "
                      f"at {behind:#x}")
        if regions:
            words = struct.unpack_from("<16I", env.memory.mem, RECORD_BASE)
            number = env.model.pass_count
            if words[1] >> 31 or words[1] >> 24 & 7 != PASS_BUS_ERROR or words[0] != number or words[15] != number:
                env._fail(f"{tag}: record words 0, 1 and 15 {words[0]}, {words[1]:#x}, {words[15]}, expected pass "
                          f"{number} with valid clear and status {PASS_BUS_ERROR}")

        # settle the model on the tiles stored, then restart the ring at the commands behind
        env.model.settle_abort(info, stored, last, info["binned"])
        env.model.patch_fence(fence[0], last, info["binned"])
        env.model.ring_faults = set()
        if await env.wait_status(0x7F, ST_IDLE | ST_RING_HALT, 4000) is None:
            env._fail(f"{tag}: STATUS {await env.rd(REG_STATUS):#x}, expected idle with the ring halted")
        irq = await env.rd(REG_IRQ_STATUS)
        if irq & 0x3F != IRQ_FENCE | IRQ_BUS | IRQ_PASS:
            env._fail(f"{tag}: IRQ_STATUS {irq:#x}, expected the fence, bus error and pass end")
        await env.wr(REG_IRQ_STATUS, irq)
        if irq & 0x40:
            env.model.clear_sig_irq()
        await env.resume(sc, behind)
        if await env.wait_status(0x7F, ST_IDLE, 20_000) is None:
            env._fail(f"{tag}: not idle after the ring was restarted")
        await env.check_image()
        env.bound.resync()
        return held


# 3. WINDOWS OF EMPTY TILES BEHIND A SHADING STALL

class ShadingProbe(StallProbe):
    """Stall edges and backlog counted at the ports, for the shading credit of each window."""

    async def check_shading(self, lines):
        env, bound = self.env, self.env.bound
        self.task.cancel()
        bound.finish()
        wrong = 0
        for w in bound.windows:
            if w["epoch"] != self.epoch or w["open"] <= self.start:
                continue
            stalls = self._count(self.shading, w["open"], w["close"])
            backlog = self.backlog.get(w["open"], 0)
            if w["shading"] != stalls + backlog:
                wrong += 1
                if wrong <= 6:
                    env._fail(f"shading credit of tile {w['tile']} pass {w['pass_index']} ({w['open']}..{w['close']}):"
                              f" monitor {w['shading']}, counted at the ports {stalls} stall edges and a backlog of "
                              f"{backlog}")
        lines.append(f"{len(bound.windows)} windows, {wrong} with a shading credit other than counted at the ports")


# Squares end short of the tile edge, so that no edge meets the next tile and it stays empty.
EDGE = TILE - 0.25


@pyuvm.test()
class test_pass_stall_empty_tiles(PassTest):
    # A dense tile of Gouraud quads with one external-shading draw, before, between or after its layers,
    # whose first or last quad is held for up to 400 cycles, and three empty tiles behind it. Every window
    # is checked against its allowance, and the monitor's shading credit against the ports.
    seed = 3103
    cases = tuple((0, hold, "first") for hold in (0, 8, 16, 24, 32, 36, 40, 48, 160, 400)) \
        + tuple((place, hold, "first") for place in (1, 3) for hold in (48, 160, 400)) \
        + ((0, 160, "last"), (0, 400, "last"), (1, 400, "last"))

    def make_scene(self):
        self.rng = random.Random(3103)
        return Scene()

    def configure(self, env):
        super().configure(env)
        self.returns = HeldReturns(env.shader)

    @staticmethod
    def layout(k):
        return PassLayout(width=128, height=32, target_base=TARGET_BASE + 0x4000 * k, clear_color=0xFF000000 + k)

    def dense_pass(self, sc, layout, place):
        rng = self.rng
        sc.begin_pass(layout)
        for layer in range(3):
            if layer == place:
                sc.set_state(DrawState(shade_ext=1, attr_count=2))
                cx, cy = rng.uniform(10, 22), rng.uniform(10, 22)
                sc.draw(TOPO_TRIS, [ext_vertex(rng, cx + dx, cy + dy, 2) for dx, dy in ((-8, -8), (9, -6), (-5, 9))])
            sc.set_state(DrawState(attr_count=4, blend_en=1, blend_src_rgb=6, blend_dst_rgb=7, blend_src_a=1,
                                   blend_dst_a=7))
            sc.draw(TOPO_TRIS, square(0, 0, EDGE, EDGE, rgba(rng, 0.5)))
        if place == 3:
            sc.set_state(DrawState(shade_ext=1, attr_count=2))
            sc.draw(TOPO_TRIS, [ext_vertex(rng, x, y, 2) for x, y in ((4, 4), (28, 6), (12, 28))])
        sc.end_pass()

    async def scenario(self, env):
        probe = ShadingProbe(env)
        lines = []
        for k, (place, hold, which) in enumerate(self.cases):
            sc = self.scene
            layout = self.layout(k)
            self.dense_pass(sc, layout, place)
            fence = (sc.fence_ptr, 0x3300 + k)
            sc.fence(fence[1])
            first = env.shader.accepted
            passes = await env.start_frame(sc)
            count = len(passes[0]["quads"])
            index = first if which == "first" else first + count - 1
            self.returns.holds = {index: hold} if hold else {}
            if not await env.wait_fence_or_fail(*fence, FRAME_CYCLES, f"case {k}"):
                return
            if self.returns.holds:
                env._fail(f"case {k}: quad {index} was never sent, so its return was not held")
            await env.check_frame()
            lines.append(self.windows(env, k, place, hold, which, count))
        await probe.check_shading(lines)
        for line in lines:
            env.log.info(line)

    def windows(self, env, k, place, hold, which, count):
        """The windows of the pass, and the cycles of the dense tile that run inside the empty tile's."""
        bound = env.bound
        wins = sorted((w for w in bound.windows if w["pass_index"] == bound.pass_index), key=lambda w: w["tile"])
        results = {r.tile: r for r in bound.results if r.pass_index == bound.pass_index}
        text = [f"case {k}: external draw at layer {place}, its {which} of {count} quads held {hold} cycles:"]
        for w in wins:
            r = results.get(w["tile"])
            text.append(f"tile {w['tile']} {w['open']}..{w['close']} = {w['close'] - w['open']} of "
                        f"{r.allowance if r else '?'} (p {w['p']} q {w['q']}, shading credit {w['shading']} with "
                        f"backlog {w['backlog']})")
        if len(wins) >= 2:
            inside = wins[0]["close"] - wins[1]["open"]
            text.append(f"tile 0 closes {inside} cycles into the window of tile 1")
        return "; ".join(text)


# 4. COMMANDS IN THE SKIPPED PART OF AN ABORTED PASS

SKIPPED_STATE = DrawState(msaa4=0, color_mask=0b0101, logic_en=1, logic_op=6)
KEPT_STATE = DrawState(msaa4=1, sample_pos=POS4, depth_en=1, depth_func=1, depth_write=1)
SKIP_REGIONS = [(0, 0, 64, 64), (10, 12, 50, 40)]
OTHER_REGIONS = [(0, 0, 16, 16), (16, 16, 48, 48), (0, 32, 64, 64)]


class SkipTest(PassTest):
    """A pass aborted by the host in its geometry phase, while the command processor still waits at one of
    its first DRAWs, with a command in the rest of the pass, then a pass with no SET_STATE of its own."""

    seed = 3104
    draws = 10

    def make_scene(self):
        self.rng = random.Random(self.seed)
        sc = Scene()
        fill_background(sc.mem, self.layout_a(), self.seed)
        fill_background(sc.mem, self.layout_b(), self.seed + 1)
        return sc

    @staticmethod
    def layout_a():
        return PassLayout(width=64, height=64, target_base=TARGET_BASE, clear_color=0xFF102030)

    @staticmethod
    def layout_b():
        return PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000, clear_color=0xFF405060)

    def skipped(self, sc):
        raise NotImplementedError

    async def check_model(self, env, sc):
        pass

    async def scenario(self, env):
        sc, rng = self.scene, self.rng
        tag = type(self).__name__
        self.before(sc)
        ordinal = env.model.begin_count
        layout = self.layout_a()
        sc.begin_pass(layout)
        sc.set_state(KEPT_STATE)
        self.early(sc)
        draws = []
        for _ in range(self.draws):
            draws.append(command_offset(sc, len(sc.cmds)))
            sc.draw(TOPO_TRIS, inside_triangles(rng, 12, layout.width, layout.height, 6.0))
        self.skip_at = command_offset(sc, len(sc.cmds))
        self.skipped(sc)
        sc.draw(TOPO_TRIS, inside_triangles(rng, 4, layout.width, layout.height, 6.0))
        sc.end_pass()
        fence_a = (sc.fence_ptr, 0x3400)
        sc.fence(fence_a[1])
        layout = self.layout_b()
        sc.begin_pass(layout)
        sc.draw(TOPO_TRIS, inside_triangles(rng, 10, layout.width, layout.height, 12.0))
        sc.end_pass()
        fence_b = (sc.fence_ptr, 0x3480)
        sc.fence(fence_b[1])

        # The abort comes while the command processor waits at one of the first DRAWs, so the model skips
        # from the command under test on.
        env.model.abort_plan[ordinal] = PASS_HOST_ABORT
        env.model.skip_plan[ordinal] = self.skip_at

        # memory slow until the abort, so that the command processor waits long at each DRAW
        last_tile = env.model.last_tile
        latency = env.memory.latency
        env.memory.latency = 6 * latency
        passes = await env.start_frame(sc)
        await self.check_model(env, sc)
        since, info = env.doorbell, passes[0]
        rptr = 0
        while rptr < draws[2] and env.memory.cycle - since < FRAME_CYCLES:
            rptr = await env.rd(REG_RING_RPTR)
        await env.wr(REG_CTRL, 3)
        env.memory.latency = latency
        env.log.info(f"{tag}: abort with RING_RPTR {rptr:#x}, the skipped command at {self.skip_at:#x}")
        if not draws[2] <= rptr < draws[5]:
            env._fail(f"{tag}: RING_RPTR {rptr:#x} at the abort, expected a DRAW from {draws[2]:#x} to {draws[5]:#x}")
        if not await env.wait_fence_or_fail(*fence_b, FRAME_CYCLES, tag):
            return
        words = env.fence_record(fence_a[0])
        if words[1] != PASS_HOST_ABORT:
            env._fail(f"{tag}: fence of the aborted pass {[hex(w) for w in words]}, expected status "
                      f"{PASS_HOST_ABORT}")
        await self.check_block(env)
        await check_behind(env, info, (fence_a, fence_b), last_tile, since, PASS_HOST_ABORT, 0, tag, render=False)

    def before(self, sc):
        pass

    def early(self, sc):
        pass

    async def check_block(self, env):
        err_info = await env.rd(REG_ERR_INFO)
        irq = await env.rd(REG_IRQ_STATUS)
        status = await env.rd(REG_STATUS)
        if irq & (IRQ_CMD | IRQ_BUS | IRQ_TIME) or status & ST_RING_HALT:
            env._fail(f"IRQ_STATUS {irq:#x} ERR_INFO {err_info:#x} STATUS {status:#x}, expected no command error "
                      f"and the ring running")


@pyuvm.test()
class test_pass_skipped_set_state(SkipTest):
    # A SET_STATE in the skipped part of the aborted pass leaves the draw state of the pass behind as the
    # last SET_STATE before the abort set it.
    def skipped(self, sc):
        sc.set_state(SKIPPED_STATE)

    async def check_model(self, env, sc):
        if env.model.state.words() != KEPT_STATE.words():
            env._fail("model: the draw state behind the aborted pass is the skipped SET_STATE's, expected the state "
                      "set before the abort")


@pyuvm.test()
class test_pass_skipped_signature(SkipTest):
    # A SIGNATURE in the skipped part of an aborted signature pass is checked only for its length: no
    # command error, and the pass behind takes the next slot of the configuration before it.
    seed = 3105

    def before(self, sc):
        sc.signature(RECORD_BASE, 2, 0x03, rects=SKIP_REGIONS)

    def skipped(self, sc):
        sc.signature(RECORD_BASE + 0x400, 1, 0x07, compare=0x07, rects=OTHER_REGIONS)

    async def check_model(self, env, sc):
        if self.skip_at in env.model.cmd_errors:
            env._fail(f"model: the SIGNATURE at {self.skip_at:#x} in the skipped part is taken as a command error")
        if env.model.sig.base != RECORD_BASE or env.model.sig.enable != 0x03:
            env._fail(f"model: signature configuration behind the aborted pass has base {env.model.sig.base:#x} and "
                      f"regions {env.model.sig.enable:#x}, expected {RECORD_BASE:#x} and 0x3")

    async def check_block(self, env):
        await super().check_block(env)
        mem = env.memory.mem
        aborted = struct.unpack_from("<16I", mem, RECORD_BASE)
        behind = struct.unpack_from("<16I", mem, RECORD_BASE + 64)
        other = bytes(mem[RECORD_BASE + 0x400:RECORD_BASE + 0x440])
        if aborted[1] >> 31 or aborted[1] >> 24 & 7 != PASS_HOST_ABORT or aborted[1] >> 8 & 0xFF != 0x03:
            env._fail(f"record of the aborted pass, word 1 {aborted[1]:#x}, expected valid clear, regions 0x3 and "
                      f"status {PASS_HOST_ABORT}")
        if not behind[1] >> 31 or behind[1] >> 8 & 0xFF != 0x03 or behind[0] != aborted[0] + 1:
            env._fail(f"record of the pass behind, words 0 and 1 {behind[0]}, {behind[1]:#x}, expected pass "
                      f"{aborted[0] + 1}, valid, with regions 0x3")
        if any(other):
            env._fail("the skipped SIGNATURE's record slot was written")


# 5. FENCES INSIDE A PASS

def one_triangle(rng, layout):
    return inside_triangles(rng, 1, layout.width, layout.height, 8.0)


def fence_order(env, fences, since):
    """Indices of the fences in the order of their first write beat since a cycle."""
    index = {addr: k for k, (addr, _) in enumerate(fences)}
    order = []
    for cycle, wid, addr in env.beats:
        if cycle >= since and wid == FENCE_ID and addr in index and index[addr] not in order:
            order.append(index[addr])
    return order


class FenceTest(PassTest):
    """Passes whose DRAWs are each followed by FENCEs, with more FENCEs behind the END_PASS."""

    def make_scene(self):
        self.rng = random.Random(self.seed)
        return Scene()

    def fence_pass(self, sc, layout, plan, behind, value):
        """Adds a pass with one DRAW for each entry of plan, followed by that many FENCEs, then END_PASS and
        behind FENCEs. Returns the fences in ring order and the ring offset of each."""
        fences, offsets = [], []

        def fence():
            offsets.append(command_offset(sc, len(sc.cmds)))
            fences.append((sc.fence_ptr, value + len(fences)))
            sc.fence(fences[-1][1])

        sc.begin_pass(layout)
        sc.set_state(DrawState())
        for count in plan:
            sc.draw(TOPO_TRIS, one_triangle(self.rng, layout))
            for _ in range(count):
                fence()
        sc.end_pass()
        for _ in range(behind):
            fence()
        return fences, offsets

    async def run_fences(self, env, fences, tag, max_cycles=FRAME_CYCLES):
        """Runs the ring up to the last fence, and checks that every fence is written in ring order with status
        0 and the frame against the model."""
        since = env.memory.cycle
        await env.start_frame(self.scene)
        if not await env.wait_fence(*fences[-1], max_cycles):
            written = [k for k, (addr, value) in enumerate(fences) if env.fence_record(addr)[0] == value]
            env._fail(f"{tag}: last fence not written within {max_cycles} cycles; STATUS {await env.rd(REG_STATUS):#x}, "
                      f"RING_RPTR {await env.rd(REG_RING_RPTR):#x}, fences {written} of {len(fences)} written")
            return False
        order = fence_order(env, fences, since)
        if order != list(range(len(fences))):
            env._fail(f"{tag}: fences written in the order {order}, expected ring order")
        statuses = [env.fence_record(addr)[1] for addr, _ in fences]
        if any(statuses):
            env._fail(f"{tag}: fence statuses {statuses}, expected 0")
        env.log.info(f"{tag}: {len(fences)} fences written in ring order with status 0")
        await env.check_frame()
        return True


@pyuvm.test()
class test_pass_fences_five(FenceTest):
    # The ring of a 32x32 pass with five DRAW and FENCE pairs inside it and one FENCE behind it. The pass ends
    # and all six fences are written in ring order with status 0.
    seed = 3107

    async def scenario(self, env):
        layout = PassLayout(width=32, height=32, clear_color=0xFF102030)
        fences, _ = self.fence_pass(self.scene, layout, [1] * 5, 1, 0x3700)
        await self.run_fences(env, fences, "five fences in a pass", max_cycles=40_000)


@pyuvm.test()
class test_pass_fences_sixteen(FenceTest):
    # Sixteen FENCEs inside one pass, in pairs behind its DRAWs, and one behind it. None is an error and all
    # are written in ring order with status 0.
    seed = 3108

    async def scenario(self, env):
        layout = PassLayout(width=64, height=32, clear_color=0xFF203040)
        fences, _ = self.fence_pass(self.scene, layout, [2] * (PASS_FENCES // 2), 1, 0x3710)
        await self.run_fences(env, fences, "sixteen fences in a pass", max_cycles=40_000)


@pyuvm.test()
class test_pass_fences_slow(FenceTest):
    # Fences inside and behind three passes while the memory is slow, reorders and holds off handshakes, so
    # that the render phases are long and the fences queue: sixteen inside the first pass, five inside the
    # second and none inside the third, with two behind each. All are written in ring order with status 0.
    seed = 3109

    def configure(self, env):
        super().configure(env)
        env.memory.reorder = True
        env.memory.extra_latency = 60
        env.memory.ar_stall = env.memory.aw_stall = env.memory.w_stall = 0.3

    async def scenario(self, env):
        sc, fences = self.scene, []
        plans = ([2] * (PASS_FENCES // 2), [0, 3, 0, 2], [0] * 4)
        for k, plan in enumerate(plans):
            layout = PassLayout(width=96, height=64, target_base=TARGET_BASE + 0x8000 * k,
                                clear_color=0xFF000000 + 0x30201 * (k + 1))
            more, _ = self.fence_pass(sc, layout, plan, 2, 0x3720 + 0x20 * k)
            fences += more
        await self.run_fences(env, fences, "fences of three passes on slow memory")


@pyuvm.test()
class test_pass_fence_seventeenth(FenceTest):
    # A 17th FENCE inside one pass is a command error. The pass aborts with status 1, the ring halts at that
    # FENCE, and the sixteen fences taken before it are written in ring order with status 1. The host
    # restarts the ring at the FENCE behind the pass's END_PASS, which reports the aborted pass, and the pass
    # behind completes.
    seed = 3110

    def make_scene(self):
        sc = super().make_scene()
        fill_background(sc.mem, self.layout_a(), self.seed)
        return sc

    @staticmethod
    def layout_a():
        return PassLayout(width=64, height=64, clear_color=0xFF304050)

    async def scenario(self, env):
        sc, tag = self.scene, "17th fence in a pass"
        taken, offsets = self.fence_pass(sc, self.layout_a(), [1] * (PASS_FENCES + 1), 1, 0x3780)
        extra, behind = taken[PASS_FENCES:], offsets[PASS_FENCES:]
        taken = taken[:PASS_FENCES]
        layout = PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000, clear_color=0xFF506070)
        sc.begin_pass(layout)
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4))
        sc.draw(TOPO_TRIS, inside_triangles(self.rng, 6, layout.width, layout.height, 12.0))
        sc.end_pass()
        last = (sc.fence_ptr, 0x37F0)
        sc.fence(last[1])

        since = env.memory.cycle
        await env.start_frame(sc)
        if behind[0] not in env.model.cmd_errors:
            env._fail(f"model: no command error at the 17th fence at {behind[0]:#x}")
        if not await env.wait_fence_or_fail(*taken[-1], 40_000, tag):
            return
        status = await env.wait_status(0x7F, ST_IDLE | ST_RING_HALT, 4000)
        rptr = await env.rd(REG_RING_RPTR)
        if status is None or rptr != behind[0]:
            env._fail(f"{tag}: STATUS {await env.rd(REG_STATUS):#x}, RING_RPTR {rptr:#x}, expected idle with the ring "
                      f"halted at the 17th fence at {behind[0]:#x}")
        err_addr, err_info = await env.rd(REG_ERR_ADDR), await env.rd(REG_ERR_INFO)
        if err_addr != behind[0] or err_info & 7 != PASS_CMD_ERROR:
            env._fail(f"{tag}: ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, expected {behind[0]:#x} and status "
                      f"{PASS_CMD_ERROR}")
        order = fence_order(env, taken + extra, since)
        if order != list(range(PASS_FENCES)):
            env._fail(f"{tag}: fences written in the order {order}, expected the first {PASS_FENCES} in ring order "
                      f"and no other")

        # the fences report the aborted pass and the sequence numbers it used
        words = [env.fence_record(addr) for addr, _ in taken]
        last_tile = await env.rd(REG_LAST_TILE)
        used = words[0][3]
        binned = len(env.model.pass_info["records"])
        wrong = [k for k, (addr, value) in enumerate(taken)
                 if words[k] != (value, PASS_CMD_ERROR, last_tile, used)]
        if wrong or used > binned:
            env._fail(f"{tag}: fences {wrong} differ from value, status {PASS_CMD_ERROR}, LAST_TILE {last_tile} and "
                      f"{used} sequence numbers of the first; {used} against at most {binned}; first "
                      f"{[hex(w) for w in words[0]]}")
        env.log.info(f"{tag}: halted at {rptr:#x}, ERR_ADDR {err_addr:#x} ERR_INFO {err_info:#x}, fences "
                     f"{[hex(w) for w in words[0]]}")
        env.model.last_binned = used
        for addr, _ in taken:
            env.model.patch_fence(addr, env.model.last_tile, used)
        await env.check_image()
        await env.check_irq(IRQ_FENCE | IRQ_CMD | IRQ_PASS)

        # restart behind the aborted pass
        env.bound.resync()
        await env.resume(sc, behind[1])
        if not await env.wait_fence_or_fail(*last, FRAME_CYCLES, f"{tag}, after the restart"):
            return
        words = env.fence_record(extra[1][0])
        if words[:2] != (extra[1][1], PASS_CMD_ERROR):
            env._fail(f"{tag}: fence behind the aborted pass {[hex(w) for w in words]}, expected status "
                      f"{PASS_CMD_ERROR}")
        await env.check_frame()


# 6. DRAW STATE AFTER RESET

ZERO_STATE_VERTICES = ((3.5, 2.25), (60.75, 9.5), (18.25, 61.5))
ZERO_STATE_ATTRS = (0.9, 0.2, 0.5, 1.0, 0.3, 0.7, 0.1, 0.6)
ZERO_STATE_STRIDE = 48


@pyuvm.test()
class test_pass_draw_state_reset(PassTest):
    # A 64x64 pass with one DRAW and no SET_STATE since reset renders with the all-zero draw state, the same
    # after the random power-up state, after a reset behind a pass that set another state, and after a reset
    # while such a pass renders with quads at the shading stage.
    seed = 3111

    def make_scene(self):
        self.rng = random.Random(self.seed)
        return self.zero_state_ring()

    @staticmethod
    def layout():
        return PassLayout(width=64, height=64, clear_color=0xFF405060)

    def zero_state_ring(self):
        sc = Scene()
        sc.begin_pass(self.layout(), hiz=False)
        # eight attributes a vertex in memory, of which a draw with attr_count 0 reads none
        sc.state = DrawState(attr_count=8)
        sc.draw(TOPO_TRIS, [Vtx(x, y, z=0x400000, attrs=ZERO_STATE_ATTRS) for x, y in ZERO_STATE_VERTICES],
                stride=ZERO_STATE_STRIDE)
        sc.end_pass()
        sc.fence(0x3800)
        return sc

    def stateful_ring(self, k):
        sc = Scene()
        layout = PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000 * (k + 1), clear_color=0xFF102030)
        sc.begin_pass(layout, hiz=False)
        sc.set_state(DrawState(shade_ext=1, attr_count=4))
        for _ in range(12):
            cx, cy = self.rng.uniform(16, 48), self.rng.uniform(16, 48)
            sc.draw(TOPO_TRIS, [ext_vertex(self.rng, cx + dx, cy + dy, 4)
                                for dx, dy in ((-15, -14), (16, -12), (-10, 15))])
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4, fill=k, attr_count=4))
        sc.draw(TOPO_TRIS, [Vtx(x, y, attrs=rgba(self.rng, 1.0)) for x, y in ZERO_STATE_VERTICES])
        sc.end_pass()
        sc.fence(0x3810 + k)
        return sc

    def result(self, env):
        layout = self.layout()
        mem = env.memory.mem
        return bytes(mem[layout.target_base:layout.target_base + layout.stride * layout.height]), \
            env.fence_record(self.scene.fences[0][0])

    async def fresh(self, env):
        """Reset of the block with its memory and shading stage, and a new model."""
        env.rst.value = 0
        await ClockCycles(env.clk, 4)
        env.model = Model(env.memory.mem, env.shade_seed, env.kill_rate)
        env.wptr, env.started = 0, False
        env.quads.passes, env.bound.passes = [], []
        env.quads.drop_partial()
        env.records.reset()
        env.rst.value = 1
        await ClockCycles(env.clk, 3)

    async def zero_state_run(self, env, first, tag):
        sc = self.zero_state_ring()
        fence = sc.fences[0]
        await env.start_frame(sc)
        if not await env.wait_fence_or_fail(*fence, 40_000, tag):
            env.log.info(f"{tag}: RING_RPTR {await env.rd(REG_RING_RPTR):#x}")
            return None
        want = struct.unpack_from("<4I", env.model.mem, fence[0])
        got = env.fence_record(fence[0])
        if got != want:
            env._fail(f"{tag}: fence {[hex(w) for w in got]}, model {[hex(w) for w in want]}")
        await env.check_frame()
        result = self.result(env)
        if first is not None and result != first:
            diff = sum(a != b for a, b in zip(result[0], first[0]))
            env._fail(f"{tag}: {diff} target bytes and fence {[hex(w) for w in result[1]]} against "
                      f"{[hex(w) for w in first[1]]} after power-up")
        env.log.info(f"{tag}: fence {[hex(w) for w in got]}")
        return result

    async def scenario(self, env):
        first = await self.zero_state_run(env, None, "after power-up")

        # a pass that sets the draw state, then reset
        for k in range(2):
            await self.fresh(env)
            await env.run_frame(self.stateful_ring(k), max_cycles=FRAME_CYCLES)
            await self.fresh(env)
            await self.zero_state_run(env, first, f"after reset behind a SET_STATE of fill {k}")

        # reset while a pass with its own draw state has quads at the shading stage
        await self.fresh(env)
        await env.start_frame(self.stateful_ring(2))
        for _ in range(40_000):
            await RisingEdge(env.clk)
            if sig_int(env.dut.sh_out_valid) and env.shader.accepted > env.shader.returned + 4:
                break
        else:
            env._fail("no quads at the shading stage to reset under")
        env.log.info(f"reset {env.memory.cycle - env.doorbell} cycles after the doorbell, "
                     f"{env.shader.accepted - env.shader.returned} quads in flight")
        await self.fresh(env)
        await self.zero_state_run(env, first, "after reset in mid-pass")


# 7. PASSES BEHIND A PASS WITH OVERLAPPING BUFFERS

class OverlapTest(PassTest):
    """A 64x64 pass whose target overlaps its pool or bin table, with Gouraud and externally shaded
    triangles, so that its tile stores overwrite records or bin lists that later tiles read. Its image and
    quads are left open, but it completes and writes its fence. The passes behind it on separate buffers, with
    no reset between, are exact."""

    clear = 0xFF5A3C1E
    top = 0.0            # least y of a vertex in the overlapping pass
    rounds = 4           # of two Gouraud and one externally shaded triangle over every tile
    behind = 2

    def make_scene(self):
        self.rng = random.Random(self.seed)
        sc = Scene()
        for k in range(self.behind):
            fill_background(sc.mem, self.clean_layout(k), self.seed + k)
        return sc

    @staticmethod
    def clean_layout(k):
        return PassLayout(width=64, height=64, target_base=TARGET_BASE + 0x10000 * k, clear_color=0xFF000000 + k)

    def big_triangle(self, attrs):
        rng, top = self.rng, self.top
        points = ((rng.uniform(-4, 8), rng.uniform(top, top + 8)), (rng.uniform(56, 68), rng.uniform(top, 30)),
                  (rng.uniform(10, 54), rng.uniform(56, 68)))
        return [Vtx(x, y, z=rng.randrange(1 << 24), rhw=rng.uniform(0.3, 1.5), attrs=attrs()) for x, y in points]

    def overlapping_pass(self, sc, layout):
        rng = self.rng
        sc.begin_pass(layout, hiz=False)
        for _ in range(self.rounds):
            sc.set_state(DrawState(attr_count=4))
            sc.draw(TOPO_TRIS, self.big_triangle(lambda: rgba(rng)) + self.big_triangle(lambda: rgba(rng)))
            sc.set_state(DrawState(shade_ext=1, attr_count=4))
            sc.draw(TOPO_TRIS, self.big_triangle(lambda: tuple(rng.uniform(-4, 4) for _ in range(4))))
        sc.end_pass()

    def clean_pass(self, sc, layout):
        rng = self.rng
        sc.begin_pass(layout, hiz=False)
        sc.set_state(DrawState(attr_count=4))
        sc.draw(TOPO_TRIS, [Vtx(x, y, z=rng.randrange(1 << 24), attrs=rgba(rng))
                            for x, y in ((2.5, 3.25), (61.5, 12.75), (20.25, 60.5))])
        sc.set_state(DrawState(shade_ext=1, attr_count=4))
        sc.draw(TOPO_TRIS, [ext_vertex(rng, x, y, 4) for x, y in ((8.5, 40.25), (58.75, 6.5), (50.25, 62.5))])
        sc.end_pass()

    def layout(self):
        raise NotImplementedError

    async def scenario(self, env):
        sc, tag = self.scene, type(self).__name__
        layout = self.layout()
        self.overlapping_pass(sc, layout)
        fence = (sc.fence_ptr, 0x3900)
        sc.fence(fence[1])

        # the overlapping pass's quads go to a board of their own, which takes them unchecked
        board, errors = env.scoreboard.board, len(env.bound.errors)
        loose = QuadScoreboard(env.log)
        loose.check = lambda quad: None
        env.scoreboard.board = loose
        key = (env.bound.epoch, len(env.bound.passes))
        await env.start_frame(sc)
        done = await env.wait_fence_or_fail(*fence, FRAME_CYCLES, f"{tag}: overlapping pass")
        if done:
            await env.wait_quiet()
        env.scoreboard.board = board
        if not done:
            env.log.info(f"{tag}: RING_RPTR {await env.rd(REG_RING_RPTR):#x}")
            return
        skipped = env.bound.errors[errors:]
        del env.bound.errors[errors:]
        env.bound.windows = [w for w in env.bound.windows if (w["epoch"], w["pass_index"]) != key]
        env.bound.resync()
        env.log.info(f"{tag}: overlapping pass done, {len(skipped)} window findings not checked")

        # its fence against the model, then its target as the block left it
        want = struct.unpack_from("<4I", env.model.mem, fence[0])
        got = env.fence_record(fence[0])
        if got != want:
            env._fail(f"{tag}: fence of the overlapping pass {[hex(w) for w in got]}, model {[hex(w) for w in want]}")
        self.settle_failed(env, layout, fence[0])
        await env.check_irq(IRQ_FENCE | IRQ_PASS)

        for k in range(self.behind):
            self.clean_pass(sc, self.clean_layout(k))
            sc.fence(0x3910 + k)
            await env.run_frame(sc, max_cycles=FRAME_CYCLES)


@pyuvm.test()
class test_pass_overlap_pool(OverlapTest):
    # The target of the overlapping pass starts at its pool base, so that stores overwrite records.
    seed = 3112

    def layout(self):
        return PassLayout(width=64, height=64, target_base=POOL_BASE, clear_color=self.clear)


@pyuvm.test()
class test_pass_overlap_bins(OverlapTest):
    # The target of the overlapping pass starts at its bin-table base, so that stores overwrite bin lists.
    # Row 0 holds the bin table and stays at the clear color. As an entry it is a record of two beats in the
    # vertex data, and as a link it points back at the bin table. Lists of 48 entries take the links of the
    # first blocks after the first stores.
    seed = 3113
    clear = 2 << 28 | BIN_BASE >> 6
    top = 1.5
    rounds = 16

    def layout(self):
        return PassLayout(width=64, height=64, target_base=BIN_BASE, clear_color=self.clear)


@pyuvm.test()
class test_pass_skipped_fence(SkipTest):
    # Two FENCEs read before the abort wait for the end of the aborted pass and are then written in ring
    # order with its status, like the FENCE behind it. A FENCE in the skipped part is not written.
    seed = 3114

    def early(self, sc):
        self.taken = []
        for k in range(2):
            self.taken.append((sc.fence_ptr, 0x3A00 + k))
            sc.fence(self.taken[-1][1])

    def skipped(self, sc):
        self.dropped = (sc.fence_ptr, 0x3A08)
        sc.fence(self.dropped[1])

    async def check_block(self, env):
        await super().check_block(env)
        behind = env.fence_record(self.dropped[0] + 16)
        fences = self.taken + [(self.dropped[0] + 16, behind[0])]
        order = fence_order(env, fences + [self.dropped], env.doorbell)
        if order != [0, 1, 2]:
            env._fail(f"fences written in the order {order}, expected the two inside the aborted pass and then "
                      f"the one behind it")
        for addr, value in self.taken:
            words = env.fence_record(addr)
            if words != (value,) + behind[1:]:
                env._fail(f"fence inside the aborted pass {[hex(w) for w in words]}, expected value {value:#x} and "
                          f"the words of the fence behind it {[hex(w) for w in behind]}")
            env.model.mem[addr:addr + 16] = env.memory.mem[addr:addr + 16]
