import os
import random
import sys

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from axi_mem import sig_int  # noqa: E402
from mdr_model import Model  # noqa: E402
from regs import PASS_HIZ, REG_CTRL, REG_HIZ_DROPPED  # noqa: E402
from ring import (FENCE_BASE, TARGET_BASE, TOPO_LINE_STRIP, TOPO_LINES, TOPO_POINTS, TOPO_TRIS,  # noqa: E402
                  DrawState, PassLayout, Scene, Vtx)
from stimulus import color  # noqa: E402
from sys_env import PASS_HOST_ABORT, SysTest  # noqa: E402
from test_rast_sys import QuadRateTest  # noqa: E402

TILE, BLOCK = 32, 8
Z_MAX = (1 << 24) - 1
NEVER, LESS, EQUAL, LEQUAL, GREATER, NOTEQUAL, GEQUAL, ALWAYS = range(8)
FUNC_NAMES = ("never", "less", "equal", "less_equal", "greater", "not_equal", "greater_equal", "always")
KEEP, INCR, INVERT = 0, 3, 5
CORNERS = ((0, 0), (15, 15), (15, 0), (0, 15))
POS4 = ((8, 8), (3, 5), (13, 6), (6, 13))
VALID = 1 << 31
PASS_SPACING = 0x10000


# INDEPENDENT PREDICTION OF DROPPED BLOCKS

RAISES = (GREATER, GEQUAL, NOTEQUAL, ALWAYS)
LOWERS = (LESS, LEQUAL, NOTEQUAL, ALWAYS)
UP, DOWN = 1, 0


def plane_depth(rec, x, y):
    z0, gx, gy = rec.z_plane
    v0 = rec.verts[0]
    value = z0 * 65536 + gx * (x - v0.X) + gy * (y - v0.Y)
    return min(max((value + 32768) >> 16, 0), Z_MAX)


def block_range(rec, xb, yb):
    _, gx, gy = rec.z_plane
    pmin = plane_depth(rec, xb if gx >= 0 else xb + 127, yb if gy >= 0 else yb + 127)
    pmax = plane_depth(rec, xb + 127 if gx >= 0 else xb, yb + 127 if gy >= 0 else yb)
    return pmin, pmax


def drops(func, pmin, pmax, zlo, zhi):
    if func == NEVER:
        return True
    if func == LESS:
        return pmin >= zhi
    if func == LEQUAL:
        return pmin > zhi
    if func == GREATER:
        return pmax <= zlo
    if func == GEQUAL:
        return pmax < zlo
    if func == EQUAL:
        return pmax < zlo or pmin > zhi
    return False


def band_pixels(rec, px, py):
    """Pixels of an anti-aliased line whose open square passes the span, band and side tests."""
    a, b = rec.verts
    w = rec.state.line_width
    x, y = 16 * px[None, :], 16 * py[:, None]
    if rec.x_major:
        u, v, u0, v0, u1, v1 = x, y, a.X, a.Y, b.X, b.Y
    else:
        u, v, u0, v0, u1, v1 = y, x, a.Y, a.X, b.Y, b.X
    du, dv = u1 - u0, v1 - v0
    sign = 1 if du > 0 else -1
    span = (u < max(u0, u1)) & (u + 16 > min(u0, u1))
    band = (2 * v < 2 * max(v0, v1) + w) & (2 * v + 32 > 2 * min(v0, v1) - w)
    t = [sign * (du * (v + j - v0) - dv * (u + i - u0)) for i in (0, 16) for j in (0, 16)]
    tmax, tmin = np.maximum.reduce(t), np.minimum.reduce(t)
    sides = (2 * tmax + w * abs(du) > 0) & (w * abs(du) - 2 * tmin > 0)
    return span & band & sides


def fine_mask(model, rec, layout, tx, ty):
    """Sample coverage (32, 32, 4) of a record in one tile, as the fine stage forms it."""
    px = np.arange(TILE * tx, TILE * tx + TILE)
    py = np.arange(TILE * ty, TILE * ty + TILE)
    x0, x1, y0, y1 = rec.box
    inbox = (px[None, :] >= x0) & (px[None, :] <= x1) & (py[:, None] >= y0) & (py[:, None] <= y1)
    if rec.kind == "smooth":
        pixels = band_pixels(rec, px, py) & model._stipple(rec, px[None, :, None], py[:, None, None])[:, :, 0]
        cov = np.broadcast_to(pixels[:, :, None], (TILE, TILE, 4)).copy()
    else:
        cov, _ = model.coverage(rec, px, py)
    return cov & (inbox & model._clip_mask(rec.state, layout, px, py))[:, :, None]


def predict_dropped(model, info, hiz):
    """Blocks dropped in one pass, from the block ranges and layers of the specification."""
    if not hiz:
        return 0
    layout = info["layout"]
    dropped = 0
    for t in info["rendered"]:
        tx, ty = t % info["tiles_x"], t // info["tiles_x"]
        zlo = [layout.clear_depth] * 16
        zhi = [layout.clear_depth] * 16
        layer = [None] * 16
        for rec in info["bins"][t]:
            st = rec.state
            cov = fine_mask(model, rec, layout, tx, ty)
            for b in range(16):
                bx, by = b % 4, b // 4
                mask = cov[BLOCK * by:BLOCK * by + BLOCK, BLOCK * bx:BLOCK * bx + BLOCK, :]
                if not mask.any():
                    continue
                pmin, pmax = block_range(rec, 512 * tx + 128 * bx, 512 * ty + 128 * by)
                func = st.depth_func
                tested = st.depth_en and (not st.stencil_en or (st.stencil_sfail == KEEP
                                                                and st.stencil_zfail == KEEP))
                if tested and drops(func, pmin, pmax, zlo[b], zhi[b]):
                    dropped += 1
                    continue
                if not (st.depth_en and st.depth_write) or func in (EQUAL, NEVER):
                    continue
                if func in RAISES:
                    zhi[b] = max(zhi[b], pmax)
                    if layer[b] and layer[b][0] == DOWN:
                        layer[b] = None
                if func in LOWERS:
                    zlo[b] = min(zlo[b], pmin)
                    if layer[b] and layer[b][0] == UP:
                        layer[b] = None
                if st.late_z or st.stencil_en or rec.kind == "smooth":
                    continue
                direction = UP if func in (GREATER, GEQUAL) else DOWN
                bound = pmin if direction == UP else pmax
                if layer[b] is None:
                    layer[b] = [direction, bound, mask.copy()]
                else:
                    keep = layer[b][1]
                    layer[b][1] = min(keep, bound) if direction == UP else max(keep, bound)
                    layer[b][2] |= mask
                if layer[b][2].all():
                    if direction == UP:
                        zlo[b] = max(zlo[b], layer[b][1])
                    else:
                        zhi[b] = min(zhi[b], layer[b][1])
                    layer[b] = None
    return dropped


# STIMULUS

def force_hiz(sc):
    """Sets the flag of every pass of a scene that the scene would otherwise draw."""
    for index, words in sc.hiz_open:
        words[9] |= PASS_HIZ
        sc.pass_hiz[index] = True
    sc.hiz_open = []


def rect(x0, y0, x1, y1, z, attrs=(1.0, 1.0, 1.0, 1.0), **kw):
    """Two triangles sharing the diagonal from (x1, y0) to (x0, y1)."""
    corners = ((x0, y0), (x1, y0), (x0, y1), (x1, y0), (x1, y1), (x0, y1))
    return [Vtx(x, y, z=z, attrs=attrs, **kw) for x, y in corners]


def ext_rect(rng, x0, y0, x1, y1, z, attrs=2):
    corners = ((x0, y0), (x1, y0), (x0, y1), (x1, y0), (x1, y1), (x0, y1))
    return [Vtx(x, y, z=z, rhw=rng.uniform(0.5, 2.0), attrs=tuple(rng.uniform(-2, 2) for _ in range(attrs)))
            for x, y in corners]


def state(func=LESS, write=1, **kw):
    return DrawState(depth_en=1, depth_func=func, depth_write=write, **kw)


# BASE TEST

class HizTest(SysTest):
    """Passes run one frame each, and after each the block's HIZ_DROPPED against the dropped blocks
    predicted by the model and by the test's own reading of the specification."""

    width = height = 64
    clear_depth = Z_MAX

    def make_scene(self):
        self.index = 0
        return Scene()

    def layout(self, **kw):
        args = dict(width=self.width, height=self.height, clear_color=0xFF203040, clear_depth=self.clear_depth,
                    target_base=TARGET_BASE + PASS_SPACING * self.index)
        args.update(kw)
        self.index += 1
        return PassLayout(**args)

    async def run_pass(self, env, body, hiz=True, expect=True, layout=None, tag=""):
        """Runs one pass of draws. expect: True when built to drop blocks, False when built to drop
        none, None when either is right."""
        sc = self.scene
        layout = layout or self.layout()
        sc.begin_pass(layout, hiz=hiz)
        body(sc)
        sc.end_pass()
        sc.fence(0x4A00 + self.index)
        passes = await env.run_frame(sc)
        if passes:
            await check_dropped(env, passes[-1], hiz, expect, tag)
        return passes


async def check_dropped(env, info, hiz, expect, tag=""):
    own = predict_dropped(env.model, info, hiz)
    model = info.get("hiz_dropped")
    word = await env.rd(REG_HIZ_DROPPED)
    count = word & ~VALID
    name = f"pass {info['layout'].target_base:#x}" + (f" ({tag})" if tag else "")
    env.log.info(f"{name}: HIZ_DROPPED {word:#010x}, model predicts {model}, own prediction {own}")
    if model is None:
        env._fail(f"{name}: the model gives no dropped-block count")
    elif model != own:
        env._fail(f"{name}: the model predicts {model} dropped blocks, the specification's rules {own}")
    want = own if model is None else model
    if not word & VALID:
        env._fail(f"{name}: HIZ_DROPPED {word:#010x} after a completed pass, expected bit 31 set")
    if count != want:
        env._fail(f"{name}: HIZ_DROPPED counts {count} dropped blocks, expected {want}")
    if expect is True and not own:
        env._fail(f"{name}: the scene was built to drop blocks and the rules drop none")
    if expect is False and own:
        env._fail(f"{name}: the scene was built to drop nothing and the rules drop {own} blocks")
    return count


# 1. EVERY DEPTH FUNCTION, FRONT TO BACK AND BACK TO FRONT

@pyuvm.test()
class test_hiz_depth_funcs(HizTest):
    # Three layers over the left tile nearest first, and over the right tile farthest first, for each
    # function with a clear depth that the function passes
    width, height = 64, 32
    seed = 31
    LEVELS = {NEVER: (0x800000, 0x400000, 0xC00000), LESS: (0x200000, 0x400000, 0x600000),
              LEQUAL: (0x200000, 0x200000, 0x600000), GREATER: (0xC00000, 0xA00000, 0x800000),
              GEQUAL: (0xC00000, 0xC00000, 0x800000), EQUAL: (0x800000, 0x400000, 0xC00000),
              NOTEQUAL: (0x200000, 0x400000, 0x600000), ALWAYS: (0x200000, 0x400000, 0x600000)}
    CLEAR = {GREATER: 0, GEQUAL: 0, EQUAL: 0x800000, NEVER: 0x800000}

    async def scenario(self, env):
        for func in range(8):
            levels = self.LEVELS[func]

            def body(sc, func=func, levels=levels):
                sc.set_state(state(func))
                for k, z in enumerate(levels):
                    sc.draw(TOPO_TRIS, rect(0, 0, 32, 32, z, color(10 * func + k)))
                for k, z in enumerate(reversed(levels)):
                    sc.draw(TOPO_TRIS, rect(32, 0, 64, 32, z, color(10 * func + k + 5)))

            layout = self.layout(clear_depth=self.CLEAR.get(func, Z_MAX))
            await self.run_pass(env, body, expect=func not in (NOTEQUAL, ALWAYS), layout=layout,
                                tag=FUNC_NAMES[func])


# 2. SHARED EDGES, A PARTLY COVERED BLOCK, BACK-TO-BACK BLOCKS

@pyuvm.test()
class test_hiz_shared_edge(HizTest):
    seed = 32

    async def scenario(self, env):
        # two triangles whose shared diagonal runs through blocks narrow them together
        def shared(sc):
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x300000, color(1)))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x500000, color(2)))
        await self.run_pass(env, shared, tag="shared edge")

        # one triangle leaves the blocks on its hypotenuse partly uncovered, which keep the layer behind
        def single(sc):
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, [Vtx(0, 0, z=0x300000, attrs=color(3)), Vtx(64, 0, z=0x300000, attrs=color(3)),
                                Vtx(0, 64, z=0x300000, attrs=color(3))])
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x500000, color(4)))
        await self.run_pass(env, single, tag="one triangle")

        # each block narrowed by two one-block triangles and tested by the next primitive in the stream
        def one_block(sc):
            sc.set_state(state(LESS))
            verts = []
            for by in range(8):
                for bx in range(8):
                    x, y = 8 * bx, 8 * by
                    verts += rect(x, y, x + 8, y + 8, 0x200000 + 0x1000 * (bx + 8 * by), color(bx + by))
                    verts += rect(x, y, x + 8, y + 8, 0x600000, color(7))
            sc.draw(TOPO_TRIS, verts)
        await self.run_pass(env, one_block, tag="one block")


# 3. A WIDENING DRAW BETWEEN LAYERS

@pyuvm.test()
class test_hiz_widening(HizTest):
    seed = 33

    async def scenario(self, env):
        def body(sc):
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x300000, color(1)))
            # raise part of the target behind the layer, through the middle of blocks
            sc.set_state(state(GREATER))
            sc.draw(TOPO_TRIS, rect(4, 4, 28, 20, 0x700000, color(2)))
            sc.draw(TOPO_TRIS, [Vtx(36, 36, z=0x500000, attrs=color(3)), Vtx(60, 40, z=0x900000, attrs=color(3)),
                                Vtx(40, 60, z=0x680000, attrs=color(3))])
            # between the layer and the raised depths: kept where raised, dropped elsewhere
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x480000, color(4)))
            # a second layer nearer than all, then one behind it
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x100000, color(5)))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x200000, color(6)))
        await self.run_pass(env, body)


# 4. STENCIL WITH KEEP AND WITH A CHANGING FAIL OPERATION

@pyuvm.test()
class test_hiz_stencil(HizTest):
    seed = 34

    async def scenario(self, env):
        def body(sc):
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x300000, color(1)))
            # a stencil draw in front widens the range but joins no layer
            sc.set_state(state(LESS, stencil_en=1, stencil_func=ALWAYS, stencil_zpass=2, stencil_ref=7))
            sc.draw(TOPO_TRIS, rect(4, 4, 20, 12, 0x100000, color(2)))
            # behind with both fail operations keep: tested and dropped
            sc.set_state(state(LESS, stencil_en=1, stencil_func=ALWAYS, stencil_zpass=2, stencil_ref=9))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x500000, color(3)))
            # behind with a depth-fail increment: never tested
            sc.set_state(state(LESS, stencil_en=1, stencil_func=ALWAYS, stencil_zfail=INCR))
            sc.draw(TOPO_TRIS, rect(0, 0, 36, 64, 0x500000, color(4)))
            # a stencil test that always fails, with an invert: never tested
            sc.set_state(state(LESS, stencil_en=1, stencil_func=NEVER, stencil_sfail=INVERT))
            sc.draw(TOPO_TRIS, rect(28, 0, 64, 64, 0x500000, color(5)))
            # stencil readout
            for ref, k in ((1, 6), (0xFF, 7), (0xFE, 8), (7, 9)):
                sc.set_state(DrawState(stencil_en=1, stencil_func=EQUAL, stencil_ref=ref))
                sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0, color(k)))
        await self.run_pass(env, body)


# 5. LATE DRAWS WITH KILLS

@pyuvm.test()
class test_hiz_late_kills(HizTest):
    seed = 35
    kill_rate = 80

    async def scenario(self, env):
        rng = random.Random(3501)

        def body(sc):
            # an early layer on the left, a late layer with kills on the right
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 32, 64, 0x300000, color(1)))
            sc.set_state(state(LESS, late_z=1, shade_ext=1, attr_count=2))
            sc.draw(TOPO_TRIS, ext_rect(rng, 32, 0, 64, 64, 0x300000))
            # late and early draws with kills behind both: dropped on the left only
            sc.set_state(state(LESS, late_z=1, shade_ext=1, attr_count=2, msaa4=1, sample_pos=POS4))
            sc.draw(TOPO_TRIS, ext_rect(rng, 0, 0, 64, 64, 0x500000))
            sc.set_state(state(LEQUAL, shade_ext=1, attr_count=2))
            sc.draw(TOPO_TRIS, ext_rect(rng, 0, 0, 64, 64, 0x600000))
            # a late layer nearer than both, then a late draw behind it
            sc.set_state(state(LESS, late_z=1, shade_ext=1, attr_count=1))
            sc.draw(TOPO_TRIS, ext_rect(rng, 8, 8, 56, 56, 0x100000, 1))
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x200000, color(2)))
        await self.run_pass(env, body)


# 6. RESTART OF A LAYER BY A RAISING DRAW

class RestartTest(HizTest):
    """Two halves of a layer meet inside the blocks of pixel columns 8 to 15. Between them a raising draw
    writes a far depth over the left half's part of those blocks while their range is still at the clear
    depth, and a draw between the two depths then follows: kept in those blocks, because the raise emptied
    their layer."""

    width = height = 32
    raise_state = None

    async def scenario(self, env):
        def body(sc):
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 12, 32, 0x300000, color(1)))
            sc.set_state(self.raise_state)
            sc.draw(TOPO_TRIS, rect(8, 0, 12, 32, 0xA00000, color(2)))
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(12, 0, 32, 32, 0x300000, color(3)))
            sc.draw(TOPO_TRIS, rect(0, 0, 32, 32, 0x600000, color(4)))
        await self.run_pass(env, body)


@pyuvm.test()
class test_hiz_restart_not_equal(RestartTest):
    # An early not-equal draw also joins the new layer with its own pmax, so under a down layer the narrowing
    # stays safe even without the restart. The up layer of the next test needs it.
    seed = 36
    raise_state = state(NOTEQUAL)


@pyuvm.test()
class test_hiz_restart_not_equal_up(RestartTest):
    # The same under a greater layer with the clear depth at 0, where a not-equal draw of a smaller depth
    # leaves zlo at the clear depth and must empty the up layer
    seed = 49

    async def scenario(self, env):
        def body(sc):
            sc.set_state(state(GREATER))
            sc.draw(TOPO_TRIS, rect(0, 0, 12, 32, 0xA00000, color(1)))
            sc.set_state(state(NOTEQUAL))
            sc.draw(TOPO_TRIS, rect(8, 0, 12, 32, 0x300000, color(2)))
            sc.set_state(state(GREATER))
            sc.draw(TOPO_TRIS, rect(12, 0, 32, 32, 0xA00000, color(3)))
            sc.draw(TOPO_TRIS, rect(0, 0, 32, 32, 0x600000, color(4)))
        await self.run_pass(env, body, layout=self.layout(clear_depth=0))


@pyuvm.test()
class test_hiz_restart_always_late(RestartTest):
    seed = 37
    raise_state = state(ALWAYS, late_z=1)


@pyuvm.test()
class test_hiz_restart_always_stencil(RestartTest):
    seed = 38
    raise_state = state(ALWAYS, stencil_en=1, stencil_func=ALWAYS, stencil_zpass=2, stencil_ref=3)


# 7. AN ANTI-ALIASED LINE THAT FILLS A FINE MASK BUT NOT ITS COVERAGE

@pyuvm.test()
class test_hiz_smooth_line(HizTest):
    # The layer covers pixel rows 0 to 27. A horizontal anti-aliased line one pixel wide at y = 30 has
    # rows 28 to 31 in its widened band, and coverage only on rows 29 and 30, so rows 28 and 31 keep the
    # clear depth and the draw behind must be kept in the bottom blocks.
    width = height = 32
    seed = 39

    async def scenario(self, env):
        def body(sc):
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 32, 28, 0x300000, color(1)))
            sc.set_state(state(LESS, line_mode=2, line_width=16, msaa4=1, sample_pos=POS4))
            sc.draw(TOPO_LINES, [Vtx(-4, 30, z=0x300000, attrs=color(2)), Vtx(36, 30, z=0x300000, attrs=color(2))])
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 32, 32, 0x600000, color(3)))
        await self.run_pass(env, body)


# 8. DEPTH WRITE OFF

@pyuvm.test()
class test_hiz_depth_write_off(HizTest):
    seed = 40

    async def scenario(self, env):
        def body(sc):
            # a layer that writes no depth narrows nothing
            sc.set_state(state(LESS, write=0))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x300000, color(1)))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x500000, color(2)))
            # a draw that writes no depth behind a written layer is still tested
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 32, 0x400000, color(3)))
            sc.set_state(state(LESS, write=0))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x480000, color(4)))
            sc.set_state(state(GEQUAL, write=0))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x380000, color(5)))
        await self.run_pass(env, body)


# 9. CLIP RECTANGLES CUTTING BLOCKS

@pyuvm.test()
class test_hiz_clip(HizTest):
    seed = 41

    async def scenario(self, env):
        clip = [(3, 5, 61, 58), (20, 20, 29, 27), (0, 0, 0, 0), (40, 0, 64, 64)] + [(0, 0, 0, 0)] * 4

        def body(sc):
            sc.set_state(state(LESS, clip_en=0x3, clip_excl=0x2))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x300000, color(1)))
            sc.set_state(state(LESS))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x500000, color(2)))
            # a clip that leaves the draw no sample in some blocks
            sc.set_state(state(LESS, clip_en=0x9, clip_excl=0x8))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x200000, color(3)))
            sc.set_state(state(LESS, clip_en=0x1))
            sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x280000, color(4)))
        await self.run_pass(env, body, layout=self.layout(clip=clip))


# 10. 1X AND 4X WITH PROGRAMMABLE SAMPLE POSITIONS

@pyuvm.test()
class test_hiz_msaa(HizTest):
    # The layer leaves a gap from x = 8 to 8.5 pixels. Samples at x offset 15 in pixel column 8 lie right of
    # it and those at offsets 0 and 3 inside it, so only the 1x layer sampled at (15, 15) fills the blocks of
    # columns 8 to 15, and only there is the draw behind it dropped.
    seed = 42

    async def scenario(self, env):
        for msaa, pos in ((1, CORNERS), (0, ((15, 15),) * 4), (1, POS4), (0, ((0, 0),) * 4)):
            def body(sc, msaa=msaa, pos=pos):
                sc.set_state(state(LESS, msaa4=msaa, sample_pos=pos))
                sc.draw(TOPO_TRIS, rect(8.5, 0, 64, 64, 0x300000, color(1)))
                sc.draw(TOPO_TRIS, rect(0, 0, 8, 64, 0x300000, color(2)))
                sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x500000, color(3)))
                sc.set_state(state(LESS, msaa4=1 - msaa, sample_pos=CORNERS))
                sc.draw(TOPO_TRIS, rect(1.5, 2.25, 62.5, 61.75, 0x400000, color(4)))
            await self.run_pass(env, body, tag=f"{4 if msaa else 1}x at {pos[0]}")


# 11. LINES AND POINTS

@pyuvm.test()
class test_hiz_lines_points(HizTest):
    # Wide lines of eight pixels fill the top half block row by block row, points of eight pixels fill
    # the bottom half block by block, and aliased lines and points behind them are dropped.
    seed = 43

    async def scenario(self, env):
        def body(sc):
            sc.set_state(state(LESS, line_mode=1, line_width=128))
            verts = []
            for row in range(4):
                verts += [Vtx(-1, 8 * row + 4, z=0x300000, attrs=color(row)),
                          Vtx(65, 8 * row + 4, z=0x300000, attrs=color(row))]
            sc.draw(TOPO_LINES, verts)
            sc.set_state(state(LESS, point_size=128, msaa4=1, sample_pos=CORNERS))
            sc.draw(TOPO_POINTS, [Vtx(8 * bx + 4, 32 + 8 * by + 4, z=0x300000, attrs=color(bx + by))
                                  for by in range(4) for bx in range(8)])
            sc.set_state(state(LESS))
            sc.draw(TOPO_LINE_STRIP, [Vtx(1, 1, z=0x400000, attrs=color(5)), Vtx(62, 9, z=0x400000, attrs=color(5)),
                                      Vtx(3, 60, z=0x500000, attrs=color(5)), Vtx(60, 62, z=0x600000, attrs=color(5))])
            sc.set_state(state(LEQUAL, line_mode=1, line_width=40))
            sc.draw(TOPO_LINES, [Vtx(30, -2, z=0x380000, attrs=color(6)), Vtx(33, 66, z=0x380000, attrs=color(6))])
            sc.set_state(state(LESS, point_size=40))
            sc.draw(TOPO_POINTS, [Vtx(7 * k + 2, 9 * k + 1, z=0x400000, attrs=color(8)) for k in range(8)])
            # a point across four tiles in front
            sc.draw(TOPO_POINTS, [Vtx(31.5, 31.5, z=0x100000, attrs=color(9))])
        await self.run_pass(env, body)


# 12. A PRIMITIVE EXACTLY AT A RANGE BOUNDARY

@pyuvm.test()
class test_hiz_range_boundary(HizTest):
    # Probes that write no depth at exactly the layer's depth: the strict functions drop, the non-strict
    # ones keep and draw, and equal keeps at the depth and drops one step off it on either side.
    seed = 44
    LEVEL = 0x5A5A5A

    async def scenario(self, env):
        z = self.LEVEL
        for layer, clear, probes in (
                (LESS, Z_MAX, ((LESS, z, 1), (LEQUAL, z, 2), (EQUAL, z, 3), (EQUAL, z + 1, 4), (EQUAL, z - 1, 5))),
                (GREATER, 0, ((GREATER, z, 1), (GEQUAL, z, 2), (EQUAL, z, 3), (EQUAL, z + 1, 4),
                              (EQUAL, z - 1, 5)))):
            def body(sc, layer=layer, probes=probes):
                sc.set_state(state(layer))
                sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, z, color(0)))
                for func, depth, k in probes:
                    sc.set_state(state(func, write=0))
                    sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, depth, color(k)))
            await self.run_pass(env, body, layout=self.layout(clear_depth=clear), tag=FUNC_NAMES[layer])


# 13. THE CLEAR DEPTH AT BOTH ENDS OF THE RANGE

@pyuvm.test()
class test_hiz_clear_ends(HizTest):
    seed = 45

    async def scenario(self, env):
        for clear, probes in (
                (0, ((LESS, 0, 1), (LESS, 0x800000, 2), (LEQUAL, 0, 3), (LEQUAL, 1, 4), (GREATER, 0, 5),
                     (GREATER, 1, 6), (GEQUAL, 0, 7))),
                (Z_MAX, ((GREATER, Z_MAX, 1), (GREATER, 0x800000, 2), (GEQUAL, Z_MAX, 3), (GEQUAL, Z_MAX - 1, 4),
                         (LESS, Z_MAX, 5), (LESS, Z_MAX - 1, 6), (LEQUAL, Z_MAX, 7)))):
            def body(sc, probes=probes):
                for func, depth, k in probes:
                    sc.set_state(state(func, write=0))
                    sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, depth, color(k)))
            await self.run_pass(env, body, layout=self.layout(clear_depth=clear), tag=f"clear {clear:#x}")


# 14. ABORT IN MID-TILE

@pyuvm.test()
class test_hiz_abort(HizTest):
    seed = 46
    kill_rate = 24

    def hidden_pass(self, sc, rng, value):
        sc.begin_pass(self.layout(), hiz=True)
        sc.set_state(state(LESS))
        sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x200000, color(1)))
        for k in range(6):
            sc.set_state(state(LESS, late_z=k % 2, shade_ext=1, attr_count=2))
            sc.draw(TOPO_TRIS, ext_rect(rng, 0, 0, 64, 64, 0x300000 + 0x10000 * k))
            sc.draw(TOPO_TRIS, ext_rect(rng, 4 * k, 3 * k, 40 + 4 * k, 30 + 5 * k, 0x100000 + 0x8000 * k))
        sc.end_pass()
        fence = (sc.fence_ptr, value)
        sc.fence(value)
        return fence

    async def scenario(self, env):
        sc, rng = self.scene, random.Random(4601)

        env.model.abort_plan[env.model.begin_count] = PASS_HOST_ABORT
        fence = self.hidden_pass(sc, rng, 0x4AA0)
        before = env.bound.cycle
        passes = await env.start_frame(sc)
        for _ in range(100_000):
            await RisingEdge(env.clk)
            opened = [cycle for cycle, _ in env.bound.open.values() if cycle > before]
            if opened and env.bound.cycle > max(opened) + 40 and sig_int(env.dut.sh_out_valid):
                break
        else:
            env._fail("no tile window of the pass was open to abort in")
            return
        await env.wr(REG_CTRL, 3)
        env.log.info(f"abort {env.memory.cycle - env.doorbell} cycles after the doorbell, "
                     f"{env.shader.accepted - env.shader.returned} quads at the shading stage")
        if not await env.wait_fence_or_fail(*fence, 60_000, "aborted pass"):
            return
        await env.check_abort(passes[0], fence, PASS_HOST_ABORT, 0, render=True)
        word = await env.rd(REG_HIZ_DROPPED)
        env.log.info(f"HIZ_DROPPED after the abort {word:#010x}")
        if word & VALID:
            env._fail(f"HIZ_DROPPED {word:#010x} after an aborted pass, expected bit 31 clear")
        whole = passes[0].get("hiz_dropped")
        if whole is None or word & ~VALID > whole:
            env._fail(f"HIZ_DROPPED counts {word & ~VALID} blocks dropped before the abort, the whole pass drops "
                      f"{whole}")

        # a completed pass reads valid again
        self.hidden_pass(sc, rng, 0x4AA1)
        passes = await env.run_frame(sc)
        if passes:
            await check_dropped(env, passes[-1], True, True, "after the abort")


# 15. EFFECT ON HIDDEN LAYERS

@pyuvm.test()
class test_hiz_effect(HizTest):
    # An opaque panel in front of many screen-sized triangles, and triangles whose function never passes
    # against the clear depth, with the flag clear and then set. The tile-bound monitor checks every
    # window of both passes.
    seed = 47
    layers = 12

    def body(self, sc):
        rng = random.Random(4701)
        sc.set_state(state(GREATER, shade_ext=1, attr_count=2))
        for k in range(3):
            sc.draw(TOPO_TRIS, ext_rect(rng, -8, -8, 72, 72, 0x100000 * (k + 1)))
        sc.set_state(state(LESS))
        sc.draw(TOPO_TRIS, rect(-2, -2, 66, 66, 0x080000, (0.2, 0.4, 0.6, 1.0)))
        for k in range(self.layers):
            sc.set_state(state(LEQUAL if k % 3 else LESS, late_z=k % 2, shade_ext=1, attr_count=2,
                               msaa4=k % 2, sample_pos=POS4))
            x, y = rng.uniform(-40, -1), rng.uniform(-40, -1)
            sc.draw(TOPO_TRIS, [Vtx(x, y, z=0x200000 + 0x10000 * k, rhw=1.0, attrs=(0.5, -0.5)),
                                Vtx(x + 300, y + rng.uniform(0, 20), z=0x300000, rhw=0.8, attrs=(1.0, 0.0)),
                                Vtx(x + rng.uniform(0, 20), y + 300, z=0x280000, rhw=1.2, attrs=(0.0, 1.0))])

    async def scenario(self, env):
        results, per_tile = {}, {}
        for hiz in (False, True):
            sent = env.shader.accepted
            start = len(env.bound.results)
            passes = await self.run_pass(env, self.body, hiz=hiz, expect=hiz)
            windows = env.bound.results[start:]
            if not passes or not windows:
                env._fail(f"no tile windows with the flag {'set' if hiz else 'clear'}")
                return
            cycles = sum(w.cycles for w in windows)
            margin = min(w.allowance - w.cycles for w in windows)
            results[hiz] = (cycles, margin, env.shader.accepted - sent, len(windows))
            per_tile[hiz] = {w.tile: w.cycles - w.stall for w in windows}
        (off_cycles, off_margin, off_quads, tiles), (on_cycles, on_margin, on_quads, _) = results[False], results[True]
        detail = f"{tiles} tiles of 64x64, a panel in front of {self.layers} screen-sized triangles"
        env.figure("window_cycles_clear", off_cycles, "cycles", None, f"summed tile windows, flag clear, {detail}")
        env.figure("window_cycles_set", on_cycles, "cycles", None, f"summed tile windows, flag set, {detail}")
        env.figure("worst_margin_clear", off_margin, "cycles", 0, "least allowance left by a window, flag clear")
        env.figure("worst_margin_set", on_margin, "cycles", 0, "least allowance left by a window, flag set")
        env.figure("sh_out_quads_clear", off_quads, "quads", None, "quads sent on sh_out, flag clear")
        env.figure("sh_out_quads_set", on_quads, "quads", None, "quads sent on sh_out, flag set")
        env.figure("quads_saved", off_quads - on_quads, "quads", None, "sh_out quads of the flag clear less set")
        for tile, cycles in per_tile[True].items():
            if cycles > per_tile[False].get(tile, cycles):
                env._fail(f"tile {tile}: window of {cycles} cycles with the flag set, {per_tile[False][tile]} "
                          f"with it clear")
        if on_cycles >= off_cycles:
            env._fail(f"windows sum to {on_cycles} cycles with the flag set, {off_cycles} with it clear")
        if on_quads >= off_quads:
            env._fail(f"{on_quads} quads sent to shading with the flag set, {off_quads} with it clear")


# 16. QUAD RATE WITH THE FLAG SET

class HizQuadRate(QuadRateTest):
    """The quad-rate scenes of test_rast_sys with the flag set in their pass."""

    def make_scene(self):
        sc = super().make_scene()
        force_hiz(sc)
        return sc

    async def scenario(self, env):
        passes = await env.run_frame(self.scene)
        rate = env.sustained_rate()
        if rate is None:
            env._fail("no tile windows seen")
            return
        quads, span = rate
        env.figure("quads_per_clock", quads / span, "quads/clock", 0.9,
                   f"{quads} quads in {span} cycles from the first window open to the last color write, "
                   f"depth complexity {self.layers}, {'external shading' if self.shaded else 'Gouraud bypass'}, "
                   f"hierarchical depth on")
        if quads < 0.9 * span:
            env._fail(f"{quads / span:.3f} quads per clock with the flag set, target 0.9")
        if passes:
            await check_dropped(env, passes[-1], True, None)


@pyuvm.test()
class test_hiz_quads_per_clock(HizQuadRate):
    seed = 20


@pyuvm.test()
class test_hiz_quads_per_clock_depth1(HizQuadRate):
    seed = 21
    layers = 1


@pyuvm.test()
class test_hiz_quads_per_clock_shaded(HizQuadRate):
    seed = 22
    shaded = True


@pyuvm.test()
class test_hiz_quads_per_clock_shaded_depth1(HizQuadRate):
    seed = 23
    layers = 1
    shaded = True


# 17. RESET IN MID-PASS

@pyuvm.test()
class test_hiz_reset_mid_pass(HizTest):
    # A reset alone while quads of a pass with the flag set are at the shading stage. A read of
    # HIZ_DROPPED and the ring's first register writes are waiting when reset ends, and the ring starts
    # with a BEGIN_PASS with the flag set.
    seed = 48
    kill_rate = 16

    def hidden(self, sc, rng):
        sc.set_state(state(LESS))
        sc.draw(TOPO_TRIS, rect(0, 0, 64, 64, 0x200000, color(1)))
        for k in range(4):
            sc.set_state(state(LESS, late_z=k % 2, shade_ext=1, attr_count=2))
            sc.draw(TOPO_TRIS, ext_rect(rng, 0, 0, 64, 64, 0x100000 + 0x20000 * k))
            sc.draw(TOPO_TRIS, ext_rect(rng, 0, 0, 64, 64, 0x300000))

    async def scenario(self, env):
        dut, sc, rng = env.dut, self.scene, random.Random(4801)
        await self.run_pass(env, lambda s: self.hidden(s, rng))

        sc.begin_pass(self.layout(), hiz=True)
        self.hidden(sc, rng)
        sc.end_pass()
        sc.fence(0x4AB0)
        await env.start_frame(sc)
        for _ in range(20_000):
            await RisingEdge(env.clk)
            if sig_int(dut.sh_out_valid) and env.shader.accepted > env.shader.returned + 4:
                break
        else:
            env._fail("no quads at the shading stage to reset under")
        env.log.info(f"reset {env.memory.cycle - env.doorbell} cycles after the doorbell, "
                     f"{env.shader.accepted - env.shader.returned} quads in flight")
        env.rst.value = 0
        await ClockCycles(env.clk, 4)

        env.model = Model(env.memory.mem, env.shade_seed, env.kill_rate)
        env.wptr, env.started = 0, False
        env.quads.passes, env.bound.passes = [], []
        env.quads.drop_partial()
        fresh = Scene()
        fresh.mem[:] = env.memory.mem
        layout = self.layout()
        fresh.begin_pass(layout, hiz=True)
        self.hidden(fresh, rng)
        fresh.end_pass()
        fresh.fence_ptr = FENCE_BASE + 0x80
        fresh.fence(0x4AB1)

        read = cocotb.start_soon(env.lite.read_dword(REG_HIZ_DROPPED))
        frame = cocotb.start_soon(env.run_frame(fresh))
        env.rst.value = 1
        edge, released, read_taken, write_taken = 0, None, None, None
        while (read_taken is None or write_taken is None) and edge < 32:
            await RisingEdge(env.clk)
            edge += 1
            if released is None and sig_int(dut.rst_n):
                released = edge
            if read_taken is None and sig_int(dut.s_axil_arvalid) and sig_int(dut.s_axil_arready):
                read_taken = edge
            if write_taken is None and sig_int(dut.s_axil_awvalid) and sig_int(dut.s_axil_awready):
                write_taken = edge
        word = await read
        env.log.info(f"internal reset released at edge {released}, HIZ_DROPPED read taken at edge {read_taken} "
                     f"({word:#010x}), first register write at edge {write_taken}")
        if read_taken is None or released is None or read_taken > released + 1:
            env._fail(f"HIZ_DROPPED read presented in the first cycle after reset taken at edge {read_taken}")
        if word:
            env._fail(f"HIZ_DROPPED {word:#010x} right after reset, expected 0")
        if write_taken is None:
            env._fail("no register write taken in the first cycles after reset")
        passes = await frame
        if passes:
            await check_dropped(env, passes[-1], True, True, "after reset")
