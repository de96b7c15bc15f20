import numpy as np

_M1 = np.uint64(0xBF58476D1CE4E5B9)
_M2 = np.uint64(0x94D049BB133111EB)


def _mix(z):
    z = np.asarray(z, dtype=np.uint64)
    with np.errstate(over="ignore"):
        z = (z ^ (z >> np.uint64(30))) * _M1
        z = (z ^ (z >> np.uint64(27))) * _M2
    return z ^ (z >> np.uint64(31))


def shade(seed, kill_rate, px, py, seq, draw):
    """Color and kill mask that the test shading stage returns for pixels (px, py).

    Returns RGBA8 words and a 4-bit kill mask per pixel. kill_rate is out of 256.
    """
    px = np.asarray(px, dtype=np.uint64)
    py = np.asarray(py, dtype=np.uint64)
    key = (np.uint64(seed & 0xFFFF) << np.uint64(48)) | (np.uint64(seq & 0xFFFF) << np.uint64(32)) \
        | (np.uint64(draw & 0xFF) << np.uint64(24)) | (py << np.uint64(12)) | px
    h1 = _mix(key)
    h2 = _mix(h1 ^ np.uint64(0x5DEECE66D))
    color = (h1 & np.uint64(0xFFFFFFFF)).astype(np.uint32)
    kill = np.zeros(px.shape, dtype=np.uint32)
    for s in range(4):
        byte = (h2 >> np.uint64(8 * s)) & np.uint64(0xFF)
        kill |= ((byte < np.uint64(kill_rate)).astype(np.uint32) << s)
    return color, kill


def shade_quad(seed, kill_rate, x, y, seq, draw):
    """Returns (color128, kill16) for the quad whose top-left pixel is (x, y)."""
    px = np.array([x, x + 1, x, x + 1])
    py = np.array([y, y, y + 1, y + 1])
    color, kill = shade(seed, kill_rate, px, py, seq, draw)
    c128 = 0
    k16 = 0
    for p in range(4):
        c128 |= int(color[p]) << (32 * p)
        k16 |= int(kill[p]) << (4 * p)
    return c128, k16
