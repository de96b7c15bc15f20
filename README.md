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

- Command ring with draw-state snapshots (256 per pass), passes, fences, interrupts, a render-time limit and clean abort with skip or halt.
- Point, line and triangle lists, strips and fans, primitive restart, 16- and 32-bit indices, a vertex cache, and index and vertex fetch that run ahead of assembly across restarts and draws.
- Triangle setup with the top-left rule, culling, zero-area and guard-band rejection, and depth, Gouraud and perspective attribute planes through one reciprocal of the area.
- Solid, conservative and outline fill with per-edge flags. Aliased, wide and anti-aliased lines, points and line stipple.
- Binning into chained 64-byte blocks with a cache of open tail blocks, pool exhaustion and extension.
- Coarse 8x8-block tests and sample-exact fine masks, up to eight inclusive or exclusive clip rectangles, 1x or 4x with programmable sample positions.
- Perspective-correct binary32 attributes about the vertex with the smallest 1/w, with centroid evaluation and clamping to the vertex range (carried in the record where 1/w spreads widely), external shading with in-order return or Gouraud bypass.
- Per-sample depth and stencil, early or late. Blending, logic operations and write masks.
- Double-buffered tile buffer in single-port SRAM macros with fast clear, 4x resolve, and store and load DMA.
- Region signatures for display monitoring: a chained CRC-32 of the stored bytes of up to eight pixel rectangles per pass, written to a ring of 64-byte records and to registers, compared with expected values from the host, with a sticky mismatch mask and interrupt.

The specification is in [doc/spec.rst](doc/spec.rst), the ports, registers and memory formats in [doc/interface.rst](doc/interface.rst), and the register header for software in [include/mdr_regs.h](include/mdr_regs.h). This is release 1.1 (`VERSION`), which adds the region signatures. Its missed figures and limits are listed in [doc/known_issues.rst](doc/known_issues.rst), and the review of the architecture is in [doc/design_review.rst](doc/design_review.rst).

## Running

```
make test        # unit and top-level tests on the simulator, with the reference model's self-checks
make lint        # Verilator -Wall and slang on the shipped build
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

Four units have settings of their own in `pnr/config.mk`:

- the tile buffer places its 136 macros in rows (`pnr/mdr_tile_buf_macros.tcl`) on a die at 25 % utilization, because placed freely they left a quarter of the die short of vertical tracks,
- the line setup places its 23 macros in two columns, each facing a channel of its own (`pnr/mdr_line_setup_macros.tcl`), because the macro placer stacked them against the die edges with the channels between them closed,
- the depth unit is laid out at 35 % utilization, because at 45 % global routing left it 5 gcell edges short of tracks, and at 40 % detailed routing of this version still had 54 to 264 violations after 30 minutes,
- the setup router, 8,000 cells with 10,728 port bits, gets its die from its pins (1 % utilization), because at 45 % the pin placer finds only 1,700 places.

Left out: the register slices between the units and at the block's ports (9,089 registers of two-entry slices, no other logic) and the reset synchronizer, which belong to the top level, and the block as a whole (1.4 million cells), which is only synthesized.

| unit | cells after synthesis | cells after layout | SRAM macros | die (mm2) | setup slack slow / fast (ns) | hold slack slow / fast (ns) | router DRC violations | routed netlist equal to RTL | layout time (min) |
|---|---|---|---|---|---|---|---|---|---|
| `mdr_cmd_proc` | 27,845 | 41,009 | 0 | 1.19 | 3.43 / 6.43 | 0.36 / 0.21 | 0 | yes | 3 |
| `mdr_mem_arb` | 11,219 | 16,291 | 0 | 0.47 | 3.06 / 4.05 | 0.30 / 0.21 | 0 | yes | 2 |
| `mdr_draw_table` | 29 | 2,279 | 4 | 0.89 | 2.46 / 6.25 | 0.23 / 0.23 | 0 | yes | 2 |
| `mdr_prim_asm` | 67,167 | 95,651 | 4 | 3.02 | 1.70 / 3.70 | 0.29 / 0.21 | 0 | yes | 7 |
| `mdr_setup_route` | 7,995 | 11,985 | 0 | 6.66 | 3.29 / 4.15 | 0.55 / 0.20 | 0 | yes | 3 |
| `mdr_tri_setup` | 239,127 | 292,952 | 31 | 10.00 | 0.43 / 5.55 | 0.53 / 0.22 | 0 | yes | 18 |
| `mdr_line_setup` | 130,463 | 161,485 | 23 | 6.09 | 0.04 / 5.23 | 0.49 / 0.22 | 0 | yes | 8 |
| `mdr_binner` | 98,203 | 146,003 | 8 | 12.53 | 0.32 / 3.04 | 0.50 / 0.22 | 0 | yes | 8 |
| `mdr_tile_sched` | 19,814 | 33,876 | 8 | 1.74 | 1.92 / 3.57 | 0.34 / 0.21 | 0 | yes | 6 |
| `mdr_raster` | 187,515 | 216,512 | 0 | 5.09 | 1.29 / 3.96 | 0.53 / 0.21 | 0 | yes | 7 |
| `mdr_interp` | 360,164 | 424,703 | 32 | 13.22 | 0.20 / 3.98 | 0.86 / 0.22 | 0 | yes | 16 |
| `mdr_depth` | 61,206 | 96,543 | 16 | 5.29 | 0.06 / 3.02 | 0.53 / 0.20 | 0 | yes | 14 |
| `mdr_color` | 117,477 | 144,068 | 6 | 4.22 | 0.95 / 3.20 | 0.50 / 0.21 | 0 | yes | 10 |
| `mdr_tile_buf` | 138,952 | 291,763 | 136 | 35.52 | 0.04 / 3.01 | 0.29 / 0.02 | 0 | yes | 41 |

All figures are from `make pnr`, and the report check passes on all fourteen units. The command processor, arbiter, primitive assembly, tile scheduler, depth, color and tile buffer units were laid out again on the RTL of this version, each after its last RTL change, two to four at a time with one to three cores each (`PNR_CORES`). The other seven were laid out on release 1.0, and since then only the package changed around them, in types that they do not use. Cells after layout count the buffers of timing repair, most of them hold buffers. The routed netlist is proved equal to the synthesized netlist, and that one to the RTL, from a reset. The thinnest setup slack is the tile buffer's, 0.039 ns at the slow corner, then the line setup's, 0.04 ns, and the thinnest hold slack is the tile buffer's, 0.016 ns at the fast corner.

`make gate` runs the full-size netlist of `make synth` in the simulator, with the kit's cell and SRAM models, from unknown start values. Every valid and ready output and `irq_o` is low in reset and known for the 64 cycles after it, and one frame of two triangles on a 64x64 target renders to the reference model's memory image.

## Measured results

Targets are the customer's. Each figure names the make target that measured it, and its test prints it on a line that starts with `FIGURE`.

| target | measured | make target (test) |
|---|---|---|
| coverage, depth and Gouraud color bit for bit against the model | every memory image of every test matches | `make test` |
| every tile within 64 + 6 per primitive + 1 per covered quad | met on every tile of every test (worst margin 4 cycles, 167 of 171) | `make test` |
| a frame time that can be computed: the gap before every window and every render phase within the specification's bound | met on every complete pass (worst margin 60 cycles, 333 of 393) and before every window (worst margin 5 cycles, 19 of 24, the first window of a pass whose first tile is empty) | `make test` (`test_rast_feat.test_feat_empty_first_tile`, `test_feat_empty_first_tile_color_load`, `test_rast_phase`, `test_rast_sig_fault.test_sig_record_time`) |
| perspective-correct attributes within the specification's tolerance | met on every test but pixels on the edge between two vertices whose 1/w lie far below the third, where binary32 planes themselves miss it: up to 6.1 times the tolerance at the top level and 10.5 times in the interpolator's bench (listed in the known issues); every value stays within the vertex range | `make test` (`test_rast_persp`, `test_rast_feat.test_feat_perspective_range`, `test_interp_persp.test_spread_two_small`) |
| 0.9 quads per clock, 4x, depth test and blending, from the first window open to the last color write | 0.984 at depth complexity 3 and 0.973 at depth complexity 1 with Gouraud bypass | `make test` (`test_rast_sys.test_sys_quads_per_clock`, `test_sys_quads_per_clock_depth1`) |
| the same with external shading at 16 cycles | 0.971 at depth complexity 3 and 0.958 at depth complexity 1 | `make test` (`test_rast_sys.test_sys_quads_per_clock_shaded`, `test_sys_quads_per_clock_shaded_depth1`) |
| the same on 120 random 4x triangles with external shading, which do not cover their tiles | 0.842 (no target: the triangles leave most quads of a tile empty) | `make test` (`test_rast_flow.test_dense_msaa_blend`) |
| a tile store that keeps pace with the render | 16 full tiles stored in 4361 cycles against 16 x 256 beats and a stated drain of 288 | `make test` (`test_tile_buf.test_store_keeps_pace`) |
| a triangle every 4 cycles into the binner | 3.99 cycles on a strip of constant-color triangles inside one tile; missed with longer records, 5.27 cycles on a Gouraud strip, whose 5-beat records the write port carries at one beat a cycle (listed in the known issues) | `make test` (`test_rast_sys.test_sys_setup_rate_strip`, `test_sys_setup_rate_gouraud`) |
| the same on scattered tiles | 3.97 cycles on indexed strips of three triangles on scattered tiles, with index and vertex fetch running ahead across restarts and draws (6.26 in release 1.0), and 3.96 cycles in the binner's own testbench when every record misses its cache | `make test` (`test_rast_sys.test_sys_setup_rate_scattered`, `test_binner.test_rate_scattered_misses`) |
| anti-aliased line coverage within 1/16 of the exact area | largest error 0.0118 | `make test` (`test_raster.test_smooth_lines`) |
| 90 % of lines and branches, every cover point of the test plan | 93.0 % of lines, 96.8 % of branches, all 16 cover points hit (the signature's region over a tile edge, partial beat at the target edge, mismatch and abort among them) | `make coverage` |
| proofs of ordering and bin-chain integrity, and of the signature unit's intake | 14 of 14 pass: five unbounded proofs (the signature unit takes every stored beat exactly once and in order, and its CRC matrices equal a bit-serial CRC-32, among them), five bounded (depths in `formal/README.rst`, the rasterizer's token order at 18 cycles, listed in the known issues) and four cover checks | `make formal` |
| 30 mutants caught | 41 of 46 killed (30 drawn for release 1.0 and 16 over the lines changed since); of the 5 survivors, 4 are proved equivalent by eqy and 1 is waived by argument against a limit of two (listed in the known issues) | `make mutants` |
| 80 MHz at the slow corner, with 1 ns left for layout | the clock is met, with 0.92 ns of the 1 ns held back for layout left (1,480,897 cells, 138,398 registers); the full 1 ns is missed by 0.08 ns (listed in the known issues) | `make synth` |
| 80 MHz after layout, slow and fast corners, every net routed, no router DRC violation | met by all fourteen units, each laid out at the product configuration (thinnest setup slack 0.039 ns, hold 0.016 ns) | `make pnr` |
| routed netlists equal to their RTL | 14 of 14 proved | `make pnr` |
| netlist from unknown start values: control outputs known, one frame | every control output known, the frame matches the model (fence at cycle 1708, 0 mismatching words) | `make gate` |
| region signatures of the stored bytes | every record of every test equals zlib's crc32 of the block's own memory image in walk order, and bit-exact content also the model's record; a bit flipped in a tile-buffer SRAM word and a bit stuck in one half on two tiles of a region change the signature and raise the mismatch interrupt | `make test` (`test_rast_sig`, `test_rast_sig_fault.test_sig_bit_flip`, `test_sig_stuck_bit`) |
| the record written and the pass ended within the specification's 60 cycles of the last store response | record response at 55 cycles, pass-end interrupt at 60 | `make test` (`test_rast_sig_fault.test_sig_record_time`) |
| status of a signature pass fixed at the end of its render phase | a host abort whose write completes up to 3 cycles after the last store response still aborts the pass, later ones are ignored, and record, registers, fence and interrupts agree on every cycle of the sweep | `make test` (`test_rast_sig_fault.test_sig_abort_sweep`) |

The top-level test `test_rast_feat` drives every blend factor, equation and logic operation, every depth and stencil function and operation, eight clip rectangles, outline stipple, lines and points at tile, target and guard-band edges, targets from 1x1 to 4096 pixels wide, passes without a store, a ring that wraps, a full draw-state table and read errors on every read client, each against the model.

`make synth` ends its log with the cells, registers and area of each unit, counting each logic cell to the unit whose registers, macros or ports it feeds. The figures below are from that table. The register slices between units and at the ports hold another 9,089 registers.

| unit | cells | registers | SRAM macros | share of area | where the registers are |
|---|---|---|---|---|---|
| `u_tile_buf` | 142,451 | 14,997 | 136 | 24.1 % | the write buffers of the color plane, a write register for each depth-plane bank, the store's staging and prefetch registers, and the three stages and eight CRC states of the region signatures |
| `u_interp` | 359,905 | 20,538 | 32 | 15.9 % | nine perspective planes for one quad a clock with eight attributes, two record buffers of up to 14 beats, the depth and Gouraud stages and the attribute output queue |
| `u_binner` | 91,784 | 16,841 | 8 | 14.9 % | the open tail blocks of the bin cache and the tile walk of each record |
| `u_tri_setup` | 235,963 | 15,233 | 31 | 11.9 % | the difference ring and plane inputs of the perspective engine, its numerator and gradient products over two cycles each, and two record output registers |
| `u_line_setup` | 134,455 | 6,738 | 23 | 7.4 % | per-line and per-slot files waiting for the reciprocal, and the record output registers |
| `u_raster` | 182,077 | 9,535 | 0 | 5.8 % | the payload table, the edge and block queues and the anti-aliasing stages |
| `u_color` | 110,977 | 11,276 | 6 | 4.9 % | the send queue of attributes for `sh_out`, the order queue, the held entry of the in-order queue and the blend and write stages |
| `u_depth` | 53,527 | 10,774 | 16 | 4.7 % | the per-quad late counts (512 x 4 bits), two lanes of read-modify-write stages and the held entry of the late queue |
| `u_prim_asm` | 49,709 | 10,683 | 4 | 2.9 % | the vertex slot store, the table of eight draws, the index beat buffer and the order queue of the fetch run-ahead |
| `u_tile_sched` | 18,129 | 4,037 | 8 | 2.0 % | |
| `u_cmd_proc` | 27,430 | 6,323 | 0 | 1.4 % | the signature configuration (rectangles and expected values) and the signatures of the last pass |
| `u_mem_arb` | 13,288 | 2,301 | 0 | 0.6 % | |
| whole block | 1,480,897 | 138,398 | 268 | 100 % | |

