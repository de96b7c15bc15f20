from collections import Counter

ZMAX = (1 << 24) - 1
ZGRAD_W = 40
PLANE_W = 64
FULL = (1 << 256) - 1

TOK_TILE_BEGIN, TOK_DRAW, TOK_PRIM, TOK_QUAD, TOK_TILE_END = range(5)

NEVER, LESS, EQUAL, LEQUAL, GREATER, NOTEQUAL, GEQUAL, ALWAYS = range(8)
FUNC_NAMES = ("never", "less", "equal", "lequal", "greater", "notequal", "gequal", "always")
KEEP, ZERO, REPLACE, INCR_SAT, DECR_SAT, INVERT, INCR_WRAP, DECR_WRAP = range(8)

RAISING = (GREATER, GEQUAL, NOTEQUAL, ALWAYS)
LOWERING = (LESS, LEQUAL, NOTEQUAL, ALWAYS)
UP, DOWN = "up", "down"


def compare(func, a, b):
    return (False, a < b, a == b, a <= b, a > b, a != b, a >= b, True)[func]


def stencil_op(op, sd, ref):
    return (sd, 0, ref, min(sd + 1, 255), max(sd - 1, 0), ~sd & 0xFF, (sd + 1) & 0xFF,
            (sd - 1) & 0xFF)[op]


def sample_depth(zbase, gx, gy, x, y):
    return min(max((zbase + gx * x + gy * y + (1 << 15)) >> 16, 0), ZMAX)


# DRAW STATE

class Draw:
    """The draw-state fields the stage and the depth unit read."""

    def __init__(self, depth_en=1, depth_func=LESS, depth_write=1, stencil_en=0,
                 stencil_func=ALWAYS, sfail=KEEP, zfail=KEEP, zpass=KEEP, ref=0, read_mask=0xFF,
                 write_mask=0xFF, late_z=0, msaa4=1, sample_pos=(0x88, 0x88, 0x88, 0x88)):
        self.depth_en = depth_en
        self.depth_func = depth_func
        self.depth_write = depth_write
        self.stencil_en = stencil_en
        self.stencil_func = stencil_func
        self.sfail, self.zfail, self.zpass = sfail, zfail, zpass
        self.ref = ref
        self.read_mask = read_mask
        self.write_mask = write_mask
        self.late_z = late_z
        self.msaa4 = msaa4
        self.sample_pos = tuple(sample_pos)
        self.offsets = self._offsets()

    def _offsets(self):
        """Block-relative subpixel position of each of the 256 fine-mask bits."""
        out = []
        for k in range(256):
            q, b = divmod(k, 16)
            p, s = divmod(b, 4)
            i = 2 * (q % 4) + p % 2
            j = 2 * (q // 4) + p // 2
            pos = self.sample_pos[s if self.msaa4 else 0]
            out.append((16 * i + (pos & 0xF), 16 * j + (pos >> 4)))
        return out

    def pack(self):
        """The 256-bit draw state, word 0 in the low bits."""
        word0 = (self.msaa4 << 5) | (self.late_z << 8)
        word3 = sum(p << (8 * s) for s, p in enumerate(self.sample_pos))
        word4 = (self.depth_en | (self.depth_func << 1) | (self.depth_write << 4)
                 | (self.stencil_en << 5) | (self.stencil_func << 6) | (self.sfail << 9)
                 | (self.zfail << 12) | (self.zpass << 15) | (self.ref << 18))
        word5 = self.read_mask | (self.write_mask << 8)
        return word0 | (word3 << 96) | (word4 << 128) | (word5 << 160)

    def describe(self):
        return (f"depth_en={self.depth_en} func={FUNC_NAMES[self.depth_func]} "
                f"write={self.depth_write} stencil_en={self.stencil_en} "
                f"sfail={self.sfail} zfail={self.zfail} late_z={self.late_z} msaa4={self.msaa4} "
                f"pos={[hex(p) for p in self.sample_pos]}")


class Prim:
    def __init__(self, zbase, gx, gy, smooth=0):
        self.zbase, self.gx, self.gy, self.smooth = zbase, gx, gy, smooth

    def describe(self):
        return f"zbase={self.zbase:#x} gx={self.gx:#x} gy={self.gy:#x} smooth={self.smooth}"


def block_range(prim, bx, by):
    """pmin and pmax of the primitive over the block's sample square, tile-local."""
    xb, yb = 128 * bx, 128 * by
    xlo, xhi = (xb, xb + 127) if prim.gx >= 0 else (xb + 127, xb)
    ylo, yhi = (yb, yb + 127) if prim.gy >= 0 else (yb + 127, yb)
    return (sample_depth(prim.zbase, prim.gx, prim.gy, xlo, ylo),
            sample_depth(prim.zbase, prim.gx, prim.gy, xhi, yhi))


def quads_of(cov):
    return sum(1 << q for q in range(16) if (cov >> (16 * q)) & 0xFFFF)


def bits_of(mask):
    k = 0
    while mask:
        if mask & 1:
            yield k
        mask >>= 1
        k += 1


# STAGE REFERENCE

class Layer:
    def __init__(self):
        self.mask, self.direction, self.bound = 0, None, 0

    def copy(self):
        other = Layer()
        other.mask, other.direction, other.bound = self.mask, self.direction, self.bound
        return other


class HizModel:
    """Block ranges and layers of one tile, and the drop decision of each block."""

    def __init__(self, enable, clear_depth):
        self.enable = enable
        self.clear_depth = clear_depth
        self.events = Counter()
        self.tile_begin()

    def tile_begin(self):
        self.zlo = [self.clear_depth] * 16
        self.zhi = [self.clear_depth] * 16
        self.layer = [Layer() for _ in range(16)]

    def tested(self, draw):
        if not (self.enable and draw.depth_en):
            return False
        return not draw.stencil_en or (draw.sfail == KEEP and draw.zfail == KEEP)

    def dropped(self, draw, index, pmin, pmax):
        zlo, zhi = self.zlo[index], self.zhi[index]
        func = draw.depth_func
        return (True, pmin >= zhi, pmax < zlo or pmin > zhi, pmin > zhi, pmax <= zlo, False,
                pmax < zlo, False)[func]

    def copy(self):
        other = HizModel(self.enable, self.clear_depth)
        other.zlo, other.zhi = list(self.zlo), list(self.zhi)
        other.layer = [Layer.copy(layer) for layer in self.layer]
        return other

    def decide(self, draw, prim, bx, by, cov):
        if cov == 0 or not self.tested(draw):
            return False
        pmin, pmax = block_range(prim, bx, by)
        return self.dropped(draw, 4 * by + bx, pmin, pmax)

    def block(self, draw, prim, bx, by, cov):
        if cov == 0:
            return False
        index = 4 * by + bx
        pmin, pmax = block_range(prim, bx, by)
        if self.tested(draw) and self.dropped(draw, index, pmin, pmax):
            return True
        if draw.depth_en and draw.depth_write:
            self._update(draw, prim, index, pmin, pmax, cov)
        return False

    def _update(self, draw, prim, index, pmin, pmax, cov):
        func = draw.depth_func
        layer = self.layer[index]

        # Widening
        if func in RAISING:
            self.zhi[index] = max(self.zhi[index], pmax)
            if layer.direction == DOWN:
                self.events["layer emptied"] += 1
                self.layer[index] = layer = Layer()
        if func in LOWERING:
            self.zlo[index] = min(self.zlo[index], pmin)
            if layer.direction == UP:
                self.events["layer emptied"] += 1
                self.layer[index] = layer = Layer()

        # Layer join. Equal and never have no direction, so they stay out of the layer.
        if draw.late_z or draw.stencil_en or prim.smooth or func in (NEVER, EQUAL):
            return
        direction = UP if func in (GREATER, GEQUAL) else DOWN
        if layer.direction is None:
            layer.direction = direction
            layer.bound = pmax if direction == DOWN else pmin
        elif direction == DOWN:
            layer.bound = max(layer.bound, pmax)
        else:
            layer.bound = min(layer.bound, pmin)
        layer.mask |= cov
        if layer.mask == FULL:
            before = (self.zlo[index], self.zhi[index])
            if direction == DOWN:
                self.zhi[index] = min(self.zhi[index], layer.bound)
            else:
                self.zlo[index] = max(self.zlo[index], layer.bound)
            self.events["layer full"] += 1
            if before != (self.zlo[index], self.zhi[index]):
                self.events["range narrowed"] += 1
            self.layer[index] = Layer()


# SAMPLE BUFFER

class SampleBuffer:
    """Depth and stencil of every stored sample of one tile, as the depth unit leaves them."""

    def __init__(self, clear_depth, clear_stencil):
        self.depth = [[clear_depth] * 256 for _ in range(16)]
        self.stencil = [[clear_stencil] * 256 for _ in range(16)]

    def depths(self, draw, prim, bx, by):
        return [sample_depth(prim.zbase, prim.gx, prim.gy, 128 * bx + x, 128 * by + y)
                for x, y in draw.offsets]

    def violations(self, draw, prim, bx, by, cov):
        """Covered samples that would pass the depth test or change their stencil"""
        index = 4 * by + bx
        zs_all = self.depths(draw, prim, bx, by)
        bad = []
        for k in bits_of(cov):
            zs, zd, sd = zs_all[k], self.depth[index][k], self.stencil[index][k]
            depth_pass = not draw.depth_en or compare(draw.depth_func, zs, zd)
            new_sd = self._stencil_after(draw, zs, zd, sd)
            if depth_pass or new_sd != sd:
                bad.append((k, zs, zd, sd, new_sd))
        return bad

    def _stencil_after(self, draw, zs, zd, sd):
        if not draw.stencil_en:
            return sd
        rm = draw.read_mask
        if not compare(draw.stencil_func, draw.ref & rm, sd & rm):
            op = draw.sfail
        elif draw.depth_en and not compare(draw.depth_func, zs, zd):
            op = draw.zfail
        else:
            op = draw.zpass
        new = stencil_op(op, sd, draw.ref)
        return (sd & ~draw.write_mask & 0xFF) | (new & draw.write_mask)

    def apply(self, draw, prim, bx, by, mask):
        """Writes the samples that reach the depth unit."""
        index = 4 * by + bx
        zs_all = self.depths(draw, prim, bx, by)
        depth, stencil = self.depth[index], self.stencil[index]
        for k in bits_of(mask):
            zs, zd, sd = zs_all[k], depth[k], stencil[k]
            rm = draw.read_mask
            if draw.stencil_en and not compare(draw.stencil_func, draw.ref & rm, sd & rm):
                stencil[k] = self._write_stencil(draw, draw.sfail, sd)
                continue
            if draw.depth_en and not compare(draw.depth_func, zs, zd):
                if draw.stencil_en:
                    stencil[k] = self._write_stencil(draw, draw.zfail, sd)
                continue
            if draw.stencil_en:
                stencil[k] = self._write_stencil(draw, draw.zpass, sd)
            if draw.depth_en and draw.depth_write:
                depth[k] = zs

    @staticmethod
    def _write_stencil(draw, op, sd):
        new = stencil_op(op, sd, draw.ref)
        return (sd & ~draw.write_mask & 0xFF) | (new & draw.write_mask)


# STIMULUS HELPERS

def random_sample_pos(rnd):
    """Positions biased to the pixel edges, where the block's corners are."""
    def nibble():
        return rnd.choice((0, 15, 0, 15, rnd.randint(0, 15)))
    return tuple(nibble() | (nibble() << 4) for _ in range(4))


def pixel_mask(pixels):
    """Fine mask with all four samples of each listed pixel (i, j) of the block."""
    mask = 0
    for i, j in pixels:
        q = (j // 2) * 4 + i // 2
        p = 2 * (j % 2) + i % 2
        mask |= 0xF << (16 * q + 4 * p)
    return mask


def random_fine_mask(rnd, msaa4):
    style = rnd.random()
    if style < 0.3:
        return FULL
    if msaa4 and style < 0.7:
        density = rnd.choice((0.05, 0.5, 0.95))
        return sum(1 << k for k in range(256) if rnd.random() < density)
    density = rnd.choice((0.05, 0.5, 0.95))
    return pixel_mask([(i, j) for i in range(8) for j in range(8) if rnd.random() < density])


def split_mask(rnd, parts, msaa4):
    """Splits the full block into disjoint masks, along sample bits or whole pixels."""
    masks = [0] * parts
    if msaa4:
        for k in range(256):
            masks[rnd.randrange(parts)] |= 1 << k
    else:
        for i in range(8):
            for j in range(8):
                masks[rnd.randrange(parts)] |= pixel_mask([(i, j)])
    return masks


def random_gradient(rnd, kind):
    if kind == "flat":
        return rnd.choice((0, 0, rnd.randint(-(1 << 8), 1 << 8)))
    if kind == "mild":
        return rnd.randint(-(1 << 20), 1 << 20)
    if kind == "steep":
        return rnd.randint(-(1 << 31), 1 << 31)
    limit = (1 << (ZGRAD_W - 1)) - 1
    return rnd.choice((limit, -limit - 1, rnd.randint(-limit - 1, limit)))
