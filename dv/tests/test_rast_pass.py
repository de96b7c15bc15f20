import os
import random
import struct
import sys

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from regs import (REG_CTRL, REG_ERR_ADDR, REG_ERR_INFO, REG_IRQ_STATUS, REG_LAST_TILE, REG_RING_RPTR,  # noqa: E402
                  REG_CNT_CULL, REG_CNT_REJECT, REG_STATUS)
from ring import TARGET_BASE, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from sys_env import (IRQ_BUS, IRQ_CMD, IRQ_FENCE, IRQ_PASS, IRQ_TIME, PASS_BUS_ERROR, PASS_HOST_ABORT,  # noqa: E402
                     ST_IDLE, ST_RING_HALT, SysTest, command_offset, fill_background)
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

class Ports:
    """Handshakes on m_axi with their responses, and the rises of irq_o, each stamped with its clock edge."""

    def __init__(self, env):
        self.dut = env.dut
        self.cycle = 0
        self.step_time = None
        self.ar, self.aw = [], []                    # (edge, id, address)
        self.r, self.b = [], []                      # (edge, id, response)
        self.irq_rises = []
        self.irq = 0
        cocotb.start_soon(self._run())

    def edge(self):
        """Number of the clock edge in progress, whether or not _run() has seen it yet."""
        return self.cycle if self.step_time == get_sim_time() else self.cycle + 1

    async def _run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_i)
            self.cycle += 1
            self.step_time = get_sim_time()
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

    async def wait_for(self, find, limit):
        end = self.edge() + limit
        while self.edge() < end:
            found = find()
            if found is not None:
                return found
            await RisingEdge(self.dut.clk_i)
        return None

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
