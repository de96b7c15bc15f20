// Primitive assembly: draws into points, lines and triangles of fetched vertices, in order.
module mdr_prim_asm
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      rd_req_t = mdr_rd_req_t,
  parameter type      rd_rsp_t = mdr_rd_rsp_t
) (
  input  logic          clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic          abort_i,

  // Draws from the command processor
  input  logic          draw_valid_i,
  output logic          draw_ready_o,
  input  mdr_draw_cmd_t draw_i,

  // Read clients
  output rd_req_t       idx_rd_req_o,
  input  rd_rsp_t       idx_rd_rsp_i,
  output rd_req_t       vtx_rd_req_o,
  input  rd_rsp_t       vtx_rd_rsp_i,

  // Primitives toward setup
  output logic          prim_valid_o,
  input  logic          prim_ready_i,
  output mdr_prim_t     prim_o,

  output logic          idle_o
);

  localparam int unsigned CacheEntries = (Cfg.VertexCache > 1) ? Cfg.VertexCache : 2;
  localparam int unsigned Slots        = CacheEntries + 2;  // vertex store
  localparam int unsigned SlotW        = $clog2(Slots);
  localparam int unsigned Draws        = 8;                 // draw table, a power of two
  localparam int unsigned TagW         = $clog2(Draws);

  typedef struct packed {
    logic [2:0]          topology;
    logic [DrawIdxW-1:0] draw_idx;
    mdr_draw_state_t     state;
    logic                eop;
  } draw_info_t;

  // Out of reset only after the first clock, so that no ready is high in reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Output register, whose primitive keeps its draw entry
  logic                  prim_valid_q;
  logic [1:0]            out_kind_q;
  logic [2:0][SlotW-1:0] out_slot_q;
  logic [2:0]            out_used_q;   // vertex positions taken from the store
  logic                  out_cont_q;
  logic                  out_eop_q;
  logic [TagW-1:0]       out_tag_q;

  // DRAW TABLE
  // A draw holds its entry from intake until its last vertex is assembled and
  // its last primitive has left the output. Draws offered during an abort are
  // taken and dropped.
  draw_info_t       draws_q [Draws];
  logic [Draws-1:0] draw_open_q;
  logic [TagW-1:0]  wr_tag_q;
  logic [TagW-1:0]  rd_tag_q;
  logic [Draws-1:0] draw_free;
  logic             fetch_draw_ready;
  logic             draw_start;
  logic             info_valid;
  logic             info_pop;
  draw_info_t       info_in;
  logic [2:0]       topology;      // of the draw being assembled
  logic             draw_eop;

  always_comb begin
    for (int unsigned d = 0; d < Draws; d++) begin
      draw_free[d] = !draw_open_q[d] && !(prim_valid_q && (out_tag_q == TagW'(d)));
    end
  end

  assign draw_ready_o = live_q && (abort_i || (fetch_draw_ready && draw_free[wr_tag_q]));
  assign draw_start   = draw_valid_i && live_q && !abort_i && fetch_draw_ready &&
                        draw_free[wr_tag_q];
  assign info_valid   = draw_open_q[rd_tag_q];
  assign topology     = draws_q[rd_tag_q].topology;
  assign draw_eop     = draws_q[rd_tag_q].eop;

  assign info_in.topology = draw_i.topology;
  assign info_in.draw_idx = draw_i.draw_idx;
  assign info_in.state    = draw_i.state;
  assign info_in.eop      = draw_i.eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_open_q <= '0;
      wr_tag_q    <= '0;
      rd_tag_q    <= '0;
    end else if (abort_i) begin
      draw_open_q <= '0;
      rd_tag_q    <= wr_tag_q;
    end else begin
      if (draw_start) begin
        draw_open_q[wr_tag_q] <= 1'b1;
        wr_tag_q              <= wr_tag_q + 1'b1;
      end
      if (info_pop) begin
        draw_open_q[rd_tag_q] <= 1'b0;
        rd_tag_q              <= rd_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (draw_start) begin
      draws_q[wr_tag_q] <= info_in;
    end
  end

  // INDEX FETCH
  logic             ix_valid;
  logic             ix_ready;
  logic [31:0]      ix_index;
  logic             ix_restart;
  logic             ix_empty;
  logic             ix_first;
  logic             ix_last;
  logic [31:0]      ix_count;
  logic [AddrW-1:0] ix_vertex_base;
  logic [11:0]      ix_stride;
  logic [3:0]       ix_attr_count;
  logic             ix_indexed;
  logic             ix_idle;

  mdr_index_fetch #(
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t)
  ) u_index_fetch (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .draw_valid_i     (draw_start),
    .draw_ready_o     (fetch_draw_ready),
    .draw_i           (draw_i),
    .rd_req_o         (idx_rd_req_o),
    .rd_rsp_i         (idx_rd_rsp_i),
    .out_valid_o      (ix_valid),
    .out_ready_i      (ix_ready),
    .out_index_o      (ix_index),
    .out_restart_o    (ix_restart),
    .out_empty_o      (ix_empty),
    .out_first_o      (ix_first),
    .out_last_o       (ix_last),
    .out_count_o      (ix_count),
    .out_vertex_base_o(ix_vertex_base),
    .out_stride_o     (ix_stride),
    .out_attr_count_o (ix_attr_count),
    .out_indexed_o    (ix_indexed),
    .idle_o           (ix_idle)
  );

  // VERTEX FETCH
  logic             vx_valid;
  logic             vx_ready;
  logic [SlotW-1:0] vx_slot;
  logic             vx_restart;
  logic             vx_empty;
  logic             vx_last;
  logic             vx_idle;
  logic             store_write;
  logic [SlotW-1:0] store_slot;
  mdr_vertex_t      store_vertex;
  logic [Slots-1:0] held_slots;

  mdr_vertex_fetch #(
    .Cfg     (Cfg),
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t),
    .Slots   (Slots)
  ) u_vertex_fetch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .in_valid_i      (ix_valid),
    .in_ready_o      (ix_ready),
    .in_index_i      (ix_index),
    .in_restart_i    (ix_restart),
    .in_empty_i      (ix_empty),
    .in_first_i      (ix_first),
    .in_last_i       (ix_last),
    .in_count_i      (ix_count),
    .in_vertex_base_i(ix_vertex_base),
    .in_stride_i     (ix_stride),
    .in_attr_count_i (ix_attr_count),
    .in_indexed_i    (ix_indexed),
    .rd_req_o        (vtx_rd_req_o),
    .rd_rsp_i        (vtx_rd_rsp_i),
    .out_valid_o     (vx_valid),
    .out_ready_i     (vx_ready),
    .out_slot_o      (vx_slot),
    .out_restart_o   (vx_restart),
    .out_empty_o     (vx_empty),
    .out_last_o      (vx_last),
    .store_write_o   (store_write),
    .store_slot_o    (store_slot),
    .store_vertex_o  (store_vertex),
    .held_slots_i    (held_slots),
    .idle_o          (vx_idle)
  );

  // VERTEX STORE
  // Every vertex is written once, and the cache, the strip and fan history and
  // the output name it by slot.
  mdr_vertex_t store_q [Slots];

  always_ff @(posedge clk_i) begin
    if (store_write) begin
      store_q[store_slot] <= store_vertex;
    end
  end

  // ASSEMBLY
  // held_q counts the vertices of the current list, strip or fan up to two.
  // A vertex that completes a primitive is taken into an empty output or in
  // the cycle the output is taken, so setup sees the next primitive without a
  // gap. The output ready then moves only the slot numbers and the history,
  // never the store.
  logic                  take;
  logic [1:0]            held_q;
  logic [1:0]            phase_q;        // position inside a list entry
  logic                  odd_q;          // odd strip triangle
  logic [SlotW-1:0]      older_slot_q;   // two back, or the fan centre
  logic [SlotW-1:0]      prev_slot_q;
  logic                  emit;
  logic [1:0]            new_kind;
  logic [2:0][SlotW-1:0] new_slot;
  logic [2:0]            new_used;
  logic                  new_cont;
  logic                  new_eop;
  logic                  run_cont_q;     // a triangle of this strip, fan or list has left

  assign vx_ready = info_valid && !abort_i && (!prim_valid_q || prim_ready_i || !emit);
  assign take     = vx_valid && vx_ready;
  assign info_pop = take && vx_last;

  always_comb begin
    emit     = 1'b0;
    new_kind = PrimTri;
    new_slot = {vx_slot, prev_slot_q, older_slot_q};
    new_used = 3'b000;
    new_cont = 1'b0;
    new_eop  = 1'b0;
    if (vx_empty) begin
      emit    = draw_eop;
      new_eop = 1'b1;
    end else if (!vx_restart) begin
      unique case (topology)
        TopoPointList: begin
          emit        = 1'b1;
          new_kind    = PrimPoint;
          new_slot[0] = vx_slot;
          new_used    = 3'b001;
        end
        TopoLineList: begin
          emit        = (phase_q == 2'd1);
          new_kind    = PrimLine;
          new_slot[0] = prev_slot_q;
          new_slot[1] = vx_slot;
          new_used    = 3'b011;
        end
        TopoLineStrip: begin
          emit        = (held_q != 2'd0);
          new_kind    = PrimLine;
          new_slot[0] = prev_slot_q;
          new_slot[1] = vx_slot;
          new_used    = 3'b011;
          new_cont    = (held_q == 2'd2);
        end
        TopoTriList: begin
          emit     = (phase_q == 2'd2);
          new_used = 3'b111;
          new_cont = run_cont_q;
        end
        TopoTriStrip: begin
          emit        = (held_q == 2'd2);
          new_slot[0] = odd_q ? prev_slot_q : older_slot_q;
          new_slot[1] = odd_q ? older_slot_q : prev_slot_q;
          new_used    = 3'b111;
          new_cont    = run_cont_q;
        end
        TopoTriFan: begin
          emit     = (held_q == 2'd2);
          new_used = 3'b111;
          new_cont = run_cont_q;
        end
        default: begin
          emit = 1'b0;
        end
      endcase
    end
  end

  // Topology state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      phase_q <= '0;
      odd_q   <= 1'b0;
    end else if (abort_i) begin
      held_q  <= '0;
      phase_q <= '0;
      odd_q   <= 1'b0;
    end else if (take) begin
      if (vx_last || vx_restart || vx_empty) begin
        held_q  <= '0;
        phase_q <= '0;
        odd_q   <= 1'b0;
      end else begin
        if (held_q != 2'd2) begin
          held_q <= held_q + 1'b1;
        end
        if (held_q == 2'd2 && topology == TopoTriStrip) begin
          odd_q <= !odd_q;
        end
        unique case (topology)
          TopoLineList: phase_q <= (phase_q == 2'd1) ? 2'd0 : phase_q + 1'b1;
          TopoTriList:  phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 1'b1;
          default:      phase_q <= '0;
        endcase
      end
    end
  end

  // Outline stipple run. The flag clears at the last vertex of each draw and
  // at each restart index, never on a change of draw slot, because two draws
  // can share one slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cont_q <= 1'b0;
    end else if (abort_i) begin
      run_cont_q <= 1'b0;
    end else if (take) begin
      if (vx_last || vx_restart || vx_empty) begin
        run_cont_q <= 1'b0;
      end else if (emit) begin
        run_cont_q <= 1'b1;
      end
    end
  end

  // Vertex history by slot. The fan keeps its centre in older_slot_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_slot_q  <= '0;
      older_slot_q <= '0;
    end else if (take && !vx_restart && !vx_empty) begin
      prev_slot_q <= vx_slot;
      if (!(topology == TopoTriFan && held_q != 2'd0)) begin
        older_slot_q <= prev_slot_q;
      end
      if (topology == TopoTriFan && held_q == 2'd0) begin
        older_slot_q <= vx_slot;
      end
    end
  end

  // Slots that the history and the output still read
  always_comb begin
    held_slots = '0;
    if (held_q != 2'd0) begin
      held_slots[prev_slot_q]  = 1'b1;
      held_slots[older_slot_q] = 1'b1;
    end
    if (prim_valid_q) begin
      for (int unsigned k = 0; k < 3; k++) begin
        if (out_used_q[k]) begin
          held_slots[out_slot_q[k]] = 1'b1;
        end
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prim_valid_q <= 1'b0;
      out_kind_q   <= '0;
      out_slot_q   <= '0;
      out_used_q   <= '0;
      out_cont_q   <= 1'b0;
      out_eop_q    <= 1'b0;
      out_tag_q    <= '0;
    end else begin
      if (take && emit) begin
        prim_valid_q <= 1'b1;
      end else if (prim_ready_i) begin
        prim_valid_q <= 1'b0;
      end
      if (take && emit) begin
        out_kind_q <= new_kind;
        out_slot_q <= new_slot;
        out_used_q <= new_used;
        out_cont_q <= new_cont;
        out_eop_q  <= new_eop;
        out_tag_q  <= rd_tag_q;
      end
    end
  end

  // The primitive is read from the store and the draw table, not copied.
  // Each vertex is an AND-OR select over the slots, so no slot number past
  // the store reads an undefined entry.
  always_comb begin
    prim_o            = '0;
    prim_o.kind       = out_kind_q;
    prim_o.strip_cont = out_cont_q;
    prim_o.draw_idx   = draws_q[out_tag_q].draw_idx;
    prim_o.state      = draws_q[out_tag_q].state;
    prim_o.eop        = out_eop_q;
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (out_used_q[k] && (out_slot_q[k] == SlotW'(s))) begin
          prim_o.v[k] = store_q[s];
        end
      end
    end
  end

  assign prim_valid_o = prim_valid_q;

  assign idle_o = ix_idle && vx_idle && !(|draw_open_q) && !prim_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_prim_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_o && !prim_ready_i |=> prim_valid_o && $stable(prim_o));
  a_draw_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    draw_valid_i |-> !$isunknown(draw_i.eop));
  a_vertex_has_draw : assert property (@(posedge clk_i) disable iff (!rst_ni)
    vx_valid |-> info_valid);
  a_prim_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_o |-> prim_o.kind != 2'd3);
  a_emit_into_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && emit |-> !prim_valid_q || prim_ready_i);
  a_output_draw_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_q |-> !draw_free[out_tag_q]);
  a_store_not_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_write |-> !held_slots[store_slot]);
  a_used_slots : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_q |-> ((SlotW + 1)'(out_slot_q[0]) < (SlotW + 1)'(Slots) || !out_used_q[0]) &&
                     ((SlotW + 1)'(out_slot_q[1]) < (SlotW + 1)'(Slots) || !out_used_q[1]) &&
                     ((SlotW + 1)'(out_slot_q[2]) < (SlotW + 1)'(Slots) || !out_used_q[2]));
`endif

endmodule
