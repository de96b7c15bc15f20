import os
import random
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from env import RastTest  # noqa: E402
from monitors import LOAD_ID, gap_bound, rendered_tiles, store_beats  # noqa: E402
from phase_bound import LOOKAHEAD_TILES, list_beats, render_phase_bound  # noqa: E402
from ring import TOPO_TRIS, DrawState, PassLayout, Scene, Vtx  # noqa: E402
from sys_env import fill_background  # noqa: E402

POS4 = ((8, 8), (3, 5), (13, 6), (6, 13))
ATTRIBUTES = 3
RECORD_BEATS = 3 + -(-96 * (ATTRIBUTES + 1) // 128)   # external shading, no ranges
LIST_ID, RECORD_ID = 3, 4


def vertex(rng, x, y):
    # 1/w within a factor of 4, so no record carries ranges
    return Vtx(x, y, z=rng.randrange(1 << 24), rhw=rng.uniform(0.5, 2.0),
               attrs=tuple(rng.uniform(-4, 4) for _ in range(ATTRIBUTES)))


def quad_triangle(rng, tx, ty):
    """A triangle inside one 2x2 quad of tile (tx, ty), covering samples of that quad only."""
    qx = 32 * tx + 2 * rng.randrange(1, 15)
    qy = 32 * ty + 2 * rng.randrange(1, 15)
    return [vertex(rng, qx + rng.uniform(0.05, 0.3), qy + rng.uniform(0.05, 0.3)),
            vertex(rng, qx + rng.uniform(1.6, 1.95), qy + rng.uniform(0.1, 0.6)),
            vertex(rng, qx + rng.uniform(0.1, 0.6), qy + rng.uniform(1.6, 1.95))]


def bare_triangle(rng, tx, ty):
    """A triangle in the top-left subpixels of one pixel, clear of every sample position."""
    px = 32 * tx + rng.randrange(2, 30)
    py = 32 * ty + rng.randrange(2, 30)
    return [vertex(rng, px + 1 / 16, py + 1 / 16), vertex(rng, px + 3 / 16, py + 1 / 16),
            vertex(rng, px + 1 / 16, py + 3 / 16)]


class PhaseTest(RastTest):
    # One color-load pass with every tile but the skipped ones holding the same number of small
    # three-attribute triangles, so that loads, bin blocks and records share the read port.
    width = 128
    height = 128
    msaa4 = 1
    per_tile = 20
    covered = 1.0              # share of the triangles that cover samples of a quad
    skip = ()
    seed = 0
    kill_rate = 0

    def make_scene(self):
        rng = random.Random(7300 + self.seed)
        layout = PassLayout(width=self.width, height=self.height, color_load=1, clear_color=0xFF000000)
        sc = Scene()
        fill_background(sc.mem, layout, self.seed)
        sc.begin_pass(layout)
        sc.set_state(DrawState(shade_ext=1, attr_count=ATTRIBUTES, msaa4=self.msaa4, sample_pos=POS4,
                               blend_en=1, blend_src_rgb=6, blend_dst_rgb=7))
        triangles = []
        tiles_x, tiles_y = -(-self.width // 32), -(-self.height // 32)
        for t in range(tiles_x * tiles_y):
            if t in self.skip:
                continue
            tx, ty = t % tiles_x, t // tiles_x
            hits = round(self.covered * self.per_tile)
            triangles += [quad_triangle(rng, tx, ty) if k < hits else bare_triangle(rng, tx, ty)
                          for k in range(self.per_tile)]
        rng.shuffle(triangles)
        sc.draw(TOPO_TRIS, [v for tri in triangles for v in tri])
        sc.end_pass()
        sc.fence(0x7300 + self.seed)
        return sc

    def configure(self, env):
        self.reads = []
        memory = env.memory
        memory.event_hooks.append(lambda channel, aid, addr: self.reads.append((memory.cycle, aid, addr))
                                  if channel == "r" else None)

    async def scenario(self, env):
        passes = await env.run_frame(self.scene, max_cycles=self.max_cycles)
        if passes:
            self.check_render_phase(env, passes[0])

    def check_render_phase(self, env, info):
        bound = env.bound
        bound.finish()
        layout, tiles_x = info["layout"], info["tiles_x"]
        tiles = rendered_tiles(info)
        expected = [t for t in range(len(info["bins"])) if t not in self.skip]
        counts = [info["tile_pq"][t][0] for t in tiles]
        if tiles != expected or any(p != self.per_tile for p in counts):
            env._fail(f"the pass renders tiles {tiles} with {counts} primitives, the case needs {expected} with "
                      f"{self.per_tile} each")
            return
        wins = sorted((w for w in bound.windows if w["pass_index"] == 0), key=lambda w: w["open"])
        phases = [r for r in bound.phases if r[0][1] == 0]
        if [w["tile"] for w in wins] != tiles or len(phases) != 1:
            env._fail(f"windows of tiles {[w['tile'] for w in wins]} and {len(phases)} measured render phases, "
                      f"expected tiles {tiles} and one phase")
            return
        _, measured, monitor = phases[0]
        start = wins[0]["open"]
        stall = bound._memory_stalls(start, start + measured)
        terms = [(w["stated"] + w["shading"], gap_bound(w["p"]),
                  store_beats(layout, tiles_x, w["tile"]), w["p"]) for w in wins]
        corrected = render_phase_bound(terms, layout.store, layout.color_load, RECORD_BEATS) + stall

        # read port from the first window open to the last load beat
        loads = [c for c, aid, _ in self.reads if aid == LOAD_ID and c >= start]
        last_load = max(loads) if loads else start
        span = max(last_load - start, 1)
        busy = sum(1 for c, _, _ in self.reads if start <= c <= last_load)
        lists = sum(1 for c, aid, _ in self.reads if aid in (LIST_ID, RECORD_ID) and start <= c <= last_load)
        demand = sum(256 + list_beats(p, RECORD_BEATS) for p in counts[1:])
        env.log.info(f"read port: {busy} beats in the {span} cycles from the first window open to the last load "
                     f"beat ({busy / span:.3f} a cycle), {len(loads)} load and {lists} list and record beats; "
                     f"loads and lists of tiles after the first need {demand}")
        self.lookahead(env, layout, tiles, len(info["bins"]))

        env.log.info(f"render phase: {measured} cycles over {len(wins)} tiles; the monitor's bound {monitor} "
                     f"(margin {monitor - measured}), with the read-port chain and records of {RECORD_BEATS} beats "
                     f"{corrected} (margin {corrected - measured}), memory stall {stall}")
        env.figure("render_phase_cycles", measured, "cycles", None,
                   f"{len(wins)} color-load tiles of {self.per_tile} triangles with {ATTRIBUTES} attributes")
        env.figure("render_phase_margin_monitor", monitor - measured, "cycles", None, f"the monitor's bound {monitor}")
        env.figure("render_phase_margin_read_port", corrected - measured, "cycles", None,
                   f"bound with the read-port chain {corrected}")
        if measured > corrected:
            env._fail(f"render phase: {measured} cycles, over the bound with the read-port chain, {corrected}")

    def lookahead(self, env, layout, tiles, total):
        """Checks how far the first bin-block reads run ahead of the last load beat of each tile after the first."""
        first_block = {}
        for cycle, aid, addr, _ in env.memory.log["ar"]:
            offset = addr - layout.bin_base
            if aid == LIST_ID and 0 <= offset < 64 * total and offset % 64 == 0:
                first_block.setdefault(offset // 64, cycle)
        last_beat = {}
        for cycle, aid, addr in self.reads:
            tile = env.bound._tile_of(addr) if aid == LOAD_ID else None
            if tile is not None:
                last_beat[tile] = cycle
        ahead = []
        for t in tiles[1:]:
            if t in last_beat:
                later = [u for u in tiles if u > t and first_block.get(u, 1 << 40) < last_beat[t]]
                ahead.append(len(later))
        env.log.info(f"tiles whose first bin block is read before a tile's last load beat: {ahead}")
        if ahead and max(ahead) > LOOKAHEAD_TILES:
            env._fail(f"first bin blocks read up to {max(ahead)} tiles ahead of a load, the bound allows "
                      f"{LOOKAHEAD_TILES}")


@pyuvm.test()
class test_phase_load_quads_4x(PhaseTest):
    # 16 tiles of 20 one-quad triangles, 4x
    seed = 1


@pyuvm.test()
class test_phase_load_half_1x(PhaseTest):
    # 16 tiles of 24 triangles, half of them clear of every sample, 1x
    seed = 2
    msaa4 = 0
    per_tile = 24
    covered = 0.5


@pyuvm.test()
class test_phase_load_bare_4x(PhaseTest):
    # 16 tiles of 28 triangles that cover no sample, 4x: the most list beats for the least allowance
    seed = 3
    per_tile = 28
    covered = 0.0


@pyuvm.test()
class test_phase_load_first_empty(PhaseTest):
    # tiles 0 and 1 without primitives, so the pass renders only 14 tiles and loads the first two back
    # to back
    seed = 4
    per_tile = 20
    skip = (0, 1)


@pyuvm.test()
class test_phase_load_small_target(PhaseTest):
    # 64x64, 4 tiles of 24 triangles, 1x
    seed = 5
    width = 64
    height = 64
    msaa4 = 0
    per_tile = 24
    covered = 0.5
