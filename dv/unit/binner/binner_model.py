PAGE = 4096
ENTRIES_PER_BLOCK = 15
MAX_BEATS = 14
SEQ_LSB = 21

EDGE_BITS = 93
REC_BEATS_LSB = 4 * EDGE_BITS + 8


def mask(bits):
    return (1 << bits) - 1


class Record:
    """One setup record as setup sends it, with its tile-test edges."""

    def __init__(self, beats, edges, edge_en, bbox):
        self.beats = beats          # MAX_BEATS ints, beat 0 is the header
        self.edges = edges          # four (a, b, c)
        self.edge_en = edge_en
        self.bbox = bbox            # xmin, xmax, ymin, ymax in pixels
        self.length = (beats[0] >> 9) & 0xF

    def pack(self, present=1, eop=0):
        value = 0
        for k, beat in enumerate(self.beats):
            value |= (beat & mask(128)) << (REC_BEATS_LSB + 128 * k)
        for e, (a, b, c) in enumerate(self.edges):
            bits = ((c & mask(48)) << 45) | ((b & mask(22)) << 23) | ((a & mask(22)) << 1)
            value |= bits << (8 + EDGE_BITS * e)
        value |= (self.edge_en & 0xF) << 4
        value |= present << 2
        value |= eop
        return value

    def written_beats(self, seq):
        """Beats as they must appear in memory."""
        head = self.beats[0] & ~(0xFFFF << SEQ_LSB)
        head |= (seq & 0xFFFF) << SEQ_LSB
        return [head] + self.beats[1:self.length]


def eop_token():
    return (1 << 0)


def drop_token():
    return 0


def make_header(rng, length, bbox):
    xmin, xmax, ymin, ymax = bbox
    head = rng.getrandbits(128)
    head &= ~(0xF << 9)
    head |= length << 9
    for lsb, value in ((37, xmin), (49, xmax), (61, ymin), (73, ymax)):
        head &= ~(0xFFF << lsb)
        head |= value << lsb
    return head


def pixel_box(xs, ys, width, height):
    xmin = max(min(xs) >> 4, 0)
    xmax = min(max(xs) >> 4, width - 1)
    ymin = max(min(ys) >> 4, 0)
    ymax = min(max(ys) >> 4, height - 1)
    if xmin > xmax or ymin > ymax:
        return None
    return xmin, xmax, ymin, ymax


def triangle_edges(verts):
    """Edge functions of a triangle with positive area, as setup forms them."""
    (x0, y0), (x1, y1), (x2, y2) = verts
    area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    if area2 < 0:
        verts = [verts[0], verts[2], verts[1]]
    edges = []
    for i in range(3):
        xa, ya = verts[i]
        xb, yb = verts[(i + 1) % 3]
        a = ya - yb
        b = xb - xa
        edges.append((a, b, -a * xa - b * ya))
    return edges, area2


def line_edges(p0, p1, half):
    """Two sides and two caps of a line, axes exchanged for a y-major line."""
    (x0, y0), (x1, y1) = p0, p1
    dx, dy = x1 - x0, y1 - y0
    x_major = abs(dx) >= abs(dy)
    if not x_major:
        x0, y0, x1, y1 = y0, x0, y1, x1
        dx, dy = dy, dx
    s = 1 if dx > 0 else -1
    # side: s*(dx*(Y-y0) - dy*(X-x0)) + H*|dx|, in the major/minor frame
    side_a, side_b = -s * dy, s * dx
    side_c = s * (dy * x0 - dx * y0)
    frame = [
        (side_a, side_b, side_c + half * abs(dx)),
        (-side_a, -side_b, -side_c + half * abs(dx)),
        (s, 0, -s * x0),
        (-s, 0, s * x1),
    ]
    if x_major:
        return frame
    return [(b, a, c) for (a, b, c) in frame]


def random_primitive(rng, width, height, max_size=None, length=None):
    """A random triangle, line or point record with its bounding box, or None if culled."""
    span_x = 16 * width
    span_y = 16 * height
    size = max_size if max_size is not None else rng.choice([64, 256, 1024, 4 * span_x])
    cx = rng.randrange(-256, span_x + 256)
    cy = rng.randrange(-256, span_y + 256)
    kind = rng.choice(["tri", "tri", "tri", "line", "point"])
    if kind == "tri":
        verts = [(cx + rng.randrange(-size, size + 1), cy + rng.randrange(-size, size + 1))
                 for _ in range(3)]
        edges, area2 = triangle_edges(verts)
        if area2 == 0:
            return None
        edge_en = 0x7
        edges.append((0, 0, 0))
        xs = [v[0] for v in verts]
        ys = [v[1] for v in verts]
    elif kind == "line":
        p0 = (cx, cy)
        p1 = (cx + rng.randrange(-size, size + 1), cy + rng.randrange(-size, size + 1))
        if p0 == p1:
            return None
        half = rng.choice([8, 16, 40])
        edges = line_edges(p0, p1, half)
        edge_en = 0xF
        xs = [p0[0] - half, p0[0] + half, p1[0] - half, p1[0] + half]
        ys = [p0[1] - half, p0[1] + half, p1[1] - half, p1[1] + half]
    else:
        half = rng.choice([8, 32, 100])
        edges = [(0, 0, 0)] * 4
        edge_en = 0
        xs = [cx - half, cx + half - 1]
        ys = [cy - half, cy + half - 1]
    bbox = pixel_box(xs, ys, width, height)
    if bbox is None:
        return None
    if length is None:
        length = rng.randint(3, MAX_BEATS)
    beats = [make_header(rng, length, bbox)] + [rng.getrandbits(128) for _ in range(MAX_BEATS - 1)]
    return Record(beats, edges, edge_en, bbox)


def box_record(rng, bbox, length=3):
    """A record decided by its box alone."""
    beats = [make_header(rng, length, bbox)] + [rng.getrandbits(128) for _ in range(MAX_BEATS - 1)]
    return Record(beats, [(0, 0, 0)] * 4, 0, bbox)


def binned_tiles(rec, tiles_x):
    """Tiles in row-major order that the record is appended to."""
    xmin, xmax, ymin, ymax = rec.bbox
    tiles = []
    for ty in range(ymin >> 5, (ymax >> 5) + 1):
        for tx in range(xmin >> 5, (xmax >> 5) + 1):
            taken = True
            for e in range(4):
                if not (rec.edge_en >> e) & 1:
                    continue
                a, b, c = rec.edges[e]
                x = 512 * tx + (512 if a > 0 else 0)
                y = 512 * ty + (512 if b > 0 else 0)
                if a * x + b * y + c < 0:
                    taken = False
            if taken:
                tiles.append(ty * tiles_x + tx)
    return tiles


class Expect:
    """Expected bin lists of one pass."""

    def __init__(self, width, height):
        self.tiles_x = (width + 31) >> 5
        self.tiles_y = (height + 31) >> 5
        self.records = []
        self.lists = {t: [] for t in range(self.tiles_x * self.tiles_y)}

    def add(self, rec):
        index = len(self.records)
        self.records.append(rec)
        for t in binned_tiles(rec, self.tiles_x):
            self.lists[t].append(index)
        return index
