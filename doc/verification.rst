Verification
============

We verify the block against one transaction-level reference model (``dv/model``), written from ``spec.rst`` and ``interface.rst`` without reading the RTL. The model takes a command ring and a memory image in and returns the final memory image, the quads expected on ``sh_out`` and, per tile, the binned primitive count and covered quad count that the render-time bound uses. Expected values come from the model or from a unit testbench's own Python reference, never from the design. Where model and RTL disagreed, the specification decided, and it was settled there where it was open.

The method follows "Testing Geometric Primitive Shaders" (Dunnett, White, Lister and Grimsdale), section 10.2.4: a model written from the mathematical specification defines the correct pixels, and a catalogue of geometric test classes (section 10.3.5) drives the design, here as random generators on fixed seeds.

Testbench
---------

The top-level testbench is cocotb with pyuvm and cocotbext-axi. A ``uvm_env`` holds the host agent (an AXI4-Lite driver and a sequencer of frames), the memory agent (an AXI4 memory with 40 cycles of latency, reordering across IDs, backpressure knobs and a checker of the AXI rules on every transaction), the shading-stage agent (in-order return with variable latency, backpressure and kill masks), the tile-bound monitor and the quad scoreboard. Every test checks the final memory image bit for bit, every ``sh_out`` quad, and the bound of every tile. The block starts each top-level test from a random state, and all assertions are on. A cycle watchdog ends a hung test.

The hardest units have their own testbenches (rasterizer, tile buffer, binner), and every other unit has one as well, under ``dv/unit``.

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
   * - external shading, latency and backpressure, memory backpressure
     - ``test_rast_flow.test_shading_nominal``, ``test_shading_latency_backpressure``, ``test_memory_backpressure``
   * - 1x and 4x draws mixed with depth and stencil
     - ``test_rast_flow.test_msaa_mix_depth_stencil``
   * - reset in mid-traffic, first access after reset
     - ``test_rast_flow.test_reset_mid_traffic``, ``test_rast_sys.test_sys_reset_between_frames``
   * - aborts, pool exhaustion, errors, color load, page crossings
     - ``test_rast_sys``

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

Coverage exclusions
-------------------

- The case items of ``cmd_beats`` in ``mdr_cmd_seq``: the coverage run counts no hit on the case items of any function, whatever calls it, so they would read as never run.

Other checks
------------

- ``make formal`` proves fragment order through the color unit, bin-chain integrity, the FIFO wrapper and the AXI burst rules with SymbiYosys (``formal/README.rst``).
- ``make mutants`` runs the one-line faults of ``dv/mutants/table.tsv`` against their unit tests.
- ``make coverage`` runs the top-level tests on Verilator for line and branch coverage and the cover points above.
- ``make gate`` runs the full-size netlist of ``make synth`` with the kit's cell and SRAM models in four states (``dv/gate``). Every register starts unknown. The testbench checks that every valid and ready output and ``irq_o`` is low during reset and known for 64 cycles after it, then runs one frame of two triangles through its own AXI memory model, and ``dv/gate/gate_case.py`` compares the final memory image with the model's, as the top-level scoreboard does. The gate-level run does not check the render-time bound or the ``sh_out`` quads, because the frame has no external shading.
- ``make pnr`` proves each routed netlist equal to its RTL, through the synthesized netlist (``README.md``, Layout).
