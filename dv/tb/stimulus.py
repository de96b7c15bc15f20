import random

from ring import Vtx

OCTANTS = [lambda x, y: (x, y), lambda x, y: (y, x), lambda x, y: (-y, x), lambda x, y: (-x, y),
           lambda x, y: (-x, -y), lambda x, y: (-y, -x), lambda x, y: (y, -x), lambda x, y: (x, -y)]

# Edge-approach cases after "Testing Geometric Primitive Shaders", 10.3.5.2. Each is an edge
# direction, the edge's offset from the sample in subpixels and how the edge ends, in the first octant.
EDGE_CASES = [
    dict(d=(1, 0), off=(0, 0), end=None),      # horizontal through the sample
    dict(d=(1, 0), off=(0, -1), end=None),     # horizontal just above
    dict(d=(1, 0), off=(0, 1), end=None),      # horizontal just below
    dict(d=(0, 1), off=(0, 0), end=None),      # vertical through the sample
    dict(d=(0, 1), off=(-1, 0), end=None),     # vertical just left
    dict(d=(1, 1), off=(0, 0), end=None),      # diagonal through the sample
    dict(d=(1, 1), off=(1, 0), end=None),      # diagonal one subpixel off
    dict(d=(2, 1), off=(0, 0), end=None),      # slope 1/2 through the sample
    dict(d=(8, 1), off=(0, 0), end=None),      # shallow through the sample
    dict(d=(16, 1), off=(0, 1), end=None),     # grazing, one subpixel off
    dict(d=(3, 1), off=(0, 0), end=0),         # edge ends on the sample
    dict(d=(3, 1), off=(0, 0), end=1),         # edge ends one subpixel past the sample
]


def color(i):
    """A distinct RGBA with channels exactly representable in 8 bits."""
    rng = random.Random(i * 7919 + 13)
    return tuple(rng.randrange(256) / 255 for _ in range(3)) + (1.0,)


def raw_vertex(xs, ys, rng=None, jitter=0, **kw):
    """A vertex at subpixel (xs, ys), optionally moved by up to jitter 1/256 pixel."""
    dx = rng.randint(-jitter, jitter) if rng and jitter else 0
    dy = rng.randint(-jitter, jitter) if rng and jitter else 0
    return Vtx(0, 0, raw_xy=(16 * xs + dx, 16 * ys + dy), **kw)


def edge_case_triangle(case, octant, sample, rng=None, jitter=0, **kw):
    """A triangle with one edge approaching the subpixel point sample as the case says."""
    t = OCTANTS[octant]
    dx, dy = case["d"]
    ox, oy = case["off"]
    scale = 96 // max(abs(dx), abs(dy))
    if case["end"] is None:
        a, b = (ox - scale * dx, oy - scale * dy), (ox + scale * dx, oy + scale * dy)
    else:
        a, b = (ox - scale * dx, oy - scale * dy), (ox + case["end"] * dx, oy + case["end"] * dy)
    apex = ((a[0] + b[0]) // 2 + dy * 64 // max(abs(dx), abs(dy)),
            (a[1] + b[1]) // 2 - dx * 64 // max(abs(dx), abs(dy)))
    pts = [t(*p) for p in (a, b, apex)]
    return [raw_vertex(sample[0] + x, sample[1] + y, rng, jitter, **kw) for x, y in pts]


def random_triangle(rng, x0, y0, x1, y1, min_size=1.0, max_size=40.0, **kw):
    cx, cy = rng.uniform(x0, x1), rng.uniform(y0, y1)
    size = rng.uniform(min_size, max_size)
    return [Vtx(cx + rng.uniform(-size, size), cy + rng.uniform(-size, size), **kw) for _ in range(3)]


def jittered_grid(rng, cols, rows, x0, y0, x1, y1, jitter=0.4):
    """Vertices of a grid mesh with moved inner points, and its triangle list."""
    pts = []
    for j in range(rows + 1):
        for i in range(cols + 1):
            x = x0 + (x1 - x0) * i / cols
            y = y0 + (y1 - y0) * j / rows
            if 0 < i < cols and 0 < j < rows:
                x += rng.uniform(-jitter, jitter) * (x1 - x0) / cols
                y += rng.uniform(-jitter, jitter) * (y1 - y0) / rows
            pts.append((x, y))
    tris = []
    for j in range(rows):
        for i in range(cols):
            a = j * (cols + 1) + i
            b, c, d = a + 1, a + cols + 1, a + cols + 2
            tris += [(a, b, d), (a, d, c)] if (i + j) % 2 else [(a, b, c), (b, d, c)]
    return pts, tris
