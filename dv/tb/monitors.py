from bisect import bisect_left, bisect_right
from collections import namedtuple

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from axi_mem import sig_int
from phase_bound import (BLOCK_BEATS, BLOCK_ENTRIES, HANDOVER, ISSUE, MEMORY_LATENCY, RECORD_BEATS_MAX,
                         render_phase_bound)

TILE = 32

# AXI IDS
BINNER_ID, STORE_ID, LOAD_ID = 0, 2, 5

Window = namedtuple("Window", "pass_index tile cycles allowance p q stall start")


def tile_allowance(p, q):
    return 64 + 6 * p + q


def primitive_cost(beats, empty):
    """Cycles of one binned primitive in fifteenths of a cycle: 6, its record with its share of a bin block on
    the read port, or its token and empty blocks in the coarse stage, whichever is most."""
    return max(6 * BLOCK_ENTRIES, beats * BLOCK_ENTRIES + BLOCK_BEATS, (empty + 1) * BLOCK_ENTRIES)


def stated_allowance(costs, q):
    """The bound of a tile whose primitives have these (record beats, blocks, empty blocks)."""
    return 64 + q + sum(primitive_cost(beats, empty) for beats, _, empty in costs) // BLOCK_ENTRIES


def gap_bound(p):
    """Longest wait of a window for its tile's first bin block and record."""
    if p == 0:
        return HANDOVER
    return HANDOVER + (MEMORY_LATENCY + ISSUE + BLOCK_BEATS) + (MEMORY_LATENCY + ISSUE + RECORD_BEATS_MAX)


def store_beats(layout, tiles_x, tile):
    tx, ty = tile % tiles_x, tile // tiles_x
    cols = min(TILE, layout.width - TILE * tx)
    rows = min(TILE, layout.height - TILE * ty)
    return rows * -(-cols // 4)


def rendered_tiles(info):
    """Tiles that the pass renders: every tile, except the empty ones of a color-load pass that meet no
    enabled signature region."""
    if "rendered" in info:
        return list(info["rendered"])
    return [t for t, bins in enumerate(info["bins"]) if bins or not info["layout"].color_load]


class PassCounts(list):
    """Expected [p, q] per tile of one pass, with the model's pass information."""

    def __init__(self, tile_pq, info=None):
        super().__init__(tile_pq)
        self.info = info


class TileBoundMonitor:
    """Each tile's render window against 64 + 6*p + q plus the stall credits, the wait before each
    window, and each complete pass's render phase against the bound's recurrence."""

    def __init__(self, dut, clk, rst, memory, shader, log, autostart=True):
        self.dut, self.clk, self.rst = dut, clk, rst
        self.memory, self.shader, self.log = memory, shader, log
        self.test_name = ""
        self.passes = []           # PassCounts per pass
        self.results = []          # Window per closed tile window
        self.errors = []
        self.available = hasattr(dut, "tile_win_open") and hasattr(dut, "tile_win_close")
        self.first_open = None
        self.last_close = None
        self.epoch = 0
        self.windows = []          # dict per closed window, with its pass key, close and credits
        self.cut = set()           # pass keys ended by a reset
        self.load_beats = []       # (epoch, cycle, address) of every tile load beat
        self.store_requests = {}   # pass key -> store bursts issued
        self.store_responses = {}  # pass key -> cycles of store write responses
        self.store_bursts = []     # (pass key, tile) of each store burst awaiting its response
        self.store_done = {}       # pass key -> tile -> last store write response
        self.binner_responses = []
        self.memory_stall_edges = []    # edges at which the memory stalled, ascending
        self.shading_stall_edges = []   # edges at which the shading stage stalled, ascending
        self.backlog_edges = []         # edges at which the shading stage's backlog changed
        self.backlog_values = []        # the backlog from each of those edges on
        self.closed = []                # windows closed at an edge whose hooks may still run
        self.gaps = []
        self.gap_credits = []           # (pass key, tile, base, open, memory stall) per checked gap
        self.phases = []
        self.phase_credits = []         # (pass key, start, end, memory stall) per checked render phase
        self.finished = False
        self.cycle = 0
        self.step_time = None      # simulation time of the edge that step() last counted
        self.reset_state()
        if self.available and autostart:
            cocotb.start_soon(self._run())

    def reset_state(self):
        self.open = {}
        self.pass_index = 0
        self.prev_open_idx = -1

    def expect(self, tile_pq, info=None):
        self.passes.append(PassCounts(tile_pq, info))

    def resync(self):
        """Starts the next pass's windows on the next expected pass, after a pass that may have opened none."""
        self.pass_index = len(self.passes) - 1
        self.prev_open_idx = 1 << 30
        self.open = {}

    def attach(self, memory):
        memory.event_hooks.append(self._on_memory)
        memory.stall_hooks.append(self._on_memory_stall)
        if self.shader is not None:
            self.shader.stall_hooks.append(self._on_shading_stall)
            self.shader.backlog_hooks.append(self._on_backlog)

    def _busy(self):
        """A window is open, a store has no response yet, or tiles of the pass are still to come."""
        key = self._key()
        stored = self.store_requests.get(key, 0) > len(self.store_responses.get(key, []))
        info = self._info(self.pass_index)
        seen = sum(1 for w in self.windows if (w["epoch"], w["pass_index"]) == key)
        return bool(self.open) or stored or bool(seen and info and seen < len(rendered_tiles(info)))

    def _key(self):
        return (self.epoch, self.pass_index)

    def _info(self, pidx):
        if pidx < len(self.passes):
            return self.passes[pidx].info
        return None

    def _tile_of(self, addr, info=None):
        info = info or self._info(self.pass_index)
        if info is None:
            return None
        layout = info["layout"]
        off = addr - layout.target_base
        if off < 0 or off >= layout.stride * layout.height:
            return None
        y, x = off // layout.stride, (off % layout.stride) // 4
        if x >= layout.width:
            return None
        return (y // TILE) * info["tiles_x"] + x // TILE

    def edge_cycle(self):
        """Number of the clock edge in progress.

        The memory model's hooks can run before or after step() on the same edge, so the count is taken
        one ahead until step() has seen this edge.
        """
        return self.cycle if self.step_time == get_sim_time() else self.cycle + 1

    def _on_memory(self, channel, aid, addr):
        cycle = self.edge_cycle()
        if channel == "b" and aid == BINNER_ID:
            self.binner_responses.append((self.epoch, cycle))
        elif channel == "aw" and aid == STORE_ID:
            self.store_requests[self._key()] = self.store_requests.get(self._key(), 0) + 1
            self.store_bursts.append((self._key(), self._tile_of(addr)))
        elif channel == "b" and aid == STORE_ID:
            self.store_responses.setdefault(self._key(), []).append(cycle)
            if self.store_bursts:
                key, tile = self.store_bursts.pop(0)
                if tile is not None:
                    self.store_done.setdefault(key, {})[tile] = cycle
        elif channel == "r" and aid == LOAD_ID:
            self.load_beats.append((self.epoch, cycle, addr))

    # STALL AND BACKLOG STAMPS

    @staticmethod
    def _mark(edges, edge):
        at = bisect_left(edges, edge)
        if at == len(edges) or edges[at] != edge:
            edges.insert(at, edge)

    def _on_memory_stall(self, lag):
        self._mark(self.memory_stall_edges, self.edge_cycle() + lag)

    def _on_shading_stall(self, lag):
        self._mark(self.shading_stall_edges, self.edge_cycle() + lag)

    def _on_backlog(self, value):
        edge = self.edge_cycle()
        if self.backlog_edges and self.backlog_edges[-1] == edge:
            self.backlog_values[-1] = value
        else:
            self.backlog_edges.append(edge)
            self.backlog_values.append(value)

    @staticmethod
    def _count(edges, start, end):
        """Stamped edges in start+1 .. end."""
        if end <= start:
            return 0
        return bisect_right(edges, end) - bisect_right(edges, start)

    def _memory_stalls(self, start, end):
        return self._count(self.memory_stall_edges, start, end)

    def _shading_stalls(self, start, end):
        return self._count(self.shading_stall_edges, start, end)

    def backlog_at(self, edge):
        """Quads that a nominal shading stage would have handed back by this edge and the stage still held."""
        at = bisect_right(self.backlog_edges, edge) - 1
        return self.backlog_values[at] if at >= 0 else 0

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            self.step()

    def step(self):
        d = self.dut
        self.cycle += 1
        self.step_time = get_sim_time()
        self._settle(self.cycle)
        if not sig_int(self.rst, 1):
            if self._busy():
                self.cut.add(self._key())
            self.epoch += 1
            self.first_open = self.last_close = None
            self.reset_state()
            self.passes = []
            return
        if sig_int(d.tile_win_open):
            idx = sig_int(d.tile_win_open_idx)
            if idx <= self.prev_open_idx:
                self.pass_index += 1
            self.prev_open_idx = idx
            self.open[idx] = (self.cycle, self.pass_index)
            if self.first_open is None:
                self.first_open = self.cycle
        if sig_int(d.tile_win_close):
            idx = sig_int(d.tile_win_close_idx)
            self.last_close = self.cycle
            if idx not in self.open:
                self.errors.append(f"tile {idx} closed without opening")
                return
            start, pidx = self.open.pop(idx)
            if pidx < len(self.passes) and idx < len(self.passes[pidx]):
                p, q = self.passes[pidx][idx]
            else:
                self.errors.append(f"tile {idx} of pass {pidx} has no expected counts")
                return
            self.closed.append(dict(epoch=self.epoch, pass_index=pidx, tile=idx, open=start, close=self.cycle,
                                    p=p, q=q, info=self._info(pidx)))

    # WINDOW CHECK

    def _settle(self, edge):
        """Checks the windows that closed before this edge.

        A window is checked one edge after its close, because the port models' stall hooks for the closing
        edge can run after step() on that edge.
        """
        while self.closed and self.closed[0]["close"] < edge:
            self._check_window(self.closed.pop(0))

    def _check_window(self, w):
        start, close, idx, pidx, p, q = w["open"], w["close"], w["tile"], w["pass_index"], w["p"], w["q"]
        cycles = close - start
        memory = self._memory_stalls(start, close)
        backlog = self.backlog_at(start)
        shading = self._shading_stalls(start, close) + backlog
        stall = memory + shading
        plain = tile_allowance(p, q)
        costs = w["info"].get("tile_costs") if w["info"] else None
        stated = stated_allowance(costs[idx], q) if costs and len(costs[idx]) == p else plain
        allowance = stated + stall
        self.results.append(Window(pidx, idx, cycles, allowance, p, q, stall, start))
        self.windows.append(dict(w, memory=memory, shading=shading, backlog=backlog, plain=plain, stated=stated))
        text = (f"tile {idx} pass {pidx}: window {cycles} cycles, plain bound {plain + stall}, stated bound "
                f"{allowance} (p {p} q {q} stall {stall})")
        if cycles > allowance:
            self.errors.append(text)
        elif cycles > plain + stall:
            self.log.info(f"over the plain bound: {text}")

    # GAPS AND RENDER PHASES

    def finish(self):
        """Checks the gap before every window and the render phase of every complete pass."""
        if self.finished:
            return
        self.finished = True
        self._settle(float("inf"))
        by_pass = {}
        for w in self.windows:
            by_pass.setdefault((w["epoch"], w["pass_index"]), []).append(w)
        for key, wins in by_pass.items():
            wins.sort(key=lambda w: w["open"])
            self._check_gaps(key, wins)
            self._check_phase(key, wins)

    def _loads(self, key, wins, after):
        """Last load beat of each tile of the pass, from the beats after the previous pass."""
        info, last, out = wins[0]["info"], wins[-1]["close"], {}
        if info is None:
            return out
        for epoch, cycle, addr in self.load_beats:
            if epoch == key[0] and after < cycle <= last:
                tile = self._tile_of(addr, info)
                if tile is not None:
                    out[tile] = cycle
        return out

    def _check_gaps(self, key, wins):
        earlier = [v["close"] for v in self.windows if v["epoch"] == key[0] and v["open"] < wins[0]["open"]
                   and v["pass_index"] != key[1]]
        after = max(earlier) if earlier else 0
        done, loads = self.store_done.get(key, {}), self._loads(key, wins, after)
        for i, w in enumerate(wins):
            if i == 0:
                before = [c for e, c in self.binner_responses if e == key[0] and after < c < w["open"]]
                if not before:
                    self.log.info(f"gap before tile {w['tile']} of pass {key[1]}: not checked, the pass wrote no "
                                  f"bin list")
                    continue
                base, what = max(before), "the last bin write response"
            else:
                base, what = wins[i - 1]["close"], "the last window close"
                if i >= 2 and done.get(wins[i - 2]["tile"], 0) > base:
                    base, what = done[wins[i - 2]["tile"]], "the store of the tile holding its half"
            if loads.get(w["tile"], 0) > base:
                base, what = loads[w["tile"]], "its load"
            gap = w["open"] - base
            stall = self._memory_stalls(base, w["open"])
            bound = gap_bound(w["p"]) + stall
            self.gaps.append((key, w["tile"], gap, bound))
            self.gap_credits.append((key, w["tile"], base, w["open"], stall))
            if gap > bound:
                self.errors.append(f"tile {w['tile']} pass {key[1]}: window opens {gap} cycles after {what}, "
                                   f"bound {bound} (p {w['p']}, memory stall {stall})")

    def _check_phase(self, key, wins):
        info = wins[0]["info"]
        name = f"render phase of pass {key[1]}"
        if info is None:
            self.errors.append(f"{name}: no pass information from the model")
            return
        if info.get("abort") or key in self.cut:
            self.log.info(f"{name}: not checked, the pass was {'aborted' if info.get('abort') else 'cut by reset'}")
            return
        layout, tiles_x = info["layout"], info["tiles_x"]
        rendered = rendered_tiles(info)
        seen = [w["tile"] for w in wins]
        if seen != rendered:
            self.errors.append(f"{name}: windows of tiles {seen}, expected {rendered}")
            return
        start = wins[0]["open"]
        if layout.store:
            responses = [c for c in self.store_responses.get(key, []) if c >= start]
            if not responses:
                self.errors.append(f"{name}: no store write response")
                return
            end = max(responses)
        else:
            end = max(w["close"] for w in wins)
        terms = [(w["stated"] + w["shading"], gap_bound(w["p"]),
                  store_beats(layout, tiles_x, w["tile"]), w["p"]) for w in wins]
        stall = self._memory_stalls(start, end)
        bound = render_phase_bound(terms, layout.store, layout.color_load) + stall
        self.phases.append((key, end - start, bound))
        self.phase_credits.append((key, start, end, stall))
        self.log.info(f"{name}: {end - start} cycles from the first window open to the last store response, "
                      f"bound {bound} (memory stall {stall})")
        if end - start > bound:
            self.errors.append(f"{name}: {end - start} cycles, bound {bound}")

    def worst_over_plain(self):
        """The window furthest over, or least under, the plain bound, as (window, cycles over it)."""
        if not self.windows:
            return None, None
        w = max(self.windows, key=lambda w: w["close"] - w["open"] - w["plain"] - w["memory"] - w["shading"])
        return w, w["close"] - w["open"] - w["plain"] - w["memory"] - w["shading"]

    def summary(self):
        if not self.results:
            return "no tile windows seen"
        worst = max(self.results, key=lambda r: r[2] - r[3])
        text = (f"{len(self.results)} tile windows, worst margin {worst[3] - worst[2]} cycles "
                f"(tile {worst[1]}: {worst[2]} of {worst[3]}, p {worst[4]} q {worst[5]})")
        if self.gaps:
            g = max(self.gaps, key=lambda r: r[2] - r[3])
            text += f"; worst gap margin {g[3] - g[2]} cycles (tile {g[1]}: {g[2]} of {g[3]})"
        if self.phases:
            r = max(self.phases, key=lambda r: r[1] - r[2])
            text += f"; worst render-phase margin {r[2] - r[1]} cycles (pass {r[0][1]}: {r[1]} of {r[2]})"
        return text


class HizMonitor:
    """Blocks dropped by hierarchical depth in each pass, from the pulses of hiz_drop, and HIZ_DROPPED as it
    stands after each pass end, against the model's pass ends."""

    NETS = ("hiz_drop", "pass_end", "hiz_dropped_reg")
    COUNT_MAX = (1 << 31) - 1  # HIZ_DROPPED holds there
    SETTLE = 4                 # edges after reset release before the nets are sampled

    def __init__(self, dut, rst, log):
        self.dut, self.rst, self.log = dut, rst, log
        self.model_of = lambda: None
        self.missing = [name for name in self.NETS if not hasattr(dut, name)]
        self.errors = []
        self.ends = []             # one observation per pass end
        self.unknown = False
        self.reset_state()

    def reset_state(self):
        self.count = 0
        self.index = 0             # pass ends since reset
        self.pending = None        # a pass end whose register value comes in the next cycle
        self.settle = self.SETTLE
        model = self.model_of()
        self.stale = (model, len(model.pass_ends) if model is not None else 0)

    def step(self):
        """Samples the nets at a falling edge, so in the middle of the cycle."""
        if not sig_int(self.rst, 1):
            self.reset_state()
            return
        if self.settle:
            self.settle -= 1
            return
        d = self.dut
        drop, end = sig_int(d.hiz_drop, None), sig_int(d.pass_end, None)
        if self.pending is not None:
            self.pending["register"] = sig_int(d.hiz_dropped_reg, None)
            self.ends.append(self.pending)
            self.pending = None
        if (drop is None or end is None) and not self.unknown:
            self.unknown = True
            self.errors.append("hiz_drop or pass_end not known out of reset")
        if drop:
            self.count += 1
        if end:
            # a model made before this reset holds the passes of the earlier run first
            model = self.model_of()
            base = self.stale[1] if model is self.stale[0] else 0
            self.pending = dict(model=model, index=base + self.index, number=self.index + 1, pulses=self.count)
            self.index += 1
            self.count = 0

    def finish(self):
        """Checks every pass end seen against the model as it stands at the end of the test."""
        for name in self.missing:
            self.errors.append(f"net {name} not found at the top level")
        if self.pending is not None:
            self.errors.append(f"pass end {self.pending['number']}: the test ended before HIZ_DROPPED was read")
        checked = dropped = 0
        for obs in self.ends:
            tag = f"pass end {obs['number']} since reset"
            model, index, pulses, register = obs["model"], obs["index"], obs["pulses"], obs["register"]
            if model is None or index >= len(model.pass_ends):
                self.errors.append(f"{tag}: the model has no such pass end")
                continue
            completed, want = model.pass_result(index + 1)
            if register is None:
                self.errors.append(f"{tag}: hiz_dropped_reg not known after the pass end")
                continue
            valid, value = register >> 31, register & 0x7FFFFFFF
            if valid != int(completed):
                self.errors.append(f"{tag}: HIZ_DROPPED valid bit {valid}, expected {int(completed)} for a pass that "
                                   f"{'completed' if completed else 'was aborted'}")
            if value != min(pulses, self.COUNT_MAX):
                self.errors.append(f"{tag}: HIZ_DROPPED count {value}, but hiz_drop pulsed {pulses} times in the pass")
            if completed and pulses != want:
                self.errors.append(f"{tag}: {pulses} blocks dropped, model {want}")
            checked += int(completed)
            dropped += pulses
        return f"{len(self.ends)} pass ends, {checked} completed passes checked, {dropped} blocks dropped"
