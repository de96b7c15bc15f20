# Mandya-RAST

Mandya-RAST (`mdr_rast`) is a tile-based rasterizer for display processors: triangles, lines and points into 32x32-pixel tiles of render targets up to 4096x4096, with 1x or 4x multisampling chosen per draw, anti-aliased vectors and one 2x2 quad per clock. It is written in SystemVerilog for IHP SG13G2 at 80 MHz. A render pass runs in two phases: the geometry phase turns a command ring into setup records and per-tile bin lists in memory, and the render phase walks the tiles, rasterizes each tile's primitives into one half of a double-buffered tile buffer and stores the resolved tile while the next one renders.

```
                 s_axil (registers)                         m_axi (128-bit AXI4)
                        |                                          ^
                        v                                          |
  +-------------+   +-----------+   +-----------+   +--------+   +-----------+
  | cmd_proc    |-->| prim_asm  |-->| tri_setup |-->| binner |-->|           |
  | draw table  |   |           |   | line_setup|   |        |   |  mem_arb  |
  +-------------+   +-----------+   +-----------+   +--------+   |           |
         ring, fence, vertex and index reads, record and bin writes  |           |
                                                                 |           |
  +------------+   +--------+   +--------+   +-------+   +-------+   |           |
  | tile_sched |-->| raster |-->| interp |-->| depth |-->| color |   |           |
  +------------+   +--------+   +--------+   +-------+   +-------+   |           |
        |  list and record reads          ^      |  sh_out / sh_ret   +-----------+
        |                                 |      v                         ^
        |                           +-----------------------------+        |
        +-------------------------->| tile_buf: 2 halves, resolve, |--------+
                                    | store and load DMA, region   |  tile store, load
                                    | signatures                   |
                                    +-----------------------------+
```

## Features

- Command ring with draw-state snapshots (256 per pass), passes, up to 16 fences inside a pass, interrupts with write-one-to-clear ordered by the port handshake, a render-time limit and clean abort with skip or halt.
- Point, line and triangle lists, strips and fans, primitive restart, 16- and 32-bit indices, a vertex cache, and index and vertex fetch that run ahead of assembly across restarts and draws.
- Triangle setup with the top-left rule, culling, zero-area and guard-band rejection, and depth, Gouraud and perspective attribute planes through one reciprocal of the area.
- Solid, conservative and outline fill with per-edge flags. Aliased, wide and anti-aliased lines, points and line stipple.
- Binning into chained 64-byte blocks with a cache of open tail blocks, pool exhaustion and extension.
- Coarse 8x8-block tests and sample-exact fine masks, up to eight inclusive or exclusive clip rectangles, 1x or 4x with programmable sample positions.
- Perspective-correct binary32 attributes about the vertex with the smallest 1/w, with centroid evaluation and clamping to the vertex range (carried in the record wherever the planes could read a vertex value back off, on thin triangles and where 1/w spreads widely), external shading with in-order return or Gouraud bypass.
- Per-sample depth and stencil, early or late. Blending, logic operations and write masks.
- Double-buffered tile buffer in single-port SRAM macros with fast clear, 4x resolve, and store and load DMA.
- Hierarchical depth, chosen per pass: a depth range and a sample layer for each 8x8 block of the tile being rasterized, so that a block of a primitive whose samples cannot pass the depth test is dropped in one cycle before its quads reach the interpolator, the shading stage and the depth unit, with the count of dropped blocks in a register.
- Region signatures for display monitoring: a chained CRC-32 of the stored bytes of up to eight pixel rectangles per pass, written to a ring of 64-byte records and to registers, compared with expected values from the host, with a sticky mismatch mask and interrupt.

The specification is in [doc/spec.rst](doc/spec.rst), the ports, registers and memory formats in [doc/interface.rst](doc/interface.rst), and the register header for software in [include/mdr_regs.h](include/mdr_regs.h). This is release 1.2 (`VERSION`), which adds hierarchical depth. Its missed figures and limits are listed in [doc/known_issues.rst](doc/known_issues.rst), and the review of the architecture is in [doc/design_review.rst](doc/design_review.rst).

## Running

```
make test        # unit and top-level tests on the simulator, with the reference model's self-checks
make lint        # Verilator -Wall and slang, failing on every warning that the Makefile does not waive
make elab        # structural checks: no latch, loop, undriven or multiply driven net
make coverage    # line and branch coverage of the top-level tests on Verilator
make formal      # SymbiYosys proofs
make mutants     # one-line RTL faults against their tests
make synth       # full-size synthesis to the slow corner, with cells, registers and area by unit
make pnr         # layout of single units at both corners, report check, equivalence of the routed netlists
make gate        # the netlist of make synth from unknown start values, one frame against the model
```

CI runs `bash .ci/run`, which installs the Python packages of `dv/requirements.txt` and calls `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and `make mutants`. `make synth`, `make pnr` and `make gate` run outside CI. The simulator, synthesis and the other team tools are reached through [tools/](tools/README.rst). The testbench is cocotb with pyuvm and cocotbext-axi, described in [doc/verification.rst](doc/verification.rst). The reference model (`dv/model`) is written from the specification and gives the expected memory image of every test.

## Layout

The block is far past 40,000 cells, so `make pnr` lays it out unit by unit: each of its fourteen units at the product configuration. Each unit is synthesized on its own and then placed and routed by the stock OpenROAD flow for IHP SG13G2 with its SRAM macros, at the slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C) corners. Every unit uses the same flow settings (`pnr/config.mk`) and constraints (`pnr/mdr_unit.sdc`): the 12.5 ns clock, and a maximum delay of 3.75 ns and a minimum delay of 0.5 ns on every other input and output, as if a register of the neighbouring unit sat behind each port. Hold repair keeps a margin of 0.2 ns, macros have a halo of 20 um, and a macro grid joins `VDD!`, `VDDARRAY!` and `VSS!` of each SRAM from its Metal4 pins by Metal5 stripes. After detailed routing the flow repairs setup and hold once more on extracted parasitics with the same margin, because the repair before routing times the clock tree on estimated wires. `pnr/check_reports.py` reads the reports of every unit and fails on a missing report or section, an unparsed line, an unrouted net, a DRC violation of the router, negative setup or hold slack at either corner, a max slew, capacitance or fanout violation, or a routed netlist that was not proved equal to its RTL.

Five units have settings of their own in `pnr/config.mk`:

- the tile buffer places its 136 macros in rows (`pnr/mdr_tile_buf_macros.tcl`) on a die at 25 % utilization, because placed freely they left a quarter of the die short of vertical tracks,
- the line setup places its 23 macros in two columns, each facing a channel of its own (`pnr/mdr_line_setup_macros.tcl`), because the macro placer stacked them against the die edges with the channels between them closed,
- the triangle setup is laid out at 25 % utilization, because at 45 % global routing left 1,750 gcell edges short of tracks, at 40 % an earlier version left 6,060 short, at 35 % detailed routing still had 80 to 110 violations in one spot after an hour, and at 30 % this version, with the perspective scale, still had 92 to 580 after 28 minutes,
- the depth unit is laid out at 35 % utilization, because at 45 % global routing left it 5 gcell edges short of tracks, and at 40 % detailed routing of this version still had 54 to 264 violations after 30 minutes,
- the setup router, 8,000 cells with 10,728 port bits, gets its die from its pins (1 % utilization), because at 45 % the pin placer finds only 1,700 places.

Left out: the register slices between the units and at the block's ports (9,298 registers of two-entry slices, no other logic), the two registers of the AXI4-Lite write handshakes and the reset synchronizer, which belong to the top level, and the block as a whole (1.5 million cells), which is only synthesized.

| unit | cells after synthesis | cells after layout | SRAM macros | die (mm2) | setup slack slow / fast (ns) | hold slack slow / fast (ns) | router DRC violations | routed netlist equal to RTL | layout time (min) |
|---|---|---|---|---|---|---|---|---|---|
| `mdr_cmd_proc` | 32,729 | 48,305 | 0 | 1.38 | 3.80 / 6.62 | 0.43 / 0.21 | 0 | yes | 3 |
| `mdr_mem_arb` | 11,219 | 16,291 | 0 | 0.47 | 3.06 / 4.05 | 0.30 / 0.21 | 0 | yes | 2 |
| `mdr_draw_table` | 29 | 2,279 | 4 | 0.89 | 2.46 / 6.25 | 0.23 / 0.23 | 0 | yes | 2 |
| `mdr_prim_asm` | 67,167 | 95,651 | 4 | 3.02 | 1.70 / 3.70 | 0.29 / 0.21 | 0 | yes | 7 |
| `mdr_setup_route` | 7,995 | 11,985 | 0 | 6.66 | 3.29 / 4.15 | 0.55 / 0.20 | 0 | yes | 3 |
| `mdr_tri_setup` | 241,393 | 299,602 | 31 | 17.99 | 0.81 / 5.38 | 0.75 / 0.21 | 0 | yes | 10 |
| `mdr_line_setup` | 128,756 | 160,164 | 23 | 6.06 | 0.12 / 5.23 | 0.59 / 0.22 | 0 | yes | 6 |
| `mdr_binner` | 97,720 | 142,439 | 8 | 12.51 | 0.72 / 3.08 | 0.47 / 0.21 | 0 | yes | 14 |
| `mdr_tile_sched` | 21,883 | 39,218 | 10 | 2.05 | 1.53 / 3.46 | 0.35 / 0.21 | 0 | yes | 11 |
| `mdr_raster` | 236,180 | 283,320 | 0 | 6.87 | 0.70 / 3.78 | 0.36 / 0.21 | 0 | yes | 13 |
| `mdr_interp` | 372,615 | 435,766 | 32 | 13.65 | 0.05 / 3.79 | 0.35 / 0.20 | 0 | yes | 18 |
| `mdr_depth` | 62,270 | 99,715 | 16 | 5.32 | 0.78 / 3.11 | 0.66 / 0.21 | 0 | yes | 9 |
| `mdr_color` | 117,883 | 145,325 | 6 | 4.23 | 0.34 / 3.14 | 0.33 / 0.21 | 0 | yes | 5 |
| `mdr_tile_buf` | 138,794 | 274,573 | 136 | 35.53 | 0.04 / 2.85 | 0.79 / 0.21 | 0 | yes | 31 |

All figures are from `make pnr`, and the report check passes on all fourteen units. The triangle setup, line setup and interpolator were laid out on the current RTL, each by its own `make pnr-UNIT` with the report check run over them, three at a time with two or three cores each (`PNR_CORES`) beside synthesis and the tests, so their layout times are those of a loaded machine. The command processor, arbiter, tile scheduler, rasterizer and tile buffer were laid out on the RTL before the perspective scale, which did not change them. The binner, depth and color units, draw table, primitive assembly and setup router were laid out on earlier RTL, which has not changed since. The package around all of them gained only the perspective scale's two functions. Cells after layout count the buffers of timing repair, most of them hold buffers. The routed netlist is proved equal to the synthesized netlist, and that one to the RTL, from a reset. The thinnest setup slack is the tile buffer's, 0.039 ns at the slow corner on a path from its pass input to the signature unit, then the interpolator's, 0.051 ns, and no hold slack is below 0.20 ns, the margin that hold repair keeps. The unit constraints take every port as if a register of the neighbouring unit sat behind it. The signature record's write data, which ran from the tile buffer's CRC states through the command processor to the arbiter without a register, now starts at a register of the command processor, and the AXI4-Lite handshakes that the register file counts come from registers at the top level. No other route between units was checked for a register at each end.

`make gate` runs the full-size netlist of `make synth` in the simulator, with the kit's cell and SRAM models, from unknown start values. Every valid and ready output and `irq_o` is low in reset and known for the 64 cycles after it, and one frame of two triangles on a 64x64 target renders to the reference model's memory image.

## Measured results

Targets are the customer's. Each figure names the make target that measured it, and its test prints it on a line that starts with `FIGURE`.

| target | measured | make target (test) |
|---|---|---|
| coverage, depth and Gouraud color bit for bit against the model | every memory image of every test matches | `make test` |
| every tile within 64 + 6 per primitive + 1 per covered quad | met on every tile of every test but those of four tests built to exceed it, with the quads of dropped blocks counted where hierarchical depth is on. Records of 6 beats or more and thin primitives over empty blocks exceed it, and the specification states the bound that holds for them, which the monitor checks on every tile (worst margin 14 cycles, 297 of 311). Missed, and listed in the known issues: 2,178 cycles against 1,864 (stated bound 2,244) for 300 slivers or points with 7-beat records, 1,879 against 1,864 (1,944) with 6-beat records, and 815 against 664 (864) for 100 slivers over seven empty blocks each. The tile of small triangles with eight attributes takes 150 of 155. | `make test` (`test_rast_flow.test_bound_slivers_four_attrs`, `test_bound_points_four_attrs`, `test_bound_slivers_three_attrs`, `test_bound_diagonal_blocks`, `test_attr_eight_small`) |
| the window of an empty tile behind a shading stall within the same bound | at most 40 of 64 cycles over 19 cases, with the first or last quad of a dense tile held for up to 400 cycles | `make test` (`test_rast_pass.test_pass_stall_empty_tiles`) |
| a frame time that can be computed: the gap before every window and every render phase within the specification's bound | met on every complete pass (worst margin 39 cycles, 358 of 397) and before every window (worst margin 5 cycles, 19 of 24, the first window of a pass whose first tile is empty) | `make test` (`test_rast_feat.test_feat_empty_first_tile`, `test_feat_empty_first_tile_color_load`, `test_rast_phase`, `test_rast_sig_fault.test_sig_record_time`) |
| perspective-correct attributes within the specification's tolerance | met on every test, with every rhw of a primitive anywhere in the normal range and products a_i * rhw past the binary32 range among them, but three cases where binary32 planes themselves miss it: pixels on the edge between two vertices whose 1/w lie far below the third, up to 6.1 times the tolerance at the top level and 10.5 times in the interpolator's bench, pixels of a long sliver far from its reference vertex, 6.30 times, and covered pixels outside a triangle on the level line of its 1/w plane through the reference vertex, up to 8,190 times where one 1/w lies 2^49 below the others (all three listed in the known issues). Every value lies within the vertex range where the record carries its range, and otherwise within the tolerance of it, since setup carries the range wherever the planes could read a vertex value back more than a quarter of the tolerance off | `make test` (`test_rast_persp`, among them `test_persp_low_rhw_tris`, `test_persp_low_rhw_lines`, `test_persp_high_products`, `test_persp_vertex_small_rhw` and `test_persp_level_line`, `test_rast_feat.test_feat_perspective_range`, `test_interp_persp.test_spread_two_small`, `test_tri_setup.test_range_random`) |
| 0.9 quads per clock, 4x, depth test and blending, from the first window open to the last color write | 0.984 at depth complexity 3 and 0.973 at depth complexity 1 with Gouraud bypass | `make test` (`test_rast_sys.test_sys_quads_per_clock`, `test_sys_quads_per_clock_depth1`) |
| the same with external shading at 16 cycles | 0.971 at depth complexity 3 and 0.958 at depth complexity 1 | `make test` (`test_rast_sys.test_sys_quads_per_clock_shaded`, `test_sys_quads_per_clock_shaded_depth1`) |
| the same on 120 random 4x triangles with external shading, which do not cover their tiles | 0.841 (no target: the triangles leave most quads of a tile empty) | `make test` (`test_rast_flow.test_dense_msaa_blend`) |
| a tile store that keeps pace with the render | 16 full tiles stored in 4361 cycles against 16 x 256 beats and a stated drain of 288 | `make test` (`test_tile_buf.test_store_keeps_pace`) |
| a triangle every 4 cycles into the binner | 3.99 cycles on a strip of constant-color triangles inside one tile; missed with longer records, 5.27 cycles on a Gouraud strip, whose 5-beat records the write port carries at one beat a cycle (listed in the known issues) | `make test` (`test_rast_sys.test_sys_setup_rate_strip`, `test_sys_setup_rate_gouraud`) |
| the same on scattered tiles | 3.97 cycles on indexed strips of three triangles on scattered tiles, with index and vertex fetch running ahead across restarts and draws (6.26 in release 1.0), and 3.96 cycles in the binner's own testbench when every record misses its cache | `make test` (`test_rast_sys.test_sys_setup_rate_scattered`, `test_binner.test_rate_scattered_misses`) |
| anti-aliased line coverage within 1/16 of the exact area | largest error 0.0118 | `make test` (`test_raster.test_smooth_lines`) |
| 90 % of lines and branches, every cover point of the test plan | 93.2 % of lines, 96.9 % of branches, all 30 cover points hit (a drop under each depth function, a layer narrowed by a second primitive, a layer emptied without a range change, an anti-aliased line kept out of a layer, two blocks of one tile block in a row, a full fence queue, the 17th fence of a pass, an event kept behind a clear and SIG_FIRST decided behind an open write among them) | `make coverage` |
| proofs of ordering and bin-chain integrity, of the signature unit's intake and of the hierarchical-depth stage | 15 of 15 pass: six unbounded proofs (the hierarchical-depth stage passes every token exactly once and in order and drops only blocks, the signature unit takes every stored beat exactly once and in order, and its CRC matrices equal a bit-serial CRC-32, among them), five bounded (depths in `formal/README.rst`, the rasterizer's token order at 18 cycles, listed in the known issues) and four cover checks | `make formal` |
| 30 mutants caught | 49 of 58 killed (30 drawn for release 1.0, 16 over the lines changed for release 1.1 and 13 over those changed for release 1.2, less row 34, whose line was rewritten); of the 9 survivors, 7 are proved equivalent by eqy and 2 are waived by argument against a limit of two (listed in the known issues) | `make mutants` |
| 80 MHz at the slow corner, with 1 ns left for layout | met with 0.04 ns to spare beyond the 1 ns held back for layout (1,555,670 cells, 151,083 registers), on a path through the interpolator's fixed-point stage; the margin is thin, listed in the known issues | `make synth` |
| 80 MHz after layout, slow and fast corners, every net routed, no router DRC violation | met by all fourteen units, each laid out at the product configuration (thinnest setup slack 0.039 ns, hold 0.20 ns) | `make pnr` |
| routed netlists equal to their RTL | 14 of 14 proved | `make pnr` |
| netlist from unknown start values: control outputs known, one frame | every control output known, the frame matches the model (fence at cycle 1712, 0 mismatching words) | `make gate` |
| region signatures of the stored bytes | every record of every test equals zlib's crc32 of the block's own memory image in walk order, and bit-exact content also the model's record; a bit flipped in a tile-buffer SRAM word and a bit stuck in one half on two tiles of a region change the signature and raise the mismatch interrupt | `make test` (`test_rast_sig`, `test_rast_sig_fault.test_sig_bit_flip`, `test_sig_stuck_bit`) |
| the record written and the pass ended within the specification's 60 cycles of the last store response | record response at 55 cycles, pass-end interrupt at 60 | `make test` (`test_rast_sig_fault.test_sig_record_time`) |
| status of a signature pass fixed at the end of its render phase | a host abort whose write completes up to 3 cycles after the last store response still aborts the pass, later ones are ignored, and record, registers, fence and interrupts agree on every cycle of the sweep | `make test` (`test_rast_sig_fault.test_sig_abort_sweep`) |
| hierarchical depth: every image the same with the flag set, every dropped block predicted | every memory image of every test matches the model with the flag drawn at random per pass, and `HIZ_DROPPED` of every completed pass equals the model's count and the test's own | `make test` (`test_rast_hiz`, `test_rast_hiz_edge` and every other top-level test) |
| hierarchical depth on hidden layers: an opaque panel in front of 12 screen-sized triangles and triangles that never pass against the clear depth, 4 tiles | tile windows 16,982 cycles with the flag clear and 2,262 with it set, 6,144 quads on `sh_out` and none, worst margin to the bound 68 and 3,737 cycles | `make test` (`test_rast_hiz.test_hiz_effect`) |
| 0.9 quads per clock with the flag set | 0.984, 0.973, 0.971 and 0.958 on the four quad-rate scenes, as with the flag clear | `make test` (`test_rast_hiz.test_hiz_quads_per_clock` and its three variants) |
| a fence write error charged to its own pass | the pass behind the fence completes at every response delay of the sweep around its start, and `ERR_ADDR`, `ERR_INFO` and the interrupt show the fence's error | `make test` (`test_rast_pass.test_pass_fence_error`, `test_pass_fence_error_held`) |

The top-level test `test_rast_feat` drives every blend factor, equation and logic operation, every depth and stencil function and operation, eight clip rectangles, outline stipple, lines and points at tile, target and guard-band edges, targets from 1x1 to 4096 pixels wide, passes without a store, a ring that wraps, a full draw-state table and read errors on every read client, each against the model.

`make synth` ends its log with the cells, registers and area of each unit, counting each logic cell to the unit whose registers, macros or ports it feeds. The figures below are from that table. The register slices between units and at the ports hold another 9,298 registers.

| unit | cells | registers | SRAM macros | share of area | where the registers are |
|---|---|---|---|---|---|
| `u_tile_buf` | 144,273 | 14,997 | 136 | 23.4 % | the write buffers of the color plane, a write register for each depth-plane bank, the store's staging and prefetch registers, and the three stages and eight CRC states of the region signatures |
| `u_interp` | 375,055 | 22,229 | 32 | 15.9 % | nine perspective planes for one quad a clock with eight attributes, two record buffers of up to 14 beats, the depth and Gouraud stages and the attribute output queue |
| `u_binner` | 91,197 | 16,841 | 8 | 14.4 % | the open tail blocks of the bin cache and the tile walk of each record |
| `u_tri_setup` | 238,916 | 15,322 | 31 | 11.6 % | the difference ring and plane inputs of the perspective engine, its numerator and gradient products over two cycles each, and two record output registers |
| `u_raster` | 230,696 | 18,583 | 0 | 7.7 % | the payload table, the edge and block queues, the anti-aliasing stages, and the depth ranges and 256-sample layers of the sixteen blocks of hierarchical depth |
| `u_line_setup` | 131,919 | 6,930 | 23 | 7.0 % | per-line and per-slot files waiting for the reciprocal, and the record output registers |
| `u_color` | 112,226 | 11,284 | 6 | 4.7 % | the send queue of attributes for `sh_out`, the order queue, the held entry of the in-order queue and the blend and write stages |
| `u_depth` | 54,218 | 10,774 | 16 | 4.6 % | the per-quad late counts (512 x 4 bits), two lanes of read-modify-write stages and the held entry of the late queue |
| `u_prim_asm` | 49,621 | 10,683 | 4 | 2.8 % | the vertex slot store, the table of eight draws, the index beat buffer and the order queue of the fetch run-ahead |
| `u_tile_sched` | 19,645 | 4,453 | 10 | 2.3 % | |
| `u_cmd_proc` | 32,666 | 7,354 | 0 | 1.6 % | the signature configuration (rectangles and expected values), the signatures of the last pass, the 16 entries of the fence queue, the signatures, pass number and status that a signature record takes at its start, and the events queued behind open register writes |
| `u_mem_arb` | 13,257 | 2,301 | 0 | 0.6 % | |
| whole block | 1,555,670 | 151,083 | 270 | 100 % | |

