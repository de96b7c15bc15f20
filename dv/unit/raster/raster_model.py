"""Reference coverage of the rasterizer, written from the specification."""

import numpy as np

TILE_PIX = 32
REC_TRI = 0
REC_QUAD = 1
REC_SMOOTH = 2


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# RECORD PACKING

def pack_hdr(kind, box, draw_idx=0, seq=0, aux=0, front=1):
    xmin, xmax, ymin, ymax = box
    return (put(kind, 0, 2) | put(front, 2, 1) | put(draw_idx, 13, 8) | put(seq, 21, 16)
            | put(xmin, 37, 12) | put(xmax, 49, 12) | put(ymin, 61, 12) | put(ymax, 73, 12)
            | put(aux, 88, 40))


def pack_tri(verts):
    geom = 0
    for k, (x, y) in enumerate(verts):
        geom |= put(x, 40 * k, 20) | put(y, 40 * k + 20, 20)
    return geom


def pack_line(p0, p1, half, point, x_major):
    return (put(p0[0], 0, 20) | put(p0[1], 20, 20) | put(p1[0], 40, 20) | put(p1[1], 60, 20)
            | put(half, 80, 12) | put(point, 92, 1) | put(x_major, 93, 1))


def pack_draw(fill=0, msaa4=1, line_mode=0, stipple_en=0, pattern=0, line_width=16,
              point_size=16, factor=0, clip_en=0, clip_excl=0, sample_pos=(0x88, 0x88, 0x88, 0x88)):
    word0 = (fill | msaa4 << 5 | line_mode << 9 | stipple_en << 15 | pattern << 16)
    word1 = line_width | point_size << 16
    word2 = factor | clip_en << 8 | clip_excl << 16
    word3 = sum(p << (8 * s) for s, p in enumerate(sample_pos))
    return word0 | word1 << 32 | word2 << 64 | word3 << 96


def draw_fields(draw):
    word0 = field(draw, 0, 32)
    word1 = field(draw, 32, 32)
    word2 = field(draw, 64, 32)
    word3 = field(draw, 96, 32)
    return {
        'fill': word0 & 3,
        'msaa4': (word0 >> 5) & 1,
        'line_mode': (word0 >> 9) & 3,
        'stipple_en': (word0 >> 15) & 1,
        'pattern': word0 >> 16,
        'line_width': word1 & 0xffff,
        'point_size': word1 >> 16,
        'factor': word2 & 0xff,
        'clip_en': (word2 >> 8) & 0xff,
        'clip_excl': (word2 >> 16) & 0xff,
        'sample_pos': [((word3 >> (8 * s)) & 15, (word3 >> (8 * s + 4)) & 15) for s in range(4)],
    }


# SETUP AS THE SPEC DEFINES IT

def tri_record(verts, width, height, conservative=False):
    """Snapped vertices with positive area2, header box clipped to the target."""
    (x0, y0), (x1, y1), (x2, y2) = verts
    area2 = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    if area2 == 0:
        return None
    if area2 < 0:
        verts = [verts[0], verts[2], verts[1]]
    xs = [v[0] for v in verts]
    ys = [v[1] for v in verts]
    if conservative:
        xmin = ((min(xs) + 15) >> 4) - 1
        ymin = ((min(ys) + 15) >> 4) - 1
    else:
        xmin = min(xs) >> 4
        ymin = min(ys) >> 4
    box = clip_box(xmin, max(xs) >> 4, ymin, max(ys) >> 4, width, height)
    return verts, box


def clip_box(xmin, xmax, ymin, ymax, width, height):
    xmin = max(xmin, 0)
    ymin = max(ymin, 0)
    xmax = min(xmax, width - 1)
    ymax = min(ymax, height - 1)
    if xmin > xmax or ymin > ymax:
        return None
    return xmin, xmax, ymin, ymax


def line_record(p0, p1, half, width, height):
    dx = p1[0] - p0[0]
    dy = p1[1] - p0[1]
    x_major = int(abs(dx) >= abs(dy))
    if x_major:
        xs = [p0[0], p1[0]]
        ys = [p0[1] - half, p0[1] + half, p1[1] - half, p1[1] + half]
    else:
        xs = [p0[0] - half, p0[0] + half, p1[0] - half, p1[0] + half]
        ys = [p0[1], p1[1]]
    box = clip_box(min(xs) >> 4, max(xs) >> 4, min(ys) >> 4, max(ys) >> 4, width, height)
    return x_major, box


def point_record(p0, half, width, height):
    return clip_box((p0[0] - half) >> 4, (p0[0] + half) >> 4,
                    (p0[1] - half) >> 4, (p0[1] + half) >> 4, width, height)


# COVERAGE

def sample_grid(tx, ty):
    """Pixel coordinates of the tile, [y, x]."""
    py, px = np.mgrid[0:TILE_PIX, 0:TILE_PIX]
    return px + TILE_PIX * tx, py + TILE_PIX * ty


def tri_cover(verts, X, Y):
    inside = np.ones(X.shape, dtype=bool)
    for a, b in ((0, 1), (1, 2), (2, 0)):
        xa, ya = verts[a]
        xb, yb = verts[b]
        A = ya - yb
        B = xb - xa
        E = A * (X - xa) + B * (Y - ya)
        top_left = A > 0 or (A == 0 and B > 0)
        inside &= (E > 0) | ((E == 0) & top_left)
    return inside


def tri_conservative(verts, px, py):
    inside = np.ones(px.shape, dtype=bool)
    for a, b in ((0, 1), (1, 2), (2, 0)):
        xa, ya = verts[a]
        xb, yb = verts[b]
        A = ya - yb
        B = xb - xa
        cx = 16 * px + (16 if A > 0 else 0)
        cy = 16 * py + (16 if B > 0 else 0)
        inside &= (A * (cx - xa) + B * (cy - ya)) >= 0
    return inside


def line_cover(p0, p1, half, x_major, X, Y):
    x0, y0 = p0
    x1, y1 = p1
    dx = x1 - x0
    dy = y1 - y0
    if x_major:
        sgn = 1 if dx >= 0 else -1
        e = sgn * (dx * (Y - y0) - dy * (X - x0))
        band = (-half * abs(dx) <= e) & (e < half * abs(dx))
        caps = ((x0 <= X) & (X < x1)) if dx > 0 else ((x1 < X) & (X <= x0))
    else:
        sgn = 1 if dy >= 0 else -1
        e = sgn * (dy * (X - x0) - dx * (Y - y0))
        band = (-half * abs(dy) <= e) & (e < half * abs(dy))
        caps = ((y0 <= Y) & (Y < y1)) if dy > 0 else ((y1 < Y) & (Y <= y0))
    return band & caps


def smooth_band(prim, width):
    """Corners of the ideal band of an anti-aliased line, width along the minor axis."""
    (x0, y0), (x1, y1) = prim['p0'], prim['p1']
    w2 = width / 2.0
    if prim['x_major']:
        return [(x0, y0 - w2), (x1, y1 - w2), (x1, y1 + w2), (x0, y0 + w2)]
    return [(x0 - w2, y0), (x1 - w2, y1), (x1 + w2, y1), (x0 + w2, y0)]


def clip_polygon(poly, x0, y0, x1, y1):
    """Sutherland-Hodgman clip of a polygon to a rectangle."""
    def clip(points, inside, cross):
        out = []
        for i in range(len(points)):
            a = points[i - 1]
            b = points[i]
            if inside(b):
                if not inside(a):
                    out.append(cross(a, b))
                out.append(b)
            elif inside(a):
                out.append(cross(a, b))
        return out

    def at_x(xc):
        return lambda a, b: (xc, a[1] + (b[1] - a[1]) * (xc - a[0]) / (b[0] - a[0]))

    def at_y(yc):
        return lambda a, b: (a[0] + (b[0] - a[0]) * (yc - a[1]) / (b[1] - a[1]), yc)

    points = poly
    for inside, cross in ((lambda q: q[0] >= x0, at_x(x0)), (lambda q: q[0] <= x1, at_x(x1)),
                          (lambda q: q[1] >= y0, at_y(y0)), (lambda q: q[1] <= y1, at_y(y1))):
        points = clip(points, inside, cross)
        if not points:
            return []
    return points


def polygon_area(points):
    total = 0.0
    for i in range(len(points)):
        total += points[i - 1][0] * points[i][1] - points[i][0] * points[i - 1][1]
    return abs(total) / 2.0


def smooth_area(prim, width, px, py):
    """Exact fraction of each pixel square inside the band, NumPy array like px."""
    band = smooth_band(prim, width)
    area = np.zeros(px.shape)
    for index in np.ndindex(px.shape):
        x = 16 * int(px[index])
        y = 16 * int(py[index])
        area[index] = polygon_area(clip_polygon(band, x, y, x + 16, y + 16)) / 256.0
    return area


def smooth_touch(prim, width, px, py):
    """Pixels whose open square meets the open band, by separating axes in integers."""
    (x0, y0), (x1, y1) = prim['p0'], prim['p1']
    if not prim['x_major']:
        x0, y0, x1, y1 = y0, x0, y1, x1
        px, py = py, px
    du = x1 - x0
    dv = y1 - y0
    sgn = 1 if du > 0 else -1
    lo, hi = min(x0, x1), max(x0, x1)
    ok = (16 * px + 16 > lo) & (16 * px < hi)
    ok &= (32 * py + 32 > 2 * min(y0, y1) - width) & (32 * py < 2 * max(y0, y1) + width)
    best_hi = None
    best_lo = None
    for cu in (0, 16):
        for cv in (0, 16):
            e = sgn * (du * (16 * py + cv - y0) - dv * (16 * px + cu - x0))
            best_hi = e if best_hi is None else np.maximum(best_hi, e)
            best_lo = e if best_lo is None else np.minimum(best_lo, e)
    ok &= (2 * best_hi + width * abs(du) > 0) & (width * abs(du) - 2 * best_lo > 0)
    return ok


def point_cover(p0, half, X, Y):
    x0, y0 = p0
    return (x0 - half <= X) & (X < x0 + half) & (y0 - half <= Y) & (Y < y0 + half)


def stipple_pass(prim, draw, px, py):
    x0, y0 = prim['p0']
    if prim['x_major']:
        k = np.abs(px - (x0 >> 4))
    else:
        k = np.abs(py - (y0 >> 4))
    f = draw['factor'] + 1
    index = ((prim.get('s0', 0) + k) // f) % 16
    return ((draw['pattern'] >> index) & 1).astype(bool)


def clip_pass(draw, rects, px, py):
    en = draw['clip_en']
    excl = draw['clip_excl']
    incl_any = np.zeros(px.shape, dtype=bool)
    excl_any = np.zeros(px.shape, dtype=bool)
    have_incl = False
    for r, (x0, y0, x1, y1) in enumerate(rects):
        if not (en >> r) & 1:
            continue
        hit = (x0 <= px) & (px < x1) & (y0 <= py) & (py < y1)
        if (excl >> r) & 1:
            excl_any |= hit
        else:
            have_incl = True
            incl_any |= hit
    if not have_incl:
        incl_any[:] = True
    return incl_any & ~excl_any


def coverage(prim, draw, rects, tx, ty):
    """Covered samples of the tile as a [4, 32, 32] array (sample, y, x)."""
    px, py = sample_grid(tx, ty)
    kind = prim['kind']
    box = prim['box']
    cov = np.zeros((4, TILE_PIX, TILE_PIX), dtype=bool)
    if box is None:
        return cov
    xmin, xmax, ymin, ymax = box
    in_box = (px >= xmin) & (px <= xmax) & (py >= ymin) & (py <= ymax)
    conservative = kind == REC_TRI and draw['fill'] == 1
    if kind == REC_SMOOTH:
        pix = smooth_touch(prim, draw['line_width'], px, py)
        for s in range(4):
            cov[s] = pix
    elif conservative:
        pix = tri_conservative(prim['verts'], px, py)
        for s in range(4):
            cov[s] = pix
    else:
        for s in range(4):
            sx, sy = draw['sample_pos'][s if draw['msaa4'] else 0]
            X = 16 * px + sx
            Y = 16 * py + sy
            if kind == REC_TRI:
                cov[s] = tri_cover(prim['verts'], X, Y)
            elif prim['point']:
                cov[s] = point_cover(prim['p0'], prim['half'], X, Y)
            else:
                cov[s] = line_cover(prim['p0'], prim['p1'], prim['half'], prim['x_major'], X, Y)
    keep = in_box
    if kind != REC_TRI and not prim['point'] and draw['stipple_en']:
        keep = keep & stipple_pass(prim, draw, px, py)
    if draw['clip_en']:
        keep = keep & clip_pass(draw, rects, px, py)
    return cov & keep[None, :, :]


def quads(cov):
    """Covered quads as {(qx, qy): cov16} with bit 4*p + s, p = 2*dy + dx."""
    out = {}
    for qy in range(TILE_PIX // 2):
        for qx in range(TILE_PIX // 2):
            bits = 0
            for dy in range(2):
                for dx in range(2):
                    p = 2 * dy + dx
                    for s in range(4):
                        if cov[s, 2 * qy + dy, 2 * qx + dx]:
                            bits |= 1 << (4 * p + s)
            if bits:
                out[(qx, qy)] = bits
    return out


# HIERARCHICAL DEPTH

Z_MAX = (1 << 24) - 1
CMP_NEVER, CMP_LESS, CMP_EQUAL, CMP_LEQUAL, CMP_GREATER, CMP_NOTEQUAL, CMP_GEQUAL, CMP_ALWAYS = range(8)
ST_KEEP = 0


def pack_depth(depth_en=1, func=CMP_LESS, write=1, stencil_en=0, sfail=ST_KEEP, zfail=ST_KEEP,
               zpass=ST_KEEP):
    """Word 4 of the draw state, placed at bit 128."""
    word4 = (depth_en | func << 1 | write << 4 | stencil_en << 5 | sfail << 9 | zfail << 12
             | zpass << 15)
    return word4 << 128


def pack_zplane(z0, gx, gy):
    return put(z0, 0, 24) | put(gx, 24, 40) | put(gy, 64, 40)


def depth_fields(draw):
    word0 = field(draw, 0, 32)
    word4 = field(draw, 128, 32)
    return {
        'late_z': (word0 >> 8) & 1,
        'depth_en': word4 & 1,
        'func': (word4 >> 1) & 7,
        'write': (word4 >> 4) & 1,
        'stencil_en': (word4 >> 5) & 1,
        'sfail': (word4 >> 9) & 7,
        'zfail': (word4 >> 12) & 7,
    }


def plane_depth(z0, gx, gy, x0, y0, X, Y):
    v = z0 * 2 ** 16 + gx * (X - x0) + gy * (Y - y0)
    return min(max((v + 2 ** 15) >> 16, 0), Z_MAX)


def block_range(z0, gx, gy, x0, y0, tx, ty, bx, by):
    xb = 512 * tx + 128 * bx
    yb = 512 * ty + 128 * by
    pmin = plane_depth(z0, gx, gy, x0, y0, xb if gx >= 0 else xb + 127, yb if gy >= 0 else yb + 127)
    pmax = plane_depth(z0, gx, gy, x0, y0, xb + 127 if gx >= 0 else xb, yb + 127 if gy >= 0 else yb)
    return pmin, pmax


class HizTile:
    """Ranges and layers of one tile, stepped block by block in stream order."""

    def __init__(self, clear_depth):
        self.zlo = [clear_depth] * 16
        self.zhi = [clear_depth] * 16
        self.layer = [None] * 16    # (up, bound, mask) or None when empty

    def block(self, enable, depth, smooth, pmin, pmax, b, mask):
        """Steps block b with its fine mask (a set of sample keys). Returns True when dropped."""
        if not mask or not enable:
            return False
        func = depth['func']
        tested = depth['depth_en'] and (not depth['stencil_en'] or
                                        (depth['sfail'] == ST_KEEP and depth['zfail'] == ST_KEEP))
        if tested:
            zlo, zhi = self.zlo[b], self.zhi[b]
            fails = {
                CMP_NEVER: True,
                CMP_LESS: pmin >= zhi,
                CMP_LEQUAL: pmin > zhi,
                CMP_GREATER: pmax <= zlo,
                CMP_GEQUAL: pmax < zlo,
                CMP_EQUAL: pmax < zlo or pmin > zhi,
            }.get(func, False)
            if fails:
                return True
        if not (depth['depth_en'] and depth['write']):
            return False
        raise_ = func in (CMP_GREATER, CMP_GEQUAL, CMP_NOTEQUAL, CMP_ALWAYS)
        lower = func in (CMP_LESS, CMP_LEQUAL, CMP_NOTEQUAL, CMP_ALWAYS)
        layer = self.layer[b]
        if raise_:
            self.zhi[b] = max(self.zhi[b], pmax)
            if layer is not None and not layer[0]:
                layer = None
        if lower:
            self.zlo[b] = min(self.zlo[b], pmin)
            if layer is not None and layer[0]:
                layer = None
        if (raise_ or lower) and not depth['late_z'] and not depth['stencil_en'] and not smooth:
            up = func in (CMP_GREATER, CMP_GEQUAL)
            if layer is None:
                layer = (up, pmin if up else pmax, set(mask))
            else:
                assert layer[0] == up
                bound = min(layer[1], pmin) if up else max(layer[1], pmax)
                layer = (up, bound, layer[2] | mask)
            if len(layer[2]) == 256:
                if up:
                    self.zlo[b] = max(self.zlo[b], layer[1])
                else:
                    self.zhi[b] = min(self.zhi[b], layer[1])
                layer = None
        self.layer[b] = layer
        assert self.zlo[b] <= self.zhi[b]
        return False


def block_masks(cov):
    """Fine masks of the sixteen blocks from a [4, 32, 32] coverage, as sets of (s, y, x)."""
    masks = [set() for _ in range(16)]
    s_idx, y_idx, x_idx = np.nonzero(cov)
    for s, y, x in zip(s_idx, y_idx, x_idx):
        masks[(y // 8) * 4 + x // 8].add((int(s), int(y), int(x)))
    return masks
