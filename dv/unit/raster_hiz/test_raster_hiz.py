import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from hiz_ref import (ALWAYS, FUNC_NAMES, KEEP, NEVER, NOTEQUAL, PLANE_W, ZGRAD_W, ZMAX, HizModel,
                     SampleBuffer)
from hiz_stream import Block, Profile, StreamGen, Token

TOKEN_NAMES = ("tile begin", "draw", "prim", "quad", "tile end")

# Stimulus features over every test of the module, checked by the last test
FEATURES = Counter()


def val(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


def wrap(value, width):
    return value & ((1 << width) - 1)


class Totals:
    """Blocks that take part, and drops, per depth function."""

    def __init__(self):
        self.blocks = Counter()
        self.drops = Counter()
        self.events = Counter()
        self.hazards = Counter()

    def add(self, other):
        self.blocks.update(other.blocks)
        self.drops.update(other.drops)
        self.events.update(other.events)
        self.hazards.update(other.hazards)

    def line(self, name):
        blocks, drops = sum(self.blocks.values()), sum(self.drops.values())
        share = f"{100.0 * drops / blocks:.1f}%" if blocks else "-"
        parts = []
        for func, fname in enumerate(FUNC_NAMES):
            if self.blocks[func]:
                parts.append(f"{fname} {self.drops[func]}/{self.blocks[func]} "
                             f"({100.0 * self.drops[func] / self.blocks[func]:.0f}%)")
        events = ", ".join(f"{key} {count}" for key, count in sorted(self.events.items()))
        hazards = ", ".join(f"{'4+' if d == 4 else d} {count}"
                            for d, count in sorted(self.hazards.items()))
        return (f"HIZ {name}: blocks {blocks} drops {drops} ({share}) | " + ", ".join(parts)
                + f" | {events} | decisions set by the last range change, by cycles: "
                + (hazards or "none"))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rnd = random.Random(seed)
        self.seed = seed
        self.cycle = 0
        self.totals = Totals()
        self.errors = []

    def quiet_inputs(self):
        d = self.dut
        d.abort_i.value = 0
        d.enable_i.value = 0
        d.clear_depth_i.value = 0
        d.in_valid_i.value = 0
        self.drive_junk()

    def drive_junk(self):
        """Random values on every payload input that the current item does not define."""
        d, rnd = self.dut, self.rnd
        d.in_block_i.value = rnd.getrandbits(1)
        d.in_kind_i.value = rnd.getrandbits(3)
        d.in_bx_i.value = rnd.getrandbits(2)
        d.in_by_i.value = rnd.getrandbits(2)
        d.in_quads_i.value = rnd.getrandbits(16)
        d.in_cov_i.value = rnd.getrandbits(256)
        d.in_draw_i.value = rnd.getrandbits(256)
        d.in_smooth_i.value = rnd.getrandbits(1)
        d.in_zbase_i.value = rnd.getrandbits(PLANE_W)
        d.in_gx_i.value = rnd.getrandbits(ZGRAD_W)
        d.in_gy_i.value = rnd.getrandbits(ZGRAD_W)

    async def start(self):
        d = self.dut
        d.rst_ni.value = 0
        self.quiet_inputs()
        cocotb.start_soon(Clock(d.clk_i, 10, unit="ns").start())
        await ClockCycles(d.clk_i, 3)
        await ReadOnly()
        assert val(d.out_valid_o) == 0, "out_valid_o high in reset"
        await FallingEdge(d.clk_i)
        d.rst_ni.value = 1
        await ClockCycles(d.clk_i, 2)
        await ReadOnly()
        assert val(d.idle_o) == 1, "idle_o low after reset"

    def drive(self, item):
        d = self.dut
        self.drive_junk()
        d.in_valid_i.value = 1
        if isinstance(item, Block):
            d.in_block_i.value = 1
            d.in_kind_i.value = 3
            d.in_bx_i.value = item.bx
            d.in_by_i.value = item.by
            d.in_quads_i.value = item.quads
            d.in_cov_i.value = item.cov
            return
        d.in_block_i.value = 0
        d.in_kind_i.value = item.kind
        if item.kind == 1:
            d.in_draw_i.value = item.payload.pack()
        elif item.kind == 2:
            prim = item.payload
            d.in_smooth_i.value = prim.smooth
            d.in_zbase_i.value = wrap(prim.zbase, PLANE_W)
            d.in_gx_i.value = wrap(prim.gx, ZGRAD_W)
            d.in_gy_i.value = wrap(prim.gy, ZGRAD_W)

    def sample(self):
        d = self.dut
        if val(d.out_valid_o) != 1:
            return None
        return dict(cycle=self.cycle, block=val(d.out_block_o), kind=val(d.out_kind_o),
                    bx=val(d.out_bx_o), by=val(d.out_by_o), quads=val(d.out_quads_o),
                    cov=val(d.out_cov_o), drop=val(d.out_drop_o))

    async def run(self, items, enable, clear_depth, gaps=None, abort_after=None, limit=200):
        """Streams the items with the given idle cycles before each, and returns what came out."""
        d = self.dut
        gaps = gaps or (lambda: 0)
        taken, outputs = [], []
        pending = list(items)
        position = 0
        wait = gaps()
        quiet = 0
        aborted = False
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            d.enable_i.value = enable
            d.clear_depth_i.value = clear_depth
            d.abort_i.value = 0
            if abort_after is not None and position == abort_after and not aborted:
                d.abort_i.value = 1
                aborted = True
                pending = []
            if position < len(pending) and wait == 0:
                self.drive(pending[position])
                sent = True
            else:
                d.in_valid_i.value = 0
                self.drive_junk()
                sent = False
                wait = max(wait - 1, 0)
            await ReadOnly()
            out = self.sample()
            if out is not None:
                outputs.append(out)
            in_flight = len(taken) - len([o for o in outputs if o["cycle"] < self.cycle])
            idle = val(d.idle_o)
            if in_flight > 0 and idle != 0 and not aborted:
                self.error(f"cycle {self.cycle}: idle_o={idle} with {in_flight} items in flight")
            if sent:
                taken.append(self.cycle)
                position += 1
                wait = gaps()
            done = position >= len(pending)
            quiet = quiet + 1 if done and idle == 1 and out is None else 0
            if done and quiet > 3:
                break
            if done and quiet == 0 and self.cycle - (taken[-1] if taken else 0) > limit:
                self.error(f"stage not idle {limit} cycles after its last input")
                break
        return taken, outputs

    def error(self, text):
        if len(self.errors) < 40:
            self.dut._log.error(text)
        self.errors.append(text)

    # CHECKS

    def check(self, name, items, taken, outputs, enable, clear_depth, clear_stencil):
        """Order and tokens, then each block against the sample buffer and the reference"""
        totals = Totals()
        if len(outputs) != len(taken):
            self.error(f"{name}: {len(taken)} items in, {len(outputs)} out")
        latencies = {o["cycle"] - t for o, t in zip(outputs, taken)}
        if len(latencies) > 1:
            self.error(f"{name}: latency not fixed, seen {sorted(latencies)}")
        model = HizModel(enable, clear_depth)
        buf = SampleBuffer(clear_depth, clear_stencil)
        draw = prim = None
        before_last = {}  # per block index: the reference before its last update, and its cycle
        for n, (item, out) in enumerate(zip(items, outputs)):
            where = f"{name} item {n}"
            if isinstance(item, Token):
                if out["block"] != 0 or out["kind"] != item.kind or out["drop"] != 0:
                    self.error(f"{where}: {TOKEN_NAMES[item.kind]} token came out as "
                               f"block={out['block']} kind={out['kind']} drop={out['drop']}")
                if item.kind == 0:
                    model.tile_begin()
                    buf = SampleBuffer(clear_depth, clear_stencil)
                    before_last = {}
                elif item.kind == 1:
                    draw = item.payload
                elif item.kind == 2:
                    prim = item.payload
                continue

            # Decisions that the last update of the same block changes, by distance in cycles
            index = 4 * item.by + item.bx
            if index in before_last:
                stale, cycle = before_last[index]
                if stale.decide(draw, prim, item.bx, item.by, item.cov) != \
                        model.decide(draw, prim, item.bx, item.by, item.cov):
                    totals.hazards[min(taken[n] - cycle, 4)] += 1
            state = model.copy()
            self.check_block(where, model, buf, draw, prim, item, out, totals)
            if model.zlo != state.zlo or model.zhi != state.zhi:
                before_last[index] = (state, taken[n])
        totals.events.update(model.events)
        self.totals.add(totals)
        cocotb.log.info(totals.line(name))
        return totals

    def check_block(self, where, model, buf, draw, prim, item, out, totals):
        index = 4 * item.by + item.bx
        got = out["drop"]
        context = (f"block ({item.bx},{item.by}) {draw.describe()} {prim.describe()} "
                   f"range [{model.zlo[index]:#x},{model.zhi[index]:#x}]")
        if out["block"] != 1 or (out["bx"], out["by"]) != (item.bx, item.by) or got not in (0, 1):
            self.error(f"{where}: block ({item.bx},{item.by}) came out as block={out['block']} "
                       f"({out['bx']},{out['by']}) drop={got}")
            return
        want_quads = 0 if got else item.quads
        if out["quads"] != want_quads:
            self.error(f"{where}: out_quads_o={out['quads']:#06x}, expected {want_quads:#06x} "
                       f"(drop={got})")
        if not got and out["cov"] != item.cov:
            self.error(f"{where}: out_cov_o differs from in_cov_i on a kept block")

        # Soundness against the buffer, for the stage and for the reference
        bad = buf.violations(draw, prim, item.bx, item.by, item.cov)
        want = model.block(draw, prim, item.bx, item.by, item.cov)
        if got and bad:
            k, zs, zd, sd, new_sd = bad[0]
            self.error(f"{where}: unsound drop, {len(bad)} samples would pass or change stencil, "
                       f"first bit {k}: zs={zs:#x} zd={zd:#x} stencil {sd:#x}->{new_sd:#x}, "
                       f"{context}")
        if want and bad:
            self.error(f"{where}: the specification's rules drop a block whose samples pass, "
                       f"{len(bad)} samples, first {bad[0]}, {context}")
        if got != int(want):
            self.error(f"{where}: drop={got}, the specification's rules give {int(want)}, "
                       f"{context}")

        if item.cov:
            totals.blocks[draw.depth_func] += 1
            totals.drops[draw.depth_func] += got
            self.count_features(draw, prim, item, got)
        if not got:
            buf.apply(draw, prim, item.bx, item.by, item.applied)

        # The range holds every stored depth
        zlo, zhi = model.zlo[index], model.zhi[index]
        outside = [z for z in buf.depth[index] if not zlo <= z <= zhi]
        if outside and not (got and not want):
            self.error(f"{where}: stored depth {outside[0]:#x} outside the reference range "
                       f"[{zlo:#x},{zhi:#x}]")

    def count_features(self, draw, prim, item, got):
        outcome = "dropped" if got else "kept"
        features = [("func", draw.depth_func, draw.depth_en, draw.depth_write),
                    ("msaa4", draw.msaa4), ("late_z", draw.late_z), ("smooth", prim.smooth),
                    ("stencil", draw.stencil_en, draw.sfail == KEEP and draw.zfail == KEEP)]
        if draw.stencil_en:
            features += [("sfail", draw.sfail), ("zfail", draw.zfail)]
        if draw.late_z and item.applied != item.cov:
            features.append(("late kills",))
        if prim.smooth and item.applied != item.cov:
            features.append(("smooth part",))
        FEATURES.update(feature + (outcome,) for feature in features)

    def finish(self, name):
        cocotb.log.info(self.totals.line(f"{name} total"))
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def gap_policy(rnd, kind):
    if kind == "none":
        return lambda: 0
    if kind in (1, 2, 3):
        return lambda: kind
    return lambda: 0 if rnd.random() < 0.75 else rnd.randint(1, 3)


async def run_pass(bench, name, profile, tiles, clear_depth, enable=1, gaps="mixed", seed=None):
    rnd = random.Random(bench.seed if seed is None else seed)
    clear_stencil = rnd.randrange(256)
    items = StreamGen(rnd, profile, clear_depth, enable).stream(tiles)
    taken, outputs = await bench.run(items, enable, clear_depth, gap_policy(rnd, gaps))
    return bench.check(name, items, taken, outputs, enable, clear_depth, clear_stencil)


# TESTS

@cocotb.test()
async def test_random_streams(dut):
    """Every feature mixed, three clear depths."""
    bench = Bench(dut, 101)
    await bench.start()
    for n, clear in enumerate((ZMAX, 0, 0x5A3C71)):
        await run_pass(bench, f"random clear={clear:#x}", Profile(), 10, clear, seed=200 + n)
    bench.finish("test_random_streams")


@cocotb.test()
async def test_front_to_back(dut):
    """Layers of near-constant depth, front to back, one depth function a pass."""
    bench = Bench(dut, 102)
    await bench.start()
    for func in range(8):
        for n, clear in enumerate((ZMAX, 0, 0x800000)):
            profile = Profile(funcs=(func,), layer=0.75, boundary=0.15, stencil=0.1,
                              stencil_keep=0.8, late=0.1, smooth=0.04, depth_en=0.97,
                              depth_write=0.95, draws=(1, 3), actions=(3, 8))
            await run_pass(bench, f"{FUNC_NAMES[func]} clear={clear:#x}", profile, 3, clear,
                           seed=300 + 8 * n + func)
    if not bench.totals.events["range narrowed"]:
        bench.error("no layer narrowed a range")
    bench.finish("test_front_to_back")


@cocotb.test()
async def test_range_boundaries(dut):
    """Planes whose pmin or pmax falls on, or one unit beside, the block's range edge."""
    bench = Bench(dut, 103)
    await bench.start()
    for n, clear in enumerate((ZMAX, 0, 0x000010, 0xFFFFF0, 0x3F0F0F)):
        profile = Profile(layer=0.3, boundary=0.65, actions=(4, 10), smooth=0.1,
                          gradients=("flat", "mild", "steep", "extreme"))
        await run_pass(bench, f"boundaries clear={clear:#x}", profile, 6, clear, seed=400 + n)
    bench.finish("test_range_boundaries")


@cocotb.test()
async def test_late_stencil_smooth(dut):
    """Late draws with kills, the stencil test with every fail operation, anti-aliased lines"""
    bench = Bench(dut, 104)
    await bench.start()
    ops = Counter()
    for n, clear in enumerate((ZMAX, 0, 0x123456, 0xABCDEF)):
        rnd = random.Random(500 + n)
        profile = Profile(late=0.5, stencil=0.6, stencil_keep=0.4, smooth=0.35, kill=0.5,
                          layer=0.4, boundary=0.3, draws=(2, 5))
        items = StreamGen(rnd, profile, clear).stream(6)
        for item in items:
            if isinstance(item, Token) and item.kind == 1 and item.payload.stencil_en:
                ops[("sfail", item.payload.sfail)] += 1
                ops[("zfail", item.payload.zfail)] += 1
        clear_stencil = rnd.randrange(256)
        taken, outputs = await bench.run(items, 1, clear, gap_policy(rnd, "mixed"))
        bench.check(f"late stencil smooth clear={clear:#x}", items, taken, outputs, 1, clear,
                    clear_stencil)
    missing = [(kind, op) for kind in ("sfail", "zfail") for op in range(8) if not ops[(kind, op)]]
    if missing:
        bench.error(f"stimulus left stencil operations out: {missing}")
    bench.finish("test_late_stencil_smooth")


@cocotb.test()
async def test_flag_clear(dut):
    """With the pass flag clear, or the depth test off, nothing is dropped."""
    bench = Bench(dut, 105)
    await bench.start()
    dropping = Profile(layer=0.7, boundary=0.2, stencil=0.1, stencil_keep=1.0, actions=(3, 8))
    for n, clear in enumerate((ZMAX, 0, 0x654321)):
        totals = await run_pass(bench, f"flag clear clear={clear:#x}", dropping, 4, clear,
                                enable=0, seed=600 + n)
        if sum(totals.drops.values()):
            bench.error(f"flag clear: {sum(totals.drops.values())} blocks dropped")
    depth_off = Profile(depth_en=0.0, depth_write=0.5, layer=0.7, boundary=0.2, actions=(3, 8))
    for n, clear in enumerate((ZMAX, 0)):
        totals = await run_pass(bench, f"depth off clear={clear:#x}", depth_off, 4, clear,
                                seed=610 + n)
        if sum(totals.drops.values()):
            bench.error(f"depth test off: {sum(totals.drops.values())} blocks dropped")
    bench.finish("test_flag_clear")


@cocotb.test()
async def test_back_to_back(dut):
    """Blocks in consecutive cycles, the same block twice in a row, and one to three idle cycles."""
    bench = Bench(dut, 106)
    await bench.start()
    for n, gaps in enumerate(("none", 1, 2, 3, "mixed")):
        profile = Profile(layer=0.4, boundary=0.2, chain=0.35, repeat=0.3, draws=(1, 3),
                          actions=(4, 8), stencil=0.05, late=0.05)
        for m, clear in enumerate((ZMAX, 0)):
            await run_pass(bench, f"gaps={gaps} clear={clear:#x}", profile, 4, clear, gaps=gaps,
                           seed=700 + 2 * n + m)
    missing = [d for d in (1, 2, 3, 4) if not bench.totals.hazards[d]]
    if missing:
        bench.error(f"no decision set by a range change at cycle distances {missing}")
    bench.finish("test_back_to_back")


@cocotb.test()
async def test_abort(dut):
    """An abort in mid-tile, then a fresh tile from its tile begin."""
    bench = Bench(dut, 107)
    await bench.start()
    for n, clear in enumerate((ZMAX, 0x400000)):
        rnd = random.Random(800 + n)
        items = StreamGen(rnd, Profile(), clear).stream(3)
        await bench.run(items, 1, clear, abort_after=len(items) // 2)
        await run_pass(bench, f"after abort clear={clear:#x}", Profile(), 3, clear,
                       seed=810 + n)
    bench.finish("test_abort")


@cocotb.test()
async def test_stimulus_coverage(dut):
    """Every feature that the tests above were meant to reach, kept and dropped"""
    want = []
    for func in range(8):
        for write in (0, 1):
            want.append(("func", func, 1, write, "kept" if func != NEVER else "dropped"))
            if func not in (NEVER, NOTEQUAL, ALWAYS):
                want.append(("func", func, 1, write, "dropped"))
            want.append(("func", func, 0, write, "kept"))
    for outcome in ("kept", "dropped"):
        want += [("msaa4", 0, outcome), ("msaa4", 1, outcome), ("late_z", 1, outcome),
                 ("smooth", 1, outcome), ("stencil", 1, True, outcome), ("late kills", outcome),
                 ("smooth part", outcome)]
    want += [("stencil", 1, False, "kept")]
    want += [(kind, op, "kept") for kind in ("sfail", "zfail") for op in range(8)]
    missing = [feature for feature in want if not FEATURES[feature]]
    assert not missing, f"stimulus did not reach {missing}"
