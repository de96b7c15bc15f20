from mdr_pack import draw_get


def cmp(func, a, b):
    return [False, a < b, a == b, a <= b, a > b, a != b, a >= b, True][func]


def stencil_op(op, value, ref):
    if op == 0:
        return value
    if op == 1:
        return 0
    if op == 2:
        return ref
    if op == 3:
        return min(value + 1, 255)
    if op == 4:
        return max(value - 1, 0)
    if op == 5:
        return ~value & 0xFF
    if op == 6:
        return (value + 1) & 0xFF
    return (value - 1) & 0xFF


def mul255(a, b):
    t = a * b
    return (t + 128 + ((t + 128) >> 8)) >> 8


def depth_stencil(draw, zs, word, covered):
    """Tests one sample; returns (pass, new stored word)."""
    zd, sd = word & 0xFFFFFF, word >> 24
    if not covered:
        return False, word
    st_en = draw_get(draw, "stencil_en")
    z_en = draw_get(draw, "depth_en")
    ref = draw_get(draw, "stencil_ref")
    rmask = draw_get(draw, "stencil_read_mask")
    wmask = draw_get(draw, "stencil_write_mask")
    s_pass = (not st_en) or cmp(draw_get(draw, "stencil_func"), ref & rmask, sd & rmask)
    z_pass = (not z_en) or cmp(draw_get(draw, "depth_func"), zs, zd)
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


def blend_sample(draw, s, d):
    if draw_get(draw, "logic_en"):
        op = draw_get(draw, "logic_op")
        out = 0
        for i in range(32):
            out |= ((op >> (2 * ((s >> i) & 1) + ((d >> i) & 1))) & 1) << i
        return out
    if not draw_get(draw, "blend_en"):
        return s
    k = draw_get(draw, "blend_const")
    sa, da = s >> 24, d >> 24
    out = 0
    for c in range(4):
        sc, dc, kc = (s >> 8 * c) & 0xFF, (d >> 8 * c) & 0xFF, (k >> 8 * c) & 0xFF
        alpha = c == 3

        def factor(code):
            table = {0: 0, 1: 255, 2: sc, 3: 255 - sc, 4: dc, 5: 255 - dc, 6: sa, 7: 255 - sa,
                     8: da, 9: 255 - da, 10: kc, 11: 255 - kc,
                     12: 255 if alpha else min(sa, 255 - da)}
            return table.get(code, 0)

        fs = factor(draw_get(draw, "blend_src_a" if alpha else "blend_src_rgb"))
        fd = factor(draw_get(draw, "blend_dst_a" if alpha else "blend_dst_rgb"))
        eq = draw_get(draw, "blend_eq_a" if alpha else "blend_eq_rgb")
        x, y = mul255(sc, fs), mul255(dc, fd)
        if eq == 1:
            r = max(x - y, 0)
        elif eq == 2:
            r = max(y - x, 0)
        elif eq == 3:
            r = min(sc, dc)
        elif eq == 4:
            r = max(sc, dc)
        else:
            r = min(x + y, 255)
        out |= r << 8 * c
    return out


class Backend:
    """Planes per quad address (half, qx, qy), 16 samples each."""

    def __init__(self, depth, color):
        self.depth = depth
        self.color = color

    def quad(self, draw, hdr_kind, addr, cov, z, src, kill, smooth):
        """One quad in stream order; returns the coverage after the test and after the kill."""
        ds_en = draw_get(draw, "depth_en") or draw_get(draw, "stencil_en")
        late = draw_get(draw, "late_z")
        test_cov = cov & ~kill if late else cov
        passed = test_cov
        if ds_en:
            passed = 0
            words = self.depth[addr]
            for k in range(16):
                ok, words[k] = depth_stencil(draw, z[k], words[k], (test_cov >> k) & 1)
                passed |= ok << k
        color_cov = passed & ~kill
        if hdr_kind == 2:
            src = [(c & 0xFFFFFF) | (mul255(c >> 24, smooth[p]) << 24)
                   for p, c in enumerate(src)]
        mask = draw_get(draw, "color_mask")
        samples = self.color[addr]
        for k in range(16):
            if not (color_cov >> k) & 1:
                continue
            result = blend_sample(draw, src[k // 4], samples[k])
            for c in range(4):
                if (mask >> c) & 1:
                    samples[k] = (samples[k] & ~(0xFF << 8 * c)) | (result & (0xFF << 8 * c))
        return passed, color_cov
