Verification
============

We verify the block against one transaction-level reference model (``dv/model``), written from ``spec.rst`` and ``interface.rst`` without reading the RTL. The model takes a command ring and a memory image in and returns the final memory image, the quads expected on ``sh_out``, per tile the binned primitive count, the covered quad count and each primitive's record beats and blocks without a covered sample, which the render-time bound uses, and per pass end the number of blocks that hierarchical depth drops. Expected values come from the model or from a unit testbench's own Python reference, never from the design. Where model and RTL disagreed, the specification decided, and it was settled there where it was open.

The method follows "Testing Geometric Primitive Shaders" (Dunnett, White, Lister and Grimsdale), section 10.2.4: a model written from the mathematical specification defines the correct pixels, and a catalogue of geometric test classes (section 10.3.5) drives the design, here as random generators on fixed seeds.

Testbench
---------

The top-level testbench is cocotb with pyuvm and cocotbext-axi. A ``uvm_env`` holds the host agent (an AXI4-Lite driver and a sequencer of frames), the memory agent (an AXI4 memory with 40 cycles of latency, reordering across IDs, backpressure knobs and a checker of the AXI rules on every transaction), the shading-stage agent (in-order return with variable latency, backpressure and kill masks), the tile-bound monitor, the hierarchical-depth monitor and the quad scoreboard. Every test checks the final memory image bit for bit, every ``sh_out`` quad, the bound of every tile, the gap before every window, the render phase of every complete pass and the blocks dropped in every pass. The block starts each top-level test from a random state, and all assertions are on. A cycle watchdog ends a hung test.

The hardest units have their own testbenches (rasterizer, tile buffer, binner), and every other unit has one as well, under ``dv/unit``.

A test that aborts a pass tells the model before the frame starts: the pass status of the abort (``abort_plan``) and, for an abort in the geometry phase, the ring offset of the first command that the block skips (``skip_plan``). The model renders an aborted pass into a copy and later keeps only the tiles that the block stored. From the skip point up to the pass's ``END_PASS`` it checks each command's length only, as ``interface.rst`` (Abort) requires. A ``SET_STATE`` there leaves the draw state as it was, a ``SIGNATURE`` there is neither taken nor a command error, a ``FENCE`` there is not written, and no ``DRAW`` there is set up.

Hierarchical depth
------------------

The model follows the rules of ``spec.rst`` block by block: it keeps the range and layer of each of the sixteen blocks of the tile being rendered, resets them at every tile begin, and takes the blocks of each primitive in bin order. A dropped block loses its coverage before the depth test, so its quads leave the expected ``sh_out`` quads, while q of the render-time bound still counts them. The model's own tests check each depth function at the edges of a range, a layer completed by two triangles, a raising draw between two halves of a layer, stencil and late draws, the fine mask of an anti-aliased line at the bounds of its three tests and around every pixel with a coverage value, and random scenes of 40 draws whose images, q and ``sh_out`` quads must agree with the flag set and clear (apart from the quads of late draws in dropped blocks).

The ring builder draws the ``hiz`` flag of every pass that the test leaves open, from a generator seeded with a CRC of the scene's commands and memory. A scene therefore keeps its flags from run to run, and no other random stream of a test moves. A test forces the flag with ``begin_pass(layout, hiz=...)``, with ``PassLayout(hiz=...)`` or with ``Scene(hiz=...)``, and ``Scene.pass_hiz`` lists the flags once the ring is formed.

The hierarchical-depth monitor samples three nets of ``mdr_rast`` in the middle of every cycle. It counts the pulses of ``hiz_drop`` since the last pulse of ``pass_end``, and in the cycle after each ``pass_end`` it reads ``hiz_dropped_reg``, the value of ``HIZ_DROPPED``. At the end of the test, when the test has settled the model on every abort it observed, it checks for every pass end that the register's count equals the pulses (up to its saturation) and that its valid bit is set exactly for a completed pass. For a completed pass the pulses must equal the model's count. A missing net fails the test.

Render-time checks
------------------

The tile-bound monitor reads the tile-window events of ``mdr_rast`` and the transfers on ``m_axi``. It checks each window against its allowance, each gap against ``G`` of the specification and each render phase against the recurrence there, using the model's figures for every tile. q counts the covered quads with hierarchical depth off, so the quads of dropped blocks are included. A tile's half counts as free at the last write response of the store of the tile two before it, found by the store's burst addresses, and in a color-load pass at the last read beat of the tile's own load. Each of these memory events is stamped with the clock edge at which its handshake takes place, whichever of the memory model and the monitor runs first on that edge. The gap tests check the stamps against a count of edges taken from the ``m_axi`` handshake signals at the falling edge. The memory model and the shading-stage model report each stall to the monitor, which stamps it with the edge it belongs to in the same way, so a window, gap or render phase from edge a to edge b is credited with the stall edges a+1 to b, each edge once. A held-off handshake belongs to its own edge, and a read beat or returned quad later than the nominal model to the edge at which the nominal model would have transferred it. The shading-stage model also runs a nominal stage beside it on the same ``sh_ret_ready``, so that the quads a nominal stage would already have returned when a window opens are known. ``test_rast_flow.test_stall_credit`` counts the stall edges and that backlog from the port signals under memory and shading backpressure and checks them, and every credit of its windows, gaps and render phases, against the monitor's. In a color-load pass the recurrence has a chain of its own for the read port, which ``dv/tb/phase_bound.py`` computes from the same allowances, p and tile sizes, with b the longest record of the pass or ``B_rec`` where the pass does not fix it. The module ``test_rast_phase`` fills the read port with the loads, bin blocks and records of color-load passes and checks each of them against that chain with the records its draws make, and it checks that no first bin block is read more than three tiles ahead of a load. We do not check the gap before the first window of a pass that wrote no bin list, since no binner response marks the end of its geometry phase, nor the render phase of a pass that was aborted or cut by a reset. The monitor takes a window whose tile index is not above the one before as the start of the next pass. A color-load pass renders only its binned tiles and the tiles that meet an enabled signature region, so when two such passes follow each other the second must render a tile no higher than the last tile of the first, or its windows are counted to the first (``test_feat_target_sizes`` puts a primitive in tile 0 of each for this reason).

Frame time
----------

The worst-case time of a frame follows from the contents of its tiles. For every tile of every pass the model gives p, the primitives binned to it, q, the quads it covers, and the record beats and empty blocks of each primitive, and no record is longer than 14 beats. Each tile then has its allowance, its gap bound ``G`` and, when stored, a store of ``S`` beats. The allowance is the plain bound ``64 + 6*p + q``, and for a tile with a record of 6 beats or more or a primitive with 6 or more empty blocks it is the bound A that the specification states for them (Render-time bound). The monitor checks every window against this allowance and logs a window over the plain bound with both figures. The recurrence in the specification's render-phase bound turns these into the longest render phase, and the monitor compares it with the measured phase on every complete pass. Before the first window comes the geometry phase and a gap of at most ``G`` from the last binner write response. The geometry phase is bounded by the setup rate of 4 cycles a triangle for records of at most 3 beats with one tile, by the write port at one beat a cycle for larger records, and by the index and vertex reads. We measure it in the setup-rate tests but no check bounds it on every pass. The sum of the geometry phase, the first gap and the render phase is the frame time, with every memory stall beyond the nominal model added. A pass with a signature region enabled adds its record write, at most 60 cycles after the render phase.

Signature checks
----------------

Every signature record that a test produces is read from memory and checked. For each enabled region the testbench computes zlib's crc32 of the block's own memory image as the pass left it, with the walk order and zero bytes of the specification, and the record must hold that value. Where the content is bit-exact, the model's signature must agree as well. Where the specification allows a tolerance (anti-aliased coverage, perspective attributes), the model cannot give the bytes, so the expected values come from a reference run of the same content on the block, and a later run with those values compared must report no mismatch. The model writes each record into its own memory image, which every test compares with the block's bit for bit, so every word of every record is checked. The specification does not say what a slot holds after its record's write got an error response, because AXI leaves it open whether such a write took effect. The memory compare therefore skips that slot until a later record is written there. A region counts as tolerance content when the test says so, or when the model marks any of its pixels as drawn with a tolerance (by an anti-aliased line, in this pass or an earlier one on the same target). For such a region the model takes the crc32 of the block's image as the signature and recomputes the mismatch bits from it, and the final memory compare checks the record's bytes against that value.

The fault tests change the contents of the tile buffer's SRAM models from the testbench, and the RTL has no switch for them. One flips a bit of a tile-buffer word during a pass, and the record must agree with the memory image, differ from a reference run and raise the mismatch interrupt. The other holds a bit of a color channel, bit 2 or higher, against the data in one half for a whole pass, on two tiles of that half in one region (tiles i and i + 2 of a row, or a vertical pair), where per-tile CRCs combined by XOR would cancel, and the record must differ from a reference run. Both first check that the stored image changed, since the resolve can hide a fault of one sample.

Measured targets
----------------

Each target figure is printed by its test on one line of the form ``FIGURE <test>.<figure> <value> <unit> target <target> | <how it was measured>``, which the README's results table quotes.

.. list-table::
   :header-rows: 1

   * - target
     - tests
   * - 0.9 quads per clock from the first window open to the last color write, 128x128, full-coverage triangles, 4x, depth test and blending
     - ``test_rast_sys.test_sys_quads_per_clock`` (Gouraud bypass, depth complexity 3), ``test_sys_quads_per_clock_depth1``, ``test_sys_quads_per_clock_shaded`` (external shading at 16 cycles), ``test_sys_quads_per_clock_shaded_depth1``
   * - a triangle every 4 cycles into the binner
     - ``test_rast_sys.test_sys_setup_rate_strip`` (a strip inside one tile), ``test_sys_setup_rate_scattered`` (indexed strips of three triangles on scattered tiles), ``test_binner.test_rate_scattered_misses`` (single-tile 3-beat records that all miss the binner's cache)

Test classes
------------

.. list-table::
   :header-rows: 1

   * - class
     - tests
   * - screen and tile edges and their combinations
     - ``test_rast_tri.test_screen_and_tile_edges``
   * - twelve edge approaches in eight octants with subpixel perturbation, 1x and 4x
     - ``test_rast_tri.test_edge_approach_octants_0_3``, ``test_edge_approach_octants_4_7``
   * - screen-sized and subpixel triangles, conservative mode
     - ``test_rast_tri.test_screen_sized``, ``test_subpixel_conservative``
   * - one tile-corner sample, zero area, guard band
     - ``test_rast_tri.test_tile_corner_sample``, ``test_zero_area_and_guard_band``
   * - shared edges cover once, primitive order
     - ``test_rast_tri.test_shared_edges_cover_once``, ``test_overlap_order``
   * - lists, strips, fans, restart, indices
     - ``test_rast_prim.test_assembly``
   * - lines and points in every octant, clip rectangles, stipple
     - ``test_rast_prim.test_lines_points_octants``, ``test_stipple_and_strips``
   * - attribute overflow and underflow, outline edge flags
     - ``test_rast_prim.test_attr_overflow``, ``test_outline_edge_flags``
   * - anti-aliased lines against exact area coverage
     - ``test_rast_prim.test_smooth_lines``
   * - external shading, latency and backpressure, memory backpressure, stall credits against the ports
     - ``test_rast_flow.test_shading_nominal``, ``test_shading_latency_backpressure``, ``test_memory_backpressure``, ``test_stall_credit``
   * - tiles that the stated render-time bound covers: 300 slivers or points with three or four external attributes, 100 slivers along the tile's diagonal with seven empty blocks each, and small triangles with eight attributes, with the worst window of each logged against the plain and the stated bound
     - ``test_rast_flow.test_bound_slivers_four_attrs``, ``test_bound_points_four_attrs``, ``test_bound_slivers_three_attrs``, ``test_bound_diagonal_blocks``, ``test_attr_eight_small``
   * - 1x and 4x draws mixed with depth and stencil
     - ``test_rast_flow.test_msaa_mix_depth_stencil``
   * - reset in mid-traffic, first access after reset
     - ``test_rast_flow.test_reset_mid_traffic``, ``test_rast_sys.test_sys_reset_between_frames``
   * - aborts, pool exhaustion, errors, color load, page crossings
     - ``test_rast_sys``
   * - draw-state changes, early-depth removal, late depth across tiles, aborts with late quads in flight, one-quad primitives, centroid with eight attributes and binned tiles without quads, each while quads of earlier draws are at the shading stage, as seen on ``sh_out`` and ``sh_ret``
     - ``test_rast_order``
   * - every blend factor and equation, every logic operation under every channel mask, every depth and stencil function and stencil operation with read and write masks, early and late, with a readout of stencil and depth into the image
     - ``test_rast_feat.test_feat_blend_logic``, ``test_feat_depth_stencil_ops``
   * - eight clip rectangles, inclusive and exclusive, on tile edges, past the target, empty and inverted, with external shading
     - ``test_rast_feat.test_feat_clip_eight``
   * - centroid Gouraud color and depth at extreme sample positions, outline mode with stipple, culling and all line modes, stippled strips
     - ``test_rast_feat.test_feat_centroid_samples``, ``test_feat_outline_stipple``
   * - wide and anti-aliased lines through tile corners and out to the guard band, points at target and tile edges from size 0 to past the target
     - ``test_rast_feat.test_feat_lines_tile_corners``, ``test_feat_guard_band_lines``, ``test_feat_points_edges``
   * - hierarchical depth in the model: each depth function at the edges of a range, a layer completed by two triangles, a raising draw between the two halves of a layer, stencil and late draws, the fine mask of an anti-aliased line, random scenes with the flag set and clear
     - ``test_model.test_hiz_*`` (``make test-model``)
   * - hierarchical depth in the model against a second implementation of the specification's range, drop, widening and layer rules with fine masks of its own, block ranges checked against every sample of the square, and random scenes of every primitive kind with the flag set and clear giving the same memory image
     - ``test_hiz_spec.*`` (``make test-model``)
   * - hierarchical depth at the top level: every depth function with front-to-back and back-to-front layers, a hidden layer behind two triangles sharing an edge and behind one that leaves blocks partly uncovered, a widening draw between layers, stencil with keep and with a changing fail operation, late draws with kills, depth write off, clip rectangles, 1x and 4x at programmable positions, lines and points, range boundaries for strict and non-strict functions, the clear depth at 0 and 0xFFFFFF
     - ``test_rast_hiz.test_hiz_depth_funcs``, ``test_hiz_shared_edge``, ``test_hiz_widening``, ``test_hiz_stencil``, ``test_hiz_late_kills``, ``test_hiz_depth_write_off``, ``test_hiz_clip``, ``test_hiz_msaa``, ``test_hiz_lines_points``, ``test_hiz_range_boundary``, ``test_hiz_clear_ends``
   * - raising draws (not equal under a less and a greater layer, always in a late draw, always with stencil) between two halves of a layer at the clear depth, an anti-aliased line that completes a layer's fine mask but not its coverage, an abort mid-tile, a reset in mid-pass with a register access in the first cycle after it
     - ``test_rast_hiz.test_hiz_restart_not_equal``, ``test_hiz_restart_not_equal_up``, ``test_hiz_restart_always_late``, ``test_hiz_restart_always_stencil``, ``test_hiz_smooth_line``, ``test_hiz_abort``, ``test_hiz_reset_mid_pass``
   * - block ranges at the rounding boundary of each function against flat and sloped layers, planes that clamp at 0 and 0xFFFFFF or start 16,380 pixels away, every sign of the two gradients, points on and beside a layer, blocks partly off screen and split by a clip rectangle, and a random soak of every primitive kind, state and sample count
     - ``test_rast_hiz_edge.test_hiz_edge_rounding``, ``test_hiz_edge_clamp``, ``test_hiz_edge_signs_points``, ``test_hiz_edge_screen``, ``test_hiz_edge_soak``
   * - hidden layers and never-passing triangles with the flag set and clear, and the four quad-rate scenes with the flag set
     - ``test_rast_hiz.test_hiz_effect``, ``test_hiz_quads_per_clock``, ``test_hiz_quads_per_clock_depth1``, ``test_hiz_quads_per_clock_shaded``, ``test_hiz_quads_per_clock_shaded_depth1``
   * - the hierarchical-depth stage alone: random tiles against a per-sample depth and stencil buffer written from the specification (a dropped block must hold no sample that would pass or change its stencil) and against the drop rules, every function, layers front to back, planes on the range edges, late draws with kills, stencil, anti-aliased primitives applied in part, flag clear and depth test off, back-to-back blocks of one tile block, abort
     - ``test_raster_hiz.*`` (``make unit-raster_hiz``)
   * - a fence error response swept around the ``BEGIN_PASS`` behind it, also with reports held back by read errors, a store error reported after render done in a plain and a signature pass, a shading stall in a dense tile before empty tiles over a sweep of hold lengths and positions, ``SET_STATE``, ``SIGNATURE`` and ``FENCE`` in the skipped part of an aborted pass and fences taken before its abort, five and sixteen fences inside a pass, on fast and on slow memory, the 17th fence inside a pass as a command error, a ``DRAW`` with the all-zero draw state after power-up, after a reset between passes and after one in mid-render, and clean passes behind a pass whose target overlaps its pool or its bin table
     - ``test_rast_pass.test_pass_fence_error``, ``test_pass_fence_error_held``, ``test_pass_store_error_held``, ``test_pass_stall_empty_tiles``, ``test_pass_skipped_set_state``, ``test_pass_skipped_signature``, ``test_pass_skipped_fence``, ``test_pass_fences_five``, ``test_pass_fences_sixteen``, ``test_pass_fences_slow``, ``test_pass_fence_seventeenth``, ``test_pass_draw_state_reset``, ``test_pass_overlap_pool``, ``test_pass_overlap_bins``
   * - write-one-to-clear of ``SIG_MISMATCH`` and ``IRQ_STATUS`` driven at the AXI4-Lite pins with the later handshake swept from three edges before to two after the pass-end edge, of ``IRQ_STATUS`` swept around the edge at which the next fence sets bit 0, with AW or W early, and behind three write responses that the host holds back, each point checked against the interface's rules and the model
     - ``test_rast_regs.test_regs_sig_clear``, ``test_regs_fence_ack``
   * - the scheduler's record reads and list walk when stores have overwritten them: entries longer and shorter than the header, lengths 0 to 2 and 15, entries across a 4 KB page, links that loop back in three ways, each followed by a clean pass
     - ``test_tile_sched.test_entry_length_mismatch``, ``test_link_loop`` (``make unit-tile_sched``)
   * - the read-ahead queue of the depth and color units: order, count and full, a push and a pop in one cycle, the head leaving every cycle with gaps in the input, held pushes, reset
     - ``test_ahead_queue.*`` (``make unit-ahead_queue``)
   * - anti-aliased lines from guard band to guard band at 30 to 45 degrees, x- and y-major, in the four corner tiles of a 4096x4096 target
     - ``test_raster.test_smooth_guard_band_corners`` (``make unit-raster``)
   * - targets 4096 wide and high, 4095 wide, 1x1 and 33x33
     - ``test_rast_feat.test_feat_target_sizes``
   * - strips and fans with restart, 32-bit indices and culling, index and vertex buffers across pages
     - ``test_rast_feat.test_feat_assembly_restart_cull``
   * - interrupt enables, fences inside a pass, written counters, the time limit in the geometry phase and written during a pass, ``ENABLE`` and ``RING_RPTR``, a full draw-state table and its overflow, commands across the ring end
     - ``test_rast_feat.test_feat_command_controls``, ``test_feat_ring_wrap``
   * - error responses on index, bin-list and tile-load reads
     - ``test_rast_feat.test_feat_bus_errors``
   * - bin lists of 0 to 45 entries around a full block over longer stale lists, a pass whose first tile is empty
     - ``test_rast_feat.test_feat_ring_wrap``, ``test_feat_empty_first_tile``
   * - an abort that starts while a line record waits at a stalled binner port, in line setup alone and at the top level with every memory write held off
     - ``test_line_setup.test_abort_held_record`` (``make unit-line_setup``), ``test_rast_mix.test_mix_abort_line_waiting``
   * - empty tiles on the rasterizer's short path: alone and back to back, mixed with full tiles under input gaps and backpressure, ends that come too late for it, a nearly full output queue, abort
     - ``test_raster.test_empty_tile_bypass``, ``test_empty_tiles_mixed``, ``test_empty_tile_late_end``, ``test_empty_tile_output_full``, ``test_empty_tiles_abort`` (``make unit-raster``)
   * - color-load passes of 64x64 and 128x128 whose tiles hold 20 to 28 small triangles with three external attributes, one-quad and sample-free, 1x and 4x, and with the first two tiles empty
     - ``test_rast_phase``
   * - an empty first tile with store off, in 1x, 4x and mixed passes, in color-load passes with store on and off, with tiles 0 and 1 empty, passes binned to no tile, a pass right behind the stores of another, and host aborts from 16 cycles before to 56 cycles after the end of the geometry phase
     - ``test_rast_feat.test_feat_empty_first_tile_store_off``, ``test_feat_empty_first_tile_msaa``, ``test_feat_empty_first_tile_color_load``, ``test_feat_empty_first_tile_color_load_store_off``, ``test_feat_empty_first_two_tiles``, ``test_feat_empty_pass``, ``test_feat_empty_first_tile_after_stores``, ``test_feat_empty_first_tile_abort``
   * - perspective-correct attributes with vertex 1/w differing by up to 10^4 and 10^6, with and without centroid, and by 10^4 to 10^7 with the smallest 1/w at each vertex in turn
     - ``test_rast_feat.test_feat_perspective_range``, ``test_interp_persp.test_spread_orders``, ``test_spread_random``
   * - perspective-correct attributes with vertex 1/w spread from 1 to 10^7, small at one vertex or at two, largest and smallest rhw exponents 7, 8 and 9 apart, largest and second smallest 3, 4 and 5 apart on triangles of 10 to 28 pixels, where the left side of the rule for ``ranges`` runs from 3 to 8 around its limit of 6, an rhw of zero, subnormal, negative, infinite or NaN (attributes unchecked, coverage and image checked), none to eight attributes, one minimum and two maximum vertices and the reverse, conservative mode, thin triangles, aliased, wide and anti-aliased lines, outline edges, points, subnormal and signed-zero attribute values, a tile of 64 small triangles with one small 1/w, whose records carry no ``ranges``, beside a tile of 64 with two, whose records all carry them, tied smallest 1/w in both windings, 1/w scaled from 2^-100 to 2^110, mixed draws of every attribute count and line mode on a 128x128 target, and slivers with 1/w within a factor of four, whose records carry ``ranges`` by their shape alone, with every value on ``sh_out`` checked against the vertex range, in conservative mode at 1x and 4x and with centroid at 4x. Apart from them come two triangles whose pixels between two small 1/w binary32 planes cannot hold to the bound, 1x and 4x with centroid, and a long sliver with its reference vertex in the guard band, where the planes miss the bound on pixels far from that vertex
     - ``test_rast_persp``
   * - the rule for ``ranges`` in setup: the largest rhw exponent 4, 5 and 6 above the second smallest on a shape whose extents and area2 add 1 to the rule, with one and two small vertices at every place, at small and large exponents and with tied smallest rhw, slivers at random angles with one to eight attributes, triangles of fair shape with rhw within a factor of four, and a conservative sliver whose planes read a vertex value back 1.7 tolerances off. Wherever ``ranges`` is clear, every vertex value read back from the record's planes must lie within 0.25 + 2^-10 tolerances of it
     - ``test_tri_setup.test_range_spread_steps``, ``test_range_slivers``, ``test_range_normal``, ``test_range_conservative_sliver``, ``test_range_random``, ``test_persp`` (``make unit-tri_setup``)
   * - perspective planes relative to the vertex with the smallest 1/w and records with attribute ranges: two vertices with a small 1/w in every order, one vertex 1/w exponent 7, 8 and 9 below the others and the second smallest exactly 3, 4 and 5 below the largest on thin and wide triangles, lines with either end as the reference, primitives with and without ranges back to back with 1 to 8 attributes, and the record rate of one-attribute triangles with ranges
     - ``test_interp_persp.test_spread_two_small``, ``test_spread_step_7``, ``test_spread_step_8``, ``test_spread_step_9``, ``test_second_small_3``, ``test_second_small_4``, ``test_second_small_5``, ``test_spread_lines``, ``test_range_handover``, ``test_range_handover_stalls``, ``test_range_record_rate``
   * - single pixels of four top-level perspective triangles (two outside their planes' clamp range, two with 1/w cancelling inside) on planes rounded once from double precision
     - ``test_interp_persp.test_top_cases``
   * - perspective attributes with every rhw of a primitive in one binade from 2^-126 to 2^-100 or from 2^100 to 2^127, on triangles at 1x and at 4x with centroid with one to eight attributes, aliased, wide and anti-aliased lines and points, and rhw of 2^96 to 2^127 with attributes up to 2^30 and 2^100, whose products a_i * rhw pass the binary32 range
     - ``test_rast_persp.test_persp_low_rhw_tris``, ``test_persp_low_rhw_lines``, ``test_persp_high_products``
   * - attributes on the reference vertex of fair triangles with every vertex on a pixel centre and one rhw 2^30 to 2^90 below the others, at 1x and at 4x with a sample on the vertex, with and without centroid, and of aliased and wide lines at slopes 0, 1, 2 and 1/2 with their ends on pixel centres
     - ``test_rast_persp.test_persp_vertex_small_rhw``
   * - covered pixels outside triangles on the level line of the rhw plane through the reference vertex, at slopes 5:3 and 7:2 and their mirror images, with one rhw 2^10 to 2^60 below the others, in conservative fill at 1x and 4x and at 4x with and without centroid, every value also checked against exact arithmetic and against once-rounded planes (listed in the known issues)
     - ``test_rast_persp.test_persp_level_line``
   * - the scaled perspective planes of setup: one triangle at every scale from 2^-126 to 2^126 with bit-identical records, fair triangles in the lowest and highest binades with attributes up to 2^127, both rules of the scale at their limit of 90 binades, the largest finite attributes of both signs on slivers across the guard band, the same for lines, points and outline edges in every line mode, with planes checked against exact planes of the scaled rhw
     - ``test_tri_setup.test_persp_scale_sweep``, ``test_persp_scale_binades``, ``test_persp_scale_spread``, ``test_persp_scale_extremes`` (``make unit-tri_setup``), ``test_line_setup.test_persp_scale_low``, ``test_persp_scale_invariant``, ``test_persp_scale_high`` (``make unit-line_setup``)
   * - the perspective stage on scaled records: fair primitives at both ends of the range, one rhw 2^-27 to 2^-100 against the largest at 2^-24 with lanes and samples on the reference vertex and on the caps of lines at slopes 0, 1, 2 and 1/2, a second small rhw (range only), flat planes whose gradients flush, attributes up to the largest binary32
     - ``test_interp_persp.test_scaled_fair``, ``test_scaled_spread``, ``test_scaled_spread_centroid``, ``test_scaled_two_small``, ``test_scaled_flat``, ``test_scaled_top_binade`` (``make unit-interp_persp``)
   * - signature regions inside one tile, across tile edges and as one pixel at a tile corner, crossing the target edge and outside the target, overlapping and all eight at once, in 1x and 4x passes
     - ``test_rast_sig.test_sig_one_tile``, ``test_sig_tile_edges``, ``test_sig_target_edge``, ``test_sig_overlap_all_eight``, ``test_sig_msaa``
   * - signatures of a color-load pass with empty tiles inside and outside a region, and of a pass with store off
     - ``test_rast_sig.test_sig_load_pass``, ``test_sig_store_off``
   * - compare match and mismatch, ``SIGNATURE`` behind the ``END_PASS`` of a pass still rendering, back-to-back short passes over the record slots with a mismatch in the first, anti-aliased lines and perspective attributes in a region against a reference run, random regions on fixed seeds
     - ``test_rast_sig.test_sig_compare``, ``test_sig_behind_end_pass``, ``test_sig_slots``, ``test_sig_reference_run``, ``test_sig_random``
   * - aborts of a signature pass in mid-render and swept across the last store response and the record write, error responses to a tile store and to the record followed by a pass and a fence
     - ``test_rast_sig_fault.test_sig_abort_render``, ``test_sig_abort_sweep``, ``test_sig_store_error``, ``test_sig_record_error``
   * - reads of the ``SIG`` registers across a pass end, clears of ``SIG_MISMATCH`` and the mismatch interrupt in the cycle of a new mismatch, reset in mid-pass
     - ``test_rast_sig_fault.test_sig_reg_latch``, ``test_sig_mismatch_clear``, ``test_sig_reset_mid_pass``
   * - a flipped bit and a stuck bit in the tile buffer's SRAM models, the pass end within 60 cycles of the render phase
     - ``test_rast_sig_fault.test_sig_bit_flip``, ``test_sig_stuck_bit``, ``test_sig_record_time``
   * - random scenes on fixed seeds that mix, within a pass and across passes, triangle lists, strips and fans with restart, aliased, wide and anti-aliased lines, line strips and points, 1x and 4x at random sample positions with and without centroid, fill, conservative and outline modes with edge flags and stipple, external shading with 0 to 8 attributes and one vertex 1/w up to 10^6 below the others beside Gouraud bypass, early and late depth with stencil, blending, logic operations, channel masks and clip rectangles, on 64x64 to 128x128 targets, with empty first tiles, runs of empty tiles, passes without a draw or binned to no tile, color-load passes and passes with store off, random shading latency with kills, memory backpressure, and a host abort at a random cycle of a pass with a clean pass after it
     - ``test_rast_mix``

Cover points
------------

The coverage run counts these cover properties of ``mdr_rast`` and fails if one is never hit.

.. list-table::
   :header-rows: 1

   * - cover point
     - event
   * - ``c_pool_stall``, ``c_pool_arm``
     - the binner stalls on an exhausted pool, and an extension is armed while it stalls
   * - ``c_abort_busy``, ``c_abort_shading``
     - an abort starts while units are busy, and while quads return from the shading stage
   * - ``c_bus_error``
     - an error response on the memory port
   * - ``c_both_halves_busy``, ``c_store_under_render``
     - both tile-buffer halves are in use, and a store runs while a tile renders
   * - ``c_return_stall_in_store``
     - a returned quad waits while a tile is stored
   * - ``c_shading_backpressure``, ``c_memory_backpressure``
     - the shading stage or the memory holds off the block
   * - ``c_tile_overlap``
     - a tile starts while the tile before is still finishing
   * - ``c_late_depth``
     - a late depth access
   * - ``c_sig_tile_edge``
     - a region's CRC runs on from one tile into another
   * - ``c_sig_edge_beat``
     - a stored beat holds pixels of a region and pixels outside the target
   * - ``c_sig_mismatch``
     - a signature pass ends with a mismatch
   * - ``c_sig_abort``
     - an abort starts in a pass with a signature region enabled
   * - ``c_hiz_drop_never``, ``c_hiz_drop_less``, ``c_hiz_drop_lequal``, ``c_hiz_drop_greater``, ``c_hiz_drop_gequal``, ``c_hiz_drop_equal``
     - hierarchical depth drops a block under each depth function that can drop
   * - ``c_hiz_narrow_two``
     - a layer that an earlier primitive started is completed by a second one and narrows its block
   * - ``c_hiz_restart_unchanged``
     - a raising or lowering draw empties a layer without changing the block's range
   * - ``c_hiz_smooth_refused``
     - an anti-aliased line that would otherwise join a layer is kept out of it
   * - ``c_hiz_back_to_back``
     - two blocks of one tile block are tested within three cycles with no other block between them, as the last block of a primitive and the first block of the next one (consecutive cycles, which only the stage's own bench drives, are counted too)

Coverage exclusions
-------------------

- The case items of ``cmd_beats`` in ``mdr_cmd_seq``: the coverage run counts no hit on the case items of any function, whatever calls it, so they would read as never run.

Other checks
------------

- ``make formal`` proves fragment order through the color unit, bin-chain integrity, the FIFO wrapper, the AXI burst rules, the order of the rasterizer's tokens through the empty-tile bypass and the token order and drop conditions of the hierarchical-depth stage (``raster_hiz``) with SymbiYosys (``formal/README.rst``). Three proofs cover the signature unit:

  - ``sig`` proves without bound (``abc pdr``) that every stored beat steps the region states exactly once and in order, three cycles after the tap. It checks the expected next state in every cycle instead of tracking one beat, because the tracked-beat form stayed undecided.
  - ``sig_crc`` proves without bound that the harness's CRC matrices equal a bit-serial CRC-32 of the beat's 16 bytes with the bytes outside the pixel mask set to zero.
  - ``sig_cover`` reaches a beat with part of one region and all of another, a beat entering the states with two more behind it, and a beat of a second pass.
- ``make mutants`` runs the one-line faults of ``dv/mutants/table.tsv`` against their unit tests. A survivor is either proved equivalent, with its kept proof result in ``dv/mutants/equiv``, or waived by argument, and at most two may be waived by argument (``dv/mutants/README.rst``).
- ``make coverage`` runs the top-level tests on Verilator for line and branch coverage and the cover points above.
- ``make gate`` runs the full-size netlist of ``make synth`` with the kit's cell and SRAM models in four states (``dv/gate``). Every register starts unknown. The testbench checks that every valid and ready output and ``irq_o`` is low during reset and known for 64 cycles after it, then runs one frame of two triangles through its own AXI memory model, and ``dv/gate/gate_case.py`` compares the final memory image with the model's, as the top-level scoreboard does. The gate-level run does not check the render-time bound or the ``sh_out`` quads, because the frame has no external shading.
- ``make pnr`` proves each routed netlist equal to its RTL, through the synthesized netlist (``README.md``, Layout).
