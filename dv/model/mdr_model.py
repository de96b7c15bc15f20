import struct
from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

from ring import (CMD_BEATS, OP_BEGIN_PASS, OP_DRAW, OP_END_PASS, OP_FENCE, OP_NOP, OP_SET_STATE, OP_SIGNATURE,
                  TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_TRI_FAN, TOPO_TRI_STRIP, TOPO_TRIS,
                  DrawState, PassLayout, SigConfig, bits_f32)
from shading import shade
from sig import REGIONS, clipped, record_words, region_signatures, status_word, tile_meets

GUARD = 16384 * 256
TILE = 32
PASS_FENCES = 16           # fences a pass can hold, the next one inside it is a command error
Z_MAX = (1 << 24) - 1
BLOCK = 8                 # pixels on a side of a hierarchical-depth block
BLOCKS = TILE // BLOCK

# DEPTH FUNCTIONS
NEVER, LESS, EQUAL, LESS_EQUAL, GREATER, NOT_EQUAL, GREATER_EQUAL, ALWAYS = range(8)
RAISING = (GREATER, GREATER_EQUAL, NOT_EQUAL, ALWAYS)
LOWERING = (LESS, LESS_EQUAL, NOT_EQUAL, ALWAYS)

# ARITHMETIC


def recip(a):
    """Returns (r, e) with r close to 2^62 / M, M the normalized a."""
    assert a >= 1
    e = a.bit_length() - 1
    m = a << (31 - e) if e <= 31 else a >> (e - 31)
    i = (m >> 24) - 128
    seed = ((1 << 24) // (257 + 2 * i) + 1) >> 1
    r = seed << 16
    for _ in range(2):
        p = m * r
        d = ((1 << 63) - p) >> 31
        r = (r * d) >> 31
    return r, e


def clamp(v, lo, hi):
    return lo if v < lo else hi if v > hi else v


def gradient(n, rcp, width):
    r, e = rcp
    g = (n * r + (1 << (14 + e))) >> (15 + e)
    lim = 1 << (width - 1)
    return clamp(g, -lim, lim - 1)


def unorm8(bits):
    bits &= 0xFFFFFFFF
    if (bits >> 23 & 0xFF) == 0xFF and bits & 0x7FFFFF:
        return 0
    value = bits_f32(bits)
    if value in (float("inf"), float("-inf")):
        return 255 if value > 0 else 0
    f = Fraction(value)
    if f <= 0:
        return 0
    if f >= 1:
        return 255
    return int(f * 255 + Fraction(1, 2))


def mul255(a, b):
    t = a * b
    return (t + 128 + ((t + 128) >> 8)) >> 8


def s32(v):
    v &= 0xFFFFFFFF
    return v - (1 << 32) if v >> 31 else v


def snap(v):
    return (v + 8) >> 4


def in_guard(v):
    return -GUARD <= v.x <= GUARD and -GUARD <= v.y <= GUARD


def rhw_exponent(rhw):
    """Biased exponent of a positive normal binary32, or None for any other value."""
    bits = struct.unpack("<I", struct.pack("<f", rhw))[0]
    exponent = bits >> 23 & 0xFF
    return exponent if (bits >> 31) == 0 and 0 < exponent < 0xFF else None


# PRIMITIVES


@dataclass
class Vertex:
    x: int
    y: int
    z: int
    edge: int
    rhw: float
    attr_bits: list
    X: int = 0
    Y: int = 0

    def __post_init__(self):
        self.X, self.Y = snap(self.x), snap(self.y)

    @property
    def attrs(self):
        return [bits_f32(b) for b in self.attr_bits]


@dataclass
class Record:
    kind: str                 # tri, line, point, smooth
    verts: list
    front: int
    state: DrawState
    slot: int
    box: tuple                # xmin, xmax, ymin, ymax inclusive, clipped
    seq: int = 0
    conservative: bool = False
    z_plane: tuple = (0, 0, 0)
    color_planes: list = field(default_factory=list)
    half: int = 0             # line half width or point half size
    x_major: bool = True
    s0: int = 0
    tiles: list = field(default_factory=list)


def _cmp(func, a, b):
    return [np.zeros_like(a, dtype=bool), a < b, a == b, a <= b, a > b, a != b, a >= b,
            np.ones_like(a, dtype=bool)][func]


def _stencil_op(op, sd, ref):
    return [sd, np.zeros_like(sd), np.full_like(sd, ref), np.minimum(sd + 1, 255), np.maximum(sd - 1, 0),
            255 - sd, (sd + 1) & 255, (sd - 1) & 255][op]


def _mul255(a, b):
    t = a.astype(np.int64) * b
    return (t + 128 + ((t + 128) >> 8)) >> 8


def _counter32(name):
    """A counter that wraps modulo 2^32, as its register does."""
    return property(lambda self: getattr(self, name), lambda self, value: setattr(self, name, value & 0xFFFFFFFF))


class Model:
    """Transaction-level model of the rasterizer, kept across rings until reset."""

    cnt_reject = _counter32("_cnt_reject")
    cnt_cull = _counter32("_cnt_cull")

    def __init__(self, mem, shade_seed=1, kill_rate=0):
        self.mem = bytearray(mem)
        self.shade_seed, self.kill_rate = shade_seed, kill_rate
        self.state = DrawState.from_words([0] * 8)
        self.cnt_reject = self.cnt_cull = 0
        self.last_tile = 0
        self.pass_count = 0
        self.last_status = 0
        self.last_binned = 0
        self.ring_halt = False
        self.rptr = 0
        self.passes = []          # one entry per pass rendered
        self.scratch = []         # byte ranges that are not compared
        self.cmd_errors = []
        self.in_pass, self.pass_info = False, None
        self.begin_count = 0
        self.abort_plan = {}      # BEGIN_PASS ordinal since reset -> pass status of a planned abort
        self.skip_plan = {}       # BEGIN_PASS ordinal -> ring offset of the first command the abort skips
        self.pass_ends = []       # one entry per pass end, in order
        self.ring_faults = set()  # ring offsets whose fetch gets a read error
        self.sig = SigConfig()
        self.sig_count = 0        # records written under the current SIGNATURE
        self.sig_records = []     # one entry per signature pass
        self.sig_events = []      # records and host clears, in order, for the SIG registers
        self.sig_seen = False

    # MEMORY

    def rd32(self, addr):
        return struct.unpack_from("<I", self.mem, addr)[0]

    def wr32(self, addr, v):
        struct.pack_into("<I", self.mem, addr, v & 0xFFFFFFFF)

    # COMMAND RING

    def run(self, ring_base, ring_size, rptr, wptr):
        self.rptr = rptr
        in_pass, pass_info = self.in_pass, self.pass_info
        while self.rptr != wptr and not self.ring_halt:
            if in_pass and pass_info["abort"] and pass_info["skip_from"] == self.rptr:
                pass_info["skipping"] = True
            skipping = in_pass and pass_info["skipping"]
            if self.rptr in self.ring_faults:
                if skipping:
                    self._end_aborted(pass_info)
                    self.ring_halt = True
                else:
                    self._halt(in_pass, 5, pass_info)
                in_pass = False
                break
            w0 = self.rd32(ring_base + self.rptr)
            op, beats = w0 & 0xFF, w0 >> 8 & 0xFF
            words = [self.rd32(ring_base + (self.rptr + 4 * k) % ring_size) for k in range(4 * max(beats, 1))]

            # the rest of an aborted pass is checked only for framing, up to its END_PASS
            if skipping:
                if op not in CMD_BEATS or beats != CMD_BEATS[op] or op == OP_BEGIN_PASS:
                    self.cmd_errors.append(self.rptr)
                    self._end_aborted(pass_info)
                    self.ring_halt = True
                    in_pass = False
                    break
                self.sig_seen = self.sig_seen or op == OP_SIGNATURE
                if op == OP_END_PASS:
                    self._end_aborted(pass_info)
                    in_pass = False
                self.rptr = (self.rptr + 16 * beats) % ring_size
                continue

            bad = op not in CMD_BEATS or beats != CMD_BEATS[op]
            bad = bad or (op in (OP_SET_STATE, OP_DRAW) and not in_pass) \
                or (op in (OP_BEGIN_PASS, OP_SIGNATURE) and in_pass) \
                or (op == OP_SIGNATURE and SigConfig.from_words(words[1:28]).error()) \
                or (op == OP_FENCE and in_pass and len(pass_info["fences"]) >= PASS_FENCES)
            self.sig_seen = self.sig_seen or op == OP_SIGNATURE
            if bad:
                self.cmd_errors.append(self.rptr)
                self._halt(in_pass, 1, pass_info)
                in_pass = False
                break
            if op == OP_DRAW and len(pass_info["slots"]) >= 256 and pass_info["slots"][-1] != self.state.words():
                self.cmd_errors.append(self.rptr)
                self._halt(True, 1, pass_info)
                in_pass = False
                break
            if op == OP_SET_STATE:
                self.state = DrawState.from_words(words[1:9])
            elif op == OP_SIGNATURE:
                self.sig = SigConfig.from_words(words[1:28])
                self.sig_count = 0
            elif op == OP_BEGIN_PASS:
                in_pass = True
                pass_info = self._begin(PassLayout.from_words(words[1:26]))
                pass_info["abort"] = self.abort_plan.get(self.begin_count)
                pass_info["skip_from"] = self.skip_plan.get(self.begin_count)
                pass_info["skipping"] = False
                pass_info["counts_before"] = (self.cnt_cull, self.cnt_reject)
                self.begin_count += 1
            elif op == OP_DRAW:
                self._draw(pass_info, words)
            elif op == OP_END_PASS and in_pass and pass_info["abort"]:
                in_pass = False
                self._end_aborted(pass_info)
            elif op == OP_END_PASS and in_pass:
                in_pass = False
                self._render(pass_info)
                self.passes.append(pass_info)
                self.last_status = 0
                self._end_pass(pass_info, 0)
                for fence in pass_info["fences"]:
                    self._fence(*fence)
            elif op == OP_FENCE:
                # a fence inside a pass waits for the pass to end
                if in_pass:
                    pass_info["fences"].append((words[1], words[2]))
                else:
                    self._fence(words[1], words[2])
            self.rptr = (self.rptr + 16 * beats) % ring_size
        self.in_pass, self.pass_info = in_pass, pass_info
        return self

    def _halt(self, in_pass, status, info):
        # A halted pass renders nothing, but its fence reports the records it wrote. Records still in
        # setup at the halt may be dropped, so this count is the most it can report.
        self.ring_halt = True
        if in_pass:
            self.last_status = status
            self.last_binned = len(info["records"])
            self._end_pass(info, status)
            for fence in info["fences"]:
                self._fence(*fence)

    def _end_aborted(self, info):
        # an aborted pass renders into a copy, and settle_abort() later keeps the tiles the block stored
        info["counts_after"] = (self.cnt_cull, self.cnt_reject)
        kept = (bytearray(self.mem), self.last_tile, self.last_binned)
        self._render(info)
        info["full_mem"] = self.mem
        self.mem, self.last_tile, info["binned"] = kept[0], kept[1], self.last_binned
        self.last_binned = kept[2]
        self.passes.append(info)
        self.last_status = info["abort"]
        self._end_pass(info, info["abort"])
        for fence in info["fences"]:
            self._fence(*fence)

    def _end_pass(self, info, status):
        self.pass_count += 1
        record = self._sig_record(info, status)
        self.pass_ends.append(dict(number=self.pass_count, status=status, record=record, info=info,
                                   hiz_dropped=info.get("hiz_dropped", 0)))

    def resume(self, ring_base, ring_size, rptr, wptr):
        """Host write of RING_RPTR after a halt."""
        self.ring_halt = False
        self.in_pass = False
        return self.run(ring_base, ring_size, rptr, wptr)

    def settle_abort(self, info, stored, last_tile, binned):
        """Takes the tiles the block stored before an abort from the full render of the pass."""
        layout = info["layout"]
        for t in stored:
            tx, ty = t % info["tiles_x"], t // info["tiles_x"]
            for y in range(TILE * ty, min(TILE * ty + TILE, layout.height)):
                a = layout.target_base + y * layout.stride + 4 * TILE * tx
                n = 4 * min(TILE, layout.width - TILE * tx)
                self.mem[a:a + n] = info["full_mem"][a:a + n]
        if stored:
            self.last_tile = last_tile
        self.last_binned = binned

    def patch_fence(self, addr, last_tile, binned):
        self.wr32(addr + 8, last_tile)
        self.wr32(addr + 12, binned)

    def _fence(self, addr, value):
        addr &= ~15
        self.wr32(addr, value)
        self.wr32(addr + 4, self.last_status)
        self.wr32(addr + 8, self.last_tile)
        self.wr32(addr + 12, self.last_binned)

    # REGION SIGNATURES

    def _sig_pass(self):
        """The signature configuration that BEGIN_PASS takes, with the record address of its slot."""
        c = self.sig
        if not c.enable:
            return None
        return dict(enable=c.enable, compare=c.compare & c.enable, rects=list(c.rects), expected=list(c.expected),
                    address=c.base + 64 * (self.sig_count % c.slots))

    def _sig_record(self, info, status):
        sig = info.get("sig")
        if sig is None:
            return None
        layout = info["layout"]
        valid = status == 0 and bool(layout.store)
        regions = [rect if sig["enable"] >> r & 1 else None for r, rect in enumerate(sig["rects"])]
        values = region_signatures(self.mem, layout, info["rendered"], regions) if valid else [0] * REGIONS
        entry = dict(pass_number=self.pass_count, address=sig["address"], enable=sig["enable"],
                     compare=sig["compare"], expected=sig["expected"], status=status, valid=valid, values=values,
                     info=info, regions=regions, failed=False, tolerance=self._sig_tolerance(info, regions))
        self._sig_settle(entry)
        self.sig_records.append(entry)
        self.sig_events.append(("record", entry))
        self.sig_count += 1
        return entry

    def _sig_settle(self, entry):
        expected, compare = entry["expected"], entry["compare"]
        entry["mismatch"] = sum(1 << r for r in range(REGIONS) if entry["valid"] and compare >> r & 1
                                and entry["values"][r] != expected[r])
        entry["status_word"] = status_word(entry["mismatch"], entry["enable"], compare, entry["status"],
                                           entry["valid"])
        for k, word in enumerate(record_words(entry["pass_number"], entry["status_word"], entry["values"])):
            self.wr32(entry["address"] + 4 * k, word)

    def settle_signatures(self, entry, values):
        """Takes signatures of content that the spec allows a tolerance on, checked by the caller."""
        entry["values"] = list(values)
        self._sig_settle(entry)

        # a later record in the same slot stays on top
        later = [e for e in self.sig_records[self.sig_records.index(entry) + 1:] if e["address"] == entry["address"]]
        if later:
            words = record_words(later[-1]["pass_number"], later[-1]["status_word"], later[-1]["values"])
            for k, word in enumerate(words):
                self.wr32(entry["address"] + 4 * k, word)

    def _sig_tolerance(self, info, regions):
        """Regions holding a pixel that this pass, or an earlier one on its target, drew with a tolerance."""
        layout = info["layout"]
        pixels = set()
        for other in self.passes + [info]:
            if other["layout"].target_base == layout.target_base:
                pixels.update(other.get("tolerance", {}))
        out = set()
        for r, rect in enumerate(regions):
            if rect is None:
                continue
            x0, y0, x1, y1 = clipped(rect, layout.width, layout.height)
            if any(x0 <= x < x1 and y0 <= y < y1 for x, y in pixels):
                out.add(r)
        return out

    @staticmethod
    def _region_tiles(info):
        sig, layout = info["sig"], info["layout"]
        if sig is None:
            return set()
        rects = [rect for r, rect in enumerate(sig["rects"]) if sig["enable"] >> r & 1]
        return {t for t in range(info["tiles_x"] * info["tiles_y"])
                if any(tile_meets(rect, layout.width, layout.height, t % info["tiles_x"], t // info["tiles_x"])
                       for rect in rects)}

    def mark_record_failed(self, pass_number):
        """The record write of the pass got an error response."""
        for entry in self.sig_records:
            if entry["pass_number"] == pass_number:
                entry["failed"] = True

    def clear_sig_mismatch(self, mask):
        self.sig_events.append(("clear_mismatch", mask))

    def clear_sig_irq(self):
        self.sig_events.append(("clear_irq", 0))

    def sig_registers(self):
        """SIG_STATUS, SIG_PASS, SIG_0 to SIG_7, SIG_MISMATCH, SIG_FIRST and IRQ_STATUS bit 6."""
        regs = dict(status=0, pass_number=0, values=[0] * REGIONS, mismatch=0, first=0, irq=False)
        for kind, arg in self.sig_events:
            if kind == "record":
                regs["status"] = arg["status_word"] | int(arg["failed"]) << 30
                regs["pass_number"], regs["values"] = arg["pass_number"], list(arg["values"])
                if arg["mismatch"]:
                    if not regs["mismatch"]:
                        regs["first"] = arg["pass_number"]
                    regs["mismatch"] |= arg["mismatch"]
                    regs["irq"] = True
            elif kind == "clear_mismatch":
                regs["mismatch"] &= ~arg
            else:
                regs["irq"] = False
        return regs

    # GEOMETRY PHASE

    def _begin(self, layout):
        tiles_x = (layout.width + TILE - 1) // TILE
        tiles_y = (layout.height + TILE - 1) // TILE
        self.scratch.append((layout.bin_base, layout.bin_base + 64 * tiles_x * tiles_y))
        self.scratch.append((layout.pool_base, layout.pool_end))
        return dict(layout=layout, tiles_x=tiles_x, tiles_y=tiles_y, records=[], slots=[],
                    bins=[[] for _ in range(tiles_x * tiles_y)], quads=[], tile_pq=None, fences=[],
                    sig=self._sig_pass(), rendered=[], hiz=bool(layout.hiz), hiz_dropped=0, hiz_tiles={})

    def _slot(self, info):
        words = self.state.words()
        if not info["slots"] or info["slots"][-1] != words:
            info["slots"].append(words)
        return len(info["slots"]) - 1

    def _fetch(self, base, stride, n, attr_count):
        a = base + n * stride
        w = [self.rd32(a + 4 * k) for k in range(4 + attr_count)]
        return Vertex(s32(w[0]), s32(w[1]), w[2] & 0xFFFFFF, w[2] >> 31, bits_f32(w[3]), w[4:])

    def _draw(self, info, words):
        st = self.state
        topo, itype, rst_en = words[1] & 7, words[1] >> 4 & 3, words[1] >> 8 & 1
        vbase, stride, ibase = words[2], words[3] & 0xFFF, words[4]
        first, count, rst_idx = words[5], words[6], words[7]
        slot = self._slot(info)
        nattr = st.attr_count

        # vertex stream, cut at restart indices
        runs, cur = [], []
        for n in range(count):
            if itype == 0:
                vi = first + n
            elif itype == 1:
                vi = struct.unpack_from("<H", self.mem, ibase + 2 * (first + n))[0]
            else:
                vi = struct.unpack_from("<I", self.mem, ibase + 4 * (first + n))[0]
            if itype and rst_en and vi == rst_idx:
                runs.append(cur)
                cur = []
                continue
            cur.append(self._fetch(vbase, stride, vi, nattr))
        runs.append(cur)

        # assembly
        self._s0 = 0
        for v in runs:
            self._s0 = 0
            if topo == TOPO_POINTS:
                for a in v:
                    self._emit(info, self._point(a, st, slot, info))
            elif topo == TOPO_LINES:
                for i in range(len(v) // 2):
                    self._s0 = 0
                    self._emit(info, self._line(v[2 * i], v[2 * i + 1], st, slot, info))
            elif topo == TOPO_LINE_STRIP:
                for i in range(len(v) - 1):
                    self._emit(info, self._line(v[i], v[i + 1], st, slot, info))
            elif topo == TOPO_TRIS:
                for i in range(len(v) // 3):
                    self._tri(info, v[3 * i], v[3 * i + 1], v[3 * i + 2], st, slot)
            elif topo == TOPO_TRI_STRIP:
                for i in range(len(v) - 2):
                    if i % 2 == 0:
                        self._tri(info, v[i], v[i + 1], v[i + 2], st, slot)
                    else:
                        self._tri(info, v[i + 1], v[i], v[i + 2], st, slot)
            elif topo == TOPO_TRI_FAN:
                for i in range(len(v) - 2):
                    self._tri(info, v[0], v[i + 1], v[i + 2], st, slot)

    def _emit(self, info, rec):
        if rec is None:
            return
        rec.seq = len(info["records"]) & 0xFFFF
        self._bin(info, rec)
        info["records"].append(rec)

    def _box(self, xs_min, xs_max, ys_min, ys_max, layout, conservative=False):
        if conservative:
            x0, y0 = ((xs_min + 15) >> 4) - 1, ((ys_min + 15) >> 4) - 1
        else:
            x0, y0 = xs_min >> 4, ys_min >> 4
        x1, y1 = xs_max >> 4, ys_max >> 4
        x0, y0 = max(x0, 0), max(y0, 0)
        x1, y1 = min(x1, layout.width - 1), min(y1, layout.height - 1)
        if x0 > x1 or y0 > y1:
            return None
        return (x0, x1, y0, y1)

    def _color_planes(self, verts, rcp, geo):
        planes = []
        for ch in range(4):
            c = [unorm8(v.attr_bits[ch]) if ch < len(v.attr_bits) else 0 for v in verts]
            planes.append(self._plane(c, rcp, geo, 28))
        return planes

    @staticmethod
    def _plane(vals, rcp, geo, width):
        if len(vals) == 1 or rcp is None:
            return (vals[0], 0, 0)
        if len(vals) == 3:
            (dx1, dy1), (dx2, dy2) = geo
            d1, d2 = vals[1] - vals[0], vals[2] - vals[0]
            nx = d1 * dy2 - d2 * dy1
            ny = d2 * dx1 - d1 * dx2
        else:
            dx, dy = geo
            nx, ny = (vals[1] - vals[0]) * dx, (vals[1] - vals[0]) * dy
        return (vals[0], gradient(nx, rcp, width), gradient(ny, rcp, width))

    def _tri(self, info, v0, v1, v2, st, slot):
        layout = info["layout"]
        if not (in_guard(v0) and in_guard(v1) and in_guard(v2)):
            self.cnt_reject += 1
            return
        area2 = (v1.X - v0.X) * (v2.Y - v0.Y) - (v2.X - v0.X) * (v1.Y - v0.Y)
        if area2 == 0:
            self.cnt_cull += 1
            return
        front = int((area2 > 0) != bool(st.front_cw))
        if (st.cull == 1 and not front) or (st.cull == 2 and front):
            self.cnt_cull += 1
            return
        if area2 < 0:
            v1, v2, area2 = v2, v1, -area2
        verts = [v0, v1, v2]

        if st.fill == 2:
            for a, b in ((v0, v1), (v1, v2), (v2, v0)):
                if a.edge:
                    self._emit(info, self._line(a, b, st, slot, info))
            return

        xs, ys = [v.X for v in verts], [v.Y for v in verts]
        box = self._box(min(xs), max(xs), min(ys), max(ys), layout, st.fill == 1)
        if box is None:
            self.cnt_cull += 1
            return
        rcp = recip(area2)
        geo = ((v1.X - v0.X, v1.Y - v0.Y), (v2.X - v0.X, v2.Y - v0.Y))
        rec = Record("tri", verts, front, st, slot, box, conservative=st.fill == 1)
        rec.area2 = area2
        rec.z_plane = self._plane([v.z for v in verts], rcp, geo, 40)
        rec.color_planes = self._color_planes(verts, rcp, geo)
        self._emit(info, rec)

    def _line(self, a, b, st, slot, info):
        layout = info["layout"]
        if not (in_guard(a) and in_guard(b)):
            self.cnt_reject += 1
            return None
        dx, dy = b.X - a.X, b.Y - a.Y
        if dx == 0 and dy == 0:
            self.cnt_cull += 1
            return None
        x_major = abs(dx) >= abs(dy)
        smooth = st.line_mode == 2
        h = 8 if st.line_mode == 0 else min(max(1, st.line_width >> 1), 4095)
        s0 = self._s0
        count = abs((b.X >> 4) - (a.X >> 4)) if x_major else abs((b.Y >> 4) - (a.Y >> 4))
        self._s0 = s0 + count

        # an anti-aliased line's caps move 8 subpixels out along the major axis, and the band's minor
        # extent there, H + 16, shifts by up to 8 with the slope, so the box takes H + 24 at the unmoved ends
        hb, ext = (h + 24, 8) if smooth else (h, 0)
        if x_major:
            xs = [a.X - ext * np.sign(dx), b.X + ext * np.sign(dx)]
            ys = [a.Y - hb, a.Y + hb, b.Y - hb, b.Y + hb]
        else:
            ys = [a.Y - ext * np.sign(dy), b.Y + ext * np.sign(dy)]
            xs = [a.X - hb, a.X + hb, b.X - hb, b.X + hb]
        box = self._box(int(min(xs)), int(max(xs)), int(min(ys)), int(max(ys)), layout)
        if box is None:
            self.cnt_cull += 1
            return None
        rcp = recip(dx * dx + dy * dy)
        rec = Record("smooth" if smooth else "line", [a, b], 1, st, slot, box)
        # the record holds s0 in 16 bits, so a long strip's count wraps there
        rec.half, rec.x_major, rec.s0 = h, x_major, s0 & 0xFFFF
        rec.z_plane = self._plane([a.z, b.z], rcp, (dx, dy), 40)
        rec.color_planes = self._color_planes([a, b], rcp, (dx, dy))
        return rec

    def _point(self, a, st, slot, info):
        if not in_guard(a):
            self.cnt_reject += 1
            return None
        s = min(max(1, st.point_size >> 1), 4095)
        box = self._box(a.X - s, a.X + s, a.Y - s, a.Y + s, info["layout"])
        if box is None:
            self.cnt_cull += 1
            return None
        rec = Record("point", [a], 1, st, slot, box)
        rec.half = s
        rec.z_plane = (a.z, 0, 0)
        rec.color_planes = [(unorm8(a.attr_bits[ch]) if ch < len(a.attr_bits) else 0, 0, 0) for ch in range(4)]
        return rec

    # BINNING

    def _edges(self, rec):
        """Linear functions (a, b, c) with E = a*X + b*Y + c, inside when E >= 0, for the tile test."""
        if rec.kind == "tri":
            out = []
            v = rec.verts
            for p, q in ((v[0], v[1]), (v[1], v[2]), (v[2], v[0])):
                ea, eb = p.Y - q.Y, q.X - p.X
                out.append((ea, eb, -ea * p.X - eb * p.Y))
            return out
        if rec.kind == "point":
            return []
        a, b = rec.verts
        dx, dy = b.X - a.X, b.Y - a.Y
        h, ext = (rec.half + 16, 8) if rec.kind == "smooth" else (rec.half, 0)
        if rec.x_major:
            sg, major = (1 if dx > 0 else -1), abs(dx)
            # d = sg*(dx*(Y-Y0) - dy*(X-X0))
            da, db = -sg * dy, sg * dx
            dc = -(da * a.X + db * a.Y)
            return [(da, db, dc + h * major), (-da, -db, -dc + h * major),
                    (sg, 0, -sg * a.X + ext), (-sg, 0, sg * b.X + ext)]
        sg, major = (1 if dy > 0 else -1), abs(dy)
        da, db = sg * dy, -sg * dx
        dc = -(da * a.X + db * a.Y)
        return [(da, db, dc + h * major), (-da, -db, -dc + h * major),
                (0, sg, -sg * a.Y + ext), (0, -sg, sg * b.Y + ext)]

    def _bin(self, info, rec):
        x0, x1, y0, y1 = rec.box
        edges = self._edges(rec)
        for ty in range(y0 // TILE, y1 // TILE + 1):
            for tx in range(x0 // TILE, x1 // TILE + 1):
                cx = (512 * tx, 512 * tx + 512)
                cy = (512 * ty, 512 * ty + 512)
                if all(max(ea * x + eb * y + ec for x in cx for y in cy) >= 0 for ea, eb, ec in edges):
                    t = ty * info["tiles_x"] + tx
                    info["bins"][t].append(rec)
                    rec.tiles.append(t)

    # RECORD LENGTH AND COARSE BLOCKS

    @staticmethod
    def record_ranges(rec):
        """Whether a record carries attribute ranges, or None where an rhw that is not a positive normal binary32
        leaves the flag open."""
        if rec.kind != "tri" or not rec.state.shade_ext:
            return False
        exponents = [rhw_exponent(v.rhw) for v in rec.verts]
        if None in exponents:
            return None
        exponents.sort()
        xs, ys = [v.X for v in rec.verts], [v.Y for v in rec.verts]
        area2 = (xs[1] - xs[0]) * (ys[2] - ys[0]) - (xs[2] - xs[0]) * (ys[1] - ys[0])
        extents = (max(xs) - min(xs)).bit_length() + (max(ys) - min(ys)).bit_length()
        return extents - abs(area2).bit_length() + exponents[2] - exponents[1] >= 6

    @classmethod
    def record_beats(cls, rec):
        """Beats of a record, counted with ranges where the flag is open."""
        st = rec.state
        if st.shade_ext:
            n = st.attr_count
            if cls.record_ranges(rec) is not False:
                return 3 + -(-32 * (5 * n + 3) // 128)
            return 3 + -(-96 * (n + 1) // 128)
        colors = {tuple(unorm8(v.attr_bits[ch]) if ch < len(v.attr_bits) else 0 for ch in range(4))
                  for v in rec.verts}
        return 3 if len(colors) == 1 else 5

    @staticmethod
    def _clip_issues(st, layout, left, top):
        """False for a block inside one enabled exclusive clip rectangle, or outside every enabled inclusive one."""
        inclusive = met = False
        for r in range(8):
            if not st.clip_en >> r & 1:
                continue
            x0, y0, x1, y1 = layout.clip[r]
            if st.clip_excl >> r & 1:
                if x0 <= left and left + BLOCK <= x1 and y0 <= top and top + BLOCK <= y1:
                    return False
            else:
                inclusive = True
                met = met or (x0 < left + BLOCK and left < x1 and y0 < top + BLOCK and top < y1)
        return met or not inclusive

    def coarse_blocks(self, info, rec, tx, ty):
        """Blocks of a tile that pass the corner test for a primitive, and how many of them hold no covered
        sample in their fine mask."""
        st, layout = rec.state, info["layout"]
        x0, x1, y0, y1 = rec.box
        edges = self._edges(rec)
        issued = []
        for by in range(BLOCKS):
            for bx in range(BLOCKS):
                left, top = TILE * tx + BLOCK * bx, TILE * ty + BLOCK * by
                if x0 >= left + BLOCK or x1 < left or y0 >= top + BLOCK or y1 < top:
                    continue
                if not self._clip_issues(st, layout, left, top):
                    continue
                cx, cy = (16 * left, 16 * left + 16 * BLOCK), (16 * top, 16 * top + 16 * BLOCK)
                if all(max(ea * x + eb * y + ec for x in cx for y in cy) >= 0 for ea, eb, ec in edges):
                    issued.append((left, top))
        if not issued:
            return 0, 0

        # fine masks over the box inside the tile
        px = np.arange(max(x0, TILE * tx), min(x1, TILE * tx + TILE - 1) + 1)
        py = np.arange(max(y0, TILE * ty), min(y1, TILE * ty + TILE - 1) + 1)
        if rec.kind == "smooth":
            fine = self._band_mask(rec, px, py)
        else:
            fine, _ = self.coverage(rec, px, py)
        pixels = fine.any(axis=2) & self._clip_mask(st, layout, px, py)
        empty = 0
        for left, top in issued:
            i0, j0 = max(left - int(px[0]), 0), max(top - int(py[0]), 0)
            if not pixels[j0:top + BLOCK - int(py[0]), i0:left + BLOCK - int(px[0])].any():
                empty += 1
        return len(issued), empty

    # RASTERIZATION

    def coverage(self, rec, px, py):
        """Stored-sample coverage (ny, nx, 4) and anti-aliased coverage (ny, nx) over a pixel grid."""
        st = rec.state
        px = np.asarray(px, dtype=np.int64)[None, :, None]
        py = np.asarray(py, dtype=np.int64)[:, None, None]
        nsamp = 4 if st.msaa4 else 1
        sx = np.array([st.sample_pos[s][0] for s in range(nsamp)], dtype=np.int64)[None, None, :]
        sy = np.array([st.sample_pos[s][1] for s in range(nsamp)], dtype=np.int64)[None, None, :]
        shape = (py.shape[0], px.shape[1], 4)
        smooth = None

        if rec.kind == "tri" and rec.conservative:
            cov = np.ones((py.shape[0], px.shape[1], 1), dtype=bool)
            for ea, eb, ec in self._edges(rec):
                xc = 16 * px + (16 if ea > 0 else 0)
                yc = 16 * py + (16 if eb > 0 else 0)
                cov = cov & (ea * xc + eb * yc + ec >= 0)
            return np.broadcast_to(cov, shape).copy(), None

        X, Y = 16 * px + sx, 16 * py + sy
        if rec.kind == "tri":
            cov = np.ones(np.broadcast_shapes(X.shape, Y.shape), dtype=bool)
            v = rec.verts
            for p, q in ((v[0], v[1]), (v[1], v[2]), (v[2], v[0])):
                ea, eb = p.Y - q.Y, q.X - p.X
                e = ea * (X - p.X) + eb * (Y - p.Y)
                top_left = ea > 0 or (ea == 0 and eb > 0)
                cov = cov & ((e > 0) | ((e == 0) & top_left))
        elif rec.kind == "point":
            a, s = rec.verts[0], rec.half
            cov = (X >= a.X - s) & (X < a.X + s) & (Y >= a.Y - s) & (Y < a.Y + s)
        elif rec.kind == "line":
            cov = self._line_cov(rec, X, Y)
            cov = cov & self._stipple(rec, px, py)
        else:
            smooth = self._smooth_cov(rec, px[0, :, 0], py[:, 0, 0]) * self._stipple(rec, px, py)[:, :, 0]
            cov = np.broadcast_to((smooth > 0)[:, :, None], shape)
            return cov.copy(), smooth
        cov = np.broadcast_to(cov, (shape[0], shape[1], nsamp))
        if nsamp == 1:
            cov = np.broadcast_to(cov, shape)
        return cov.copy(), smooth

    @staticmethod
    def _line_cov(rec, X, Y):
        a, b = rec.verts
        dx, dy = b.X - a.X, b.Y - a.Y
        h = rec.half
        if not rec.x_major:
            dx, dy, X, Y = dy, dx, Y, X
            x0, y0, x1 = a.Y, a.X, b.Y
        else:
            x0, y0, x1 = a.X, a.Y, b.X
        sg = 1 if dx > 0 else -1
        d = sg * (dx * (Y - y0) - dy * (X - x0))
        side = (d >= -h * abs(dx)) & (d < h * abs(dx))
        cap = ((X >= x0) & (X < x1)) if dx > 0 else ((X > x1) & (X <= x0))
        return side & cap

    @staticmethod
    def _stipple(rec, px, py):
        st = rec.state
        if not st.stipple_en:
            return np.ones((py.shape[0], px.shape[1], 1), dtype=bool)
        a, b = rec.verts
        if rec.x_major:
            k = (px - (a.X >> 4)) * (1 if b.X >= a.X else -1)
            k = np.broadcast_to(k, (py.shape[0], px.shape[1], 1))
        else:
            k = (py - (a.Y >> 4)) * (1 if b.Y >= a.Y else -1)
            k = np.broadcast_to(k, (py.shape[0], px.shape[1], 1))
        bit = ((rec.s0 + k) // (st.stipple_factor + 1)) % 16
        return ((st.stipple_pattern >> bit) & 1).astype(bool)

    @staticmethod
    def _smooth_cov(rec, px, py):
        """Exact area of each pixel inside the ideal band, 0 to 1."""
        a, b = rec.verts
        w2 = rec.state.line_width / 2.0
        if rec.x_major:
            poly = [(a.X, a.Y - w2), (b.X, b.Y - w2), (b.X, b.Y + w2), (a.X, a.Y + w2)]
        else:
            poly = [(a.X - w2, a.Y), (b.X - w2, b.Y), (b.X + w2, b.Y), (a.X + w2, a.Y)]
        out = np.zeros((len(py), len(px)))
        for j, y in enumerate(py):
            for i, x in enumerate(px):
                out[j, i] = polygon_area(clip_box(poly, 16 * x, 16 * y, 16 * x + 16, 16 * y + 16)) / 256.0
        return out

    # RENDER PHASE

    def _render(self, info):
        layout = info["layout"]
        tiles_x, tiles_y = info["tiles_x"], info["tiles_y"]
        info["tile_pq"] = [[len(info["bins"][t]), 0] for t in range(tiles_x * tiles_y)]
        info["tile_costs"] = [[] for _ in range(tiles_x * tiles_y)]  # (record beats, blocks, empty blocks)
        info["tolerance"] = {}
        self.last_binned = len(info["records"])
        in_region = self._region_tiles(info)
        for t in range(tiles_x * tiles_y):
            tx, ty = t % tiles_x, t // tiles_x
            bins = info["bins"][t]
            # a color-load pass still loads and stores an empty tile that meets an enabled region
            if layout.color_load and not bins and t not in in_region:
                continue
            info["rendered"].append(t)
            color = np.full((TILE, TILE, 4), layout.clear_color, dtype=np.int64)
            if layout.color_load:
                for y in range(min(TILE, layout.height - TILE * ty)):
                    for x in range(min(TILE, layout.width - TILE * tx)):
                        color[y, x, :] = self.rd32(layout.target_base + (TILE * ty + y) * layout.stride
                                                   + 4 * (TILE * tx + x))
            depth = np.full((TILE, TILE, 4), layout.clear_depth, dtype=np.int64)
            stencil = np.full((TILE, TILE, 4), layout.clear_stencil, dtype=np.int64)
            buf = dict(color=color, depth=depth, stencil=stencil, hiz=hiz_tile(layout.clear_depth))
            for rec in bins:
                info["tile_pq"][t][1] += self._prim_tile(info, rec, t, tx, ty, buf)
                info["tile_costs"][t].append((self.record_beats(rec), *self.coarse_blocks(info, rec, tx, ty)))
            if layout.store:
                self._store(info, tx, ty, color)
                self.last_tile = t

    def _store(self, info, tx, ty, color):
        layout = info["layout"]
        ch = [(color >> (8 * k)) & 255 for k in range(4)]
        res = sum((((c[:, :, 0] + c[:, :, 1] + c[:, :, 2] + c[:, :, 3] + 2) >> 2) << (8 * k))
                  for k, c in enumerate(ch))
        for y in range(min(TILE, layout.height - TILE * ty)):
            row = res[y, :min(TILE, layout.width - TILE * tx)].astype("<u4").tobytes()
            a = layout.target_base + (TILE * ty + y) * layout.stride + 4 * TILE * tx
            self.mem[a:a + len(row)] = row

    def _clip_mask(self, st, layout, px, py):
        if not st.clip_en:
            return np.ones((len(py), len(px)), dtype=bool)
        incl_any = False
        incl = np.zeros((len(py), len(px)), dtype=bool)
        excl = np.zeros((len(py), len(px)), dtype=bool)
        for r in range(8):
            if not st.clip_en >> r & 1:
                continue
            x0, y0, x1, y1 = layout.clip[r]
            inside = ((px[None, :] >= x0) & (px[None, :] < x1)) & ((py[:, None] >= y0) & (py[:, None] < y1))
            if st.clip_excl >> r & 1:
                excl |= inside
            else:
                incl_any = True
                incl |= inside
        return (incl if incl_any else np.ones_like(incl)) & ~excl

    def _eval_plane(self, plane, rec, X, Y, hi):
        c0, gx, gy = plane
        v0 = rec.verts[0]
        return np.clip((c0 * 65536 + gx * (X - v0.X) + gy * (Y - v0.Y) + 32768) >> 16, 0, hi)

    def _prim_tile(self, info, rec, t, tx, ty, buf):
        st, layout = rec.state, info["layout"]
        x0, x1, y0, y1 = rec.box
        x0, x1 = max(x0, TILE * tx), min(x1, TILE * tx + TILE - 1)
        y0, y1 = max(y0, TILE * ty), min(y1, TILE * ty + TILE - 1)
        if x0 > x1 or y0 > y1:
            return 0
        # extend to whole quads
        x0, y0 = x0 & ~1, y0 & ~1
        x1, y1 = x1 | 1, y1 | 1
        px, py = np.arange(x0, x1 + 1), np.arange(y0, y1 + 1)
        inbox = ((px[None, :] >= rec.box[0]) & (px[None, :] <= rec.box[1])
                 & (py[:, None] >= rec.box[2]) & (py[:, None] <= rec.box[3]))
        cov, smooth = self.coverage(rec, px, py)
        cov &= (inbox & self._clip_mask(st, layout, px, py))[:, :, None]
        ny, nx = cov.shape[:2]
        if smooth is not None:
            # A logic operation takes the coverage-scaled alpha bit by bit, so an alpha within 1/16 of the
            # exact area can give any alpha in the image.
            tol = info["tolerance"]
            alpha = 255 if st.logic_en and st.color_mask & 8 else 17
            for j in range(ny):
                for i in range(nx):
                    if inbox[j, i]:
                        key = (int(px[i]), int(py[j]))
                        tol[key] = tuple(max(a, b) for a, b in zip(tol.get(key, (0, 0, 0, 0)), (17, 17, 17, alpha)))
            smooth_val = np.rint(smooth * 255).astype(np.int64)

        # q counts the quads of dropped blocks too, as the render-time bound does
        quad_any = cov.reshape(ny // 2, 2, nx // 2, 2, 4).any(axis=(1, 3, 4))
        q = int(quad_any.sum())
        if info["hiz"]:
            fine = cov
            if smooth is not None:
                fine = self._band_mask(rec, px, py) & (inbox & self._clip_mask(st, layout, px, py))[:, :, None]
            dropped = self._hiz_blocks(info, rec, t, tx, ty, px, py, fine, buf["hiz"])
            cov &= ~dropped[:, :, None]
        if q == 0:
            return 0

        # sample positions
        nsamp = 4 if st.msaa4 else 1
        sx = np.array([st.sample_pos[s % nsamp][0] for s in range(4)])
        sy = np.array([st.sample_pos[s % nsamp][1] for s in range(4)])
        if nsamp == 1:
            sx[:], sy[:] = st.sample_pos[0]
        X = 16 * px[None, :, None] + sx[None, None, :]
        Y = 16 * py[:, None, None] + sy[None, None, :]
        zs = self._eval_plane(rec.z_plane, rec, X, Y, Z_MAX)

        # evaluation point of color and attributes
        ex = np.broadcast_to(16 * px[None, :] + 8, (ny, nx)).copy()
        ey = np.broadcast_to(16 * py[:, None] + 8, (ny, nx)).copy()
        if st.centroid and st.msaa4:
            ncov = cov.sum(axis=2)
            partial = (ncov > 0) & (ncov < 4)
            first = np.argmax(cov, axis=2)
            ex = np.where(partial, 16 * px[None, :] + sx[first], ex)
            ey = np.where(partial, 16 * py[:, None] + sy[first], ey)

        ly, lx = y0 - TILE * ty, x0 - TILE * tx
        sl = (slice(ly, ly + ny), slice(lx, lx + nx))
        zd, sd = buf["depth"][sl], buf["stencil"][sl]

        def ds_test(mask):
            passed = mask.copy()
            new_sd = sd.copy()
            if st.stencil_en:
                ref = st.stencil_ref & st.stencil_read_mask
                s_ok = _cmp(st.stencil_func, np.full_like(sd, ref), sd & st.stencil_read_mask)
                sfail = mask & ~s_ok
                new_sd = np.where(sfail, _stencil_op(st.stencil_sfail, sd, st.stencil_ref), new_sd)
                passed &= s_ok
            z_ok = _cmp(st.depth_func, zs, zd) if st.depth_en else np.ones_like(mask)
            zfail = passed & ~z_ok
            zpass = passed & z_ok
            if st.stencil_en:
                new_sd = np.where(zfail, _stencil_op(st.stencil_zfail, sd, st.stencil_ref), new_sd)
                new_sd = np.where(zpass, _stencil_op(st.stencil_zpass, sd, st.stencil_ref), new_sd)
                wm = st.stencil_write_mask
                sd[...] = (sd & ~wm & 255) | (new_sd & wm)
            if st.depth_en and st.depth_write:
                zd[...] = np.where(zpass, zs, zd)
            return zpass

        # shading
        write = cov.copy()
        if not st.late_z:
            write = ds_test(cov)
        if st.shade_ext:
            src, kill = shade(self.shade_seed, self.kill_rate, np.broadcast_to(px[None, :], (ny, nx)),
                              np.broadcast_to(py[:, None], (ny, nx)), rec.seq, rec.slot)
            src = src.astype(np.int64)
            killm = np.stack([(kill >> s) & 1 for s in range(4)], axis=2).astype(bool)
            self._sh_quads(info, rec, t, px, py, write if not st.late_z else cov, ex, ey)
            if st.late_z:
                write = ds_test(cov & ~killm)
            else:
                write = write & ~killm
        else:
            src = np.zeros((ny, nx), dtype=np.int64)
            for ch in range(4):
                c = self._eval_plane(rec.color_planes[ch], rec, ex, ey, 255)
                src |= c.astype(np.int64) << (8 * ch)
            if st.late_z:
                write = ds_test(cov)
        if smooth is not None:
            a = _mul255((src >> 24) & 255, smooth_val)
            src = (src & 0xFFFFFF) | (a << 24)

        dst = buf["color"][sl]
        out = self._color_op(st, np.broadcast_to(src[:, :, None], dst.shape), dst)
        dst[...] = np.where(write, out, dst)
        self._spread_tolerance(info, st, px, py, write)
        return q

    @staticmethod
    def _spread_tolerance(info, st, px, py, write):
        """A pixel whose alpha can take any value passes that on to color that blends with it."""
        tol = info["tolerance"]
        if not tol or st.logic_en or not st.blend_en:
            return
        reads_rgb = {st.blend_src_rgb, st.blend_dst_rgb} & {8, 9, 12}
        reads_alpha = {st.blend_src_a, st.blend_dst_a} & {8, 9}
        if not reads_rgb and not reads_alpha:
            return
        written = write.any(axis=2)
        for j in range(len(py)):
            for i in range(len(px)):
                key = (int(px[i]), int(py[j]))
                if written[j, i] and tol.get(key, (0, 0, 0, 0))[3] == 255:
                    tol[key] = (255, 255, 255, 255) if reads_rgb else tol[key]

    def _color_op(self, st, s, d):
        if st.logic_en:
            r = np.zeros_like(d)
            for sb in (0, 1):
                for db in (0, 1):
                    if st.logic_op >> (2 * sb + db) & 1:
                        r |= (s if sb else ~s) & (d if db else ~d)
            r &= 0xFFFFFFFF
        elif st.blend_en:
            sc = [(s >> (8 * k)) & 255 for k in range(4)]
            dc = [(d >> (8 * k)) & 255 for k in range(4)]
            cc = [(st.blend_const >> (8 * k)) & 255 for k in range(4)]
            r = np.zeros_like(d)
            for k in range(4):
                alpha = k == 3
                fs_code = st.blend_src_a if alpha else st.blend_src_rgb
                fd_code = st.blend_dst_a if alpha else st.blend_dst_rgb
                eq = st.blend_eq_a if alpha else st.blend_eq_rgb

                def factor(code):
                    return [0, 255, sc[k], 255 - sc[k], dc[k], 255 - dc[k], sc[3], 255 - sc[3], dc[3],
                            255 - dc[3], cc[k], 255 - cc[k],
                            255 if alpha else np.minimum(sc[3], 255 - dc[3])][code]
                a, b = _mul255(sc[k], factor(fs_code)), _mul255(dc[k], factor(fd_code))
                if eq == 0:
                    v = np.minimum(a + b, 255)
                elif eq == 1:
                    v = np.maximum(a - b, 0)
                elif eq == 2:
                    v = np.maximum(b - a, 0)
                elif eq == 3:
                    v = np.minimum(sc[k], dc[k])
                else:
                    v = np.maximum(sc[k], dc[k])
                r |= v << (8 * k)
        else:
            r = s.copy()
        mask = sum(0xFF << (8 * k) for k in range(4) if st.color_mask >> k & 1)
        return (r & mask) | (d & ~mask & 0xFFFFFFFF)

    # SHADING-STAGE QUADS

    def _sh_quads(self, info, rec, t, px, py, cov, ex, ey):
        st = rec.state
        # a primitive with an rhw that is not a positive normal binary32 may send any attribute values
        rhw_normal = all(2.0 ** -126 <= v.rhw <= 3.4028234663852886e38 for v in rec.verts)
        attrs = self._attr_ref(rec, ex, ey) if st.attr_count and rhw_normal else None
        ny, nx = cov.shape[:2]
        for j in range(0, ny, 2):
            for i in range(0, nx, 2):
                bits = 0
                for p in range(4):
                    dy, dx = p >> 1, p & 1
                    for s in range(4):
                        if cov[j + dy, i + dx, s]:
                            bits |= 1 << (4 * p + s)
                if not bits:
                    continue
                av = None
                if attrs is not None:
                    av = np.array([[attrs[k][j + (p >> 1), i + (p & 1)] for k in range(st.attr_count)]
                                   for p in range(4)])
                info["quads"].append(dict(tile=t, x=int(px[i]), y=int(py[j]), cov=bits, draw=rec.slot,
                                          seq=rec.seq, front=rec.front, attrs=av,
                                          bound=getattr(rec, "attr_bound", None)))

    def _attr_ref(self, rec, ex, ey):
        """Perspective-correct attributes in double precision, clamped to the vertex range."""
        n = rec.state.attr_count
        vals = np.array([[bits_f32(v.attr_bits[k]) for k in range(n)] for v in rec.verts])
        rhw = np.array([v.rhw for v in rec.verts])
        X, Y = ex.astype(np.float64), ey.astype(np.float64)
        v = rec.verts
        if rec.kind == "tri":
            a2 = float(rec.area2)
            l1 = ((X - v[0].X) * (v[2].Y - v[0].Y) - (v[2].X - v[0].X) * (Y - v[0].Y)) / a2
            l2 = ((v[1].X - v[0].X) * (Y - v[0].Y) - (X - v[0].X) * (v[1].Y - v[0].Y)) / a2
            lam = [1 - l1 - l2, l1, l2]
        elif rec.kind == "point":
            lam = [np.ones_like(X)]
        else:
            dx, dy = v[1].X - v[0].X, v[1].Y - v[0].Y
            tt = ((X - v[0].X) * dx + (Y - v[0].Y) * dy) / float(dx * dx + dy * dy)
            lam = [1 - tt, tt]
        w = sum(lam[k] * rhw[k] for k in range(len(lam)))
        out = []
        lo, hi = vals.min(axis=0), vals.max(axis=0)
        rec.attr_bound = np.maximum(1.0, np.abs(vals).max(axis=0))
        for i in range(n):
            q = sum(lam[k] * rhw[k] * vals[k, i] for k in range(len(lam)))
            out.append(np.clip(q / w, lo[i], hi[i]))
        return out

    # HIERARCHICAL DEPTH

    @staticmethod
    def block_range(rec, xb, yb):
        """pmin and pmax of the primitive's depth plane over the block sample square at (xb, yb)."""
        z0, gx, gy = rec.z_plane
        v0 = rec.verts[0]

        def z(x, y):
            return clamp((z0 * 65536 + gx * (x - v0.X) + gy * (y - v0.Y) + 32768) >> 16, 0, Z_MAX)

        lo_x, hi_x = (xb, xb + 127) if gx >= 0 else (xb + 127, xb)
        lo_y, hi_y = (yb, yb + 127) if gy >= 0 else (yb + 127, yb)
        return z(lo_x, lo_y), z(hi_x, hi_y)

    def _band_mask(self, rec, px, py):
        """Samples of an anti-aliased line's pixels whose open square passes the three strict tests of the
        block test: the span between the ends, the minor-axis span of the band, and the two sides."""
        a, b = rec.verts
        w = rec.state.line_width
        pxa = np.asarray(px, dtype=np.int64)[None, :]
        pya = np.asarray(py, dtype=np.int64)[:, None]
        if rec.x_major:
            u0, v0, u1, v1, cu, cv = a.X, a.Y, b.X, b.Y, 16 * pxa, 16 * pya
        else:
            u0, v0, u1, v1, cu, cv = a.Y, a.X, b.Y, b.X, 16 * pya, 16 * pxa
        du, dv = u1 - u0, v1 - v0
        sign = 1 if du > 0 else -1
        band = (cu < max(u0, u1)) & (cu + 16 > min(u0, u1))
        band = band & (2 * cv < 2 * max(v0, v1) + w) & (2 * (cv + 16) > 2 * min(v0, v1) - w)
        corners = [sign * (du * (cv + j - v0) - dv * (cu + i - u0)) for i in (0, 16) for j in (0, 16)]
        tmax, tmin = np.maximum.reduce(corners), np.minimum.reduce(corners)
        band = band & (2 * tmax + w * abs(du) > 0) & (w * abs(du) - 2 * tmin > 0)
        band = band & self._stipple(rec, pxa[:, :, None], pya[:, :, None])[:, :, 0]
        return np.broadcast_to(band[:, :, None], band.shape + (4,)).copy()

    def _hiz_blocks(self, info, rec, t, tx, ty, px, py, fine, state):
        """Tests and updates the blocks of one primitive in one tile. Returns the pixels of dropped blocks."""
        st = rec.state
        tested = st.depth_en and (not st.stencil_en or (st.stencil_sfail == 0 and st.stencil_zfail == 0))
        writes = st.depth_en and st.depth_write
        joins = writes and not st.late_z and not st.stencil_en and rec.kind != "smooth" \
            and st.depth_func not in (NEVER, EQUAL)
        direction = "up" if st.depth_func in (GREATER, GREATER_EQUAL) else "down"
        dropped = np.zeros(fine.shape[:2], dtype=bool)
        x0, y0 = int(px[0]), int(py[0])
        for by in range(BLOCKS):
            for bx in range(BLOCKS):
                left, top = TILE * tx + BLOCK * bx, TILE * ty + BLOCK * by
                i0, i1 = max(left - x0, 0), min(left + BLOCK - x0, len(px))
                j0, j1 = max(top - y0, 0), min(top + BLOCK - y0, len(py))
                if i0 >= i1 or j0 >= j1 or not fine[j0:j1, i0:i1].any():
                    continue
                block = state[by * BLOCKS + bx]
                pmin, pmax = self.block_range(rec, 16 * left, 16 * top)
                if tested and hiz_drops(st.depth_func, pmin, pmax, block["zlo"], block["zhi"]):
                    dropped[j0:j1, i0:i1] = True
                    info["hiz_dropped"] += 1
                    info["hiz_tiles"][t] = info["hiz_tiles"].get(t, 0) + 1
                    continue
                if not writes:
                    continue

                # widening
                if st.depth_func in RAISING:
                    block["zhi"] = max(block["zhi"], pmax)
                    if block["dir"] == "down":
                        block["dir"] = None
                if st.depth_func in LOWERING:
                    block["zlo"] = min(block["zlo"], pmin)
                    if block["dir"] == "up":
                        block["dir"] = None
                if not joins:
                    continue

                # layer
                if block["dir"] is None:
                    block["dir"], block["bound"] = direction, pmax if direction == "down" else pmin
                    block["mask"][...] = False
                elif direction == "down":
                    block["bound"] = max(block["bound"], pmax)
                else:
                    block["bound"] = min(block["bound"], pmin)
                oy, ox = y0 + j0 - top, x0 + i0 - left
                block["mask"][oy:oy + j1 - j0, ox:ox + i1 - i0] |= fine[j0:j1, i0:i1]
                if block["mask"].all():
                    if direction == "down":
                        block["zhi"] = min(block["zhi"], block["bound"])
                    else:
                        block["zlo"] = max(block["zlo"], block["bound"])
                    block["dir"] = None
        return dropped

    # RESULTS

    def compare_regions(self):
        """Byte ranges excluded from the memory compare."""
        out = [(a, b) for a, b in self.scratch if b > a]

        # the spec leaves open what a slot holds after its record's write got an error response
        latest = {}
        for entry in self.sig_records:
            latest[entry["address"]] = entry
        out += [(a, a + 64) for a, entry in latest.items() if entry["failed"]]
        return out

    def pass_result(self, number):
        """The pass end of pass number (from 1 since the model began), as completed and blocks dropped."""
        end = self.pass_ends[number - 1]
        record = end["record"]
        status = record["status"] if record is not None else end["status"]
        # HIZ_DROPPED saturates at 2^31 - 1
        return status == 0, min(end["hiz_dropped"], (1 << 31) - 1)


def hiz_tile(clear_depth):
    """Ranges and empty layers of a tile's blocks at its tile begin."""
    return [dict(zlo=clear_depth, zhi=clear_depth, dir=None, bound=0, mask=np.zeros((BLOCK, BLOCK, 4), dtype=bool))
            for _ in range(BLOCKS * BLOCKS)]


def hiz_drops(func, pmin, pmax, zlo, zhi):
    """Whether a block whose primitive range is [pmin, pmax] fails the depth test against [zlo, zhi]."""
    if func == NEVER:
        return True
    if func == LESS:
        return pmin >= zhi
    if func == LESS_EQUAL:
        return pmin > zhi
    if func == GREATER:
        return pmax <= zlo
    if func == GREATER_EQUAL:
        return pmax < zlo
    if func == EQUAL:
        return pmax < zlo or pmin > zhi
    return False


def clip_box(poly, x0, y0, x1, y1):
    def clip(pts, inside, cross):
        out = []
        for k in range(len(pts)):
            p, q = pts[k - 1], pts[k]
            if inside(q):
                if not inside(p):
                    out.append(cross(p, q))
                out.append(q)
            elif inside(p):
                out.append(cross(p, q))
        return out

    def xcut(xc):
        return lambda p, q: (xc, p[1] + (q[1] - p[1]) * (xc - p[0]) / (q[0] - p[0]))

    def ycut(yc):
        return lambda p, q: (p[0] + (q[0] - p[0]) * (yc - p[1]) / (q[1] - p[1]), yc)

    pts = [(float(a), float(b)) for a, b in poly]
    for inside, cross in ((lambda p: p[0] >= x0, xcut(x0)), (lambda p: p[0] <= x1, xcut(x1)),
                          (lambda p: p[1] >= y0, ycut(y0)), (lambda p: p[1] <= y1, ycut(y1))):
        if not pts:
            break
        pts = clip(pts, inside, cross)
    return pts


def polygon_area(pts):
    if len(pts) < 3:
        return 0.0
    return abs(sum(pts[k - 1][0] * pts[k][1] - pts[k][0] * pts[k - 1][1] for k in range(len(pts)))) / 2.0
