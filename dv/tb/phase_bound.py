# TERMS OF THE RENDER-PHASE BOUND
MEMORY_LATENCY = 40       # L, nominal memory model
ISSUE = 16                # T_issue, arbitration and registers around one read
HANDOVER = 24             # T_hand, passing a tile on, or starting a store
BLOCK_BEATS = 4           # B_block, one 64-byte bin block
BLOCK_ENTRIES = 15        # bin entries in one block
RECORD_BEATS_MAX = 14     # B_rec, longest setup record
LOOKAHEAD_TILES = 3       # tiles whose first block and record can be read ahead of a load


def list_beats(primitives, record_beats=RECORD_BEATS_MAX):
    """Read-port beats of one tile's bin blocks and records."""
    blocks = -(-primitives // BLOCK_ENTRIES)
    return BLOCK_BEATS * blocks + record_beats * primitives


def render_phase_bound(tiles, store, color_load, record_beats=RECORD_BEATS_MAX):
    """Latest end of a render phase after its first window opens, with the read port as a chain of its own.

    tiles holds (allowance, gap bound, tile beats, binned primitives) per rendered tile in walk order. Tile
    beats count the tile's store and its load, whether or not the pass stores. record_beats is the longest
    record of the pass. A tile that a color-load pass loads and stores only because it meets a signature
    region is a rendered tile like any other, with no primitives, so it reads no bin list or record.
    """
    if not tiles:
        return 0
    reads = [list_beats(p, record_beats) for _, _, _, p in tiles]
    ahead = LOOKAHEAD_TILES * (BLOCK_BEATS + record_beats)
    close, done, release = [], [], []
    loaded = 0
    for i, (allowance, gap, beats, _) in enumerate(tiles):
        if i == 0:
            start = 0
        elif color_load:
            # A load is issued once the load before has its last beat and the tile two before has begun its
            # store. The lists of the tile that renders meanwhile and of this tile, and the first block and
            # record of each tile read ahead, take the port first.
            eligible = release[i - 2] + reads[i - 1] if i >= 2 else reads[0]
            loaded = max(loaded, eligible) + ISSUE + MEMORY_LATENCY + beats + reads[i] + ahead
            free = max(loaded, done[i - 2] + ISSUE) if i >= 2 else loaded
            start = max(close[i - 1], free) + gap
        else:
            free = done[i - 2] if i >= 2 else 0
            start = max(close[i - 1], free) + gap
        close.append(start + allowance)

        if store:
            begin = max(close[i], done[i - 1] if i else 0) + HANDOVER
            release.append(begin)
            done.append(begin + beats + MEMORY_LATENCY)
        else:
            release.append(close[i] + HANDOVER)
            done.append(close[i])
    return done[-1]
