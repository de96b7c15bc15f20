import zlib

TILE = 32
REGIONS = 8


def clipped(rect, width, height):
    """The rectangle with its exclusive corner clipped to the target."""
    x0, y0, x1, y1 = rect
    return x0, y0, min(x1, width), min(y1, height)


def tile_meets(rect, width, height, tx, ty):
    """Whether a region holds a pixel of tile (tx, ty) inside the target."""
    x0, y0, x1, y1 = clipped(rect, width, height)
    return (x0 < TILE * tx + TILE and x1 > TILE * tx and x0 < x1
            and y0 < TILE * ty + TILE and y1 > TILE * ty and y0 < y1)


def region_bytes(mem, layout, stored_tiles, rect):
    """The byte sequence of one region over the stored tiles of a pass, in walk order.

    Each row of a tile gives the beats that hold a region pixel. Pixels of those beats outside the region
    or the target give zero bytes.
    """
    x0, y0, x1, y1 = clipped(rect, layout.width, layout.height)
    out = bytearray()
    if x0 >= x1 or y0 >= y1:
        return out
    tiles_x = -(-layout.width // TILE)
    for t in sorted(stored_tiles):
        left, top = TILE * (t % tiles_x), TILE * (t // tiles_x)
        lo, hi = max(x0, left), min(x1, left + TILE)
        if lo >= hi or max(y0, top) >= min(y1, top + TILE):
            continue

        # pixel span of the beats holding lo .. hi - 1
        first = left + (lo - left) // 4 * 4
        last = left + (hi - 1 - left) // 4 * 4 + 4
        for y in range(max(y0, top), min(y1, top + TILE)):
            row = layout.target_base + y * layout.stride
            beats = bytearray(mem[row + 4 * first:row + 4 * last])
            beats[:4 * (lo - first)] = bytes(4 * (lo - first))
            beats[4 * (hi - first):] = bytes(4 * (last - hi))
            out += beats
    return out


def region_signatures(mem, layout, stored_tiles, regions):
    """CRC-32 of each region over the tiles that a pass stored; None marks a region not enabled (0)."""
    return [0 if rect is None else zlib.crc32(region_bytes(mem, layout, stored_tiles, rect))
            for rect in regions]


def status_word(mismatch, enable, compare, status, valid):
    return (mismatch & 0xFF) | (enable & 0xFF) << 8 | (compare & 0xFF) << 16 | (status & 7) << 24 | int(valid) << 31


def record_words(pass_number, status, values):
    """The 16 words of a pass's signature record."""
    return [pass_number, status] + list(values) + [0] * 5 + [pass_number]
