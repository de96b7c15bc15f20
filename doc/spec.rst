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

A line from P0 to P1 (snapped) with ``DX = X1 - X0``, ``DY = Y1 - Y0`` is x-major when ``|DX| >= |DY|``. A line with ``DX = DY = 0`` is dropped and counted in ``CNT_CULL``. Lines are never culled for winding and are always front-facing. A line with an end outside the guard band is rejected and counted.

An x-major line covers a sample (X, Y) when both::

    -H*|DX| <= sign(DX) * (DX*(Y - Y0) - DY*(X - X0)) < H*|DX|
    X0 <= X < X1   when DX > 0,   X1 < X <= X0   when DX < 0

A y-major line uses the same with x and y exchanged::

    -H*|DY| <= sign(DY) * (DY*(X - X0) - DX*(Y - Y0)) < H*|DY|
    Y0 <= Y < Y1   when DY > 0,   Y1 < Y <= Y0   when DY < 0

H is the half width in subpixels measured along the minor axis: 8 for aliased lines, ``line_width >> 1`` for wide and anti-aliased lines (at least 1). These are four edge functions: two sides and two caps. An aliased line with the sample at the pixel centre covers exactly one pixel per column (x-major) along its length, the pixel whose centre is nearest the line, and the half-open caps make the joint of two strip segments belong to the second. This is the diamond-exit rule taken as one edge function plus a pixel count, with its end rule made half-open.

A point at (X0, Y0) with ``S = point_size >> 1`` (at least 1) covers the samples with ``X0 - S <= X < X0 + S`` and ``Y0 - S <= Y < Y0 + S``.

The bounding box of a line or point is the pixel box of its four corners, computed as for triangles from the minimum and maximum subpixel coordinates of the corners.

Stipple
~~~~~~~

With ``stipple_en`` the pixel of a line at major-axis index k (``k = 0`` for the pixel column or row holding the start, counting toward the end) is drawn when bit ``((s0 + k) / f) mod 16`` of the pattern is set, with ``f = stipple_factor + 1``. ``s0`` is 0 at the start of each draw and of each line list entry. In a line strip and in outline mode ``s0`` of a line is ``s0`` of the line before plus that line's pixel count along its major axis. The division is by a small constant of the draw and is carried out by counting in hardware.

Anti-aliased lines
~~~~~~~~~~~~~~~~~~

An anti-aliased line is a wide line (half width H) whose pixels get a coverage value instead of sample coverage. Its pixels are those whose square intersects the band of half width ``H + 16`` around the line between the caps extended by 8 subpixels. The coverage of a pixel approximates the area of the pixel square inside the ideal band of width ``line_width`` between the caps, and is given as an 8-bit value (255 full). It must be within 1/16 of the exact area. The coverage multiplies the fragment's alpha before blending: ``a' = mul255(a, cov)``. All four samples of a pixel with non-zero coverage are covered.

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

With external shading, setup forms binary32 planes of ``q_i = a_i * rhw`` and of rhw (the vertex's 1/w) over subpixel positions relative to v0. The interpolator evaluates at the pixel centre, or centroid as above, ``a_i = q_i(X, Y) / rhw(X, Y)``, and clamps the result to the range of the primitive's vertex values of ``a_i``. The value sent on ``sh_out`` must lie within ``2^-12 * max(1, max |a_i|)`` of the exact perspective-correct value, computed in double precision from the snapped vertex positions and clamped the same way. Pixels with no covered sample carry any value.

Depth and stencil
-----------------

Each stored sample holds depth in bits 23:0 and stencil in bits 31:24. For each covered sample, with ``zs`` the sample's depth and ``(zd, sd)`` the stored values:

* Stencil test (``stencil_en``): ``(stencil_ref & read_mask) FUNC (sd & read_mask)``. A failing sample applies ``stencil_sfail`` and loses coverage.
* Depth test (``depth_en``): ``zs FUNC zd``. A failing sample applies ``stencil_zfail`` and loses coverage. A passing sample applies ``stencil_zpass`` and, with ``depth_write``, stores ``zs``.
* Stencil updates write ``(sd & ~write_mask) | (new & write_mask)``, increments and decrements within 0 to 255.

With depth disabled the depth test passes and depth is not written. With stencil disabled the stencil test passes and stencil is not written. The test runs before shading (early) unless ``late_z`` is set. In a late draw the shading stage's kill mask removes samples before the test, and killed samples change neither depth nor stencil. In an early draw the kill mask removes only color writes, and depth and stencil are updated as if nothing were killed. The result never depends on the shading latency.

Color
-----

The source color of a pixel is the Gouraud color (bypass) or the returned color (external shading). Samples in the kill mask lose coverage. Per covered sample, with destination d:

* Blend (``blend_en``): each channel ``r = EQ(mul255(s, fs), mul255(d, fd))`` with ``mul255(a, b) = (t + 128 + ((t + 128) >> 8)) >> 8`` for ``t = a*b``. Add and subtract saturate to 0..255. Minimum and maximum ignore the factors. Factor ``src_alpha_saturate`` is ``min(as, 255 - ad)`` for RGB and 255 for alpha.
* Logic op (``logic_en``, taking precedence over blending): bitwise on all 32 bits.
* ``color_mask`` selects the channels written.

Resolve and store
-----------------

A stored pixel is ``(c0 + c1 + c2 + c3 + 2) >> 2`` per channel over its four samples. Tiles are 32x32 pixels, walked in row-major order. Only pixels inside the target are written. A tile whose bin list is empty is cleared and stored like any other, except in a color-load pass, where it is neither loaded nor stored.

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
     - external shading: ``1 + attr_count`` planes of three binary32 (v0 value, d/dX, d/dY, low word first), 96 bits each, packed back to back across beats, rhw first

Header fields from bit 0: kind (2 bits: 0 triangle, 1 aliased or wide line or point, 2 anti-aliased line), front (1), reserved (1), ``color_flat`` (1), perspective plane count (4, 0 in bypass), length in beats (4), draw slot (8), sequence number (16), bounding box ``xmin``, ``xmax``, ``ymin``, ``ymax`` (12 bits each), reserved (3), and 40 bits of auxiliary data: the constant RGBA8 of a flat-colored triangle in bits 119:88, or a line's stipple start ``s0`` in bits 103:88. An anti-aliased line also holds its inverse length in bits 127:104: a 16-bit mantissa m in bits 119:104 (``2^15 <= m < 2^16``) and a shift s in bits 127:120, with ``1/sqrt(DX*DX + DY*DY)`` within 2^-15 relative of ``m * 2^-s``.

Geometry of a triangle: ``X0, Y0, X1, Y1, X2, Y2`` as 20-bit signed fields from bit 0. Geometry of a line or point: ``X0, Y0, X1, Y1`` (20 bits each), the half width or half size (12 bits), a point flag, an x-major flag, 2 reserved bits, and the constant RGBA8 of a flat-colored line or point in bits 127:96.

A depth-tested, constant-color triangle is three beats. With Gouraud color it is five. With external shading and n attributes it is ``3 + ceil(96*(n+1)/128)`` beats: at most 6 for up to three attributes, 7 for four and 10 for eight.

Sequence numbers count the records written in a pass from 0, modulo 2^16.

Binning
-------

A primitive is binned to tile T, covering pixels ``[32*tx, 32*tx+31] x [32*ty, 32*ty+31]``, when its clipped bounding box meets T and, for every edge (three for a triangle, four for a line or point), E is ``>= 0`` at the corner of the closed subpixel square ``[512*tx, 512*tx + 512] x [512*ty, 512*ty + 512]`` where E is largest. For a triangle the edges are those above. For a line, the sides are ``E = sign(DX)*(DX*(Y-Y0) - DY*(X-X0)) + H*|DX|`` and ``H*|DX| - sign(DX)*(DX*(Y-Y0) - DY*(X-X0))`` and the caps ``sign(DX)*(X - X0)`` and ``sign(DX)*(X1 - X)`` (x-major, y-major alike with axes exchanged). For a point only the box decides. An anti-aliased line is binned with its widened band. The per-tile count of binned primitives is what the render-time bound uses.

Render-time bound
-----------------

Each tile's render window opens when the rasterizer starts the tile, which is when it passes the tile-begin token on to the interpolator behind the last quad of the tile before, and closes when its last color write is accepted by the tile buffer (the tile-end handshake). The rasterizer takes the token into its input queue earlier and prepares the tile's first primitives while the tile before drains, so that work is outside the window like the list and record prefetch. With p primitives binned to the tile and q quads with non-zero coverage emitted for it, the window is at most ``64 + 6*p + q`` cycles, measured with memory of 40 cycles latency and no backpressure and a shading stage that accepts a quad every cycle and returns it 16 cycles later. Stall cycles of the memory or shading stage beyond those nominal models are added to the allowance. Waits before the window opens (for a free half, for the first bin block and records) and the tile store are outside it and reported separately.

A triangle with five to eight external attributes has a record of 8 to 10 beats. The 16-byte read port carries it in 8 to 10 cycles, so a tile of small such triangles can exceed 6 cycles a primitive.

The setup units take a new triangle every 4 cycles. The binner keeps that rate for records of at most 3 beats with one tile each, also when every record goes to a tile whose tail block is not in its cache. Larger records are bound by the write port at one beat a cycle.
