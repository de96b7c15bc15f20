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
make synth       # full-size synthesis to the slow corner
```

CI runs `bash .ci/run`, which installs the Python packages of `dv/requirements.txt` and calls `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and `make mutants`. The simulator, synthesis and the other team tools are reached through [tools/](tools/README.rst). The testbench is cocotb with pyuvm and cocotbext-axi, described in [doc/verification.rst](doc/verification.rst). The reference model (`dv/model`) is written from the specification and gives the expected memory image of every test.

## Measured results

Targets are the customer's. Each figure names the make target that measured it, and its test prints it on a line that starts with `FIGURE`.

| target | measured | make target (test) |
|---|---|---|
| coverage, depth and Gouraud color bit for bit against the model | every memory image of every test matches | `make test` |
| every tile within 64 + 6 per primitive + 1 per covered quad | met on every tile except one tile in each of two tests with late depth and external shading, listed in the known issues (at worst 290 cycles against 275) | `make test` |
| a frame time that can be computed: the gap before every window and every render phase within the specification's bound | met before every window of every top-level test (worst margin 17 cycles, 133 of 150 before the first window of a pass) and on every complete pass (worst margin 56 cycles, 1379 of 1435) | `make test` |
| 0.9 quads per clock, 4x, depth test and blending, from the first window open to the last color write | 0.986 at depth complexity 3 with Gouraud bypass | `make test` (`test_rast_sys.test_sys_quads_per_clock`) |
| the same with external shading at 16 cycles | 0.985 at depth complexity 3 | `make test` (`test_rast_sys.test_sys_quads_per_clock_shaded`) |
| the same at depth complexity 1 | missed, 0.862 with Gouraud bypass and 0.856 with external shading (listed in the known issues) | `make test` (`test_rast_sys.test_sys_quads_per_clock_depth1`, `test_sys_quads_per_clock_shaded_depth1`) |
| the same on 120 random 4x triangles with external shading, which do not cover their tiles | 0.847 | `make test` (`test_rast_flow.test_dense_msaa_blend`) |
| a triangle every 4 cycles into the binner | 3.99 cycles on a strip inside one tile | `make test` (`test_rast_sys.test_sys_setup_rate_strip`) |
| the same on scattered tiles | missed, 6.30 cycles on indexed strips of three triangles on scattered tiles, and 8.50 cycles in the binner's own testbench when every record misses its cache (listed in the known issues) | `make test` (`test_rast_sys.test_sys_setup_rate_scattered`, `test_binner.test_rate_scattered_misses`) |
| anti-aliased line coverage within 1/16 of the exact area | largest error 0.0125 | `make test` (`test_raster.test_smooth_lines`) |
| 90 % of lines and branches, every cover point of the test plan | 90.4 % of lines, 94.0 % of branches, all 12 cover points hit | `make coverage` |
| proofs of ordering and bin-chain integrity | 8 of 8 pass: two unbounded proofs, four bounded (depths in `formal/README.rst`) and two cover checks | `make formal` |
| 30 mutants caught | 28 killed, 2 equivalent and waived with their reasons | `make mutants` |
| 80 MHz at the slow corner | missed by 12.7 ns by the layout estimate, 2.0 million cells (listed in the known issues) | `make synth` |
