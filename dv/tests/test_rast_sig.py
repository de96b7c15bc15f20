import os
import random
import struct
import sys

import pyuvm
from cocotb.triggers import ClockCycles

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from mdr_model import Model  # noqa: E402
from regs import IRQ_SIG, REG_ERR_ADDR, REG_ERR_INFO, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_STATUS  # noqa: E402
from ring import TARGET_BASE, TOPO_LINES, TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from stimulus import random_triangle  # noqa: E402
from sys_env import ST_RING_HALT, SysTest, fill_background  # noqa: E402
from test_rast_feat import CORNERS, POS4, SRC_ALPHA_OVER, background, ext_vertex, rgba, triangles  # noqa: E402
from test_rast_mix import layout_at, mixed_pass  # noqa: E402

RECORD_BASE = 0x8000
WHOLE = (0, 0, 8191, 8191)
TILE = 32


# STIMULUS

def target(slot, width, height, **kw):
    return PassLayout(width=width, height=height, target_base=TARGET_BASE + 0x20000 * slot, **kw)


def gouraud_pass(sc, rng, layout, count=12, msaa=0, positions=POS4, blend=False):
    """A mesh over the whole target, then Gouraud triangles, 1x or 4x."""
    sc.begin_pass(layout)
    background(sc, rng, layout.width, layout.height)
    state = DrawState(msaa4=msaa, sample_pos=positions, **(SRC_ALPHA_OVER if blend else {}))
    sc.set_state(state)
    sc.draw(TOPO_TRIS, triangles(rng, count, layout.width, layout.height, 3, 24))
    sc.end_pass()


def pad_stride(mem, layout, seed):
    """Writes a pattern into the bytes between the target's width and its stride."""
    rng = random.Random(seed)
    for y in range(layout.height):
        a = layout.target_base + y * layout.stride + 4 * layout.width
        mem[a:layout.target_base + (y + 1) * layout.stride] = bytes(rng.randrange(1, 256) for _ in range(
            layout.stride - 4 * layout.width))


def probe(build, rects):
    """The model's signatures of the regions over the one pass that build() adds."""
    sc = Scene()
    sc.signature(RECORD_BASE, 1, 0xFF, rects=rects)
    build(sc)
    sc.fence(1)
    wptr = sc.finish()
    model = Model(sc.mem).run(sc.ring_base, sc.ring_size, 0, wptr)
    return model.sig_records[-1]["values"]


def random_regions(rng, width, height):
    rects = []
    for _ in range(8):
        pick = rng.random()
        if pick < 0.1:
            x0, y0 = rng.randrange(width, width + 40), rng.randrange(height)
            rects.append((x0, y0, x0 + rng.randrange(1, 30), y0 + rng.randrange(1, 30)))
        elif pick < 0.2:
            x, y = rng.randrange(width), rng.randrange(height)
            rects.append((x, y, x + 1, y + 1))
        elif pick < 0.25:
            rects.append(WHOLE)
        elif pick < 0.3:
            x, y = rng.randrange(width), rng.randrange(height)
            rects.append((x, y, x - rng.randrange(0, 4), y + 8))
        else:
            x0, y0 = rng.randrange(width), rng.randrange(height)
            rects.append((x0, y0, x0 + rng.randrange(1, 80), y0 + rng.randrange(1, 80)))
    return rects


# BASE TEST

class SigTest(SysTest):
    """Signature passes on the host's view: records checked against crc32 of the block's own image and the
    model, SIG registers and the mismatch interrupt after every frame."""

    kill_rate = 0
    max_cycles = 400_000
    tolerance = False          # expected values of every region come from a reference run

    def make_scene(self):
        return Scene()

    def configure(self, env):
        env.host.driver.irq_enable = 0x7F
        env.records.tolerance_all = self.tolerance
        env.shader.min_latency, env.shader.max_latency = 1, 40

    async def run(self, env, check=True):
        """Runs the commands added since the last frame up to its last fence, and stops early at a ring halt
        that the model does not expect. Returns the frame's passes, or None when the frame failed."""
        sc = self.scene
        passes = await env.start_frame(sc)
        start = env.memory.cycle
        addr, value = sc.fences[-1]
        while env.fence_seen.get(addr) != value:
            if env.memory.cycle - start > self.max_cycles:
                env._fail(f"watchdog: fence {value:#x} not written within {self.max_cycles} cycles")
                return None
            status = await env.rd(REG_STATUS)
            if status & ST_RING_HALT and not env.model.ring_halt:
                env._fail(f"ring halted before fence {value:#x}: STATUS {status:#x}, ERR_ADDR "
                          f"{await env.rd(REG_ERR_ADDR):#x}, ERR_INFO {await env.rd(REG_ERR_INFO):#x}")
                return None
            await ClockCycles(env.clk, 256)
        await ClockCycles(env.clk, 48)
        env.frames.append((start, env.memory.cycle, passes))
        if check:
            await env.check_frame()
        return passes

    def captured(self, env, count):
        """Records written so far, failing unless there are count of them."""
        records = [c for c in env.records.captures if "words" in c]
        if len(records) != count:
            env._fail(f"{len(records)} signature records checked, expected {count}")
        return records

    def check_words(self, env, capture, valid, mismatch=None, status=0):
        words = capture["words"]
        tag = f"record of pass {words[0]}"
        if words[1] >> 31 != valid or words[1] >> 24 & 7 != status:
            env._fail(f"{tag}: status word {words[1]:#x}, expected valid {valid} status {status}")
        if mismatch is not None and words[1] & 0xFF != mismatch:
            env._fail(f"{tag}: mismatch mask {words[1] & 0xFF:#x}, expected {mismatch:#x}")
        if not valid and any(words[2:10]):
            env._fail(f"{tag}: signature words {[hex(w) for w in words[2:10]]} in a record that is not valid")


# 1. ONE TILE

@pyuvm.test()
class test_sig_one_tile(SigTest):
    # a region inside tile 4 of a 96x96 target, among Gouraud triangles, 1x
    def make_scene(self):
        rng = random.Random(6001)
        sc = Scene()
        sc.signature(RECORD_BASE, 1, 0x01, rects=[(37, 35, 58, 61)])
        gouraud_pass(sc, rng, target(0, 96, 96), 16)
        sc.fence(0x6001)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        for capture in self.captured(env, 1):
            self.check_words(env, capture, 1, 0)


# 2. TILE EDGES

@pyuvm.test()
class test_sig_tile_edges(SigTest):
    # Regions across a vertical, a horizontal and a four-tile corner, one over three tiles of a row, and
    # one-pixel regions on the corner pixels of tiles. The second pass draws small 4x triangles around the
    # corners of tile 5.
    def make_scene(self):
        rng = random.Random(6002)
        sc = Scene()
        rects = [(28, 10, 37, 20), (40, 60, 50, 70), (30, 30, 34, 34), (20, 40, 90, 44),
                 (31, 31, 32, 32), (32, 32, 33, 33), (63, 32, 64, 33), (96, 95, 97, 96)]
        sc.signature(RECORD_BASE, 2, 0xFF, rects=rects)
        gouraud_pass(sc, rng, target(0, 128, 96), 20)

        sc.begin_pass(target(1, 128, 96, clear_color=0xFF102030))
        sc.set_state(DrawState(msaa4=1, sample_pos=CORNERS))
        verts = []
        for x, y in ((32, 32), (64, 32), (32, 64), (64, 64)):
            verts += random_triangle(rng, x - 1, y - 1, x + 1, y + 1, 1, 4, attrs=rgba(rng))
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x6002)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        for capture in self.captured(env, 2):
            self.check_words(env, capture, 1, 0)


# 3. TARGET EDGE

@pyuvm.test()
class test_sig_target_edge(SigTest):
    # A 70x75 target, so that the last tile column ends two pixels into beat 1 and the last tile row holds 11
    # rows. Regions cross the right and bottom edges and the corner, lie outside them, or hold the last pixel.
    # The stride padding holds a pattern, which the signature must read as zero. A color-load pass follows.
    def make_scene(self):
        rng = random.Random(6003)
        sc = Scene()
        rects = [(60, 5, 90, 20), (10, 70, 30, 90), (65, 70, 200, 200), (70, 0, 100, 10), (0, 75, 10, 80),
                 (8000, 8000, 8191, 8191), WHOLE, (69, 74, 70, 75)]
        sc.signature(RECORD_BASE, 4, 0xFF, rects=rects)
        layout = target(0, 70, 75)
        pad_stride(sc.mem, layout, 6003)
        gouraud_pass(sc, rng, layout, 14)
        gouraud_pass(sc, rng, target(1, 70, 75), 10, msaa=1)

        # color load of the first image, primitives in tile 0 only
        sc.begin_pass(target(0, 70, 75, color_load=1))
        sc.set_state(DrawState(**SRC_ALPHA_OVER))
        sc.draw(TOPO_TRIS, random_triangle(rng, 8, 8, 20, 20, 3, 8, attrs=rgba(rng, 0.5)))
        sc.end_pass()
        sc.fence(0x6003)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        for capture in self.captured(env, 3):
            self.check_words(env, capture, 1, 0)
            words = capture["words"]
            if words[5:8] != [0, 0, 0]:
                env._fail(f"record of pass {words[0]}: regions outside the target give {words[5:8]}, expected 0")


# 4. OVERLAPPING REGIONS, ALL EIGHT

@pyuvm.test()
class test_sig_overlap_all_eight(SigTest):
    # eight overlapping regions, two of them equal and one nested in another, all enabled, over a 4x blended
    # image and then a 1x image of another size
    def make_scene(self):
        rng = random.Random(6004)
        sc = Scene()
        rects = [(10, 10, 90, 90), (40, 40, 120, 120), (10, 10, 90, 90), (20, 30, 60, 50),
                 (0, 60, 128, 70), (60, 0, 70, 128), (50, 50, 80, 80), WHOLE]
        sc.signature(RECORD_BASE, 1, 0xFF, rects=rects)
        gouraud_pass(sc, rng, target(0, 128, 128), 24, msaa=1, blend=True)
        gouraud_pass(sc, rng, target(1, 96, 112), 16)
        sc.fence(0x6004)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        for capture in self.captured(env, 2):
            self.check_words(env, capture, 1, 0)
            words = capture["words"]
            if words[1] >> 8 & 0xFF != 0xFF or words[2] != words[4]:
                env._fail(f"record of pass {words[0]}: enables {words[1] >> 8 & 0xFF:#x}, equal regions give "
                          f"{words[2]:#x} and {words[4]:#x}")


# 5. 1X AND 4X

@pyuvm.test()
class test_sig_msaa(SigTest):
    # the same regions over a 1x pass, a 4x pass with blending and a 4x pass at the corner sample positions
    def make_scene(self):
        rng = random.Random(6005)
        sc = Scene()
        rects = [(5, 5, 50, 40), (30, 20, 70, 70), (0, 64, 96, 96)]
        sc.signature(RECORD_BASE, 4, 0x07, rects=rects)
        gouraud_pass(sc, rng, target(0, 96, 96), 16)
        gouraud_pass(sc, rng, target(1, 96, 96), 16, msaa=1, blend=True)
        gouraud_pass(sc, rng, target(2, 96, 96), 16, msaa=1, positions=CORNERS)
        sc.fence(0x6005)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        for capture in self.captured(env, 3):
            self.check_words(env, capture, 1, 0)


# 6. COLOR LOAD WITH EMPTY TILES IN AND OUT OF A REGION

@pyuvm.test()
class test_sig_load_pass(SigTest):
    # A color-load pass over a patterned 128x96 target with primitives in tiles 0 and 9 only. Region 0 meets
    # the empty tiles 1, 2, 5 and 6, region 2 meets tile 7 through the target's right edge, and region 1, not
    # enabled, covers tiles 4 and 8. The tiles that a region meets are loaded and stored, the other empty
    # tiles are not.
    def make_scene(self):
        rng = random.Random(6006)
        self.layout = target(0, 128, 96, color_load=1)
        sc = Scene()
        fill_background(sc.mem, self.layout, 6006)
        sc.signature(RECORD_BASE, 1, 0x05, rects=[(40, 20, 90, 50), (0, 40, 20, 90), (120, 40, 300, 41)])
        sc.begin_pass(self.layout)
        sc.set_state(DrawState(msaa4=1, sample_pos=POS4, **SRC_ALPHA_OVER))
        verts = random_triangle(rng, 10, 10, 20, 20, 3, 8, attrs=rgba(rng, 0.6))
        verts += random_triangle(rng, 42, 74, 54, 86, 3, 8, attrs=rgba(rng, 0.6))
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()
        sc.fence(0x6006)
        return sc

    async def scenario(self, env):
        passes = await self.run(env)
        if passes is None:
            return
        info = passes[0]
        binned = {t for t, (p, _) in enumerate(info["tile_pq"]) if p}
        want = binned | {1, 2, 5, 6, 7}
        stored = env.stored_tiles(info, env.doorbell)
        loaded = env.target_tiles(info, env.doorbell, "ar", 5)
        env.log.info(f"binned tiles {sorted(binned)}, stored {sorted(stored)}, loaded {sorted(loaded)}")
        if stored != want or loaded != want or sorted(want) != info["rendered"]:
            env._fail(f"tiles stored {sorted(stored)} and loaded {sorted(loaded)}, model {info['rendered']}, "
                      f"expected {sorted(want)}")
        for capture in self.captured(env, 1):
            self.check_words(env, capture, 1, 0)


# 7. STORE OFF

@pyuvm.test()
class test_sig_store_off(SigTest):
    # Compare enabled against values that cannot match. A pass with store off writes its record with valid
    # clear and zero signatures and sets no mismatch, then the same pass with store on mismatches. A color-load
    # pass with store off and an empty tile in a region closes the frame.
    def make_scene(self):
        rng = random.Random(6007)
        sc = Scene()
        rects = [(0, 0, 64, 64), (16, 16, 48, 20)]
        sc.signature(RECORD_BASE, 4, 0x03, compare=0x03, rects=rects, expected=[0x12345678, 0x9ABCDEF0])
        gouraud_pass(sc, random.Random(6107), target(0, 64, 64, store=0), 8)
        gouraud_pass(sc, random.Random(6107), target(0, 64, 64), 8)
        layout = target(1, 64, 64, color_load=1, store=0)
        fill_background(sc.mem, layout, 6007)
        sc.begin_pass(layout)
        sc.set_state(DrawState())
        sc.draw(TOPO_TRIS, random_triangle(rng, 40, 40, 50, 50, 3, 6, attrs=rgba(rng)))
        sc.end_pass()
        sc.fence(0x6007)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        off, on, load = self.captured(env, 3)
        self.check_words(env, off, 0, 0)
        self.check_words(env, on, 1, 0x03)
        self.check_words(env, load, 0, 0)


# 8. COMPARE

@pyuvm.test()
class test_sig_compare(SigTest):
    # Expected values from the model. Frame 1 matches every compared region. Frame 2 mismatches regions 1
    # and 3, which sets IRQ_STATUS bit 6, SIG_MISMATCH and SIG_FIRST. Part of SIG_MISMATCH is cleared, frame 3
    # mismatches region 5 and SIG_FIRST stays. After a full clear frame 4 sets SIG_FIRST again. Compare bit 7
    # has no region enabled and never counts.
    rects = [(0, 0, 40, 40), (20, 20, 80, 60), (50, 0, 96, 30), (0, 50, 96, 96), (33, 33, 34, 34),
             (10, 60, 90, 62), (0, 0, 96, 96), (5, 5, 6, 6)]

    def build(self, slot, seed):
        return lambda sc: gouraud_pass(sc, random.Random(seed), target(slot, 96, 96), 14, msaa=slot % 2)

    def frame(self, sc, k, wrong):
        build = self.build(k % 3, 6108 + k)
        expected = list(probe(build, self.rects))
        for r in wrong:
            expected[r] ^= 1 << (3 * r + k)
        sc.signature(RECORD_BASE + 0x400 * k, 2, 0x7F, compare=0xEB, rects=self.rects, expected=expected)
        build(sc)
        sc.fence(0x6080 + k)

    async def irq_line(self, env, mismatch):
        """irq_o with only bit 6 enabled follows the mismatch interrupt."""
        await env.wr(REG_IRQ_ENABLE, IRQ_SIG)
        irq = await env.rd(REG_IRQ_STATUS)
        line = sig_int(env.dut.irq_o)
        if bool(irq & IRQ_SIG) != mismatch or line != int(mismatch):
            env._fail(f"IRQ_STATUS {irq:#x} and irq_o {line} with only bit 6 enabled, mismatch expected {mismatch}")
        await env.wr(REG_IRQ_ENABLE, 0x7F)

    async def scenario(self, env):
        sc = self.scene
        plans = ((), (1, 3), (5,), (0, 1, 3, 5, 6))
        for k, wrong in enumerate(plans):
            self.frame(sc, k, wrong)
            if await self.run(env, check=False) is None:
                return
            await self.irq_line(env, bool(wrong))
            await env.check_frame()
            capture = self.captured(env, k + 1)[-1]
            mask = sum(1 << r for r in wrong)
            self.check_words(env, capture, 1, mask)
            regs = await env.check_sig_registers()
            first = {0: 0, 1: 2, 2: 2, 3: 4}[k]
            sticky = {0: 0, 1: 0x0A, 2: 0x28, 3: 0x6B}[k]
            if regs["first"] != first or regs["mismatch"] != sticky:
                env._fail(f"frame {k}: SIG_FIRST {regs['first']} SIG_MISMATCH {regs['mismatch']:#x}, expected "
                          f"{first} and {sticky:#x}")
            if k == 1:
                await env.clear_sig_mismatch(0x02)
            elif k == 2:
                await env.clear_sig_mismatch(0xFF)


# 9. SIGNATURE BEHIND END_PASS OF A PASS STILL RENDERING

@pyuvm.test()
class test_sig_behind_end_pass(SigTest):
    # The first pass is long (4x, blended, 128x128), so the second SIGNATURE is parsed while it renders. Each
    # configuration compares against the model's values of its own pass, so a record of the first pass taken
    # under the second configuration would land at the second address and mismatch.
    rects_a = [(0, 0, 64, 64), (64, 64, 128, 128), (30, 30, 100, 40)]
    rects_b = [(0, 0, 0, 0), (10, 10, 60, 60), (0, 0, 96, 96), (90, 0, 96, 96)]

    @staticmethod
    def heavy(sc):
        gouraud_pass(sc, random.Random(6109), target(0, 128, 128), 60, msaa=1, blend=True)

    @staticmethod
    def light(sc):
        gouraud_pass(sc, random.Random(6110), target(1, 96, 96), 6)

    def make_scene(self):
        sc = Scene()
        sc.signature(RECORD_BASE, 1, 0x07, compare=0x07, rects=self.rects_a,
                     expected=probe(self.heavy, self.rects_a))
        self.heavy(sc)
        sc.signature(RECORD_BASE + 0x1000, 1, 0x0E, compare=0x0E, rects=self.rects_b,
                     expected=probe(self.light, self.rects_b))
        self.light(sc)
        sc.fence(0x6009)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        first, second = self.captured(env, 2)
        for capture, address, enables in ((first, RECORD_BASE, 0x07), (second, RECORD_BASE + 0x1000, 0x0E)):
            words = capture["words"]
            if capture["address"] != address or words[1] >> 8 & 0xFF != enables:
                env._fail(f"record of pass {words[0]} at {capture['address']:#x} with enables "
                          f"{words[1] >> 8 & 0xFF:#x}, expected {address:#x} and {enables:#x}")
            self.check_words(env, capture, 1, 0)


# 10. RECORD SLOTS

@pyuvm.test()
class test_sig_slots(SigTest):
    # Six short passes back to back under one SIGNATURE with four slots, so that passes 5 and 6 take slots 0
    # and 1 again. Region 0 holds the same triangle in passes 2 to 6 and a different one in pass 1, so only
    # the first pass mismatches.
    rects = [(8, 8, 40, 40), (32, 0, 64, 64), (0, 48, 64, 64)]

    def short(self, k):
        def build(sc):
            rng = random.Random(6200 + k)
            color = (0.2, 0.8, 0.4, 1.0) if k else (0.9, 0.1, 0.1, 1.0)
            sc.begin_pass(target(0, 64, 64, clear_color=0xFF202020))
            sc.set_state(DrawState())
            sc.draw(TOPO_TRIS, [Vtx(10, 12, attrs=color), Vtx(37, 15, attrs=color), Vtx(14, 38, attrs=color)])
            sc.draw(TOPO_TRIS, random_triangle(rng, 50, 20, 56, 56, 2, 6, attrs=rgba(rng)))
            sc.end_pass()
        return build

    def make_scene(self):
        sc = Scene()
        expected = probe(self.short(1), self.rects)
        sc.signature(RECORD_BASE, 4, 0x07, compare=0x01, rects=self.rects, expected=expected)
        for k in range(6):
            self.short(k)(sc)
        sc.fence(0x6010)
        return sc

    async def scenario(self, env):
        if await self.run(env) is None:
            return
        records = self.captured(env, 6)
        for k, capture in enumerate(records):
            self.check_words(env, capture, 1, 0x01 if k == 0 else 0)
            if capture["address"] != RECORD_BASE + 64 * (k % 4) or capture["words"][0] != k + 1:
                env._fail(f"record {k} of pass {capture['words'][0]} at {capture['address']:#x}, expected pass "
                          f"{k + 1} at {RECORD_BASE + 64 * (k % 4):#x}")
        slots = [struct.unpack_from("<16I", env.memory.mem, RECORD_BASE + 64 * s) for s in range(4)]
        if [words[0] for words in slots] != [5, 6, 3, 4]:
            env._fail(f"slots hold passes {[words[0] for words in slots]}, expected [5, 6, 3, 4]")


# 11. REFERENCE RUN OF CONTENT WITH A TOLERANCE

@pyuvm.test()
class test_sig_reference_run(SigTest):
    # Anti-aliased lines and externally shaded triangles with perspective attributes fill the regions. The
    # model's signatures do not bind such content, so each record is checked against crc32 of the block's
    # own image. A second run of the same pass gives the same signatures, and a third run compares against
    # the first run's values with no mismatch and no interrupt.
    tolerance = True
    kill_rate = 16
    rects = [(4, 4, 60, 60), (30, 10, 90, 40), (0, 50, 96, 64), (70, 0, 96, 64)]

    def content(self, sc, slot):
        rng = random.Random(6011)
        layout = target(slot, 96, 64, clear_color=0xFF000000)
        sc.begin_pass(layout)
        background(sc, rng, 96, 64)
        for k, width in enumerate((8, 16, 24, 40)):
            sc.set_state(DrawState(line_mode=2, line_width=width, msaa4=k % 2, sample_pos=POS4,
                                   **SRC_ALPHA_OVER))
            verts = []
            for _ in range(4):
                verts += [Vtx(rng.uniform(2, 94), rng.uniform(2, 62), attrs=rgba(rng, 1.0)) for _ in range(2)]
            sc.draw(TOPO_LINES, verts)
        sc.set_state(DrawState(shade_ext=1, attr_count=4, msaa4=1, sample_pos=POS4, centroid=1))
        verts = []
        for _ in range(4):
            cx, cy = rng.uniform(10, 86), rng.uniform(10, 54)
            verts += [ext_vertex(rng, cx + rng.uniform(-14, 14), cy + rng.uniform(-14, 14), 4) for _ in range(3)]
        sc.draw(TOPO_TRIS, verts)
        sc.end_pass()

    async def scenario(self, env):
        sc = self.scene
        values = []
        for run in range(3):
            compare, expected = (0x0F, values[0]) if run == 2 else (0, ())
            sc.signature(RECORD_BASE + 0x400 * run, 1, 0x0F, compare=compare, rects=self.rects, expected=expected)
            self.content(sc, run)
            sc.fence(0x6011 + run)
            if await self.run(env, check=False) is None:
                return
            irq = await env.rd(REG_IRQ_STATUS)
            if irq & IRQ_SIG:
                env._fail(f"run {run}: IRQ_STATUS {irq:#x} with the mismatch bit set")
            await env.check_frame()
            capture = self.captured(env, run + 1)[-1]
            self.check_words(env, capture, 1, 0)
            values.append(capture["words"][2:10])
        if values[1] != values[0]:
            env._fail(f"second run's signatures {[hex(v) for v in values[1]]}, first {[hex(v) for v in values[0]]}")
        regs = await env.check_sig_registers()
        if regs["mismatch"]:
            env._fail(f"SIG_MISMATCH {regs['mismatch']:#x} after a compare against the reference run")


# 12. RANDOM REGIONS, TARGETS AND PASSES

@pyuvm.test()
class test_sig_random(SigTest):
    # Per seed a frame of random regions, slot count and compare mask over a target of random size, with a
    # mixed clear pass, a color-load pass over its image with primitives in a few tiles, and now and then a
    # pass with store off or a SIGNATURE that enables nothing.
    kill_rate = 24
    seeds = (6301, 6302, 6303, 6304, 6305)

    async def scenario(self, env):
        sc = self.scene
        for k, seed in enumerate(self.seeds):
            rng = random.Random(seed)
            width, height = rng.choice((64, 70, 96, 100, 128)), rng.choice((64, 75, 96, 128))
            rects = random_regions(rng, width, height)
            enable = rng.getrandbits(8) | 1 << rng.randrange(8)
            expected = [rng.getrandbits(32) for _ in range(8)]
            sc.signature(RECORD_BASE + 0x1000 * k, 1 << rng.randrange(4), enable, compare=rng.getrandbits(8),
                         rects=rects, expected=expected)
            env.log.info(f"seed {seed}: {width}x{height}, enables {enable:#x}, regions {rects}")
            slot = k % 4
            mixed_pass(sc, rng, layout_at(slot, width, height, rng), 10, decades=4)
            tiles_x, tiles_y = -(-width // TILE), -(-height // TILE)
            tiles = tuple(sorted(rng.sample(range(tiles_x * tiles_y), 2)))
            mixed_pass(sc, rng, layout_at(slot, width, height, rng, color_load=1), 6, tiles=tiles)
            if rng.random() < 0.5:
                mixed_pass(sc, rng, layout_at(4 + slot, width, height, rng, store=0), 4)
            if rng.random() < 0.4:
                sc.signature(RECORD_BASE + 0x1000 * k + 0x800, 2, 0, rects=rects)
                mixed_pass(sc, rng, layout_at(4 + slot, width, height, rng), 4)
            sc.fence(0x6300 + k)
            if await self.run(env) is None:
                return
