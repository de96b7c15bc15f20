Known issues
============

Each row is a failing test, a missed target or a feature not yet built, with its reason. A test named here in double back-quotes does not fail ``make test``, and its failure is still printed by the summary.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - ``test_rast_sys.test_sys_setup_rate_scattered``
     - 6.26 cycles a record against 4 for indexed strips of three constant-color triangles, each strip on a tile that the 15 strips before it did not touch. Index and vertex reads take 3.58 beats a record and do not bind. The first record of each strip evicts an open block, and the eviction writes the whole 4-beat block.
   * - setup rate on scattered triangle lists
     - ``test_rast_flow.test_setup_rate`` reports 5.95 cycles per record for a triangle list spread over 16 tiles with separate 32-byte vertices. The binner keeps 4 cycles a record on such tiles (``test_binner.test_rate_scattered_tiles``), so the 16-byte read port sets the pace, at 6 cycles for the vertices of a triangle. The measured case of the requirement, a strip inside one tile, takes 3.99 cycles (``test_rast_sys.test_sys_setup_rate_strip``).
   * - early access after a late access on the same quad
     - An early depth access to a quad with a late access outstanding waits for it instead of being demoted (design review R2-5). The wait is up to one shading round trip where late and early draws meet on a quad.
   * - eight-attribute small triangles
     - A triangle with eight external attributes has a 10-beat record. A tile of such small triangles can exceed 6 cycles a primitive, because the 16-byte read port needs 10 cycles for the record (``test_rast_flow.test_attr_eight_small`` allows this case by name).
   * - timing at 80 MHz
     - ``make synth`` estimates the clock missed by 12.7 ns at the slow corner (2.0 million cells, 214,000 registers). The worst paths are stall signals that fan out to thousands of register enables: the interpolator's output stall to about 2,000 plane and token registers, and ``m_axi_awready`` to the write-buffer enables of the tile buffer's color plane through about 30 gates. Two rounds of fixes, register slices between the render units with entry enables of their own and a registered ``sh_ret_ready``, brought the estimate from 22.6 ns to 12.7 ns short. The next step is a registered copy of each stall per register group, computed a cycle ahead from the next unit's ready.
   * - binner layout at the product size
     - ``make pnr-binner PNR_PARAMS_binner=`` misses the clock by 2.33 ns at the slow corner on the 31 bits of ``ts_rdata_o`` (every net routed, no DRC violation, hold met, routed netlist proved equal to its RTL). The tile-state table of 16384 entries sits in eight 2048x64 macros, whose read data leaves the binner through the row multiplexer without a register. At the slow corner the macro gives its data 8.9 ns after a clock edge that reaches it 0.9 ns late, which leaves 2.4 ns of the period against the port's budget of 3.75 ns. A register behind the multiplexer in ``mdr_tile_state``, with one more cycle of read latency in the scheduler, would remove the path. ``make pnr`` lays the binner out at ``MdrLayoutCfg`` (one 1024x64 macro), where it meets timing.
   * - three equivalent mutants
     - Three drawn rows of ``make mutants`` are equivalent and waived, against a limit of two: 14 (``mdr_raster_fine``), 15 (``mdr_bin_cache``) and 31 (``mdr_line_back``). Each changes no output, and eqy proved each mutated module equal to the original (``dv/mutants/equiv/run.sh``). A row leaves the table only if it does not build or its line is gone, so all three stay.
   * - mutant 32 survives
     - ``make mutants`` fails on row 32 (``mdr_line_back``, the per-line registers written on ``in_valid_i || in_first_i``), which survives every line setup test, ``test_tag_reuse`` and ``test_tag_reuse_backpressure`` included. A first slot that is not valid writes the registers of the next tag to be admitted. That tag comes back only after seven more admissions at least two cycles apart, so such a write is seen 18 cycles after the earlier admission of the tag at the soonest, and its last read is 14 cycles after it. A second slot writes the same geometry, depth and flags as the first, and its color differences, which differ only with external shading, are then not used. The row is not waived because it has no proof. The registers inside ``mdr_line_back`` differ between the two versions, so a proof must take in the whole line setup with its front end, and none was run.
   * - layout of the remaining units and of the block
     - ``make pnr`` lays out the command processor, the memory arbiter and the binner. The render path (tile scheduler, rasterizer, interpolator, depth, color and tile buffer), primitive assembly, the setup units, the draw table and the register slices are not laid out yet, because the RTL of the render path is still changing. The block as a whole (2.0 million cells) is only synthesized.
