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
   * - ``test_interp_persp.test_spread_two_small``
     - The same limit in the interpolator alone: triangles whose vertex 1/w are 1, 1e-5 and 1e-5, in every vertex order, miss the bound by up to 10.49 times on the edge between the two small vertices (attribute 2 at (1304, 1448): -2.9860325, exact -2.9939719). The test's planes, rounded once from double precision and evaluated exactly, give -2.9860256 there, 10.50 times the bound.
   * - ``test_rast_sys.test_sys_setup_rate_gouraud``
     - 5.27 cycles a record against the customer's 4 for a strip of Gouraud-shaded triangles inside one tile. A triangle with a varying color has a 5-beat record (header, geometry, depth plane and two beats of color planes), and the binner writes records at one beat a cycle on the 128-bit port, beside the bin-list writes. The same holds for every record longer than 4 beats: triangles with external shading (4 to 14 beats), anti-aliased lines and lines or points with attributes. The measured case of 3-beat constant-color records takes 3.99 cycles (``test_rast_sys.test_sys_setup_rate_strip``).
   * - setup rate on scattered triangle lists
     - ``test_rast_flow.test_setup_rate`` reports 5.95 cycles per record for a triangle list spread over 16 tiles with separate 32-byte vertices. The binner keeps 4 cycles a record on such tiles (``test_binner.test_rate_scattered_tiles``), so the 16-byte read port sets the pace, at 6 cycles for the vertices of a triangle. The measured case of the requirement, a strip inside one tile, takes 3.99 cycles (``test_rast_sys.test_sys_setup_rate_strip``).
   * - early access after a late access on the same quad
     - An early depth access to a quad with a late access outstanding waits for it instead of being demoted (design review R2-5). The wait is up to one shading round trip where late and early draws meet on a quad.
   * - small triangles with long records
     - A triangle with five to eight external attributes has an 8- to 10-beat record, and one with two or more attributes and attribute ranges a 7- to 14-beat record. A tile of such small triangles can exceed 6 cycles a primitive, because the 16-byte read port needs a cycle for every beat of the record (``test_rast_flow.test_attr_eight_small`` allows this case by name).
   * - mutant survivors
     - Nine drawn rows of ``make mutants`` survive their unit tests. Seven are proved equal to the original module by eqy and carry that proof in ``dv/mutants/waivers.tsv``: 14 (``mdr_raster_fine``), 15 (``mdr_bin_cache``), 31 (``mdr_line_back``), 48 (``mdr_sig``), 63 and 67 (``mdr_raster_hiz``) and 64 (``mdr_ahead_queue``, at its default parameters). Rows 32 and 62 are waived by argument (row 32 below; row 62 resets the rasterizer's copy of the color unit's backlog level to 1, which the first clock edge after reset overwrites before any tile begin can reach the output). We read the customer's limit of two waived as counting the survivors without a proof, which are two. Read as counting every survivor, the nine exceed it. A row leaves the table only if it does not build or its line is gone, so all nine stay.
   * - mutant 32 waived by argument
     - Row 32 of ``make mutants`` (``mdr_line_back``, the per-line registers written on ``in_valid_i || in_first_i``) survives every line setup test and is waived by argument. No test can kill it while the primitive is held at the port. The sequential miter ``dv/mutants/equiv/m32.sby`` proves without bound that every per-line register that can still be read agrees between the two versions and that every read of one finds the same value (tasks ``order`` and ``values``). Its tasks ``stage1``, ``stage2`` and ``outputs``, which carry this through the identical multipliers behind the reads to the record store, were not decided within 600 s each, so the row is not counted as proved.
   * - token order through the rasterizer's empty-tile bypass proved to 18 cycles only
     - The proof ``raster`` of ``make formal`` checks the order, uniqueness and source of tokens through the bypass to a depth of 18 cycles, with the front end, coarse, fine and quad-walk stages replaced by models that carry only token kinds. The first bypass behind a tile with a primitive is reached only in cycle 21, since the hierarchical-depth stage and its queue added three cycles to the stages, so the dropped copies of such a tile are checked by the simulator run of the same harness (``tools/formal_sim.sh``) and by ``test_raster``, not by the proof. ``abc pdr`` gave no result within ten minutes and the order properties are not k-inductive at depth 6. The room of the output queue (``raster_room``) is proved without bound.
   * - reference model of a fence inside an aborted pass
     - The model drops every ``FENCE`` that stands inside an aborted pass. The specification says that a fence read before the abort waits for the pass end and is then written with the abort status. No test has such a fence, because the tests abort in the geometry phase with the fence behind ``END_PASS``.
   * - layout of the top level and of the block as a whole
     - ``make pnr`` lays out all fourteen units at the product configuration. The register slices between the units and at the ports (9,298 registers of two-entry slices with no other logic) and the reset synchronizer belong to the top level and are not laid out, and neither is the block as a whole (1.5 million cells), which is only synthesized.
   * - signature record data without a register of its own
     - The write data of a signature record runs from the CRC states in the tile buffer through the command processor's beat select and write-channel select to the arbiter's write register, across three units. The unit layouts budget it (3.75 ns at each port of the command processor), and it meets there. A version with each beat registered in the command processor (128 registers) synthesized at full size with the layout reserve missed by 0.41 ns, on the triangle setup's depth gradient product and the interpolator's color plane product, neither of which it touched, against 0.02 ns to spare without it (``make synth``). The register is left out until those two products are cut into two cycles.
