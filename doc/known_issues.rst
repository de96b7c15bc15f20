Known issues
============

Each row is a failing test, a missed target or a feature not yet built, with its reason. A test named here in double back-quotes does not fail ``make test``, and its failure is still printed by the summary.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - ``test_rast_sys.test_sys_shading_window_full``
     - A tile without quads opens its window while 64 slow quads of the tile before are still in the shading stage and closes only after they return. The testbench credits stall cycles only while the shading stage holds a quad of the tile itself, so the backlog is charged to the empty tile. No hang, and the image is bit-exact.
   * - quads per clock with external shading
     - ``test_rast_flow.test_dense_msaa_blend`` reaches 0.85 quads per clock (0.73 counting only quads sent to the shading stage) against the target of 0.9. The tile store of 256 beats and the pipeline drain separate tiles whose render takes less than about 310 cycles. A third tile-buffer half or a store staging buffer would hide it. ``test_rast_sys.test_sys_quads_per_clock`` meets the target (0.94).
   * - setup rate on scattered triangle lists
     - ``test_rast_flow.test_setup_rate`` reports 8.6 cycles per record for a triangle list spread over 16 tiles with separate 32-byte vertices. Every record misses the binner's 8-line block cache and the 16-byte read port needs 6 cycles for the vertices of a triangle. The measured case of the requirement, a strip inside one tile, takes 3.98 cycles (``test_rast_sys.test_sys_setup_rate_strip``).
   * - early access after a late access on the same quad
     - An early depth access to a quad with a late access outstanding waits for it instead of being demoted (design review R2-5). The wait is up to one shading round trip where late and early draws meet on a quad.
   * - eight-attribute small triangles
     - A triangle with eight external attributes has a 10-beat record. A tile of such small triangles can exceed 6 cycles a primitive, because the 16-byte read port needs 10 cycles for the record (``test_rast_flow.test_attr_eight_small`` allows this case by name).
   * - anti-aliased line length
     - The rasterizer computes its own reciprocal of the major-axis length for anti-aliased lines and does not read the inverse length that setup stores in the header. Coverage is within 1/16 of the exact area in ``test_rast_prim.test_smooth_lines``.
   * - timing at 80 MHz
     - ``make synth`` estimates the clock missed by 12.7 ns at the slow corner (2.0 million cells, 214,000 registers). The worst paths are stall signals that fan out to thousands of register enables: the interpolator's output stall to about 2,000 plane and token registers, and ``m_axi_awready`` to the write-buffer enables of the tile buffer's color plane through about 30 gates. Two rounds of fixes, register slices between the render units with entry enables of their own and a registered ``sh_ret_ready``, brought the estimate from 22.6 ns to 12.7 ns short. The next step is a registered copy of each stall per register group, computed a cycle ahead from the next unit's ready.
   * - place and route, equivalence and gate-level runs
     - ``make pnr``, the equivalence proof of the routed netlist and the gate-level test are not built yet.
