Specification
=============

Mandya-RAST is a sort-middle tile renderer. A pass runs in two phases that never overlap. In the geometry phase the command processor walks the ring, primitive assembly fetches vertices, setup turns each primitive into a setup record, and the binner writes the record once to memory and appends its address to the bin list of every tile it touches. In the render phase the tile scheduler walks the tiles, reads each bin list in order, and streams the records through the rasterizer, interpolator, depth and color back end into one half of a double-buffered tile buffer, while the other half is resolved and stored. The ports, registers and memory formats are in ``interface.rst``. This note fixes the arithmetic, which coverage, depth and Gouraud color follow bit for bit, and the budgets.

All arithmetic below is on integers of unlimited width unless a width is given. ``>>`` is an arithmetic shift (floor division by a power of two). ``clamp(v, lo, hi)`` limits v to the closed range.

Coordinates
-----------

Screen positions are in 1/16 pixel, called subpixel units. Pixel (px, py) covers the subpixel square ``[16*px, 16*px + 16) x [16*py, 16*py + 16)``. Y grows downward.

Vertex x and y arrive in 1/256 pixel. A vertex is inside the guard band when ``-16384*256 <= x <= 16384*256`` and the same for y. Setup snaps it to subpixels: ``X = (x + 8) >> 4``, ``Y = (y + 8) >> 4``. A snapped coordinate fits 20 bits signed.

Samples
~~~~~~~

The draw state holds four sample positions ``(sx[s], sy[s])`` in 1/16 pixel, each 0 to 15. Sample s of pixel (px, py) is at ``(16*px + sx[s], 16*py + sy[s])``. In a 4x draw each of the four samples is evaluated. In a 1x draw only sample 0's position is evaluated. Its coverage and its depth apply to all four stored samples of the pixel, and each stored sample is then tested and written with that depth as in a 4x draw. The tile buffer always stores four samples per pixel.

Triangles
---------

Assembly and setup
~~~~~~~~~~~~~~~~~~

Primitive assembly produces triangles ``(v0, v1, v2)``: for a list, vertices ``3i, 3i+1, 3i+2``. For a strip, triangle i is ``(i, i+1, i+2)`` for even i and ``(i+1, i, i+2)`` for odd i. For a fan, ``(0, i+1, i+2)``. Lines: list ``(2i, 2i+1)``, strip ``(i, i+1)``. Points: ``i``. With restart enabled in an indexed draw, an index equal to the restart index ends the current strip, fan or list and starts a new one after it. Incomplete primitives are dropped.

A triangle with any vertex outside the guard band is rejected and counted in ``CNT_REJECT``. Otherwise, with snapped vertices::

    area2 = (X1 - X0)*(Y2 - Y0) - (X2 - X0)*(Y1 - Y0)

A triangle with ``area2 = 0`` is dropped. It is front-facing when ``area2 > 0`` and ``front_cw = 0``, or ``area2 < 0`` and ``front_cw = 1``. Back faces are culled with ``cull = 1``, front faces with ``cull = 2``. Dropped and culled triangles are counted in ``CNT_CULL``. When ``area2 < 0`` setup swaps v1 and v2 (with all their data) and negates ``area2``, so that from here ``area2 > 0``. Vertex v0 stays in place and is the reference point of every plane.

Edge functions
~~~~~~~~~~~~~~

For the edges ``(a, b)`` = (v0, v1), (v1, v2), (v2, v0)::

    A = Ya - Yb
    B = Xb - Xa
    E(X, Y) = A*(X - Xa) + B*(Y - Ya)

Inside the triangle all three edge functions are positive. A sample on an edge (``E = 0``) is covered when the edge is a top or left edge, that is when ``A > 0``, or ``A = 0`` and ``B > 0``. A sample is covered when the test passes for all three edges and for the clip rectangles. Two triangles that share an edge have opposite A and B on it, so a sample on the shared edge is covered by exactly one of them.

Bounding box
~~~~~~~~~~~~

The pixel bounding box is ``xmin = min(X) >> 4``, ``xmax = max(X) >> 4``, and the same for y, then clipped to ``[0, width-1] x [0, height-1]``. In conservative mode ``xmin = ((min(X) + 15) >> 4) - 1`` and likewise ``ymin``, before clipping. A primitive whose box is empty after clipping is dropped and counted in ``CNT_CULL``. No sample outside the box is covered, whatever the edge functions say.

Conservative mode
~~~~~~~~~~~~~~~~~

In conservative mode (``fill = 1``) a pixel is covered when it lies in the conservative bounding box and, for each edge, ``E >= 0`` at the corner of the closed pixel square ``[16*px, 16*px+16] x [16*py, 16*py+16]`` where E is largest (x corner ``16*px + 16`` when ``A > 0``, else ``16*px``; y corner ``16*py + 16`` when ``B > 0``, else ``16*py``). All four samples of a covered pixel are covered, in 1x and 4x draws alike. Sample positions play no part.

Outline mode
~~~~~~~~~~~~

In outline mode (``fill = 2``) a triangle passes the guard band, zero-area and cull tests above, and then each edge whose flag is set is drawn as a line with the draw's line mode. The flag of edge (va, vb) is the edge flag of va, with the edges taken in the order (v0, v1), (v1, v2), (v2, v0) after the swap. The lines of one triangle are drawn in that order and each is its own primitive with its own sequence number.

Lines and points
----------------

A line from P0 to P1 (snapped) with ``DX = X1 - X0``, ``DY = Y1 - Y0`` is x-major when ``|DX| >= |DY|``. A line with ``DX = DY = 0`` is dropped and counted in ``CNT_CULL``. Lines are never culled for winding and are always front-facing. A line with an end outside the guard band, or a point outside it, is rejected and counted in ``CNT_REJECT``.

An x-major line covers a sample (X, Y) when both::

    -H*|DX| <= sign(DX) * (DX*(Y - Y0) - DY*(X - X0)) < H*|DX|
    X0 <= X < X1   when DX > 0,   X1 < X <= X0   when DX < 0

A y-major line uses the same with x and y exchanged::

    -H*|DY| <= sign(DY) * (DY*(X - X0) - DX*(Y - Y0)) < H*|DY|
    Y0 <= Y < Y1   when DY > 0,   Y1 < Y <= Y0   when DY < 0

H is the half width in subpixels measured along the minor axis: 8 for aliased lines, ``line_width >> 1`` for wide and anti-aliased lines (at least 1 and at most 4095, which the 12-bit field of the record holds). These are four edge functions: two sides and two caps. An aliased line with the sample at the pixel centre covers exactly one pixel per column (x-major) along its length, the pixel whose centre is nearest the line, and the half-open caps make the joint of two strip segments belong to the second. This is the diamond-exit rule taken as one edge function plus a pixel count, with its end rule made half-open.

A point at (X0, Y0) with ``S = point_size >> 1`` (at least 1 and at most 4095) covers the samples with ``X0 - S <= X < X0 + S`` and ``Y0 - S <= Y < Y0 + S``.

The bounding box of a line or point is the pixel box of its four corners, computed as for triangles from the minimum and maximum subpixel coordinates of the corners. For an anti-aliased line the box holds its whole widened band (below) with no division: the caps are moved 8 subpixels outward along the major axis, and the corners lie ``H + 24`` either side of the unmoved ends along the minor axis, since at a moved cap the band's minor extent of ``H + 16`` can shift by up to 8 subpixels with the slope.

Stipple
~~~~~~~

With ``stipple_en`` the pixel of a line at major-axis index k (``k = 0`` for the pixel column or row holding the start, counting toward the end) is drawn when bit ``((s0 + k) / f) mod 16`` of the pattern is set, with ``f = stipple_factor + 1``. ``s0`` is 0 at the start of each draw and of each line list entry. In a line strip and in outline mode ``s0`` of a line is ``s0`` of the line before plus that line's pixel count along its major axis, ``|(X1 >> 4) - (X0 >> 4)|`` for an x-major line (Y for a y-major one). An outline edge whose flag is clear is not drawn and adds nothing. A restart index starts the count at 0 again, and a primitive dropped before its box is formed (a rejected line or triangle, a line of zero length, a zero-area or culled triangle, or one with no edge flag set) adds nothing to it. ``s0`` is kept modulo 2^16, the width of its field in the setup record. The division is by a small constant of the draw and is carried out by counting in hardware. A pixel of an anti-aliased line before its start column (k < 0) may take any bit of the pattern, since its area inside the ideal band is zero. Points ignore stipple.

Anti-aliased lines
~~~~~~~~~~~~~~~~~~

An anti-aliased line is a wide line (half width H) whose pixels get a coverage value instead of sample coverage. Its pixels are those whose square intersects the band of half width ``H + 16`` around the line between the caps extended by 8 subpixels. The coverage of a pixel approximates the area of the pixel square inside the ideal band of width ``line_width``, measured along the minor axis as H is, between the caps, and is given as an 8-bit value (255 full). It must be within 1/16 of the exact area. The coverage multiplies the fragment's alpha before blending: ``a' = mul255(a, cov)``. Only a pixel whose open square passes the three tests of the block test (Hierarchical depth) can get a non-zero coverage, and all four samples of a pixel with non-zero coverage are covered.

Clip rectangles
---------------

Each of the eight clip rectangles of the pass covers pixels ``x0 <= px < x1``, ``y0 <= py < y1``. With ``clip_en`` set, a pixel passes when it lies in at least one enabled inclusive rectangle (if any is enabled) and in no enabled exclusive rectangle. A pixel that fails loses all its samples.

Reciprocal
----------

Setup divides by ``area2`` (triangles) or ``L = DX*DX + DY*DY`` (lines) once per primitive, through a reciprocal. For an integer ``a >= 1``, let ``e = floor(log2(a))`` and normalize::

    M = a << (31 - e)       when e <= 31
    M = a >> (e - 31)       when e > 31         (2^31 <= M < 2^32)

Seed from a 128-entry table indexed by the seven bits under the leading one::

    i    = (M >> 24) - 128
    SEED = (2^24 // (257 + 2*i) + 1) >> 1        (// is integer division of constants)
    r    = SEED << 16

Two Newton-Raphson steps, each::

    p = M * r
    d = (2^63 - p) >> 31
    r = (r * d) >> 31

The result r approximates ``2^62 / M``. A plane gradient with numerator ``n`` (signed) and ``F = 16`` fraction bits is::

    g = (n * r + 2^(14 + e)) >> (15 + e)

then clamped to the gradient field's signed range.

Planes
------

Depth
~~~~~

For a triangle, with ``dZ1 = Z1 - Z0`` and ``dZ2 = Z2 - Z0``::

    nx = dZ1*(Y2 - Y0) - dZ2*(Y1 - Y0)
    ny = dZ2*(X1 - X0) - dZ1*(X2 - X0)

and ``gx``, ``gy`` from the reciprocal of ``area2``, 40 bits signed. For a line, ``nx = (Z1 - Z0)*DX`` and ``ny = (Z1 - Z0)*DY`` with the reciprocal of L. A point has ``gx = gy = 0``. The depth of a sample at (X, Y) is::

    z = clamp((Z0 * 2^16 + gx*(X - X0) + gy*(Y - Y0) + 2^15) >> 16, 0, 2^24 - 1)

Gouraud color
~~~~~~~~~~~~~

In Gouraud bypass each vertex color channel c is converted from binary32 f: NaN and ``f <= 0`` give 0, ``f >= 1`` gives 255, otherwise ``c = floor(f*255 + 1/2)`` computed exactly. Planes are formed as for depth, with 28-bit signed gradients. When the three (or two) vertices have the same color the record holds it as a constant and the gradients are zero. The color of a pixel is evaluated at its centre ``(16*px + 8, 16*py + 8)``, or, with ``centroid`` set in a 4x draw and a partly covered pixel, at its lowest-numbered covered sample::

    c = clamp((C0 * 2^16 + gx*(X - X0) + gy*(Y - Y0) + 2^15) >> 16, 0, 255)

Outside the primitive (a conservative pixel whose centre lies outside it) the clamp keeps the value in range. Lines and points in Gouraud bypass use the same formula with the line's planes, and points the constant color of their vertex.

Perspective-correct attributes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With external shading, setup forms binary32 planes of ``q_i = a_i * rhw`` and of rhw (the vertex's 1/w) over subpixel positions relative to the perspective reference vertex, the one with the smallest rhw (the lowest-numbered of equal ones), which the header names in ``persp_ref``. A plane is exact only at its reference, so the vertex where both planes are smallest is the one where they cannot cancel. Setup first multiplies every rhw of the primitive by one power of two, which leaves each quotient ``q_i / rhw`` as it is, so the planes depend on the ratios of the primitive's rhw and not on where in the normal range they lie. With D the biased exponent of its largest rhw less that of its smallest, the largest rhw is brought into [2^-24, 2^-23) where D <= 90, and otherwise the smallest into [2^-114, 2^-113), with the largest kept below 2^128. The smallest rhw therefore stays normal, and so does its product with every attribute of magnitude 2^-12 or more. No plane value, difference or gradient overflows for attributes below ``2^(220 - D)`` in magnitude, which takes in every finite attribute while D <= 92. The record's rhw plane and q planes hold the scaled values. The interpolator evaluates at the pixel centre, or centroid as above, ``a_i = q_i(X, Y) / rhw(X, Y)``, and clamps the result to the range of the primitive's vertex values of ``a_i``. The value sent on ``sh_out`` must lie within ``2^-12 * max(1, max |a_i|)`` of the exact perspective-correct value, computed in double precision from the snapped vertex positions and clamped the same way. Binary32 planes cannot hold this bound far from the reference vertex of a long sliver, where the gradients are large against the values, nor near a second small rhw (below), nor at a covered pixel whose centre lies outside a triangle on the level line of its rhw plane through the reference vertex, where rhw(X, Y) is as small as at that vertex. There the error is that of the planes, and the clamp bounds the value. An attribute of ``2^(220 - D)`` or more in magnitude can overflow a gradient, and then carries any value on ``sh_out``. Pixels with no covered sample carry any value.

The range is ordered as binary32 with both zeros equal, and subnormal values count as zeros. Where vertex values are equal in this order, either of their words can stand in the range. Without ``ranges`` in the header the interpolator takes the vertex values from its own planes at the vertex positions. There the rounding of each binary32 gradient is multiplied by the vertex's offset from the reference, which on a thin triangle, or where the rhw spread widely, can move a value read back by more than the bound. A triangle with external shading therefore carries its range in the record, with ``ranges`` set, when ``bitlen(W) + bitlen(H) - bitlen(|area2|) + E_max - E_mid >= 6``. W and H are the extents of its snapped vertex positions (largest less smallest X and Y, in subpixels), ``bitlen(n)`` is the number of bits of n without leading zeros, and E_max and E_mid are the biased exponents of its largest and its second smallest rhw. The rounding of the gradients moves a value read back by at most ``2^-9 * W*H / |area2| * rhw_max / rhw_mid`` times the bound, with rhw_max and rhw_mid those two rhw, so below the limit it stays under a quarter of the bound. A line's gradients run along it, so at its far end the rounding moves each plane by at most 2^-24 of the difference of its end values, and a line never needs ``ranges``. Near a second rhw far below the largest the planes also miss the bound on covered pixels, and ``ranges`` only keeps the values within the vertex range. Every rhw must be a positive normal binary32; for a primitive with any other rhw the attributes on ``sh_out`` carry any value, and coverage, depth and color are unaffected.

Depth and stencil
-----------------

Each stored sample holds depth in bits 23:0 and stencil in bits 31:24. For each covered sample, with ``zs`` the sample's depth and ``(zd, sd)`` the stored values:

* Stencil test (``stencil_en``): ``(stencil_ref & read_mask) FUNC (sd & read_mask)``. A failing sample applies ``stencil_sfail`` and loses coverage.
* Depth test (``depth_en``): ``zs FUNC zd``. A failing sample applies ``stencil_zfail`` and loses coverage. A passing sample applies ``stencil_zpass`` and, with ``depth_write``, stores ``zs``.
* Stencil updates write ``(sd & ~write_mask) | (new & write_mask)``, increments and decrements within 0 to 255.

With depth disabled the depth test passes and depth is not written. With stencil disabled the stencil test passes and stencil is not written. The test runs before shading (early) unless ``late_z`` is set. In a late draw the shading stage's kill mask removes samples before the test, and killed samples change neither depth nor stencil. In an early draw the kill mask removes only color writes, and depth and stencil are updated as if nothing were killed. The result never depends on the shading latency.

Hierarchical depth
------------------

With ``hiz`` set in ``BEGIN_PASS``, the rasterizer drops an 8x8 block of a primitive when none of its samples can pass the depth test, so a hidden surface costs one cycle a block instead of one a quad, and none of its quads reaches the interpolator, the shading stage or the depth unit. Every memory image is the same with the flag set and clear. The rules below are exact, so the reference model predicts every dropped block.

Blocks and their ranges
~~~~~~~~~~~~~~~~~~~~~~~

Block (bx, by) of tile (tx, ty), with bx and by from 0 to 3, holds the pixels ``32*tx + 8*bx`` to ``32*tx + 8*bx + 7`` and the same in y. Its sample square is the closed subpixel square ``[Xb, Xb + 127] x [Yb, Yb + 127]`` with ``Xb = 512*tx + 128*bx`` and ``Yb = 512*ty + 128*by``. Every sample position of the block lies in it, in 1x and 4x draws and for any sample positions.

For the tile being rasterized the rasterizer keeps, for each of its sixteen blocks, a depth range ``[zlo, zhi]`` of 24 bits and a layer (below). The tile-begin token sets every range to ``[clear_depth, clear_depth]`` of the pass and empties every layer. The range holds every stored sample depth of the block once every primitive that the rasterizer has passed before is written, because the depth unit applies them in the same order.

The primitive range of a block comes from the record's depth plane (``Z0``, ``gx``, ``gy``) and the first vertex of its geometry ``(X0, Y0)`` through the per-sample formula of Depth at two corners of the sample square::

    v(X, Y) = Z0 * 2^16 + gx*(X - X0) + gy*(Y - Y0)
    z(X, Y) = clamp((v(X, Y) + 2^15) >> 16, 0, 2^24 - 1)
    pmin    = z(gx >= 0 ? Xb : Xb + 127,  gy >= 0 ? Yb : Yb + 127)
    pmax    = z(gx >= 0 ? Xb + 127 : Xb,  gy >= 0 ? Yb + 127 : Yb)

A point has ``gx = gy = 0``. Every sample depth that the primitive can give in the block lies in ``[pmin, pmax]``.

Test
~~~~

A block takes part when its fine mask holds at least one covered sample. The fine mask is the block's sample coverage after the box, the edges, the clip rectangles and stipple, as it goes to the depth unit. A block without a covered sample costs its cycle as before, is neither tested nor counted, and changes no range or layer.

For an anti-aliased line the fine mask holds all four samples of each pixel in the header box, the clip rectangles and stipple whose open square ``(16*px, 16*px + 16) x (16*py, 16*py + 16)`` passes three tests. With u the major and v the minor axis, the ends ``(u0, v0)`` and ``(u1, v1)``, ``Du = u1 - u0``, ``Dv = v1 - v0``, ``w = line_width`` and ``t(u, v) = sign(Du) * (Du*(v - v0) - Dv*(u - u0))``:

* the square's u range meets the open interval ``(min(u0, u1), max(u0, u1))``,
* its v range meets the open interval ``(min(v0, v1) - w/2, max(v0, v1) + w/2)``,
* ``2*tmax + w*|Du| > 0`` and ``w*|Du| - 2*tmin > 0``, with tmax and tmin the largest and the smallest t at the four corners of the square.

Each test is strict, so a square that only touches a bound fails. The tests take the open band of width w along the minor axis and the caps through the ends one at a time, so a square that meets each of them near a cap but not their intersection still passes. The pixels that get a coverage value are a subset of these.

A block takes the test when the pass has ``hiz`` set, the draw has ``depth_en`` set, and its stencil state leaves a failing sample as it is: ``stencil_en`` clear, or both ``stencil_sfail`` and ``stencil_zfail`` keep. It is then dropped when:

.. list-table::
   :header-rows: 1

   * - ``depth_func``
     - dropped when
   * - never
     - always
   * - less
     - ``pmin >= zhi``
   * - less or equal
     - ``pmin > zhi``
   * - greater
     - ``pmax <= zlo``
   * - greater or equal
     - ``pmax < zlo``
   * - equal
     - ``pmax < zlo`` or ``pmin > zhi``
   * - not equal, always
     - never

Every sample of a dropped block would fail its depth test, so dropping it changes neither a stored value nor a color. This holds in late draws too, whatever the shading stage kills, so late draws are tested as well. A dropped block emits no quad and changes no range or layer, and it counts one in ``HIZ_DROPPED``.

Widening
~~~~~~~~

A kept block changes its range and layer only when its draw has ``depth_en`` and ``depth_write`` set. Then, before the layer update below:

* a function that can raise a stored depth (greater, greater or equal, not equal, always) sets ``zhi = max(zhi, pmax)`` and empties the layer if its direction is down,
* a function that can lower a stored depth (less, less or equal, not equal, always) sets ``zlo = min(zlo, pmin)`` and empties the layer if its direction is up.

Not equal and always do both, so they always empty the layer. This holds whether or not the range changed, because a raise under a range that is still at the clear depth leaves no trace in the range. It holds for late draws, for draws with the stencil test on and for anti-aliased lines as well. Equal and never change nothing.

Layers
~~~~~~

A layer is a mask of the block's 256 samples, a direction (down or up) and a bound of 24 bits. It narrows the range once a set of primitives has covered every sample of the block, so two triangles that share an edge through a block narrow it together.

A kept block of a draw with ``depth_en`` and ``depth_write`` set joins the layer when the draw is early (``late_z`` clear), has ``stencil_en`` clear and is not an anti-aliased line (record kind 2, also as an outline edge), because only then is its fine mask the coverage that the depth unit writes. Its direction is up for greater and greater or equal, and down for less, less or equal, not equal and always, since a covered sample then ends at most ``pmax`` (at least ``pmin`` for up). Equal and never draws do not join, as they change no stored depth. After the widening step the layer is either empty or of the block's direction. Joining:

* an empty layer takes the block's direction and the bound ``pmax`` (down) or ``pmin`` (up),
* otherwise the bound becomes ``max(bound, pmax)`` (down) or ``min(bound, pmin)`` (up),
* the mask takes the OR of the block's fine mask.

When the mask is full, a down layer sets ``zhi = min(zhi, bound)`` and an up layer sets ``zlo = max(zlo, bound)``, and the layer is emptied. The range then still holds every stored depth of the block, so ``zlo <= zhi`` always.

Blocks are tested and updated one a cycle in stream order, so a block sees the updates of every block ahead of it, also of the block just before it. An abort needs nothing, because the next tile begin resets the state. The number of blocks dropped in a pass is reported in ``HIZ_DROPPED`` (``interface.rst``), valid only for a pass that completed, since after an abort the count depends on how far the tile got.

Color
-----

The source color of a pixel is the Gouraud color (bypass) or the returned color (external shading). Samples in the kill mask lose coverage. Per covered sample, with destination d:

* Blend (``blend_en``): each channel ``r = EQ(mul255(s, fs), mul255(d, fd))`` with ``mul255(a, b) = (t + 128 + ((t + 128) >> 8)) >> 8`` for ``t = a*b``. Add and subtract saturate to 0..255. Minimum and maximum ignore the factors. Factor ``src_alpha_saturate`` is ``min(as, 255 - ad)`` for RGB and 255 for alpha.
* Logic op (``logic_en``, taking precedence over blending): bitwise on all 32 bits.
* ``color_mask`` selects the channels written.

Resolve and store
-----------------

A stored pixel is ``(c0 + c1 + c2 + c3 + 2) >> 2`` per channel over its four samples. Tiles are 32x32 pixels, walked in row-major order. Only pixels inside the target are written. A tile whose bin list is empty is cleared and stored like any other. In a color-load pass such a tile is neither loaded nor stored, unless it meets an enabled signature region (below).

Region signatures
-----------------

A signature region holds the pixels ``x0 <= x < min(x1, W)`` and ``y0 <= y < min(y1, H)`` of a target of W by H pixels, so it is clipped to the target. A region with ``x0 >= min(x1, W)`` or ``y0 >= min(y1, H)`` is empty.

The signature of a region is the CRC-32 of IEEE 802.3 as zlib's ``crc32`` computes it (reflected, initial value all ones, final complement) over the following bytes, taken from the resolved beats that the pass stores:

* every tile that the pass stores and that meets the region, in walk order (row-major, the order of the stores)
* in each such tile, every 16-byte beat that the store writes and that holds a pixel of the region, rows top to bottom and beats left to right
* in each such beat, its 16 bytes in address order, with the four bytes of every pixel outside the region or outside the target replaced by zero.

Beat b of pixel row r of tile (tx, ty) holds the pixels ``x = 32*tx + 4*b`` to ``32*tx + 4*b + 3`` at ``y = 32*ty + r``. The order does not depend on how a row is split into bursts at a 4 KB page. An empty region has the signature of no bytes, which is 0. A pass with store off has no signatures.

The CRC runs on from one tile to the next. Per-tile CRCs combined by XOR would let a fault that repeats at the same place in an even number of tiles cancel, such as a stuck bit of a tile-buffer bank. A region that spans a tile edge is therefore taken tile by tile. For example, the region x0 = 30, x1 = 34, y0 = 0, y1 = 2 of a 64x64 target gives 64 bytes: beat 7 of rows 0 and 1 of tile (0, 0), with zeros for pixels 28 and 29, then beat 0 of rows 0 and 1 of tile (1, 0), with zeros for pixels 34 and 35.

Tiles of a color-load pass
~~~~~~~~~~~~~~~~~~~~~~~~~~

In a color-load pass a tile whose bin list is empty is still loaded, rendered and stored when it meets an enabled region r of the pass, so that the signature covers the whole region. With ``x1c = min(x1, W)`` and ``y1c = min(y1, H)``, tile (tx, ty) meets region r when::

    enable[r] and x0 < 32*tx + 32 and x1c > 32*tx and x0 < x1c
              and y0 < 32*ty + 32 and y1c > 32*ty and y0 < y1c

Such a tile is rendered like any other tile without primitives. It is loaded instead of cleared, has a window and is stored. The rule does not depend on the store flag, so with store off these tiles are still loaded and rendered.

Signature unit
~~~~~~~~~~~~~~

The signatures are formed by ``mdr_sig`` in the tile buffer. It takes every store beat at its handshake on the W channel, with the beat's tile, row and beat index. The second burst of a row split at a 4 KB page carries beats 4 to 7. The unit holds one 32-bit CRC state per region, set to all ones at the start of each pass, and gives their complements as the signatures. It never holds off the store. It has three stages:

1. The pixel positions of the beat, and for each region a 4-bit mask of the pixels that lie in the region and the target, from comparators against the pass's regions.
2. The CRC data term of each of the four pixels: a fixed XOR matrix of its 32 bits, for its byte position in the beat. The update is linear in the data, so the terms are shared by all regions.
3. For each region, the state advanced over 128 zero bits by a fixed matrix, XOR the terms of the region's pixels in the beat. A beat with no pixel of the region leaves its state unchanged.

The loop of each state bit is then a few dozen XOR inputs. The last beat of a pass leaves stage 3 long before its write response, and the states then hold until the next pass starts. The command processor takes the signatures from these states for the record and for the registers at the pass end.

Setup records
-------------

A record is a sequence of 16-byte beats.

.. list-table::
   :header-rows: 1

   * - beat
     - content
   * - 0
     - header
   * - 1
     - geometry
   * - 2
     - depth plane: bits 23:0 ``Z0``, 63:24 ``gx``, 103:64 ``gy``
   * - 3, 4
     - Gouraud bypass with varying color: channel k (R, G, B, A) in bits ``64k+63:64k`` of the 256-bit pair: 7:0 ``C0``, 35:8 ``gx``, 63:36 ``gy``
   * - 3 on
     - external shading: ``1 + attr_count`` planes of three binary32 (value at the perspective reference, d/dX, d/dY, low word first), 96 bits each, packed back to back across beats, rhw first, then with ``ranges`` the smallest and the largest vertex value of each attribute (two binary32, smallest first, attribute 0 first), packed on from the last plane word

Header fields from bit 0: kind (2 bits: 0 triangle, 1 aliased or wide line or point, 2 anti-aliased line), front (1), ``ranges`` (1), ``color_flat`` (1), perspective plane count (4, 0 in bypass), length in beats (4), draw slot (8), sequence number (16), bounding box ``xmin``, ``xmax``, ``ymin``, ``ymax`` (12 bits each), ``persp_ref`` (2 bits, 0 to 2, the perspective reference vertex, 0 without external shading), reserved (1), and 40 bits of auxiliary data: the constant RGBA8 of a flat-colored triangle in bits 119:88, or a line's stipple start ``s0`` in bits 103:88. An anti-aliased line also holds its inverse length in bits 127:104: a 16-bit mantissa m in bits 119:104 (``2^15 <= m < 2^16``) and a shift s in bits 127:120, with ``1/sqrt(DX*DX + DY*DY)`` within 2^-15 relative of ``m * 2^-s``.

Geometry of a triangle: ``X0, Y0, X1, Y1, X2, Y2`` as 20-bit signed fields from bit 0. Geometry of a line or point: ``X0, Y0, X1, Y1`` (20 bits each), the half width or half size (12 bits), a point flag, an x-major flag, 2 reserved bits, and the constant RGBA8 of a flat-colored line or point in bits 127:96.

A depth-tested, constant-color triangle is three beats. With Gouraud color it is five. With external shading and n attributes it is ``3 + ceil(96*(n+1)/128)`` beats: at most 6 for up to three attributes, 7 for four and 10 for eight. With ``ranges`` it is ``3 + ceil(32*(5*n+3)/128)`` beats: 5 for one attribute, 8 for three and 14 for eight.

Sequence numbers count the records written in a pass from 0, modulo 2^16.

A record that setup offers to the binner stays offered, unchanged, until the binner takes it, also when an abort starts while it waits. During an abort the binner takes each record in the cycle it is offered and drops it.

Binning
-------

A primitive is binned to tile T, covering pixels ``[32*tx, 32*tx+31] x [32*ty, 32*ty+31]``, when its clipped bounding box meets T and, for every edge (three for a triangle, four for a line or point), E is ``>= 0`` at the corner of the closed subpixel square ``[512*tx, 512*tx + 512] x [512*ty, 512*ty + 512]`` where E is largest. For a triangle the edges are those above. For a line, the sides are ``E = sign(DX)*(DX*(Y-Y0) - DY*(X-X0)) + H*|DX|`` and ``H*|DX| - sign(DX)*(DX*(Y-Y0) - DY*(X-X0))`` and the caps ``sign(DX)*(X - X0)`` and ``sign(DX)*(X1 - X)`` (x-major, y-major alike with axes exchanged). For a point only the box decides. An anti-aliased line is binned with its widened band. The per-tile count of binned primitives is what the render-time bound uses.

Render-time bound
-----------------

Each tile's render window opens when the rasterizer starts the tile, which is when it passes the tile-begin token on to the interpolator behind the last quad of the tile before, and closes when its last color write is accepted by the tile buffer (the tile-end handshake). The rasterizer holds the token while the color unit has a backlog, so work that a stall left behind drains down to a fixed level before the window opens (see Rasterizer). The rasterizer takes the token into its input queue earlier and prepares the tile's first primitives while the tile before drains, so that work is outside the window like the list and record prefetch. With p primitives binned to the tile and q quads with non-zero coverage that the rasterizer emits for it with hierarchical depth off, the window is at most ``64 + 6*p + q`` cycles, measured with memory of 40 cycles latency and no backpressure and a shading stage that accepts a quad every cycle and returns it 16 cycles later.

With hierarchical depth on, q still counts the quads of dropped blocks. A dropped block takes one cycle of the quad walk where its quads took at least one each, so no window grows with the flag set.

Stall cycles of the memory or shading stage beyond those nominal models are added to the allowance. For the shading stage these are the cycles in which ``sh_out`` is held off and the cycles in which the stage holds a quad past its nominal return time without presenting one. A window is also credited with the quads that a nominal stage would already have returned when the window opens, because the tile must wait for them to drain. These credits count whatever tile the quads belong to. Waits before the window opens and the tile store are outside the window and are bounded below.

Two kinds of primitive can take more than 6 cycles of a window. The 16-byte read port carries a tile's bin blocks and records at one beat a cycle, and a bin block of ``B_block`` beats holds 15 entries, so a primitive whose record has b beats takes ``b + B_block/15`` cycles of the port. The coarse stage spends a cycle on each primitive and one on each block that passes the corner test, and the fine stage drops a block without a covered sample only behind it. A block with a covered quad also costs a cycle in the quad walk and is paid for in q, but a primitive with e empty blocks takes ``e + 1`` cycles of the coarse stage. The window of a tile is therefore at most::

    A = 64 + q + floor(sum over the p primitives of max(6, b + B_block/15, e + 1))

with the same nominal models and stall credits. This is ``64 + 6*p + q`` when every record has at most 5 beats and every primitive at most 5 empty blocks. b is the record length of Setup records, so a record that carries ``ranges`` counts with its ranges. A block passes the corner test when the primitive's box meets its pixels, it lies neither inside an enabled exclusive clip rectangle nor outside every enabled inclusive one, and every edge of the binning test (Binning) is ``>= 0`` at the corner of the closed subpixel square ``[Xb, Xb + 128] x [Yb, Yb + 128]`` where it is largest. A block is empty when its fine mask (Hierarchical depth) holds no covered sample. The cases that can exceed ``64 + 6*p + q`` are:

* records of 6 beats or more, which every primitive with two or more external attributes has. With 6-beat records a tile can exceed the bound through its bin blocks alone once it holds more than 240 primitives, and with longer records it can exceed it with fewer.
* thin primitives whose corner test passes in 6 or more blocks without a covered sample, such as slivers along a row or a diagonal of the tile.

Gaps between windows
~~~~~~~~~~~~~~~~~~~~

The scheduler fetches the bin list and records of the tiles ahead while a tile renders, so a window normally opens before the one before it closes. Tile u waits only when its half of the tile buffer is still in use or its first bin block and first record are not yet on chip. Its window opens at most ``G`` cycles after the later of the close of the window before it and the moment its half is free::

    G = T_hand                                                      p = 0
    G = T_hand + (L + T_issue + B_block) + (L + T_issue + B_rec)    p > 0

.. list-table::
   :header-rows: 1

   * - term
     - cycles
     - meaning
   * - ``L``
     - 40
     - latency of the nominal memory
   * - ``T_issue``
     - 16
     - arbitration and the request and response registers of one read
   * - ``B_block``
     - 4
     - beats of one bin block
   * - ``B_rec``
     - 14
     - beats of the longest record
   * - ``T_hand``
     - 24
     - handing a tile from the scheduler to the rasterizer, or starting a tile store
   * - ``B_sig``
     - 4
     - beats of a signature record

This gives 24 cycles for an empty tile and 154 cycles otherwise. A tile that a color-load pass renders only because it meets a signature region has ``p = 0``, so its gap is ``T_hand`` as for any empty tile. A half is free once the store of the tile that used it has its last write response, and in a color-load pass once the load of the new tile has its last read beat. For the first tile of a pass the gap is counted from the later of the last binner write response and, in a color-load pass, the last read beat of its load. Memory stall cycles inside the gap are added to ``G``.

Render phase
~~~~~~~~~~~~

The render phase of a pass runs from its first window open to the last write response of its tile stores, or to its last window close with store off. Number the tiles that the pass renders ``i = 0 .. N-1`` in walk order. Tile i has the allowance ``A_i``, the bound of its window above, the gap bound ``G_i`` and ``S_i`` beats (one for every 4 pixels of a row inside the target, 256 for a whole tile), which its store moves and, in a color-load pass, its load. With ``O_0 = 0``::

    C_i = O_i + A_i                                  window close
    H_i = max(C_i, E_(i-1)) + T_hand                 store start (H_i = C_i + T_hand with store off)
    E_i = H_i + S_i + L                              last store response (E_i = C_i with store off)
    F_i = E_(i-2)                                    half free (0 for i = 1)
    O_i = max(C_(i-1), F_i) + G_i                    window open

The render phase takes at most ``E_(N-1)`` cycles, plus the memory stall cycles within it and the shading credits of its windows. When every store ends before the tile after next could open, the maxima fall away and the bound is the sum of the allowances and the gaps plus the store of the last tile, ``T_hand + S_(N-1) + L``. A pass of sparse tiles is bound by its stores instead, at ``T_hand + S + L`` a tile.

The tiles that a color-load pass loads and stores only because they meet a signature region are tiles of the pass like any other stored tile, with ``p_i = 0`` and ``q_i = 0``. So ``A_i = 64``, ``G_i = T_hand``, ``S_i`` is their beats, which are loaded as well as stored, and ``R_i = 0`` in the read-port chain below.

A pass with a signature region enabled writes its record after the render phase, and ends when the record has its write response. This is at most ``T_issue + B_sig + L = 60`` cycles after the last store response (after the last window close with store off), plus the memory stall cycles in between. The frame time adds these cycles for each such pass. With the nominal memory ``irq_o`` rises at the pass end exactly 60 cycles after the B handshake of the last store response, so the bound holds with no margin (``interface.rst``, Pass sequence).

In a color-load pass a half is free only once the new tile's load has its last read beat. A load is issued once the load before it has its last beat and the tile two before has begun its store, and it shares the 16-byte read port with the bin-block and record reads, which go first. The read port is therefore a chain of its own. Tile i has ``R_i = B_block*ceil(p_i/15) + b*p_i`` list beats, with b the longest record of the pass (at most ``B_rec``). While a load runs, the port can also carry the lists of the tile that renders and of the tile being loaded, and the first bin block and first record of each of up to three tiles after it, ``K = 3*(B_block + b)`` beats. The scheduler reads no further ahead. The first tile's load ends before its window opens, so with ``D_0 = 0``::

    D_i = max(D_(i-1), H_(i-2) + R_(i-1)) + T_issue + L + S_i + R_i + K      last load beat
    F_i = max(E_(i-2) + T_issue, D_i)                                         half free

For ``i = 1`` the second term of ``D_1`` is ``R_0`` and ``F_1 = D_1``. Each load of a pass whose tiles hold many primitives takes at least ``T_issue + L + S + R + K`` cycles of the port, 470 for whole tiles of 20 primitives with records of 6 beats, where the windows and stores alone would allow ``max(A + G, T_hand + S + L)``, 358 cycles. For 16 such tiles the bound is 8,136 cycles, against 6,002 without the read-port chain, and ``test_rast_phase.test_phase_load_quads_4x`` measures 6,853.

Setup rate
~~~~~~~~~~

The setup units take a new triangle every 4 cycles. The binner keeps that rate for records of at most 3 beats with one tile each, also when every record lands on a tile whose open block is not in the binner's cache, so that a record and the eviction it causes take at most 4 beats of the write port. Larger records are bound by the write port at one beat a cycle.

Vertices reach setup at that rate only if index and vertex reads run far enough ahead of assembly to hide the memory latency. Index fetch and vertex fetch therefore run ahead across restarts and from one draw into the next, and stop only when their queues are full. We size them from the read latency and the beats per vertex. A read spends 40 cycles in memory and about 8 more in the address and data registers of the arbiter and of fetch, so about 48 beats must be in flight to keep the 16-byte port busy. A vertex of ``16 + 4*attr_count`` bytes takes one to three beats where its stride keeps it aligned, so up to 48 vertices of one beat, 24 of two or 16 of three are in flight at once.

* The order queue between the vertex requests and their decode holds 64 entries, enough for 48 one-beat vertices and the restart markers among them.
* The vertex beat buffer holds 128 beats, and a burst is requested only against free room in it.
* The port allows 16 bursts in flight for all clients, so 48 beats need bursts of three beats or more on average. Cache misses that start in the last beat of the miss before or in the beat after it are read as one burst of up to 16 beats within a 4 KB page. That burst is issued in the first cycle in which no miss joins it, and it waits only while the order queue is full and holds entries older than the burst.
* Index fetch hands on one index a cycle at most. Its beat buffer holds 16 beats, it reads in bursts of up to 8 beats, and it requests the indices of the two draws queued behind the one it walks.
* The first vertex of a draw arrives about two round trips after the draw is taken, one for its indices and one for the vertex. Primitive assembly holds 8 draws, which keeps setup busy down to draws of about three triangles.

Vertices still reach assembly in index order, and a restart still ends its strip. An abort starts no read: the burst being collected is dropped, each fetch client offers one read at a time from a register, and every read in flight returns before primitive assembly reports idle.

Render pipeline
---------------

The render units pass a stream of tokens: tile begin, draw state, primitive, quad and tile end. A stream carries one kind at a time in a payload sized to the largest kind at that boundary. Draw state and primitive data pass once per primitive as their own tokens, and each unit keeps the fields it uses in registers that change only when such a token passes the stage that uses them. A quad carries only its own data.

.. list-table::
   :header-rows: 1

   * - boundary
     - type
     - a quad carries
     - other tokens carry
   * - rasterizer to interpolator
     - ``mdr_rtok_t``, 256-bit payload
     - position, sample coverage, anti-aliased coverage (``mdr_quad_t``, 56 bits)
     - tile info, draw state, record header and geometry
   * - interpolator to depth
     - ``mdr_ftok_t``, 569-bit payload
     - the quad, 16 sample depths, four Gouraud colors, the external-shading flag
     - tile info, draw state, primitive info (sequence number, draw slot, facing, record kind)
   * - interpolator to shading dispatch
     - ``mdr_attr_quad_t``, 1024 bits
     - eight binary32 attributes per pixel, one entry per quad of an external-shading draw, in stream order
     - none
   * - depth to color
     - ``mdr_dtok_t``, 256-bit payload
     - the quad with its coverage after the early access, four colors, the external-shading and late flags (``mdr_depth_quad_t``)
     - tile info, draw state, primitive info
   * - color to depth, late request
     - 16-bit kill mask
     - one per late quad, in stream order
     -
   * - depth to color, late response
     - 16-bit coverage
     - the coverage after the late test, one per late request
     -

The record's plane beats (depth, Gouraud color and perspective planes) keep their own stream from the scheduler to the interpolator in record order, and the interpolator loads them into its plane registers as the primitive token passes. The primitive token from the scheduler also carries the depth plane, which the rasterizer needs for hierarchical depth, and the rasterizer does not pass it on. Attributes end at the shading dispatch. A late quad's depths, address and coverage and its draw's depth and stencil state stay in the depth unit's late queue, which the late requests take in order, so the queues behind ``sh_out`` hold only colors, coverage and addresses.

Both ends of the plane stream count a record's beats from its bin entry (``interface.rst``, Bin lists and records). The scheduler sends beats 2 to ``len - 1`` with the last one marked, and the header that it passes on carries the entry's length in place of the record's own, because the interpolator takes a record's plane beats by the header's length. That header also holds at most nine perspective planes, and a ``persp_ref`` of 3, or of 2 in a line, becomes 0. A record or entry that a store has overwritten therefore gives wrong values for its own primitive only, and every later primitive takes its own planes.

Pipelines that do not stall
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each long pipeline (the rasterizer's front end and fine stage, the interpolator with its perspective stage, the depth and stencil read-modify-write, the color blend and write) advances every cycle. Its head admits a token only against a credit of the queue at its tail, which holds at least as many entries as the pipeline has stages, so no ready signal from the next unit reaches a stage register. Each unit boundary has a two-entry register slice with a registered ready, and so has every channel of the block's ports (AXI4-Lite, AXI4, ``sh_out`` and ``sh_ret``).

Every queue or table over 4,096 bits is a single-port RAM wrapper (``mdr_ram_sp``), which maps to SRAM macros, with its read latency designed into the pipeline around it. A queue keeps alternate entries in two such RAMs with a short read-ahead, so that a push and a pop proceed in the same cycle. A read never gives way to a push in its RAM. A push that meets a read there waits one cycle in a held register and is written in the next cycle, when both have moved to the other RAM, so the head can leave every cycle on a dense stream with gaps in its input. The interpolator's attribute queue, the depth unit's late queue and the color unit's in-order queue are such RAMs. The last two are instances of one module (``mdr_ahead_queue``), with a read-ahead of three entries in the depth unit and four in the color unit.

Two macro reads are registered before they leave their unit, because a macro gives its read data late in the cycle. The binner registers the data of the scheduler's reads of the tile-state table one cycle after the macro read, so the tile walk sees a tile's state two cycles after its read and decides on it in that cycle. The scheduler reads the header, geometry and depth plane (beats 0 to 2) of its records ahead into two registers, one for the primitive token on its output and one for the next record, so primitive tokens still leave at one a cycle. The depth plane also stays the first beat of the record's plane stream.

Rasterizer
~~~~~~~~~~

The rasterizer is three pipelines, each with a queue at its tail.

.. list-table::
   :header-rows: 1

   * - pipeline
     - work
     - queue at its tail
     - entries
   * - front end
     - rebases the edge functions, box and stipple of a record to the tile in three stages
     - primitive queue
     - 4
   * - coarse and fine
     - the coarse stage tests all sixteen 8x8 blocks of the tile when it takes a primitive and issues one surviving block a cycle, and the fine stage forms the block's 256 sample bits in one cycle
     - block queue
     - 4
   * - quad walk and smooth stages
     - one token or covered quad a cycle, then anti-aliased coverage in four stages
     - output queue
     - 8

A block carries only its edge values at the block origin and its pixel mask. The fine stage forms the pixel multiples of the edge coefficients once, as the primitive token passes, and keeps them for the primitive's blocks.

Tokens other than quads leave their payload (tile info, draw state or primitive data) in an eight-entry table when they are admitted, so at most eight of them are inside the rasterizer at a time, not counting the dropped copies of empty tiles that have already left. The smooth stages read a line's data there as its primitive token passes, and the output reads the payload of the token at the head of the output queue. The smooth stages divide the band area by the major-axis length as the header's inverse length times the secant of the line's angle, which a table gives from the cosine (the major-axis length times the inverse length).

A tile-begin token is offered to the interpolator only once the item behind it is in the output queue, so a tile starts with its first token ready also when no tile precedes it.

The token also waits while the color unit's in-order queue holds more than 32 items, half of its 64 entries. A shading stage that returns every quad 16 cycles later keeps 16 to 20 entries in use, so in nominal operation the token is not held. After a shading stall the queue drains to 32 items first, and the window of an empty tile behind it then takes about 36 cycles, well inside its 64. The level reaches the rasterizer two cycles late, through a register in the color unit and one at the rasterizer's input. The wait cannot deadlock, because the queue drains without further tokens from the rasterizer, and a token already offered stays offered. During an abort the token does not wait.

The held token still opens its window before the window before it closes, so the gap bound ``G`` is unchanged. When the token leaves, the queue still holds at least 30 items, all of earlier tiles, and the tile end of the tile before is among them or behind them.

An empty tile takes a short path when nothing admitted before it is still on its way out. When a tile-end token is admitted at most two cycles after its tile-begin token, and every token admitted before the begin is already in the output queue, the begin is written to the output queue in the cycle the end is admitted and the end in the next cycle. The begin is then offered two cycles after its end is admitted, against thirteen on the long path. Copies of the two tokens still run through the front end and the coarse, fine and quad-walk stages, which keeps their flow unchanged, and are dropped where the smooth stages take them. A tile with primitives always sends its begin token through every stage, so its window opens as before.

The rasterizer makes a draw-state token from the primitive token's own draw state ahead of the first primitive of each tile and ahead of every primitive whose draw slot differs from that of the tile's last draw-state token. A tile without primitives has no draw-state token. The scheduler's draw-state tokens are taken and dropped.

On abort the coarse stage drops the blocks it still holds, the fine stage, the quad walk and the last smooth stage drop blocks and quads, and a quad at the head of the output queue that has not yet been offered is dropped. Every other token goes out in order.

Depth plane access
~~~~~~~~~~~~~~~~~~

The depth plane of a half is four banks of 64 quads, selected by ``(qx + 2*qy) mod 4``. The depth unit has two lanes, early and late, each with its own read and write port to the plane. Accesses of the two lanes proceed in the same cycle when they fall in different banks. When they meet in one bank the late lane goes first, and the early lane's access waits one cycle. An early access to a quad with a late access outstanding waits for it, so every sample is written in primitive order. The write history that merges recent writes over read data is one module used by the depth and the color write paths.

Each lane reads a quad at its head, tests it two cycles later when the data arrives, and writes it in the next cycle. A bank takes one access a cycle. A write that meets a read of its bank slides one cycle and then goes first, so a read waits only for such a slid write and, on the early lane, for the late lane's read. A stream of quads on one position runs at half rate, because each of them needs a read and a write of the same bank. A lane's own writes of the last cycles reach its test through the write history, and a read waits while the other lane has a test or an unwritten result of the same quad.

The late queue holds twice as many quads as the shading stage (128). The depth unit takes a late quad from the interpolator only with room in the queue, and it holds at most 15 late accesses of one position, so a further late quad of that position waits at the unit's input until the oldest is issued. The late lane never waits for the early lane, so a full late queue always drains through the late requests.

Inside the tile buffer every write passes a register before it reaches a macro, so that no write port of the tile buffer reaches the macro data pins. Each bank of the depth plane has a write register of its own, which writes the bank in the next cycle without a read of it. A read never meets a new write of its bank, so the register is always free for the next one, and a read that finds a write of its quad in the register merges its bytes. The color plane queues every write in its bank's queue of two entries, which retires in a cycle without a read, store or load of the bank, and a read merges the queued writes of its quad in the same way. The ports therefore see each write at once, as if it had reached its bank in the cycle it was taken. The clear values are taken through a register as well and change only between passes.

Color back end
~~~~~~~~~~~~~~

The shading dispatch puts every quad it keeps, every draw-state token and every tile end into one in-order queue, in stream order. A quad of an external-shading draw with coverage is also sent to ``sh_out``, and its entry waits in the queue for the return. The attributes trail their quads by the interpolator's perspective stage, so the fields of an external quad wait for them in a send queue, and every external quad pops its entry of the attribute stream there, whether it is sent or not. Other quads wait in the in-order queue with their Gouraud color, already scaled by the anti-aliased coverage. The free entries of the in-order queue are the credits of ``sh_out``, so at most 64 quads are at shading, and fewer while bypass quads and tokens are queued. Tile begin and primitive tokens end at the dispatch, and so do quads without coverage unless they are late.

The sequencer takes the head of the in-order queue, a shaded quad only together with its return, so a bypass quad never overtakes a shaded one. An early quad loses its killed samples here. A late quad sends its kill mask as the late request and waits in the order queue for the late response, whose coverage it takes. The order queue covers the round trip through the depth unit, and every item leaves it in stream order.

The blend and write pipeline takes an item from the order queue only when its write queue has a free entry for every item in its stages, and an empty write queue offers a write in the cycle it arrives. The stored color arrives two cycles after the read request and the blend result one stage later. The write history merges the last four writes over the stored color, and the blend merges the write of the quad just ahead of it, so blends of one quad run at one a clock. A tile end leaves when every write before it has been accepted.

.. list-table::
   :header-rows: 1

   * - queue
     - entries
     - bits
     - storage
   * - in-order queue
     - 64
     - 159
     - two RAM banks of 32 words and a read-ahead of 4 entries
   * - send queue
     - 8
     - 67
     - flops
   * - order queue
     - 16
     - 157
     - flops
   * - late kill masks
     - 16
     - 16
     - flops
   * - write queue
     - 5
     - 585
     - flops
   * - write history
     - 4
     - 585
     - flops

Perspective stage
~~~~~~~~~~~~~~~~~

The perspective stage evaluates each plane once per quad at the quad's origin and reaches the four pixels by adding gradients scaled once per primitive by the pixel and sample offsets. It takes one reciprocal of ``rhw`` per pixel and multiplies it into each attribute, at one quad a clock with eight attributes, within the error bound above.

The interpolator's head takes a token only against a credit of its token queue (four entries, behind two stages), and a quad of an external-shading draw also against one of its attribute queue (64 entries in RAM). So at most 64 such quads are between the head and the shading dispatch, and the head waits while all 64 are there. Depth and Gouraud color of a quad reach the token queue two cycles after the head takes it, and its attributes are written to the attribute queue eight cycles after. Read data of the RAM lands in a two-entry output queue in flops, so that no macro drives the attribute stream, and an entry is offered there three cycles after it is written at the earliest.

Each plane is evaluated once per quad, at the centre of the quad's top-left pixel, as a fixed-point sum in a window whose top bounds every term: the value at the reference, the two gradient products and the lane offsets. The offset of that point from the perspective reference vertex is an exact integer, each gradient product is exact before it is aligned, and the window keeps 34 bits below its top, so the evaluation adds less error than the rounding of the setup's binary32 planes, also where the sum cancels to a small fraction of its largest term. The pixel and sample offsets of the four lanes are exact sums of the gradients on the grid of the larger gradient with six guard bits. Each lane is normalized once, to a 20-bit mantissa. Where the window cuts the value at the reference, which happens when a vertex rhw lies some 2^30 or more below the others, a lane whose gradient terms are zero takes that value itself: where the window's sum of those terms is zero, or where on each axis the lane's offset from the reference or the gradient is zero (a centre or sample on the reference vertex, or on its row or column of a plane flat along the other axis). The vertex values for the clamp come from the same stage: the primitive's own slot probes the reference vertex and the vertex after it, and the slot behind it probes the third, so the head takes no token in the two cycles after an external-shading primitive. A record with ``ranges`` gives the range instead, and the probes' values are not used. Its range words stay in the record slot with the plane beats, and the slot is held until the primitive's first probe reaches the clamp stage, eight cycles after the head takes it instead of three, so the clamp loads the range from the slot and the range needs no registers of its own. Records with ``ranges`` of fewer than nine plane beats therefore follow each other at about ``(beats + 9) / 2`` cycles a record on the plane stream.

The reciprocal of ``rhw`` is a seed from a 128-entry table and one Newton-Raphson step, 18 bits with the leading one. The step never overshoots, so half of its largest shortfall (2^-17) is added back, and a mantissa of exactly one gives exactly one. For a mantissa just under two the estimate falls below one half, and its leading one is taken one bit lower. The product keeps 19 fraction bits of the attribute and 17 of the reciprocal, and a product past the largest binary32 saturates to it, because a vertex value near that limit can come out of its probe a little larger and the clamp range must stay finite. The largest error measured by the unit tests that pass is 0.78 of the bound, on a pixel between two small 1/w where the binary32 planes themselves, evaluated exactly, miss by as much (``make unit-interp_persp``).

Tile store
~~~~~~~~~~

The store of a tile runs in two parts. The resolve reads the ended half at two quads a cycle (all four banks, one pixel row of each quad) and writes resolved rows into a staging RAM that holds one whole tile (64 entries of four beats). The half is free once the resolve has read it, which takes 128 cycles for a full tile, while the W channel still carries the tile at one beat a cycle. Each color row of the half is cleared once it is read, so the next-but-one tile can be begun in the half while the resolve runs, and in a color-load pass the load writes a quad row only after the resolve has read it.

A write burst is one row of the tile, or two where the row crosses a 4 KB page. It is requested only once all its beats are in the staging RAM, so its beats follow the address without a gap. The staging RAM is written and read in alternate cycles, so the resolve and the W channel never wait on each other. A tile counts as stored once the responses of all its bursts are in, and tiles are stored in the order they ended.
