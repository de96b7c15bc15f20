TOK_TILE_BEGIN = 0
TOK_DRAW = 1
TOK_PRIM = 2
TOK_QUAD = 3
TOK_TILE_END = 4


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


class Layout:
    """Packed struct given MSB first, as in the package."""

    def __init__(self, *fields):
        self.fields = {}
        lsb = sum(w for _, w in fields)
        self.width = lsb
        for name, width in fields:
            lsb -= width
            self.fields[name] = (lsb, width)

    def pack(self, **values):
        out = 0
        for name, v in values.items():
            lsb, width = self.fields[name]
            out |= put(v, lsb, width)
        return out

    def unpack(self, value):
        return {n: field(value, lsb, w) for n, (lsb, w) in self.fields.items()}

    def get(self, value, name):
        lsb, width = self.fields[name]
        return field(value, lsb, width)


TILE = Layout(("index", 14), ("tx", 7), ("ty", 7), ("half", 1), ("last", 1))
QUAD = Layout(("smooth", 32), ("cov", 16), ("qx", 4), ("qy", 4))
PRIM_INFO = Layout(("rec_kind", 2), ("front", 1), ("draw_idx", 8), ("seq", 16))


# DRAW STATE, by word and bit as in SET_STATE
DRAW_FIELDS = {
    "fill": (0, 0, 2), "cull": (0, 2, 2), "front_cw": (0, 4, 1), "msaa4": (0, 5, 1),
    "shade_ext": (0, 6, 1), "centroid": (0, 7, 1), "late_z": (0, 8, 1),
    "line_mode": (0, 9, 2), "attr_count": (0, 11, 4),
    "sample_pos": (3, 0, 32),
    "depth_en": (4, 0, 1), "depth_func": (4, 1, 3), "depth_write": (4, 4, 1),
    "stencil_en": (4, 5, 1), "stencil_func": (4, 6, 3), "stencil_sfail": (4, 9, 3),
    "stencil_zfail": (4, 12, 3), "stencil_zpass": (4, 15, 3), "stencil_ref": (4, 18, 8),
    "stencil_read_mask": (5, 0, 8), "stencil_write_mask": (5, 8, 8),
    "color_mask": (5, 16, 4), "logic_en": (5, 20, 1), "logic_op": (5, 21, 4),
    "blend_en": (6, 0, 1), "blend_src_rgb": (6, 1, 4), "blend_dst_rgb": (6, 5, 4),
    "blend_src_a": (6, 9, 4), "blend_dst_a": (6, 13, 4), "blend_eq_rgb": (6, 17, 3),
    "blend_eq_a": (6, 20, 3), "blend_const": (7, 0, 32),
}

DRAW_DEFAULT = {"msaa4": 1, "sample_pos": 0xE6_A2_6E_2A, "color_mask": 0xF,
                "stencil_read_mask": 0xFF, "stencil_write_mask": 0xFF}


def pack_draw(**kw):
    d = dict(DRAW_DEFAULT)
    d.update(kw)
    out = 0
    for name, v in d.items():
        word, lsb, width = DRAW_FIELDS[name]
        out |= put(v, 32 * word + lsb, width)
    return out


def draw_get(draw, name):
    word, lsb, width = DRAW_FIELDS[name]
    return field(draw, 32 * word + lsb, width)


def pack_hdr(kind=0, front=1, color_flat=0, nplanes=0, length=3, draw_idx=0, seq=0,
             box=(0, 0, 0, 0), aux=0, ranges=0, persp_ref=0):
    xmin, xmax, ymin, ymax = box
    return (put(kind, 0, 2) | put(front, 2, 1) | put(ranges, 3, 1) | put(color_flat, 4, 1)
            | put(nplanes, 5, 4) | put(length, 9, 4) | put(draw_idx, 13, 8) | put(seq, 21, 16)
            | put(xmin, 37, 12) | put(xmax, 49, 12) | put(ymin, 61, 12) | put(ymax, 73, 12)
            | put(persp_ref, 85, 2) | put(aux, 88, 40))


def pack_tile(tx, ty, half, last=0):
    return TILE.pack(index=ty * 128 + tx, tx=tx, ty=ty, half=half, last=last)


def words(value, n, width):
    return [field(value, i * width, width) for i in range(n)]


def join(values, width):
    out = 0
    for i, v in enumerate(values):
        out |= put(v, i * width, width)
    return out
