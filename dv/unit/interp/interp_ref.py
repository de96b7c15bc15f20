def clamp(v, lo, hi):
    return max(lo, min(hi, v))


def plane(c0, gx, gy, x0, y0, x, y, hi):
    return clamp((c0 * 65536 + gx * (x - x0) + gy * (y - y0) + 32768) >> 16, 0, hi)


def sample_xy(sample_pos, s):
    byte = (sample_pos >> 8 * s) & 0xFF
    return byte & 0xF, byte >> 4


def quad_depth(zp, x0, y0, tx, ty, qx, qy, msaa4, sample_pos):
    """zp = (Z0, gx, gy); returns 16 depths, sample k = 4*pixel + s."""
    out = []
    for k in range(16):
        p, s = divmod(k, 4)
        px = 32 * tx + 2 * qx + (p & 1)
        py = 32 * ty + 2 * qy + (p >> 1)
        sx, sy = sample_xy(sample_pos, s if msaa4 else 0)
        out.append(plane(*zp, x0, y0, 16 * px + sx, 16 * py + sy, (1 << 24) - 1))
    return out


def eval_point(cov, p, msaa4, centroid, sample_pos):
    nib = (cov >> 4 * p) & 0xF
    if centroid and msaa4 and nib not in (0, 0xF):
        s = (nib & -nib).bit_length() - 1
        return sample_xy(sample_pos, s)
    return 8, 8


def quad_color(cps, x0, y0, tx, ty, qx, qy, cov, msaa4, centroid, sample_pos):
    """cps = four (C0, gx, gy) channel planes, R first; returns RGBA8 per pixel."""
    out = []
    for p in range(4):
        ex, ey = eval_point(cov, p, msaa4, centroid, sample_pos)
        px = 32 * tx + 2 * qx + (p & 1)
        py = 32 * ty + 2 * qy + (p >> 1)
        rgba = 0
        for c, cp in enumerate(cps):
            rgba |= plane(*cp, x0, y0, 16 * px + ex, 16 * py + ey, 255) << 8 * c
        out.append(rgba)
    return out
