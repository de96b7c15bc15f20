import random

TOK_TILE_BEGIN = 0
TOK_DRAW = 1
TOK_PRIM = 2
TOK_QUAD = 3
TOK_TILE_END = 4

FRAG_PAYLOAD_W = 569
DEPTH_PAYLOAD_W = 256
ZW = 24
MASK24 = (1 << ZW) - 1


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(value, lsb, width):
    return (value & ((1 << width) - 1)) << lsb


def join(values, width):
    out = 0
    for i, v in enumerate(values):
        out |= put(v, i * width, width)
    return out


def split(value, n, width):
    return [field(value, i * width, width) for i in range(n)]


# DRAW STATE, by word and bit as in SET_STATE
DRAW_FIELDS = {
    "fill": (0, 0, 2), "msaa4": (0, 5, 1), "shade_ext": (0, 6, 1), "late_z": (0, 8, 1),
    "depth_en": (4, 0, 1), "depth_func": (4, 1, 3), "depth_write": (4, 4, 1),
    "stencil_en": (4, 5, 1), "stencil_func": (4, 6, 3), "stencil_sfail": (4, 9, 3),
    "stencil_zfail": (4, 12, 3), "stencil_zpass": (4, 15, 3), "stencil_ref": (4, 18, 8),
    "stencil_read_mask": (5, 0, 8), "stencil_write_mask": (5, 8, 8),
    "color_mask": (5, 16, 4), "blend_en": (6, 0, 1), "blend_const": (7, 0, 32),
}

DRAW_DEFAULT = {"msaa4": 1, "color_mask": 0xF, "stencil_read_mask": 0xFF,
                "stencil_write_mask": 0xFF}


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


def pack_tile(tx, ty, half, last=0):
    index = ty * 128 + tx
    return put(index, 16, 14) | put(tx, 9, 7) | put(ty, 2, 7) | put(half, 1, 1) | put(last, 0, 1)


def tile_half(tile):
    return field(tile, 1, 1)


def pack_prim(seq, draw_idx=0, front=1, rec_kind=0):
    return put(rec_kind, 25, 2) | put(front, 24, 1) | put(draw_idx, 16, 8) | put(seq, 0, 16)


def pack_quad(qx, qy, cov, smooth=0):
    return put(smooth, 24, 32) | put(cov, 8, 16) | put(qx, 4, 4) | put(qy, 0, 4)


def quad_cov(quad):
    return field(quad, 8, 16)


def with_cov(quad, cov):
    return (quad & ~(0xFFFF << 8)) | put(cov, 8, 16)


def qaddr(half, qx, qy):
    return (half << 8) | (qx << 4) | qy


class Quad:
    """One quad as the interpolator sends it."""

    def __init__(self, qx, qy, cov, z, color, smooth=0, ext=0):
        self.qx, self.qy, self.cov, self.z = qx, qy, cov, list(z)
        self.color, self.smooth, self.ext = list(color), smooth, ext

    def quad(self):
        return pack_quad(self.qx, self.qy, self.cov, self.smooth)

    def payload(self):
        return (put(self.ext, 568, 1) | put(join(self.color, 32), 440, 128)
                | put(join(self.z, ZW), 56, 384) | self.quad())


def ftok(kind, data):
    return (kind << FRAG_PAYLOAD_W) | data


def dtok(kind, data):
    return (kind << DEPTH_PAYLOAD_W) | data


def dtok_kind(tok):
    return tok >> DEPTH_PAYLOAD_W


def dquad_late(tok):
    return field(tok, 184, 1)


def depth_quad(q, late, cov):
    return (put(q.ext, 185, 1) | put(late, 184, 1) | put(join(q.color, 32), 56, 128)
            | with_cov(q.quad(), cov))


def pack_item(item):
    kind, value = item
    if kind == TOK_QUAD:
        return ftok(TOK_QUAD, value.payload())
    return ftok(kind, value)


# DEPTH AND STENCIL

def compare(func, a, b):
    return [False, a < b, a == b, a <= b, a > b, a != b, a >= b, True][func]


def stencil_op(op, value, ref):
    return [value, 0, ref, min(value + 1, 255), max(value - 1, 0), ~value & 0xFF,
            (value + 1) & 0xFF, (value - 1) & 0xFF][op]


def depth_stencil(draw, zs, word, covered):
    """Tests one sample, returns (pass, new stored word)."""
    if not covered:
        return False, word
    zd, sd = word & MASK24, word >> 24
    st_en = draw_get(draw, "stencil_en")
    z_en = draw_get(draw, "depth_en")
    ref = draw_get(draw, "stencil_ref")
    rmask = draw_get(draw, "stencil_read_mask")
    wmask = draw_get(draw, "stencil_write_mask")
    s_pass = (not st_en) or compare(draw_get(draw, "stencil_func"), ref & rmask, sd & rmask)
    z_pass = (not z_en) or compare(draw_get(draw, "depth_func"), zs, zd)
    if not s_pass:
        op = draw_get(draw, "stencil_sfail")
    elif not z_pass:
        op = draw_get(draw, "stencil_zfail")
    else:
        op = draw_get(draw, "stencil_zpass")
    new_s = sd
    if st_en:
        new_s = (sd & ~wmask & 0xFF) | (stencil_op(op, sd, ref) & wmask)
    new_z = zd
    if z_en and draw_get(draw, "depth_write") and s_pass and z_pass:
        new_z = zs
    return s_pass and z_pass, (new_s << 24) | new_z


def test_quad(plane, addr, draw, cov, z):
    words = plane[addr]
    passed = 0
    for k in range(16):
        ok, words[k] = depth_stencil(draw, z[k], words[k], (cov >> k) & 1)
        passed |= int(ok) << k
    return passed


def expected(plane, stream, kill_of):
    """Tokens leaving the unit and late responses, in order. Updates the plane in stream order."""
    tokens = []
    responses = []
    draw = 0
    half = 0
    late_index = 0
    for kind, value in stream:
        if kind != TOK_QUAD:
            if kind == TOK_TILE_BEGIN:
                half = tile_half(value)
            if kind == TOK_DRAW:
                draw = value
            tokens.append(dtok(kind, value))
            continue
        q = value
        addr = qaddr(half, q.qx, q.qy)
        ds_en = draw_get(draw, "depth_en") or draw_get(draw, "stencil_en")
        if q.cov == 0:
            tokens.append(dtok(TOK_QUAD, depth_quad(q, 0, 0)))
        elif draw_get(draw, "late_z"):
            tokens.append(dtok(TOK_QUAD, depth_quad(q, 1, q.cov)))
            live = q.cov & ~kill_of(late_index)
            late_index += 1
            responses.append(test_quad(plane, addr, draw, live, q.z) if ds_en and live else live)
        elif ds_en:
            tokens.append(dtok(TOK_QUAD, depth_quad(q, 0, test_quad(plane, addr, draw, q.cov, q.z))))
        else:
            tokens.append(dtok(TOK_QUAD, depth_quad(q, 0, q.cov)))
    return tokens, responses


# STIMULUS

def draw_set(rnd, count, **fixed):
    draws = []
    for _ in range(count):
        f = dict(msaa4=rnd.getrandbits(1), shade_ext=rnd.getrandbits(1),
                 late_z=rnd.getrandbits(1), depth_en=rnd.getrandbits(1),
                 depth_func=rnd.randrange(8), depth_write=rnd.getrandbits(1),
                 stencil_en=rnd.getrandbits(1), stencil_func=rnd.randrange(8),
                 stencil_sfail=rnd.randrange(8), stencil_zfail=rnd.randrange(8),
                 stencil_zpass=rnd.randrange(8), stencil_ref=rnd.getrandbits(8),
                 stencil_read_mask=rnd.choice([0xFF, rnd.getrandbits(8)]),
                 stencil_write_mask=rnd.choice([0xFF, rnd.getrandbits(8)]),
                 blend_const=rnd.getrandbits(32))
        f.update(fixed)
        draws.append(pack_draw(**f))
    return draws


def random_quad(rnd, draw, qx, qy, zlevels=8, cov_full=0.5, cov=None):
    if cov is None:
        cov = 0xFFFF if rnd.random() < cov_full else rnd.getrandbits(16)
    if not draw_get(draw, "msaa4"):
        cov = sum(0xF << 4 * p for p in range(4) if (cov >> 4 * p) & 1)
    z = [rnd.randrange(zlevels) * MASK24 // (zlevels - 1) for _ in range(16)]
    return Quad(qx, qy, cov, z, [rnd.getrandbits(32) for _ in range(4)], rnd.getrandbits(32),
                draw_get(draw, "shade_ext"))


def make_stream(rnd, draws, tiles=2, prims=12, quads=(1, 8), span=3, zlevels=8, cov_full=0.5,
                zero_rate=0.05, first_tile=0):
    """Tiles of primitives whose quads fall on a few shared positions."""
    stream = []
    seq = 0
    for t in range(first_tile, first_tile + tiles):
        tile = pack_tile(rnd.randrange(8), rnd.randrange(8), t % 2)
        stream.append((TOK_TILE_BEGIN, tile))
        last_draw = None
        base = (rnd.randrange(16 - span + 1), rnd.randrange(16 - span + 1))
        for _ in range(prims):
            draw = rnd.choice(draws)
            if draw != last_draw:
                stream.append((TOK_DRAW, draw))
                last_draw = draw
            stream.append((TOK_PRIM, pack_prim(seq, rnd.getrandbits(8), rnd.getrandbits(1),
                                               rnd.randrange(3))))
            seq = (seq + 1) & 0xFFFF
            for _ in range(rnd.randint(*quads)):
                qx, qy = base[0] + rnd.randrange(span), base[1] + rnd.randrange(span)
                cov = 0 if rnd.random() < zero_rate else None
                stream.append((TOK_QUAD, random_quad(rnd, draw, qx, qy, zlevels, cov_full, cov)))
        stream.append((TOK_TILE_END, tile))
    return stream


def block_order():
    """Quad positions of a tile as the rasterizer emits them: 4x4-quad blocks, rows inside."""
    order = []
    for by in range(4):
        for bx in range(4):
            for i in range(16):
                order.append((4 * bx + (i & 3), 4 * by + (i >> 2)))
    return order


def kill_masks(seed, rate):
    """Kill mask of the n-th late quad, fixed by the seed."""
    def kill_of(n):
        rnd = random.Random(seed * 100003 + n)
        return sum(1 << k for k in range(16) if rnd.random() < rate)
    return kill_of
