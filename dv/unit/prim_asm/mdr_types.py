"""Bit layouts of the mdr_pkg structs used by the setup-side unit tests."""


class Layout:
    """Packed struct given MSB first, as SystemVerilog declares it."""

    def __init__(self, fields):
        self.fields = {}
        pos = sum(width for _, width in fields)
        self.width = pos
        for name, width in fields:
            pos -= width
            self.fields[name] = (pos, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            lsb, width = self.fields[name]
            word |= (value & ((1 << width) - 1)) << lsb
        return word

    def unpack(self, word):
        return {name: (word >> lsb) & ((1 << width) - 1)
                for name, (lsb, width) in self.fields.items()}

    def get(self, word, name):
        lsb, width = self.fields[name]
        return (word >> lsb) & ((1 << width) - 1)


STATE_W = 256
VERTEX = Layout([("attr", 256), ("rhw", 32), ("edge_flag", 1), ("z", 24), ("y", 32), ("x", 32)])
DRAW = Layout([("topology", 3), ("index_type", 2), ("restart_en", 1), ("restart_index", 32),
               ("vertex_base", 32), ("vertex_stride", 12), ("index_base", 32), ("first", 32),
               ("count", 32), ("draw_idx", 8), ("state", STATE_W), ("eop", 1)])
PRIM = Layout([("kind", 2), ("v", 3 * VERTEX.width), ("strip_cont", 1), ("draw_idx", 8),
               ("state", STATE_W), ("eop", 1)])
HDR = Layout([("aux", 40), ("rsvd", 1), ("persp_ref", 2), ("ymax", 12), ("ymin", 12), ("xmax", 12), ("xmin", 12),
              ("seq", 16), ("draw_idx", 8), ("len", 4), ("nplanes", 4), ("color_flat", 1),
              ("ranges", 1), ("front", 1), ("kind", 2)])
LINE_GEOM = Layout([("color", 32), ("rsvd", 2), ("x_major", 1), ("point", 1), ("half_width", 12),
                    ("y1", 20), ("x1", 20), ("y0", 20), ("x0", 20)])
Z_PLANE = Layout([("rsvd", 24), ("gy", 40), ("gx", 40), ("z0", 24)])
EDGE = Layout([("c", 48), ("b", 22), ("a", 22), ("incl_zero", 1)])
SETUP_REC = Layout([("beat", 14 * 128), ("edges", 4 * EDGE.width), ("edge_en", 4),
                    ("conservative", 1), ("present", 1), ("prim_last", 1), ("eop", 1)])

# Draw state word 0 and 1 fields: (word, lsb, width)
STATE_FIELDS = {
    "fill": (0, 0, 2), "cull": (0, 2, 2), "front_cw": (0, 4, 1), "msaa4": (0, 5, 1),
    "shade_ext": (0, 6, 1), "centroid": (0, 7, 1), "late_z": (0, 8, 1), "line_mode": (0, 9, 2),
    "attr_count": (0, 11, 4), "stipple_en": (0, 15, 1), "stipple_pattern": (0, 16, 16),
    "line_width": (1, 0, 16), "point_size": (1, 16, 16), "stipple_factor": (2, 0, 8),
}


def pack_state(**values):
    words = [0] * 8
    for name, value in values.items():
        word, lsb, width = STATE_FIELDS[name]
        words[word] |= (value & ((1 << width) - 1)) << lsb
    return sum(w << (32 * i) for i, w in enumerate(words))


def state_field(state, name):
    word, lsb, width = STATE_FIELDS[name]
    return (state >> (32 * word + lsb)) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_vertex(x, y, z, edge_flag, rhw, attrs):
    attr = sum((a & 0xFFFFFFFF) << (32 * i) for i, a in enumerate(attrs))
    return VERTEX.pack(attr=attr, rhw=rhw, edge_flag=edge_flag, z=z, y=y, x=x)
