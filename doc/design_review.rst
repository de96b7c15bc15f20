Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and read only the requirements and the plan. They worked concrete cases through it (operations that meet on the same state, full queues, errors and resets in mid-operation) and recomputed its budgets. A second reading of the plan against the requirements added the R2 cases, and a review of the rebuilt render path's plan (narrow tokens, the attribute stream, the late queue in the depth unit and two depth lanes) added the R3 cases. The R4 cases come from a review of two later changes: attribute ranges in the setup record, and a shorter path for the window of an empty first tile. Each finding below has its failing case, severity, the fix now in the specification, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Records packed from a 4 KB-aligned pool: a 6-beat record at 0xFC0 runs to 0x101F, so its write and read bursts cross a 4 KB page. Tile rows of a 400-byte stride cross too.
     - high
     - No record straddles a 4 KB page. The arbiter's clients never issue a burst across 4 KB, asserted on AR and AW at the top. Target base and stride are multiples of 64 bytes.
     - ``test_rast_sys.test_sys_page_crossing`` (298 records, 100x72 target, stride 448), the memory model's checker in every top-level test, and the top-level assertions on AR and AW
   * - DR-2
     - Per-draw sample count held at pass level: a 1x symbology draw after a 4x terrain draw would need a new pass and would test against cleared depth.
     - high
     - Sample count and positions are draw state. The tile buffer always holds four samples and a 1x draw writes its result to all four.
     - ``test_rast_flow.test_msaa_mix_depth_stencil``
   * - DR-3
     - The tile window opened at half ownership: in a dense 4x frame tile 1 is owned at cycle 1 but reaches the rasterizer after tile 0's 256 quads and misses its bound.
     - medium
     - The window opens when the rasterizer accepts tile begin. Nominal shading latency is 16 cycles and the internal drain at most 40.
     - the tile-bound monitor on every tile of every top-level test, dense in ``test_rast_tri.test_screen_sized``
   * - DR-4
     - A late-depth draw then an early-depth draw over the same quads: the early access stalls for the whole shading round trip at every switch.
     - medium
     - Planned as demotion of the early access to late. In the design the early access waits for the outstanding late access instead (see R2-5), because demotion made ``sh_out`` depend on the shading latency. The wait happens only where late and early draws meet on one quad.
     - ``test_rast_sys.test_sys_late_early_latency`` and the unit tests ``test_depth.test_late_early_shared`` and ``test_color.test_late_early_shared``. See also R2-5: the early access now waits for the outstanding late access instead of being demoted
   * - DR-5
     - The binner could not take a triangle every 4 cycles with one-word entry bursts and a 2-cycle tile-state read-modify-write.
     - high
     - Merged record bursts, a cache of open tail blocks whose evictions write only the beats with new entries, 16 writes outstanding, constant planes stored as constants. The rate is stated for 3-beat single-tile records, also when each record goes to a tile that is not in the cache, and the port-bound rate for larger ones.
     - ``test_rast_sys.test_sys_setup_rate_strip`` and ``test_rast_flow.test_setup_rate`` (figures in the README), ``test_binner.test_rate_single_tile``, ``test_binner.test_rate_scattered_tiles``
   * - DR-6
     - Pool extension under shadowing: shadowed registers take effect at the next pass, so a stalled binner never resumes, and a pool set by two writes can be latched torn.
     - high
     - The pass layout comes whole in ``BEGIN_PASS``. The extension is its own unshadowed register pair armed by one write taken only while stalled. An abort in the same cycle wins.
     - ``test_rast_sys.test_sys_pool_extend``, ``test_sys_pool_abort``, ``test_sys_pool_abort_and_arm``, ``test_binner.test_pool_extension``, ``test_cmd_proc.test_pool_arm``
   * - DR-7
     - Abort with a late-depth quad in the shading stage: its return is discarded and its in-flight count stays at 1, so the next pass stalls forever on that quad.
     - high
     - On abort tokens keep flowing with coverage cleared, every tile that began ends, and every quad sent comes back.
     - ``test_rast_sys.test_sys_time_limit`` (external shading with late depth, then a pass over the same quads), ``test_depth.test_abort``, ``test_color.test_abort``
   * - DR-8
     - Abort in the geometry phase leaves the ring read pointer inside the pass, so the command processor resumes mid-pass without its layout.
     - high
     - After a host abort, bus error or time limit the command processor skips to the command after the aborted pass's ``END_PASS``, and the next fence reports the abort.
     - ``test_rast_sys.test_sys_bus_error_vertex``, ``test_sys_bus_error_record``, ``test_sys_pool_abort``, ``test_sys_time_limit``, ``test_cmd_proc.test_host_abort``, ``test_bus_error_abort``, ``test_time_limit``
   * - DR-9
     - The first tile of a pass cannot have its list prefetched: a block read, then a record read, then the drain is about 137 cycles against 71 for one small primitive.
     - high
     - Tile begin is sent only when the half is ready and the first block and records are on chip. The wait before it is reported separately.
     - the tile-bound monitor on tile 0 of every top-level test
   * - DR-10
     - A color-load pass with store and load in series takes about 550 cycles a tile turnover, and sparse tiles cannot meet their bound.
     - high
     - The load writes each quad right after the resolve reads it. Record and list reads have priority over loads. Empty tiles of a load pass are neither loaded nor stored, unless they meet an enabled signature region. The load lies outside the window.
     - ``test_rast_sys.test_sys_color_load_turnover`` (12 tiles, each loaded and stored, 310 cycles from tile to tile on average against 512 for a store and a load in series, and each load while the tile before is stored), ``test_rast_sys.test_sys_color_load`` (empty tiles), the tile-bound monitor on every tile
   * - DR-11
     - A 1-pixel line across a tile touches 7 blocks and covers 14 quads. Fine testing at 4 quads a cycle costs 28 cycles against 20.
     - high
     - The coarse stage tests at least four blocks a cycle and lines visit only blocks along their major axis. The fine stage computes a whole block's quad mask in one cycle and emits only covered quads.
     - ``test_rast_prim.test_line_seven_blocks`` (an x-major line at 1x and a y-major line at 4x, each over 7 blocks of its tile, 45 of 94 and 49 of 98 cycles)
   * - DR-12
     - Records holding A, B and C for three edges need at least 475 bits before attributes, so four attributes need 8 beats.
     - high
     - Records hold the snapped vertices and the rasterizer re-derives the edges. Depth-tested constant-color triangles take 3 beats and the layout is fixed in the specification.
     - ``test_rast_sys.test_sys_record_lengths`` (108 records: triangles, aliased, wide and anti-aliased lines and points, flat, with varying color and with 0 to 8 external attributes, each checked for kind, plane count and length, and for the beats the binner writes)
   * - R2-1
     - A bin block evicted from the binner's cache and reopened later is written back whole, so stale words overwrite its earlier entries.
     - high
     - The cache keeps a valid bit per word and an eviction writes only the words appended since the block was opened, with byte strobes.
     - ``test_binner.test_evictions`` (773 blocks written again after eviction), ``test_binner.test_full_block_reopen``
   * - R2-2
     - Blocks with no covered quad still cost a cycle each: a tile inside an exclusive clip rectangle with 20 screen-sized triangles needs 320 cycles against 184.
     - high
     - The coarse stage also rejects blocks outside the enabled clip rectangles, so a tile inside an exclusive clip rectangle meets ``64 + 6*p + q``. The fine stage drops blocks with no covered quad before the quad queue, but the coarse stage still spends a cycle on each of them, so a primitive with e empty blocks costs ``e + 1`` cycles. Thin primitives with 6 or more empty blocks exceed the plain bound, and the specification states the bound that holds for them (Render-time bound).
     - ``test_rast_sys.test_sys_excl_clip_bound`` (73 of 184 cycles), ``test_raster.test_tile_window``, ``test_rast_flow.test_bound_diagonal_blocks`` (815 cycles against 664, stated bound 864, listed)
   * - R2-3
     - A draw state carried over from the previous pass keeps its old slot, which a later draw of the new pass overwrites before rendering.
     - high
     - The first draw of every pass writes its snapshot to slot 0.
     - ``test_cmd_proc.test_carried_state``, ``test_rast_sys.test_sys_state_across_passes``
   * - R2-4
     - After a ring read error or bad opcode the skip to ``END_PASS`` cannot find it reliably, so a fence is never written or the next frame is lost.
     - high
     - After a command or ring error the command processor stops parsing, sets ``RING_HALT`` with the read pointer at the failing command, and resumes when the host writes the read pointer.
     - ``test_rast_sys.test_sys_bad_opcode``, ``test_sys_ring_read_error``, ``test_cmd_proc.test_command_errors``, ``test_ring_error``
   * - R2-5
     - Depth after a shader kill in an early draw depended on whether the draw was demoted to late, so one ring gave two images depending on shading latency.
     - medium
     - An early access to a quad with a late access outstanding waits until that access has been issued, instead of being demoted. Demotion would send the quad to the shading stage with its coverage before the depth test, so ``sh_out`` would depend on the shading latency. In an early draw the kill mask removes only color, and depth and stencil are updated as if nothing were killed. The wait costs up to one shading round trip where early and late draws meet on a quad.
     - ``test_rast_sys.test_sys_late_early_latency`` (two shading latencies, identical images), ``test_depth.test_late_early_shared``, ``test_color.test_late_early_shared``
   * - R2-6
     - Early and late depth accesses deadlock when a late draw fills the tag FIFO and an early quad blocks the depth pipeline's output.
     - high
     - Late accesses have priority and an early access enters the depth pipeline only with output space reserved. The late lane never waits for the early lane, and late quads wait at the depth unit's input for room in its late queue.
     - ``test_rast_sys.test_sys_shading_window_full`` (shading latency 400, no hang), ``test_depth.test_late_queue_full`` (late requests held until the late queue is full), ``test_color.test_full_tag_fifo``
   * - R3-1
     - The render-path rebuild sends a primitive as one 256-bit token of header and geometry, which cannot carry the z, Gouraud and perspective planes of a record with eight attributes.
     - high
     - The plane beats keep their own stream from the scheduler to the interpolator, in record order, and the interpolator loads them into its plane registers as the primitive token passes. The specification's render-pipeline section says so.
     - ``test_rast_flow.test_attr_eight_small``, ``test_rast_order.test_order_centroid_eight_attrs``
   * - R3-2
     - A tile of single-quad triangles with eight attributes needs 10 record beats a primitive on the 16-byte read port against 6 cycles of allowance.
     - high
     - None in the design. The specification states the bound that holds for records of 6 beats or more, with ``b + B_block/15`` cycles a primitive on the read port, and the case is in the known-issues list with its measured figures.
     - ``test_rast_flow.test_attr_eight_small`` (150 of 155 cycles), ``test_rast_flow.test_bound_slivers_four_attrs`` (2,178 cycles against 1,864, stated bound 2,244, listed)
   * - R3-3
     - Setup cannot accept a triangle every 4 cycles when its record is longer than 3 beats, because the write port carries one beat a cycle.
     - high
     - None beyond DR-5. The specification states the rate for 3-beat single-tile records and the port-bound rate for larger ones.
     - ``test_rast_sys.test_sys_setup_rate_strip``, ``test_rast_sys.test_sys_setup_rate_scattered``
   * - R3-4
     - A queue held in one single-port RAM takes a push or a pop a cycle, not both, so a full-coverage tile runs at half a quad a clock.
     - high
     - Every RAM queue of the render path keeps alternate entries in two single-port RAMs with a short read-ahead, so a push and a pop proceed in the same cycle.
     - ``test_rast_sys.test_sys_quads_per_clock`` and its three siblings (0.958 to 0.984 quads a clock), ``test_color.test_rate``, ``test_depth.test_rate``
   * - R3-5
     - With separate pending and bypass queues that hold no tokens, a draw-state token or a tile end can reach the write stage before the shaded quads ahead of it return, so they blend with the next draw's state or miss the tile's store.
     - high
     - The color back end keeps one in-order queue for every quad, draw-state token and tile end it passes on, and loads the blend state when a token leaves that queue.
     - ``test_rast_order.test_order_state_mid_tile`` (13 state changes over quads at the shading stage), ``test_color.test_order_backpressure``
   * - R3-6
     - Late and early draws alternating on one quad: each early access waits for a whole shading round trip, about 25 cycles against 14 of allowance a pair.
     - high
     - None. Demotion to late would make ``sh_out`` depend on the shading latency (R2-5), so the wait stays and is listed in the known issues.
     - ``test_rast_sys.test_sys_late_early_latency``
   * - R3-7
     - A late quad of tile 0 whose request arrives after tile 1 has begun writes into the wrong half if it takes the half from the current tile, and an early access that reads before an outstanding late write lands sees stale depth.
     - high
     - The late queue entry holds the quad's full address with its half. A per-quad count of outstanding late accesses, in flops, falls only when the late write is done, and an early test of a quad waits while its count is not zero.
     - ``test_rast_order.test_order_late_across_tiles``, ``test_depth.test_late_early_shared``
   * - R3-8
     - Reads and writes of the depth plane meet in one bank on a vertical line for any even read-to-write distance, so an arbiter of early against late alone stalls the pipeline.
     - medium
     - A write that meets a read in its bank slides one cycle and then goes first, and each lane admits at its head with the bank rule, so no stage in the middle of a lane stalls.
     - ``test_depth.test_lanes_together``, ``test_depth.test_same_quad``, ``test_rast_prim.test_lines_points_octants``
   * - R3-9
     - A render-time abort with quads at the shading stage and in the late queue: flushed queues would pair returns with the next frame's quads and lose credits.
     - high
     - No queue is flushed. Tokens keep flowing with coverage cleared, every late quad still gets its request and response, and every tile that began ends.
     - ``test_rast_order.test_order_abort_late``, ``test_rast_sys.test_sys_time_limit``, ``test_depth.test_abort``, ``test_color.test_abort``
   * - R3-10
     - A register slice whose ready comes out of reset high would accept a transfer in reset and never answer it.
     - medium
     - Every slice resets its ready low and raises it one cycle after reset ends, and the shading stage and memory are reset with the block.
     - ``test_rast_flow.test_reset_mid_traffic``, ``test_rast_sys.test_sys_reset_between_frames`` (a read presented in the first cycle after reset)
   * - R3-11
     - An external quad whose coverage the early depth test removes is dropped before the dispatch, so its attribute entry pairs with the next quad, and a head that checks only its token credit overflows the attribute queue while the shading stage stalls.
     - medium
     - Every quad of an external-shading draw reaches the dispatch, which pops its attribute entry whether it sends the quad or not. The interpolator's head takes such a quad only with a credit of the attribute queue too.
     - ``test_rast_order.test_order_early_cull_attrs``, ``test_color.test_attr_lag``
   * - R3-12
     - Gouraud color or attributes extrapolated outside the primitive wrap or leave the vertex range.
     - medium
     - The interpolator keeps the clamps of the specification, with the vertex range of each attribute held per primitive.
     - ``test_rast_prim.test_attr_overflow``, ``test_rast_tri.test_subpixel_conservative``
   * - R3-13
     - A tile with binned primitives and no covered quad has no last color write to close its window.
     - low
     - The window closes at the tile-end handshake, which follows the tile's last write and is there for every tile that began.
     - ``test_rast_order.test_order_empty_tile_between``
   * - R3-14
     - Found by a color-load test after the plan's review: the color write's history of recent writes kept a write of the tile two before, which used the same half, and merged it over the loaded color of a blended quad at the same position when the tile between had too few writes to push it out.
     - high
     - The write history forgets every entry when a tile end leaves the color write stage, after all writes of the tile are accepted. The depth lanes push their history every cycle, so their entries age out long before a half is reused.
     - ``test_rast_sys.test_sys_color_load_turnover``
   * - R4-1
     - Vertex 1/w of 1, 1 and 1e-5 with attributes 0, 1 and 0.5, and a covered pixel centred on the small vertex. Planes about v0 give 0.500747 there for an exact 0.5, 3.06 times the tolerance, and 95 % of such random triangles miss it. Attribute ranges in the record fix the clamp but not these covered pixels.
     - medium
     - Setup forms the perspective planes about the vertex with the smallest 1/w, which the header names (``persp_ref``), and rounds each gradient once from an exact numerator. Ranges are kept wherever the planes could read a vertex value back more than a quarter of the tolerance off, which setup judges from the vertex extents against area2 and the exponents of the largest and second smallest 1/w, so a triangle whose second smallest 1/w lies 6 or more exponents below the largest always carries them. Near such a second small vertex binary32 planes still miss the tolerance (listed in the known issues).
     - ``test_rast_persp.test_persp_spread_orders``, ``test_persp_ties``, ``test_persp_mixed``, ``test_persp_two_small_limit`` (listed), ``test_rast_feat.test_feat_perspective_range``, ``test_interp_persp.test_spread_orders``, ``test_spread_random``, ``test_spread_two_small`` (listed)
   * - R4-2
     - A thin triangle (3 square pixels over 60 pixels) whose small 1/w is 7 exponents down gets no ranges and misses the tolerance by 4.87 times. Vertex 1/w of 1e-38, 1e-38 and 1e-43 are subnormal, so their exponents do not measure the spread.
     - medium
     - The thin case is fixed by the reference vertex of R4-1. Every rhw must be a positive normal binary32, and for any other rhw the attributes on ``sh_out`` carry any value while coverage, depth and color are unaffected.
     - ``test_rast_persp.test_persp_thin``, ``test_persp_threshold``, ``test_persp_zero_rhw``, ``test_persp_subnormal``, ``test_persp_extreme_rhw``, ``test_interp_persp.test_spread_step_7``
   * - R4-3
     - A color-load pass of 1280x1024 whose tiles each hold 20 small triangles with 6-beat records. The render-phase recurrence lets each tile load stream under the store two tiles before, but the load shares the one read port with the load before it and with the bin-list and record reads, which go first: at least 380 port cycles a tile against the recurrence's 358.
     - medium
     - The render-phase bound has a chain of its own for the read port in a color-load pass, which the tile-bound monitor computes on every pass.
     - ``test_rast_phase`` (five passes measured up to 1,265 cycles over the former bound), ``test_rast_feat.test_feat_empty_first_tile_color_load_store_off``
   * - R4-4
     - A 14-beat record 4 beats below a 4 KB boundary needs two read bursts, and an abort between them would leave the interpolator waiting for the planes of the second.
     - none
     - No fault: no record straddles a 4 KB page (DR-1), so every record is one burst.
     - ``test_rast_sys.test_sys_page_crossing``, the bin-list check of every ``test_rast_sys`` test
   * - R4-5
     - A strip of Gouraud triangles writes 5-beat records, so the write port holds setup to 5 cycles a triangle. A tile of 30 one-quad triangles with eight attributes and ranges needs 420 record beats against an allowance of 274 cycles.
     - medium
     - No change in the design: both are bound by a 16-byte port at one beat a cycle. The customer's targets stay as written, and both cases are listed in the known issues.
     - ``test_rast_sys.test_sys_setup_rate_gouraud`` (listed), ``test_rast_flow.test_attr_eight_small``, ``test_rast_persp.test_persp_small_tile``
   * - R4-6
     - The short path of empty tiles is a second writer of the rasterizer's output queue. With the stages empty, 7 of the 8 entries full and the interpolator holding off, an empty tile's begin and end would be written into one free entry, so a tile token is lost and the tile never closes.
     - high
     - The short path is taken only when the output queue's credit count (its entries plus every item in the smooth stages) leaves room for both tokens and for one item that the quad walk may issue in the same cycle. Otherwise the tile goes through the stages on the normal credits.
     - ``test_raster.test_empty_tile_output_full`` (4 to 8 entries queued, the interpolator held off)

Review of the region signatures
-------------------------------

The region signatures of release 1.1 were reviewed by one reviewer who had no part in the plan. SR-1 to SR-5 are that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - The ring holds ``END_PASS`` of pass A, a ``SIGNATURE`` and ``BEGIN_PASS`` of pass B, and A is still rendering when the ``SIGNATURE`` is parsed. Taken as a command error it aborts A. Taken at once it replaces A's record address, enables and expected values, so A's record lands at the new address and is compared with the new values.
     - high
     - A ``SIGNATURE`` behind ``END_PASS`` waits, like every command there, until the pass has ended and written its record. ``BEGIN_PASS`` copies the whole signature configuration.
     - ``test_rast_sig.test_sig_behind_end_pass``
   * - SR-2
     - An anti-aliased warning symbol in a compared region. The block stores a coverage of 0x80 where the model gives 0x7C, both within the specification's 1/16, so an expected value taken from the model mismatches and raises the interrupt on a correct image.
     - high
     - A signature is of the stored bytes. Every record is checked against crc32 of the block's own memory image. Expected values for content with a tolerance come from a reference run on the block, and the model's signature checks bit-exact content only.
     - ``test_rast_sig.test_sig_reference_run``
   * - SR-3
     - The time limit fires while the record of a completed pass is in flight, so the registers and interrupt report the pass completed while its fence reports the time limit. An error response to the record aborts the pass and rewrites the record, which fails again without end. A 3-beat record at 16-byte alignment can cross a 4 KB page.
     - medium
     - The pass status is fixed when the render phase ends, and later aborts are ignored for the pass. An error response to the record sets the bus-error interrupt, ``ERR_ADDR`` and ``ERR_INFO`` and a record-failed bit of ``SIG_STATUS``, and neither aborts nor rewrites. Records are 64 bytes, 64-byte aligned.
     - ``test_rast_sig_fault.test_sig_abort_sweep``, ``test_rast_sig_fault.test_sig_record_error``
   * - SR-4
     - Two short passes under one ``SIGNATURE``. The first mismatches region 2, the second ends before the host's handler reads, and the single record and the registers now hold only the second. A pass end between the host's nine register reads mixes the status of one pass with the signatures of the next.
     - medium
     - Records go to slots in turn and carry the pass number in their first and last words. ``SIG_PASS`` names the pass, ``SIG_MISMATCH`` keeps every mismatch until cleared with ``SIG_FIRST`` naming the first failing pass, and a read of ``SIG_STATUS`` latches the pass number and signatures for the reads behind it.
     - ``test_rast_sig.test_sig_slots``, ``test_rast_sig_fault.test_sig_reg_latch``
   * - SR-5
     - The stuck-bit test as first planned holds bit 0 of red at 1 in one sample of a 4x interior pixel of 0x80, which resolves to 0x80 again, so nothing changes. Two adjacent tiles lie in different halves of the tile buffer, so a fault of one half hits only one of them, which per-tile CRCs combined by XOR would catch as well.
     - low
     - The test holds bit 2 or higher against the data, on two tiles of the same half (tiles i and i + 2, or a vertical pair), and checks that the stored image changed before it checks the signature.
     - ``test_rast_sig_fault.test_sig_stuck_bit``
   * - SR-6
     - Found while the feature was built, not by the review: an abort with the ring already written behind the pass. A ``BEGIN_PASS`` right behind the skipped ``END_PASS`` of the pass still draining was refused as a command error (``RING_HALT``), and ``SET_STATE``, ``DRAW``, ``FENCE`` and ``NOP`` ran during the drain.
     - high
     - Every command behind a skipped ``END_PASS`` waits at its header until the aborted pass has ended and written its record, and is then taken as a command outside a pass.
     - ``test_rast_feat.test_feat_begin_behind_abort``, ``test_cmd_proc.test_behind_skipped_end_pass``
   * - SR-7
     - Found while the feature was built, not by the review: the memory arbiter holds a write error back behind read errors that it reports in consecutive cycles, so an error response to the last store burst was reported after render done. The pass reported completed, and with regions wrote a valid record, over a target whose last burst had failed.
     - high
     - A pass completes only when render done has come and no write error response is pending in the arbiter. An error on the last store burst therefore always aborts the pass with a bus error, and its record has valid clear.
     - ``test_cmd_proc.test_store_error_after_render_done``, ``test_rast_feat.test_feat_last_store_error``

The review also confirmed that the chained CRC detects the repeated error that per-tile CRCs combined by XOR cancel, and that the data term of the update can be formed per pixel and shared by all regions.

Review of hierarchical depth
----------------------------

Hierarchical depth, the addition of release 1.2, was reviewed by one reviewer who had no part in the plan and read the requirements, the plan and the released specification. HZ-1 to HZ-4 are that review's findings, each fixed in the plan before the design work.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - HZ-1
     - An opaque panel narrows all sixteen blocks of a tile, and twenty screen-sized triangles behind it are then dropped block by block. That takes 320 block cycles against an allowance of 6 per primitive, because q would count only the quads that are emitted. Triangles whose depth function never passes against the clear depth do the same.
     - missed target
     - q stays the customer's covered quads, those of dropped blocks included. A dropped block takes one cycle against at least one covered quad, so no window grows with the flag set.
     - ``test_rast_hiz.test_hiz_effect`` (hidden layers and never-passing triangles with the flag set and clear, every window against the bound), the tile-bound monitor in every top-level test
   * - HZ-2
     - Rows 0 to 2 and 4 to 7 of a block join a less layer. An anti-aliased line through row 2 has the widened band (rows 1 to 3) in its fine mask and completes the layer, though the smooth stages give row 3 no coverage. A later rectangle behind the layer's bound is dropped where row 3 still holds the clear depth.
     - data corruption
     - Coverage that a later stage reduces never joins a layer: anti-aliased lines, also as outline edges. Such primitives still widen the range and can still be dropped on their wider mask.
     - ``test_rast_hiz.test_hiz_smooth_line``, ``test_raster_hiz.test_late_stencil_smooth``
   * - HZ-3
     - A less layer is half full at the clear depth. An early not-equal draw raises one pixel to 0xC00000, but zhi stays at 0xFFFFFF, so nothing empties the layer. The other half completes it and zhi drops to the layer's bound, and a less draw at 0x800000 is dropped where the raised pixel should pass. Late or stencil-on always draws do the same.
     - data corruption
     - Every kept block of a draw with depth test and write on whose function can raise depth empties a less-direction layer, whether or not the range changed, and the mirror holds for lowering draws and greater layers.
     - ``test_rast_hiz.test_hiz_restart_not_equal``, ``test_hiz_restart_not_equal_up``, ``test_hiz_restart_always_late``, ``test_hiz_restart_always_stencil``
   * - HZ-4
     - A host abort in tile 5 of a pass. The dropped-block count covers tiles 0 to 4 and a part of tile 5 that depends on cycles, which the transaction model cannot predict.
     - low
     - ``HIZ_DROPPED`` carries a valid bit that is set only for a completed pass, and the model checks completed passes.
     - the hierarchical-depth monitor in every top-level test (every completed pass against the model, valid clear after an abort), ``test_rast_hiz.test_hiz_abort``

The review also confirmed that the corner bounds of a block hold every sample of the block for any sample positions in 1x and 4x draws, and for conservative fill, lines, points and clamped planes, that the rebased plane fits about 60 signed bits, that dropping is sound in late draws, and that one copy of the state in stream order needs no feedback from the depth unit.
