from stream_pack import (PRIM_INFO, QUAD, TILE, TOK_DRAW, TOK_PRIM, TOK_QUAD, TOK_TILE_BEGIN,  # noqa: F401
                         TOK_TILE_END, Layout, draw_get, join, pack_draw, pack_tile)

DEPTH_QUAD = Layout(("ext", 1), ("late", 1), ("color", 128), ("quad", QUAD.width))
DTOK = Layout(("kind", 3), ("data", 256))
SH_OUT = Layout(("attr", 1024), ("front", 1), ("seq", 16), ("draw_idx", 8), ("cov", 16),
                ("y", 13), ("x", 13))
SH_RET = Layout(("kill", 16), ("color", 128))
QADDR = Layout(("half", 1), ("qx", 4), ("qy", 4))
TB_RD_REQ = Layout(("addr", 9), ("valid", 1))
TB_RD_RSP = Layout(("ready", 1), ("data", 512), ("data_valid", 1))
TB_WR_REQ = Layout(("addr", 9), ("data", 512), ("be", 64), ("valid", 1))
