from stream_pack import (QUAD, TOK_DRAW, TOK_PRIM, TOK_QUAD, TOK_TILE_BEGIN, TOK_TILE_END, Layout,  # noqa: F401
                         join, pack_draw, pack_hdr, pack_tile, put, words)
