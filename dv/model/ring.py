import random
import struct
import zlib
from dataclasses import dataclass, field

import numpy as np

# COMMAND CODES
OP_NOP, OP_SET_STATE, OP_BEGIN_PASS, OP_DRAW, OP_END_PASS, OP_FENCE, OP_SIGNATURE = range(7)
CMD_BEATS = {OP_NOP: 1, OP_SET_STATE: 3, OP_BEGIN_PASS: 7, OP_DRAW: 3, OP_END_PASS: 1, OP_FENCE: 1,
             OP_SIGNATURE: 7}

TOPO_POINTS, TOPO_LINES, TOPO_LINE_STRIP, TOPO_TRIS, TOPO_TRI_STRIP, TOPO_TRI_FAN = range(6)
IDX_NONE, IDX_16, IDX_32 = range(3)

# MEMORY MAP
MEM_SIZE = 0x400000
FENCE_BASE = 0x000100
RING_BASE = 0x010000
RING_SIZE = 0x010000
VERTEX_BASE = 0x040000
INDEX_BASE = 0x0A0000
BIN_BASE = 0x100000
POOL_BASE = 0x110000
POOL_END = 0x280000
TARGET_BASE = 0x300000

# BEGIN_PASS WORD 9
PASS_COLOR_LOAD, PASS_STORE, PASS_HIZ = 0x1, 0x2, 0x4


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


@dataclass
class DrawState:
    fill: int = 0
    cull: int = 0
    front_cw: int = 0
    msaa4: int = 0
    shade_ext: int = 0
    centroid: int = 0
    late_z: int = 0
    line_mode: int = 0
    attr_count: int = 4
    stipple_en: int = 0
    stipple_pattern: int = 0xFFFF
    line_width: int = 16
    point_size: int = 16
    stipple_factor: int = 0
    clip_en: int = 0
    clip_excl: int = 0
    sample_pos: tuple = ((8, 8), (8, 8), (8, 8), (8, 8))
    depth_en: int = 0
    depth_func: int = 7
    depth_write: int = 0
    stencil_en: int = 0
    stencil_func: int = 7
    stencil_sfail: int = 0
    stencil_zfail: int = 0
    stencil_zpass: int = 0
    stencil_ref: int = 0
    stencil_read_mask: int = 0xFF
    stencil_write_mask: int = 0xFF
    color_mask: int = 0xF
    logic_en: int = 0
    logic_op: int = 12
    blend_en: int = 0
    blend_src_rgb: int = 1
    blend_dst_rgb: int = 0
    blend_src_a: int = 1
    blend_dst_a: int = 0
    blend_eq_rgb: int = 0
    blend_eq_a: int = 0
    blend_const: int = 0

    def words(self):
        w = [0] * 8
        w[0] = (self.fill | self.cull << 2 | self.front_cw << 4 | self.msaa4 << 5 | self.shade_ext << 6
                | self.centroid << 7 | self.late_z << 8 | self.line_mode << 9 | self.attr_count << 11
                | self.stipple_en << 15 | self.stipple_pattern << 16)
        w[1] = self.line_width | self.point_size << 16
        w[2] = self.stipple_factor | self.clip_en << 8 | self.clip_excl << 16
        w[3] = sum((sx | sy << 4) << (8 * s) for s, (sx, sy) in enumerate(self.sample_pos))
        w[4] = (self.depth_en | self.depth_func << 1 | self.depth_write << 4 | self.stencil_en << 5
                | self.stencil_func << 6 | self.stencil_sfail << 9 | self.stencil_zfail << 12
                | self.stencil_zpass << 15 | self.stencil_ref << 18)
        w[5] = (self.stencil_read_mask | self.stencil_write_mask << 8 | self.color_mask << 16
                | self.logic_en << 20 | self.logic_op << 21)
        w[6] = (self.blend_en | self.blend_src_rgb << 1 | self.blend_dst_rgb << 5 | self.blend_src_a << 9
                | self.blend_dst_a << 13 | self.blend_eq_rgb << 17 | self.blend_eq_a << 20)
        w[7] = self.blend_const
        return [x & 0xFFFFFFFF for x in w]

    @classmethod
    def from_words(cls, w):
        s = cls()
        s.fill, s.cull = w[0] & 3, w[0] >> 2 & 3
        s.front_cw, s.msaa4, s.shade_ext = w[0] >> 4 & 1, w[0] >> 5 & 1, w[0] >> 6 & 1
        s.centroid, s.late_z, s.line_mode = w[0] >> 7 & 1, w[0] >> 8 & 1, w[0] >> 9 & 3
        s.attr_count, s.stipple_en, s.stipple_pattern = w[0] >> 11 & 15, w[0] >> 15 & 1, w[0] >> 16
        s.line_width, s.point_size = w[1] & 0xFFFF, w[1] >> 16
        s.stipple_factor, s.clip_en, s.clip_excl = w[2] & 0xFF, w[2] >> 8 & 0xFF, w[2] >> 16 & 0xFF
        s.sample_pos = tuple((w[3] >> (8 * k) & 15, w[3] >> (8 * k + 4) & 15) for k in range(4))
        s.depth_en, s.depth_func, s.depth_write = w[4] & 1, w[4] >> 1 & 7, w[4] >> 4 & 1
        s.stencil_en, s.stencil_func = w[4] >> 5 & 1, w[4] >> 6 & 7
        s.stencil_sfail, s.stencil_zfail, s.stencil_zpass = w[4] >> 9 & 7, w[4] >> 12 & 7, w[4] >> 15 & 7
        s.stencil_ref = w[4] >> 18 & 0xFF
        s.stencil_read_mask, s.stencil_write_mask = w[5] & 0xFF, w[5] >> 8 & 0xFF
        s.color_mask, s.logic_en, s.logic_op = w[5] >> 16 & 15, w[5] >> 20 & 1, w[5] >> 21 & 15
        s.blend_en, s.blend_src_rgb, s.blend_dst_rgb = w[6] & 1, w[6] >> 1 & 15, w[6] >> 5 & 15
        s.blend_src_a, s.blend_dst_a = w[6] >> 9 & 15, w[6] >> 13 & 15
        s.blend_eq_rgb, s.blend_eq_a = w[6] >> 17 & 7, w[6] >> 20 & 7
        s.blend_const = w[7]
        return s


@dataclass
class PassLayout:
    width: int = 64
    height: int = 64
    target_base: int = TARGET_BASE
    stride: int = 0
    bin_base: int = BIN_BASE
    pool_base: int = POOL_BASE
    pool_end: int = POOL_END
    clear_color: int = 0
    clear_depth: int = 0xFFFFFF
    clear_stencil: int = 0
    color_load: int = 0
    store: int = 1
    clip: list = field(default_factory=lambda: [(0, 0, 0, 0)] * 8)
    hiz: object = None        # hierarchical depth, None to let the scene draw it

    def __post_init__(self):
        if not self.stride:
            self.stride = (self.width * 4 + 63) // 64 * 64

    def words(self):
        flags = self.color_load | self.store << 1 | (PASS_HIZ if self.hiz else 0)
        w = [self.target_base, self.stride & 0xFFFF, self.width | self.height << 16, self.bin_base,
             self.pool_base, self.pool_end, self.clear_color, self.clear_depth | self.clear_stencil << 24, flags]
        for x0, y0, x1, y1 in self.clip:
            w += [x0 | y0 << 16, x1 | y1 << 16]
        return [x & 0xFFFFFFFF for x in w]

    @classmethod
    def from_words(cls, w):
        p = cls.__new__(cls)
        p.target_base, p.stride = w[0], w[1] & 0xFFFF
        p.width, p.height = w[2] & 0x1FFF, w[2] >> 16 & 0x1FFF
        p.bin_base, p.pool_base, p.pool_end = w[3], w[4], w[5]
        p.clear_color, p.clear_depth, p.clear_stencil = w[6], w[7] & 0xFFFFFF, w[7] >> 24
        p.color_load, p.store, p.hiz = w[8] & 1, w[8] >> 1 & 1, w[8] >> 2 & 1
        p.clip = [(w[9 + 2 * r] & 0x1FFF, w[9 + 2 * r] >> 16 & 0x1FFF,
                   w[10 + 2 * r] & 0x1FFF, w[10 + 2 * r] >> 16 & 0x1FFF) for r in range(8)]
        return p


@dataclass
class SigConfig:
    base: int = 0
    slots: int = 0
    enable: int = 0
    compare: int = 0
    rects: list = field(default_factory=lambda: [(0, 0, 0, 0)] * 8)
    expected: list = field(default_factory=lambda: [0] * 8)

    def __post_init__(self):
        self.rects = list(self.rects) + [(0, 0, 0, 0)] * (8 - len(self.rects))
        self.expected = list(self.expected) + [0] * (8 - len(self.expected))

    def words(self):
        w = [self.base, (self.slots & 0x1FF) | (self.enable & 0xFF) << 16 | (self.compare & 0xFF) << 24]
        for x0, y0, x1, y1 in self.rects:
            w += [(x0 & 0x1FFF) | (y0 & 0x1FFF) << 16, (x1 & 0x1FFF) | (y1 & 0x1FFF) << 16]
        w += list(self.expected) + [0]
        return [x & 0xFFFFFFFF for x in w]

    @classmethod
    def from_words(cls, w):
        rects = [(w[2 + 2 * r] & 0x1FFF, w[2 + 2 * r] >> 16 & 0x1FFF, w[3 + 2 * r] & 0x1FFF,
                  w[3 + 2 * r] >> 16 & 0x1FFF) for r in range(8)]
        return cls(w[0], w[1] & 0x1FF, w[1] >> 16 & 0xFF, w[1] >> 24 & 0xFF, rects, list(w[18:26]))

    def error(self):
        """Whether the command is a command error wherever it stands."""
        return bool(self.base & 63) or not (1 <= self.slots <= 256) or self.slots & (self.slots - 1) != 0


@dataclass
class Vtx:
    x: float            # pixels
    y: float
    z: int = 0          # 24-bit unorm
    rhw: float = 1.0
    attrs: tuple = (1.0, 1.0, 1.0, 1.0)
    edge: int = 1
    raw_xy: tuple = None  # exact 1/256 pixel integers, overrides x and y

    def words(self, attr_count):
        if self.raw_xy is not None:
            xi, yi = self.raw_xy
        else:
            xi, yi = int(round(self.x * 256)), int(round(self.y * 256))
        w = [xi & 0xFFFFFFFF, yi & 0xFFFFFFFF, (self.z & 0xFFFFFF) | self.edge << 31, f32_bits(self.rhw)]
        attrs = list(self.attrs) + [0.0] * max(0, attr_count - len(self.attrs))
        w += [int(a) if isinstance(a, np.uint32) else f32_bits(float(a)) for a in attrs[:attr_count]]
        return w


class Scene:
    """Builds a command ring and the memory it refers to.

    A pass whose hierarchical-depth flag is left open (None in begin_pass, in its layout and in the scene)
    gets it drawn when the ring is formed, from a generator of its own seeded with a CRC of the commands and
    memory, so the scene's other random streams do not move and every run draws the same flags.
    """

    def __init__(self, mem_size=MEM_SIZE, ring_base=RING_BASE, ring_size=RING_SIZE, hiz=None):
        self.mem = bytearray(mem_size)
        self.hiz = hiz
        self.pass_hiz = []         # flag of each begin_pass, None until drawn
        self.hiz_open = []         # (index in pass_hiz, command words) still to draw
        self.ring_base, self.ring_size = ring_base, ring_size
        self.cmds = []
        self.vertex_ptr = VERTEX_BASE
        self.index_ptr = INDEX_BASE
        self.fence_ptr = FENCE_BASE
        self.state = DrawState()
        self.passes = []
        self.fences = []
        self.signatures = []

    def _cmd(self, op, words, beats=None):
        beats = beats or CMD_BEATS[op]
        w = [op | beats << 8] + list(words)
        w += [0] * (4 * beats - len(w))
        self.cmds.append(w)

    def nop(self):
        self._cmd(OP_NOP, [])

    def raw(self, words):
        self.cmds.append(list(words))

    def set_state(self, state):
        self.state = state
        self._cmd(OP_SET_STATE, state.words())

    def begin_pass(self, layout, hiz=None):
        """Adds BEGIN_PASS. hiz forces the flag, else the layout's or the scene's, else it is drawn."""
        self.passes.append(layout)
        words = layout.words()
        flag = next((f for f in (hiz, layout.hiz, self.hiz) if f is not None), None)
        if flag is not None:
            words[8] = words[8] & ~PASS_HIZ | (PASS_HIZ if flag else 0)
        else:
            words[8] &= ~PASS_HIZ
        self._cmd(OP_BEGIN_PASS, words)
        self.pass_hiz.append(None if flag is None else bool(flag))
        if flag is None:
            self.hiz_open.append((len(self.pass_hiz) - 1, self.cmds[-1]))

    def draw_hiz(self):
        """Draws the flags still open, seeded from the scene's content."""
        if not self.hiz_open:
            return
        ring = b"".join(struct.pack("<%dI" % len(w), *w) for w in self.cmds)
        rng = random.Random(zlib.crc32(ring) << 32 | zlib.crc32(self.mem))
        for index, words in self.hiz_open:
            flag = rng.random() < 0.5
            words[9] = words[9] & ~PASS_HIZ | (PASS_HIZ if flag else 0)
            self.pass_hiz[index] = flag
        self.hiz_open = []

    def end_pass(self):
        self._cmd(OP_END_PASS, [])

    def fence(self, value):
        addr = self.fence_ptr
        self.fence_ptr += 16
        self.fences.append((addr, value))
        self._cmd(OP_FENCE, [addr, value])
        return addr

    def signature(self, base, slots, enable, compare=0, rects=(), expected=()):
        config = SigConfig(base, slots, enable, compare, rects, expected)
        self.signatures.append(config)
        self._cmd(OP_SIGNATURE, config.words())
        return config

    def write_words(self, addr, words):
        for k, v in enumerate(words):
            struct.pack_into("<I", self.mem, addr + 4 * k, v & 0xFFFFFFFF)

    def vertices(self, verts, attr_count=None, stride=None):
        attr_count = self.state.attr_count if attr_count is None else attr_count
        stride = stride or 4 * (4 + attr_count)
        base = self.vertex_ptr
        for n, v in enumerate(verts):
            self.write_words(base + n * stride, v.words(attr_count))
        self.vertex_ptr = (base + len(verts) * stride + 15) // 16 * 16
        return base, stride

    def indices(self, idx, size=2):
        base = self.index_ptr
        fmt = "<H" if size == 2 else "<I"
        for n, i in enumerate(idx):
            struct.pack_into(fmt, self.mem, base + size * n, i)
        self.index_ptr = (base + size * len(idx) + 15) // 16 * 16
        return base

    def draw(self, topology, verts, indices=None, index_size=2, restart=None, first=0, count=None,
             stride=None):
        vbase, vstride = self.vertices(verts, stride=stride)
        itype, ibase, rst_en, rst_idx = IDX_NONE, 0, 0, 0
        if indices is not None:
            itype = IDX_16 if index_size == 2 else IDX_32
            ibase = self.indices(indices, index_size)
            n = len(indices)
        else:
            n = len(verts)
        if restart is not None:
            rst_en, rst_idx = 1, restart
        count = n - first if count is None else count
        self._cmd(OP_DRAW, [topology | itype << 4 | rst_en << 8, vbase, vstride, ibase, first, count, rst_idx])

    def ring_bytes(self):
        self.draw_hiz()
        out = bytearray()
        for w in self.cmds:
            out += struct.pack("<%dI" % len(w), *w)
        return out

    def finish(self):
        """Places the ring in memory and returns the write pointer."""
        data = self.ring_bytes()
        assert len(data) < self.ring_size
        self.mem[self.ring_base:self.ring_base + len(data)] = data
        return len(data)

    def regs(self):
        return dict(ring_base=self.ring_base, ring_size=self.ring_size, rptr=0, wptr=len(self.ring_bytes()))


def target_image(mem, layout):
    """Returns the render target as an (h, w) uint32 array."""
    rows = []
    for y in range(layout.height):
        a = layout.target_base + y * layout.stride
        rows.append(np.frombuffer(bytes(mem[a:a + 4 * layout.width]), dtype="<u4"))
    return np.array(rows, dtype=np.uint32)
