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
                                    | store and load DMA           |  tile store, load
                                    +-----------------------------+
```

## Features

- Command ring with draw-state snapshots (256 per pass), passes, fences, interrupts, a render-time limit and clean abort with skip or halt.
- Point, line and triangle lists, strips and fans, primitive restart, 16- and 32-bit indices, a vertex cache.
- Triangle setup with the top-left rule, culling, zero-area and guard-band rejection, and depth, Gouraud and perspective attribute planes through one reciprocal of the area.
- Solid, conservative and outline fill with per-edge flags. Aliased, wide and anti-aliased lines, points and line stipple.
- Binning into chained 64-byte blocks with a cache of open tail blocks, pool exhaustion and extension.
- Coarse 8x8-block tests and sample-exact fine masks, up to eight inclusive or exclusive clip rectangles, 1x or 4x with programmable sample positions.
- Perspective-correct binary32 attributes with centroid evaluation and clamping, external shading with in-order return or Gouraud bypass.
- Per-sample depth and stencil, early or late. Blending, logic operations and write masks.
- Double-buffered tile buffer in single-port SRAM macros with fast clear, 4x resolve, and store and load DMA.

The specification is in [doc/spec.rst](doc/spec.rst), the ports, registers and memory formats in [doc/interface.rst](doc/interface.rst), and the register header for software in [include/mdr_regs.h](include/mdr_regs.h). Open items are in [doc/known_issues.rst](doc/known_issues.rst) and the review of the architecture in [doc/design_review.rst](doc/design_review.rst).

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

The block is far past 40,000 cells, so `make pnr` lays it out unit by unit. Each unit is synthesized on its own and then placed and routed by the stock OpenROAD flow for IHP SG13G2 with its SRAM macros, at the slow (1.08 V, 125 °C) and fast (1.32 V, -40 °C) corners. Every unit uses the same flow settings (`pnr/config.mk`) and constraints (`pnr/mdr_unit.sdc`): the 12.5 ns clock, and a maximum delay of 3.75 ns and a minimum delay of 0.5 ns on every other input and output, as if a register of the neighbouring unit sat behind each port. Hold repair keeps a margin of 0.2 ns, macros have a halo of 20 um, and a macro grid joins `VDD!`, `VDDARRAY!` and `VSS!` of each SRAM from its Metal4 pins by Metal5 stripes. `pnr/check_reports.py` reads the reports of every unit and fails on a missing report or section, an unparsed line, an unrouted net, a DRC violation of the router, negative setup or hold slack at either corner, or a routed netlist that was not proved equal to its RTL.

We lay out six units:

- the command processor, the memory arbiter, and the depth, color and rasterizer units of the render path at the product configuration,
- the binner at `MdrLayoutCfg`, which keeps the product sizes but for a tile-state table of 1024 entries in one 1024x64 macro. The product table of 16384 entries takes eight 2048x64 macros, and at that size the binner misses the clock by 2.33 ns at the slow corner on the read of the table (`make pnr-binner PNR_PARAMS_binner=`, listed in the known issues).

The tile buffer and the interpolator are in the layout list too, but their figures come from a run on the render path of an earlier version of this rebuild, before the interpolator's perspective stage was rebuilt again: the tile buffer (136 macros placed in rows by `pnr/mdr_tile_buf_macros.tcl` on a die at 25 % utilization) routed with no DRC violation and proved equal to its RTL but missed setup by 2.82 ns at the slow corner, because hold repair on its large die pads the paths from its write ports to the macro pins; the interpolator met every check (setup 0.66 / 3.83 ns, hold 0.40 / 0.09 ns). Neither was laid out again on this version. The tile scheduler, primitive assembly, the setup units, the draw table, the register slices between units and the block as a whole are not laid out, and are listed in the known issues.

| unit | configuration | cells after synthesis | cells after layout | die (mm2) | setup slack slow / fast (ns) | hold slack slow / fast (ns) | router DRC violations | routed netlist equal to RTL |
|---|---|---|---|---|---|---|---|---|
| `mdr_cmd_proc` | product | 20,647 | 29,439 | 0.88 | 3.46 / 6.42 | 0.25 / 0.20 | 0 | yes |
| `mdr_mem_arb` | product | 11,158 | 16,088 | 0.47 | 3.04 / 4.03 | 0.31 / 0.19 | 0 | yes |
| `mdr_binner` | `MdrLayoutCfg`, one macro | 96,886 | 129,991 | 4.23 | 0.36 / 2.93 | 0.28 / 0.15 | 0 | yes |
| `mdr_depth` | product, 16 macros | 56,934 | 93,050 | 4.02 | 0.31 / 2.91 | 0.16 / -0.02 | 0 | yes |
| `mdr_color` | product, 6 macros | 116,383 | 141,637 | 4.18 | 0.64 / 3.05 | 0.24 / 0.15 | 0 | yes |
| `mdr_raster` | product | 185,275 | 211,140 | 5.02 | 0.59 / 3.80 | 0.27 / 0.17 | 0 | yes |

All figures are from `make pnr`, which took 30 minutes on 3 cores for the six units, and whose report check fails on the depth unit: three hold violations at the fast corner, at worst -0.02 ns, remain after hold repair (listed in the known issues). Every net is routed in all six. Cells after layout count the buffers of timing repair, most of them hold buffers. The routed netlist is proved equal to the synthesized netlist, and that one to the RTL, from a reset.

`make gate` runs the full-size netlist of `make synth` in the simulator, with the kit's cell and SRAM models, from unknown start values. Every valid and ready output and `irq_o` is low in reset and known for the 64 cycles after it, and one frame of two triangles on a 64x64 target renders to the reference model's memory image.

## Measured results

Targets are the customer's. Each figure names the make target that measured it, and its test prints it on a line that starts with `FIGURE`.

| target | measured | make target (test) |
|---|---|---|
| coverage, depth and Gouraud color bit for bit against the model | every memory image of every test matches | `make test` |
| every tile within 64 + 6 per primitive + 1 per covered quad | met on every tile of every test (worst margin 6 cycles, 149 of 155) | `make test` |
| a frame time that can be computed: the gap before every window and every render phase within the specification's bound | met before every window of every top-level test (worst margin 15 cycles, 135 of 150) and on every complete pass (worst margin 211 cycles, 1224 of 1435) | `make test` |
| 0.9 quads per clock, 4x, depth test and blending, from the first window open to the last color write | 0.984 at depth complexity 3 and 0.973 at depth complexity 1 with Gouraud bypass | `make test` (`test_rast_sys.test_sys_quads_per_clock`, `test_sys_quads_per_clock_depth1`) |
| the same with external shading at 16 cycles | 0.971 at depth complexity 3 and 0.958 at depth complexity 1 | `make test` (`test_rast_sys.test_sys_quads_per_clock_shaded`, `test_sys_quads_per_clock_shaded_depth1`) |
| the same on 120 random 4x triangles with external shading, which do not cover their tiles | 0.842 (no target: the triangles leave most quads of a tile empty) | `make test` (`test_rast_flow.test_dense_msaa_blend`) |
| a tile store that keeps pace with the render | 16 full tiles stored in 4361 cycles against 16 x 256 beats and a stated drain of 288 | `make test` (`test_tile_buf.test_store_keeps_pace`) |
| a triangle every 4 cycles into the binner | 3.99 cycles on a strip inside one tile | `make test` (`test_rast_sys.test_sys_setup_rate_strip`) |
| the same on scattered tiles | 3.96 cycles in the binner's own testbench when every record misses its cache; missed at the top, 6.26 cycles on indexed strips of three triangles on scattered tiles (listed in the known issues) | `make test` (`test_binner.test_rate_scattered_misses`, `test_rast_sys.test_sys_setup_rate_scattered`) |
| anti-aliased line coverage within 1/16 of the exact area | largest error 0.0118 | `make test` (`test_raster.test_smooth_lines`) |
| 90 % of lines and branches, every cover point of the test plan | 91.9 % of lines, 94.5 % of branches, all 12 cover points hit | `make coverage` |
| proofs of ordering and bin-chain integrity | 8 of 8 pass: two unbounded proofs, four bounded (depths in `formal/README.rst`) and two cover checks | `make formal` |
| 30 mutants caught | 26 of 30 killed; 4 survivors waived against a limit of two, three proved equivalent by eqy and one argued equivalent without a proof (listed in the known issues) | `make mutants` |
| 80 MHz at the slow corner, with 1 ns left for layout | the clock is met, with 0.61 ns of the 1 ns held back for layout left (1,326,516 cells, 113,489 registers); the full 1 ns is missed by 0.39 ns (listed in the known issues) | `make synth` |
| 80 MHz after layout, slow and fast corners, every net routed, no router DRC violation | met by five of the six units laid out; the depth unit keeps three hold violations at the fast corner (worst -0.02 ns), and the binner at the product size misses setup by 2.33 ns (both listed) | `make pnr` |
| routed netlists equal to their RTL | 6 of 6 proved | `make pnr` |
| netlist from unknown start values: control outputs known, one frame | every control output known, the frame matches the model (fence at cycle 1706, 0 mismatching words) | `make gate` |

`make synth` ends its log with the cells, registers and area of each unit, counting each logic cell to the unit whose registers, macros or ports it feeds. The figures below are from that table. The register slices between units and at the ports hold another 8,600 registers.

| unit | cells | registers | SRAM macros | share of area | where the registers are |
|---|---|---|---|---|---|
| `u_tile_buf` | 106,718 | 9,600 | 136 | 24.5 % | the write buffers of the color and depth planes and the store's staging and prefetch registers |
| `u_binner` | 93,417 | 17,105 | 8 | 16.2 % | the open tail blocks of the bin cache and the tile walk of each record |
| `u_interp` | 327,204 | 16,861 | 32 | 15.9 % | nine perspective planes for one quad a clock with eight attributes, and the depth and Gouraud stages |
| `u_tri_setup` | 180,050 | 7,083 | 23 | 9.2 % | the difference ring and plane inputs of the perspective engine |
| `u_line_setup` | 127,713 | 5,318 | 23 | 7.6 % | per-line and per-slot files waiting for the reciprocal |
| `u_raster` | 179,821 | 9,400 | 0 | 6.2 % | the payload table, the edge and block queues and the anti-aliasing stages |
| `u_color` | 114,062 | 11,110 | 6 | 5.3 % | the send queue of attributes for `sh_out`, the order queue and the blend and write stages |
| `u_depth` | 50,662 | 10,315 | 16 | 5.0 % | the per-quad late counts (512 x 4 bits) and two lanes of read-modify-write stages |
| `u_prim_asm` | 37,743 | 7,835 | 4 | 2.5 % | the vertex slot store |
| `u_tile_sched` | 13,198 | 2,856 | 8 | 1.9 % | |
| `u_cmd_proc` | 20,479 | 4,583 | 0 | 1.1 % | |
| `u_mem_arb` | 13,705 | 2,301 | 0 | 0.7 % | |
| whole block | 1,326,516 | 113,489 | 260 | 100 % | |

We expected well under 60,000 registers in all. The block holds 113,489, listed in the known issues with the units above their share.
