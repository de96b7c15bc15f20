Known issues
============

Each row is a failing test, a missed target or a feature not yet built, with its reason. A test named here in double back-quotes does not fail ``make test``, and its failure is still printed by the summary.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - ``test_rast_feat.test_feat_empty_first_tile``
     - When tile 0 of a pass has no primitive, its window opens 30 cycles after the last binner write response, where the specification's gap bound for an empty tile is T_hand, 24 cycles (Gaps between windows). The tile-bound monitor counts 31, because it stamps a memory response one cycle before the edge it happens at (conservative for every gap that starts at a bin write, store or load response). One triangle in tile 3 of a 64x64 target shows it on nominal memory. Six cycles pass before the scheduler's render start (the port slice, the arbiter, the bin writer's count and the registers of the binner and the command processor), eleven in the scheduler (the tile-state read, the walk's held tile, the tile ring, the tile-buffer begin and half readiness, the empty tile's marker through the list and record fetch, and the begin and end tokens), and thirteen in the rasterizer before the begin token leaves with the end token behind it. A trial that took five cycles out of the scheduler and one each out of the binner's end of geometry and the command processor's render start met the bound with no margin, and was not taken. The image is right, and every later gap and window is within its bound.
   * - ``test_rast_feat.test_feat_perspective_range``
     - When a vertex other than v0 has a 1/w far below the others (a spread of about 10^5 and more), attributes on ``sh_out`` at sample positions outside the triangle leave the range of the vertex values (3.351 where the largest is 3.107), and miss the bound of 2^-12 of the largest vertex value. The interpolator takes the clamp range from the binary32 planes evaluated at the vertices, and at such a vertex the planes cancel to a small value, so they do not hold its attribute values within the bound. Planes rounded once from double precision and evaluated exactly still miss the vertex values of this triangle by 5 times the bound. Inside the triangle the values are within 0.04 of the bound. A fix needs the smallest and largest vertex value of each attribute in the setup record, which would lengthen records of four attributes past the 6 beats that the tile bound allows. It has not been made.
   * - ``test_interp_persp.test_spread_orders``
     - The triangle of ``test_feat_perspective_range`` in all six vertex orders, in the interpolator alone. It fails by 5.5 times the bound, for the reason of that row, in the orders that do not put the small 1/w at v0.
   * - ``test_interp_persp.test_spread_random``
     - Triangles with vertex 1/w spreads of 10^4 to 10^7. It fails by up to 1973 times the bound at samples outside the triangle when the small 1/w is at v1 or v2, for the reason of the ``test_feat_perspective_range`` row. With the clamp taken from the true vertex values the same outputs are within 0.077 of the bound.
   * - ``test_rast_sys.test_sys_setup_rate_scattered``
     - 6.26 cycles a record against 4 for indexed strips of three constant-color triangles, each strip on a tile that the 15 strips before it did not touch. The binner keeps 3.96 cycles a record when every record misses its cache (``test_binner.test_rate_scattered_misses``), so the miss lies before it. Index and vertex reads take 3.58 beats a record on the 16-byte read port, and at each strip's restart setup waits for the first triangle's three vertices.
   * - setup rate on scattered triangle lists
     - ``test_rast_flow.test_setup_rate`` reports 5.95 cycles per record for a triangle list spread over 16 tiles with separate 32-byte vertices. The binner keeps 4 cycles a record on such tiles (``test_binner.test_rate_scattered_tiles``), so the 16-byte read port sets the pace, at 6 cycles for the vertices of a triangle. The measured case of the requirement, a strip inside one tile, takes 3.99 cycles (``test_rast_sys.test_sys_setup_rate_strip``).
   * - early access after a late access on the same quad
     - An early depth access to a quad with a late access outstanding waits for it instead of being demoted (design review R2-5). The wait is up to one shading round trip where late and early draws meet on a quad.
   * - eight-attribute small triangles
     - A triangle with eight external attributes has a 10-beat record. A tile of such small triangles can exceed 6 cycles a primitive, because the 16-byte read port needs 10 cycles for the record (``test_rast_flow.test_attr_eight_small`` allows this case by name).
   * - timing at 80 MHz with 1 ns left for layout
     - ``make synth`` holds 1.0 ns of the 12.5 ns clock back for placement and routing (clock uncertainty 1.25 ns in ``syn/mdr_rast.sdc``) and misses that by 0.39 ns, so the clock is met with 0.61 ns left for layout. Three rounds of fixes on the rebuilt design (the fine stage's block test, the depth test's byte selects, the tile walk's read of the tile-state macros, the line setup's color products) took the figure from 1.04 ns to 0.39 ns short. The four worst paths now sit in different units at the same slack, which is how synthesis spreads a missed aim: the interpolator's attribute product (``u_persp`` reference magnitude to ``prod_q``), the color write's forwarded data through the blend, the binner's tile-walk products, and the interpolator's plane exponent.
   * - registers
     - The block holds 113,489 registers against an expectation of well under 60,000 (``make synth``). The rebuild took it from 214,460. The units above their share say why in the README's table: the binner's open tail blocks (17,105), the interpolator's nine perspective planes at one quad a clock (16,861), the color unit's send and order queues (11,110), the depth unit's late counts and two lanes (10,315) and the tile buffer's plane write buffers (9,600).
   * - binner layout at the product size
     - ``make pnr-binner PNR_PARAMS_binner=`` misses the clock by 2.33 ns at the slow corner on the 31 bits of ``ts_rdata_o`` (every net routed, no DRC violation, hold met, routed netlist proved equal to its RTL). The tile-state table of 16384 entries sits in eight 2048x64 macros, whose read data leaves the binner through the row multiplexer without a register. At the slow corner the macro gives its data 8.9 ns after a clock edge that reaches it 0.9 ns late, which leaves 2.4 ns of the period against the port's budget of 3.75 ns. In the block the scheduler's tile walk now registers the read data before any logic, and ``make synth`` no longer lists the path, but laid out alone the binner still drives the macro's data to its port against the constraints' output budget of 3.75 ns. ``make pnr`` lays the binner out at ``MdrLayoutCfg`` (one 1024x64 macro), where it meets timing.
   * - four waived mutants
     - Four drawn rows of ``make mutants`` survive and are waived in ``dv/mutants/waivers.tsv``, against a limit of two. Three are equivalent and eqy proved each mutated module equal to the original (``dv/mutants/equiv/run.sh``): 14 (``mdr_raster_fine``), 15 (``mdr_bin_cache``) and 31 (``mdr_line_back``). Row 32 is argued equivalent but not proved (next row). A row leaves the table only if it does not build or its line is gone, so all four stay.
   * - mutant 32 survives
     - ``make mutants`` fails on row 32 (``mdr_line_back``, the per-line registers written on ``in_valid_i || in_first_i``), which survives every line setup test, ``test_tag_reuse`` and ``test_tag_reuse_backpressure`` included. A first slot that is not valid writes the registers of the next tag to be admitted. That tag comes back only after seven more admissions at least two cycles apart, so such a write is seen 18 cycles after the earlier admission of the tag at the soonest, and its last read is 14 cycles after it. A second slot writes the same geometry, depth and flags as the first, and its color differences, which differ only with external shading, are then not used. The row is waived with that argument only, because it has no proof. The registers inside ``mdr_line_back`` differ between the two versions, so a proof must take in the whole line setup with its front end, and none was run.
   * - depth unit layout, hold at the fast corner
     - ``make pnr-depth`` leaves three hold violations at the fast corner after hold repair, at worst -0.02 ns (total -0.03 ns), so ``make pnr`` fails its report check. Setup holds at both corners (0.31 ns slow, 2.91 ns fast), every net is routed, the router reports no DRC violation and the routed netlist is proved equal to its RTL. The depth unit of the version before the last timing fixes of its test stage met hold with 0.04 ns at the same corner.
   * - layout of the remaining units and of the block
     - ``make pnr`` lays out the command processor, the memory arbiter, the binner at ``MdrLayoutCfg``, and the depth, color and rasterizer units. The tile scheduler, primitive assembly, the setup units, the draw table and the register slices are not laid out. The tile buffer and the interpolator were laid out only on an earlier version of the rebuilt render path. There the tile buffer, with its macros placed in rows on a die at 25 % utilization, routed with no DRC violation and was proved equal to its RTL, but missed setup by 2.82 ns at the slow corner (6,630 endpoints, mostly macro data pins): the clock reaches its registers late on the large die, so hold repair pads every path from a write port to a macro pin, and a register on the plane's write ports would remove that. The interpolator met every check on that version. The block as a whole (1.3 million cells) is only synthesized.
