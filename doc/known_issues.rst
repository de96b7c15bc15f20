Known issues
============

Each row is a failing test, a missed target or a feature not yet built, with its reason. A test named here in double back-quotes does not fail ``make test``, and its failure is still printed by the summary.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - ``test_rast_persp.test_persp_two_small_limit``
     - Perspective-correct attributes near a second small 1/w miss the specification's tolerance, a limit of the binary32 plane format. Two triangles with two small 1/w (1.8e-5 and 1.2e-6 against 3.8 and 1.2) miss it at pixels on the edge between their two small vertices, where rhw(X, Y) falls to 1.6e-4 and 1.1e-5 of the largest vertex rhw, by up to 6.1 times. Binary32 planes about the reference vertex, rounded once from exact differences and evaluated exactly, miss it by up to 15.8 times on the same pixels, and two equally valid roundings of those planes differ by 2 bounds there. The clamp keeps every value within the vertex range (attribute ranges in the record). Planes relative to the smallest 1/w and the ranges were the second attempt at this target. Carrying wider gradients would take records of eight attributes past the 15 beats that a bin entry can hold.
   * - ``test_rast_persp.test_persp_long_sliver_limit``
     - Perspective-correct attributes far from the reference vertex of a long sliver miss the specification's tolerance, a limit of the binary32 plane format. A sliver with vertices at (-16384, -16384), (4.7701, 11.9117) and (6.0896, 13.0264) pixels, 1/w 1.0, 1.8598 and 1.0048, and attributes (0.5, 0.25), (1, 0) and (0, 1) misses it by 6.30 times at pixels far from its reference vertex (attribute 0 at pixel (4, 11) of a 32x32 target at 1x), where the gradients are large against the values. Binary32 planes rounded once from the exact planes and evaluated exactly miss it by 6.27 times on the same pixels.
   * - ``test_rast_persp.test_persp_level_line``
     - Perspective-correct attributes at covered pixels whose centre lies outside a triangle on the level line of its rhw plane through the reference vertex miss the specification's tolerance, a limit of the binary32 plane format. There rhw(X, Y) equals the smallest vertex rhw away from that vertex, so the rounding of the gradients, times the offset, is divided by it. Triangles with one rhw 2^10 to 2^60 below the two others, level lines at slopes 5:3 and 7:2, in conservative fill at 1x and 4x and at 4x without centroid: 511 of 25,728 values miss, all on level-line pixels, from 2 to 5 tolerances at an exponent gap of 11 up to 8,190 tolerances (the far end of the vertex range) at a gap of 49. Binary32 planes rounded once from the exact planes and evaluated exactly miss on 505 of them by as much, and every block value lies within 0.03 tolerances of planes one unit off in a word. Every value stays within the vertex range, or within a quarter of the bound of it where the record carries no range. On these pixels the model's double-precision reference itself cancels (4 values NaN), so the test checks against exact arithmetic as well.
   * - ``test_interp_persp.test_spread_two_small``
     - The same limit in the interpolator alone: triangles whose vertex 1/w are 1, 1e-5 and 1e-5, in every vertex order, miss the bound by up to 10.49 times on the edge between the two small vertices (attribute 2 at (1304, 1448): -2.9860325, exact -2.9939719). The test's planes, rounded once from double precision and evaluated exactly, give -2.9860256 there, 10.50 times the bound.
   * - ``test_rast_sys.test_sys_setup_rate_gouraud``
     - 5.27 cycles a record against the customer's 4 for a strip of Gouraud-shaded triangles inside one tile. A triangle with a varying color has a 5-beat record (header, geometry, depth plane and two beats of color planes), and the binner writes records at one beat a cycle on the 128-bit port, beside the bin-list writes. The same holds for every record longer than 4 beats: triangles with external shading (4 to 14 beats), anti-aliased lines and lines or points with attributes. The measured case of 3-beat constant-color records takes 3.99 cycles (``test_rast_sys.test_sys_setup_rate_strip``).
   * - setup rate on scattered triangle lists
     - ``test_rast_flow.test_setup_rate`` reports 5.95 cycles per record for a triangle list spread over 16 tiles with separate 32-byte vertices. The binner keeps 4 cycles a record on such tiles (``test_binner.test_rate_scattered_tiles``), so the 16-byte read port sets the pace, at 6 cycles for the vertices of a triangle. The measured case of the requirement, a strip inside one tile, takes 3.99 cycles (``test_rast_sys.test_sys_setup_rate_strip``).
   * - early access after a late access on the same quad
     - An early depth access to a quad with a late access outstanding waits for it instead of being demoted (design review R2-5). The wait is up to one shading round trip where late and early draws meet on a quad.
   * - tiles of primitives with long records
     - A tile of many primitives whose records have 6 beats or more (two or more external attributes) misses the render-time bound ``64 + 6*p + q``, because the 16-byte read port carries the records and the tile's bin blocks at one beat a cycle, ``b + 4/15`` cycles a primitive. The specification states the bound that holds, and the tile monitor fails a window beyond it. One 32x32 tile of 300 slivers with four attributes (7-beat records) that cover no sample has a window of 2,178 cycles against 1,864, within its stated bound of 2,244 (``test_rast_flow.test_bound_slivers_four_attrs``). 300 points of size 1 with four attributes take the same 2,178 cycles. With three attributes (6-beat records) the window is 1,879 cycles against 1,864 and 1,944. The worst window of ``test_rast_flow.test_attr_eight_small`` is 150 cycles against 155 and 206.
   * - thin primitives over empty blocks
     - The coarse stage spends a cycle on a primitive and one on each block that passes its corner test, and the fine stage drops blocks without a covered sample only behind it. A tile of thin primitives that pass in 6 or more such blocks therefore misses ``64 + 6*p + q``, and the specification states the bound that holds. One 32x32 tile of 100 slivers along its diagonal, each over seven empty blocks, has a window of 815 cycles against 664, within its stated bound of 864 (``test_rast_flow.test_bound_diagonal_blocks``).
   * - mutant survivors
     - Nine drawn rows of ``make mutants`` survive their unit tests. Seven are proved equal to the original module by eqy and carry that proof in ``dv/mutants/waivers.tsv``: 14 (``mdr_raster_fine``), 15 (``mdr_bin_cache``), 31 (``mdr_line_back``), 48 (``mdr_sig``), 63 and 67 (``mdr_raster_hiz``) and 64 (``mdr_ahead_queue``, at its default parameters). Rows 32 and 62 are waived by argument (row 32 below; row 62 resets the rasterizer's copy of the color unit's backlog level to 1, which the first clock edge after reset overwrites before any tile begin can reach the output). We read the customer's limit of two waived as counting the survivors without a proof, which are two. Read as counting every survivor, the nine exceed it. A row leaves the table only if it does not build or its line is gone, so all nine stay.
   * - mutant 32 waived by argument
     - Row 32 of ``make mutants`` (``mdr_line_back``, the per-line registers written on ``in_valid_i || in_first_i``) survives every line setup test and is waived by argument. No test can kill it while the primitive is held at the port. The sequential miter ``dv/mutants/equiv/m32.sby`` proves without bound that every per-line register that can still be read agrees between the two versions and that every read of one finds the same value (tasks ``order`` and ``values``). Its tasks ``stage1``, ``stage2`` and ``outputs``, which carry this through the identical multipliers behind the reads to the record store, were not decided within 600 s each, so the row is not counted as proved.
   * - token order through the rasterizer's empty-tile bypass proved to 18 cycles only
     - The proof ``raster`` of ``make formal`` checks the order, uniqueness and source of tokens through the bypass to a depth of 18 cycles, with the front end, coarse, fine and quad-walk stages replaced by models that carry only token kinds. The first bypass behind a tile with a primitive is reached only in cycle 21, since the hierarchical-depth stage and its queue added three cycles to the stages, so the dropped copies of such a tile are checked by the simulator run of the same harness (``tools/formal_sim.sh``) and by ``test_raster``, not by the proof. ``abc pdr`` gave no result within ten minutes and the order properties are not k-inductive at depth 6. The room of the output queue (``raster_room``) is proved without bound.
   * - large attributes on primitives whose rhw spread more than 92 binades
     - Setup scales a primitive's rhw so that its smallest stays normal. Where its largest rhw lies more than 2^92 above its smallest (D > 92 in the specification), the largest scaled rhw passes 2^-21, and an attribute of ``2^(220 - D)`` or more in magnitude can give a gradient past the largest binary32 on a sliver of area2 1 across the guard band. The interpolator then evaluates an infinite plane. The bound follows from the gradient's form (twice the largest q times the extent over area2), and no test draws such a primitive.
   * - reference model of anti-aliased lines wider than 8,190 subpixels
     - The model's coverage of an anti-aliased line uses the full ``line_width`` while H saturates at 4095, so for lines wider than about 512 pixels its band is wider than the block's. No test reaches that width.
   * - fence words 2 and 3 of an aborted pass in the tests
     - The pass tests take words 2 and 3 of a fence written behind or inside an aborted pass from the block, because the last tile stored and the sequence numbers taken depend on when the abort reaches the pipeline, which the model does not follow cycle by cycle. Words 0 and 1 are checked against the model.
   * - render-phase bound under long write latency
     - The tile monitor counts memory stall cycles of reads, but not a write response that comes later than the nominal memory would give it. With 200 cycles of extra memory latency a pass of ``test_rast_pass.test_pass_fences_slow`` exceeds the render-phase bound for that reason, so the test runs at the latency of the flow tests.
   * - restart of the checkers after a reset in the tests
     - Five top-level modules (``test_rast_pass``, ``test_rast_hiz``, ``test_rast_sys``, ``test_rast_sig_fault``, ``test_rast_flow``) each restart the scoreboard and monitors after a reset with code of their own. The copies differ in reset length and in which checkers they clear, so one shared helper was not made.
   * - thin layout reserve of full-size synthesis
     - ``make synth`` holds 1 ns of the 12.5 ns clock back for layout and meets it with 0.04 ns to spare, on a path from the fixed-point plane stage of the interpolator (``u_interp.u_fixed``) into its token queue. Earlier RTL of this release, with that stage unchanged, missed the reserve by 0.58 ns, so the estimate moves by about half a nanosecond with changes elsewhere in the block. The interpolator's layout meets the clock with 0.05 ns of setup slack at the slow corner. A lasting margin needs that stage's products split over two cycles, which is not done.
   * - layout of the top level and of the block as a whole
     - ``make pnr`` lays out all fourteen units at the product configuration. The register slices between the units and at the ports (9,298 registers of two-entry slices with no other logic), the two registers of the AXI4-Lite write handshakes and the reset synchronizer belong to the top level and are not laid out, and neither is the block as a whole (1.5 million cells), which is only synthesized.
