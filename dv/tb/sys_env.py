import struct

from cocotb.triggers import ClockCycles

from axi_mem import sig_int
from env import Env, RastTest
from monitors import rendered_tiles
from mdr_model import TILE, Model
from regs import (IRQ_SIG, REG_CNT_CULL, REG_CNT_REJECT, REG_IRQ_STATUS, REG_LAST_TILE, REG_PASS_COUNT,
                  REG_RING_RPTR, REG_STATUS)
from scoreboard import compare_memory

# STATUS AND IRQ BITS
ST_IDLE, ST_PASS_ACTIVE, ST_POOL_STALL, ST_RING_HALT = 0x1, 0x2, 0x4, 0x8
IRQ_FENCE, IRQ_CMD, IRQ_BUS, IRQ_POOL, IRQ_TIME, IRQ_PASS = 0x1, 0x2, 0x4, 0x8, 0x10, 0x20

# PASS STATUS
PASS_OK, PASS_CMD_ERROR, PASS_BUS_ERROR, PASS_HOST_ABORT, PASS_TIME_LIMIT, PASS_RING_ERROR = range(6)


def command_offset(scene, index):
    """Ring offset of the scene's command at list index."""
    return 4 * sum(len(w) for w in scene.cmds[:index])


def fill_background(mem, layout, seed):
    """Writes a per-pixel pattern into the target so untouched pixels can be told apart."""
    for y in range(layout.height):
        row = b"".join(struct.pack("<I", (seed * 0x9E3779B1 + y * 0x10001 + x * 0x0101_0101 * 7) & 0xFFFFFFFF)
                       for x in range(layout.width))
        a = layout.target_base + y * layout.stride
        mem[a:a + len(row)] = row


class SysEnv(Env):
    """Env with the host-side steps of aborts, halts and pool extension."""

    def build_phase(self):
        super().build_phase()
        self.beats = []            # (cycle, id, address) of every write beat

    def connect_phase(self):
        super().connect_phase()
        self.memory.write_hooks.append(lambda wid, addr, raw, strb: self.beats.append((self.memory.cycle, wid, addr)))

    @property
    def doorbell(self):
        return self.host.driver.doorbell

    async def rd(self, reg):
        return await self.lite.read_dword(reg)

    async def wr(self, reg, value):
        await self.lite.write_dword(reg, value)

    # FRAMES

    def _expect(self, passes):
        for info in passes:
            self.quads.expect(info["quads"], partial=bool(info.get("abort")))
            self.bound.expect(info["tile_pq"], info)

    async def resume(self, scene, rptr):
        """Host restart of a halted ring at rptr."""
        npass, nrecord = len(self.model.passes), len(self.model.sig_records)
        self.model.resume(scene.ring_base, scene.ring_size, rptr, self.wptr)
        self._expect(self.model.passes[npass:])
        self.records.expect(self.model.sig_records[nrecord:])
        await self.wr(REG_RING_RPTR, rptr)
        return self.model.passes[npass:]

    async def wait_status(self, mask, value, max_cycles, every=16):
        """Polls STATUS until (STATUS & mask) == value; returns the last value read, or None on timeout."""
        start = self.memory.cycle
        while self.memory.cycle - start < max_cycles:
            status = await self.rd(REG_STATUS)
            if status & mask == value:
                return status
            await ClockCycles(self.clk, every)
        return None

    async def wait_fence_or_fail(self, addr, value, max_cycles, what):
        if not await self.wait_fence(addr, value, max_cycles):
            self._fail(f"watchdog: {what}: fence {value:#x} not written within {max_cycles} cycles; "
                       f"{self.shader.accepted} quads out, {self.shader.returned} back, "
                       f"STATUS {await self.rd(REG_STATUS):#x}")
            return False
        return True

    async def wait_quiet(self, max_cycles=4000):
        """Waits for idle and for every quad sent on sh_out to come back."""
        if await self.wait_status(0x7F, ST_IDLE, max_cycles) is None:
            self._fail(f"STATUS {await self.rd(REG_STATUS):#x} not idle {max_cycles} cycles after the fence")
        for _ in range(max_cycles // 16):
            if self.shader.accepted == self.shader.returned and not self.shader.queue:
                return
            await ClockCycles(self.clk, 16)
        self._fail(f"{self.shader.accepted} quads sent on sh_out but {self.shader.returned} taken back")

    async def check_irq(self, required, allowed=0):
        if self.model.sig_seen:
            irq = await self.rd(REG_IRQ_STATUS) & 0x7F
            if self.model.sig_registers()["irq"]:
                required |= IRQ_SIG
        else:
            irq = await self.rd(REG_IRQ_STATUS) & 0x3F
        if irq & required != required or irq & ~(required | allowed):
            self._fail(f"IRQ_STATUS {irq:#x}, expected {required:#x}" + (f" (may add {allowed:#x})" if allowed else ""))
        if bool(irq) != bool(sig_int(self.dut.irq_o)):
            self._fail(f"irq_o {sig_int(self.dut.irq_o)} with IRQ_STATUS {irq:#x}")
        await self.wr(REG_IRQ_STATUS, irq)
        if irq & IRQ_SIG and self.model.sig_seen:
            self.model.clear_sig_irq()
        return irq

    # CHECKS

    def fence_record(self, addr):
        return struct.unpack_from("<4I", self.memory.mem, addr)

    def target_tiles(self, info, since, kind, aid):
        """Tiles of the pass's target touched by bursts of one ID since a cycle."""
        layout, out = info["layout"], set()
        for cycle, burst_id, addr, _ in self.memory.log[kind]:
            off = addr - layout.target_base
            if cycle >= since and burst_id == aid and 0 <= off < layout.stride * layout.height:
                y, x = off // layout.stride, (off % layout.stride) // 4
                out.add((y // TILE) * info["tiles_x"] + x // TILE)
        return out

    def stored_tiles(self, info, since):
        return self.target_tiles(info, since, "aw", 2)

    async def check_abort(self, info, fence, status, cause, render):
        """Checks a pass aborted with the given pass status against the model.

        Tiles stored before the abort must be a prefix of the row-major walk and equal the model's full
        render; the rest of the target must be untouched.
        """
        addr, value = fence
        await self.wait_quiet()
        stored = self.stored_tiles(info, self.doorbell)
        last_tile = await self.rd(REG_LAST_TILE)
        words = self.fence_record(addr)
        tag = f"aborted pass (status {status})"
        if words[0] != value or words[1] != status:
            self._fail(f"{tag}: fence record {[hex(w) for w in words]}, expected value {value:#x} status {status}")
        if not render and stored:
            self._fail(f"{tag}: tiles {sorted(stored)} stored by a pass aborted in the geometry phase")
        # a color-load pass renders and stores only its binned tiles and those of its regions
        walk = rendered_tiles(info)
        if stored and stored != set(walk[:len(stored)]):
            self._fail(f"{tag}: stored tiles {sorted(stored)} are not a prefix of the tile walk")
        if stored and last_tile != max(stored):
            self._fail(f"{tag}: LAST_TILE {last_tile}, last tile stored {max(stored)}")
        if words[2] != last_tile:
            self._fail(f"{tag}: fence LAST_TILE {words[2]}, register {last_tile}")
        if render and words[3] != info["binned"]:
            self._fail(f"{tag}: fence reports {words[3]} primitives binned, expected {info['binned']}")
        if not render and words[3] > info["binned"]:
            self._fail(f"{tag}: fence reports {words[3]} primitives binned, pass has {info['binned']}")
        binned = info["binned"] if render else words[3]
        self.log.info(f"{tag}: {len(stored)} of {len(info['tile_pq'])} tiles stored, LAST_TILE {last_tile}, "
                      f"{words[3]} binned, {self.shader.accepted} quads out")
        if not render:
            await self.settle_counters(info, tag)
        self.model.settle_abort(info, sorted(stored), last_tile, binned)
        self.model.patch_fence(addr, self.model.last_tile, binned)
        await self.check_image()
        status_reg = await self.rd(REG_STATUS)
        if status_reg & 0x7F != ST_IDLE:
            self._fail(f"STATUS {status_reg:#x} after the abort, expected idle")
        irq = await self.check_irq(IRQ_FENCE | cause, IRQ_PASS)
        self.log.info(f"IRQ_STATUS after the abort {irq:#x}")
        self.quads.drop_partial()
        self.bound.resync()

    async def settle_counters(self, info, tag):
        """Takes CNT_CULL and CNT_REJECT of a pass aborted in its geometry phase, where they lie between
        the counts before the pass and the counts of the whole pass.

        The primitives set up before such an abort are not fixed, so neither are the counts.
        """
        for k, (reg, name, attr) in enumerate(((REG_CNT_CULL, "CNT_CULL", "cnt_cull"),
                                                (REG_CNT_REJECT, "CNT_REJECT", "cnt_reject"))):
            low, high = info["counts_before"][k], info["counts_after"][k]
            got = await self.rd(reg)
            if not low <= got <= high:
                self._fail(f"{tag}: {name} {got}, expected {low} to {high}")
            else:
                setattr(self.model, attr, getattr(self.model, attr) + got - high)

    async def check_image(self, counters=True):
        m = self.model
        if m.sig_seen:
            await self.check_signatures()
        targets = [(info["layout"], info.get("tolerance", {})) for info in m.passes]
        errs = compare_memory(self.memory.mem, m.mem, m.compare_regions(), targets, {}, self.log)
        if errs:
            self._fail(f"memory image: {len(errs)} mismatching words, first {errs[0]}")
        regs = [(REG_PASS_COUNT, "PASS_COUNT", m.pass_count), (REG_LAST_TILE, "LAST_TILE", m.last_tile)]
        if counters:
            regs += [(REG_CNT_REJECT, "CNT_REJECT", m.cnt_reject), (REG_CNT_CULL, "CNT_CULL", m.cnt_cull)]
        for reg, name, want in regs:
            got = await self.rd(reg)
            if got != want:
                self._fail(f"{name} {got}, expected {want}")

    def check_bins(self, info):
        """Walks every tile's bin list in memory and checks it against the model's binning."""
        layout, mem = info["layout"], self.memory.mem

        def rd(addr):
            return struct.unpack_from("<I", mem, addr)[0]

        bad = 0
        for t, recs in enumerate(info["bins"]):
            block = layout.bin_base + 64 * t
            for k, rec in enumerate(recs):
                if k and k % 15 == 0:
                    block = 64 * rd(block + 60)
                entry = rd(block + 4 * (k % 15))
                raddr, length = 16 * (entry & 0x0FFFFFFF), entry >> 28
                header = int.from_bytes(mem[raddr:raddr + 16], "little")
                problem = None
                if (header >> 21) & 0xFFFF != rec.seq:
                    problem = f"record seq {(header >> 21) & 0xFFFF}, expected {rec.seq}"
                elif (header >> 9) & 15 != length:
                    problem = f"header length {(header >> 9) & 15}, entry length {length}"
                elif (raddr & 0xFFF) + 16 * length > 4096:
                    problem = f"record of {length} beats straddles a 4 KB page"
                elif rec.kind == "tri" and Model.record_ranges(rec) is not None \
                        and Model.record_beats(rec) != length:
                    problem = f"length {length}, expected {Model.record_beats(rec)}"
                if problem:
                    bad += 1
                    if bad <= 8:
                        self._fail(f"bin list tile {t} entry {k} at {raddr:#x}: {problem}")
                    break
        return bad


class SysTest(RastTest):
    env_type = SysEnv
