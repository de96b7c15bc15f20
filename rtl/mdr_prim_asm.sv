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

  // DRAW INTAKE
  // Draws offered during an abort are taken and dropped.
  logic       fetch_draw_ready;
  logic       info_in_ready;
  logic       info_valid;
  logic       info_pop;
  draw_info_t info_in;
  draw_info_t info;
  logic       draw_start;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is tracked by the ready and valid outputs
  logic [1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign draw_ready_o = live_q && (abort_i || (fetch_draw_ready && info_in_ready));
  assign draw_start   = draw_valid_i && live_q && !abort_i && fetch_draw_ready && info_in_ready;

  assign info_in.topology = draw_i.topology;
  assign info_in.draw_idx = draw_i.draw_idx;
  assign info_in.state    = draw_i.state;
  assign info_in.eop      = draw_i.eop;

  mdr_fifo #(
    .data_t(draw_info_t),
    .Depth (2)
  ) u_info (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (draw_start),
    .in_ready_o (info_in_ready),
    .in_data_i  (info_in),
    .out_valid_o(info_valid),
    .out_ready_i(info_pop),
    .out_data_o (info),
    .count_o    (info_count)
  );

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
  logic        vx_valid;
  logic        vx_ready;
  mdr_vertex_t vx_vertex;
  logic        vx_restart;
  logic        vx_empty;
  logic        vx_last;
  logic        vx_idle;

  mdr_vertex_fetch #(
    .Cfg     (Cfg),
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t)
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
    .out_vertex_o    (vx_vertex),
    .out_restart_o   (vx_restart),
    .out_empty_o     (vx_empty),
    .out_last_o      (vx_last),
    .idle_o          (vx_idle)
  );

  // ASSEMBLY
  // held_q counts the vertices of the current list, strip or fan up to two.
  logic        prim_valid_q;
  mdr_prim_t   prim_q;
  logic        slot_free;
  logic        take;
  logic [1:0]  held_q;
  logic [1:0]  phase_q;    // position inside a list entry
  logic        odd_q;      // odd strip triangle
  mdr_vertex_t older_q;    // two back, or the fan centre
  mdr_vertex_t prev_q;
  logic        emit;
  mdr_prim_t   prim_new;

  assign slot_free = !prim_valid_q || prim_ready_i;
  assign vx_ready  = slot_free && info_valid && !abort_i;
  assign take      = vx_valid && vx_ready;
  assign info_pop  = take && vx_last;

  always_comb begin
    emit                = 1'b0;
    prim_new            = '0;
    prim_new.draw_idx   = info.draw_idx;
    prim_new.state      = info.state;
    if (vx_empty) begin
      emit         = info.eop;
      prim_new.eop = 1'b1;
      prim_new.kind = PrimTri;
    end else if (!vx_restart) begin
      unique case (info.topology)
        TopoPointList: begin
          emit           = 1'b1;
          prim_new.kind  = PrimPoint;
          prim_new.v[0]  = vx_vertex;
        end
        TopoLineList: begin
          emit           = (phase_q == 2'd1);
          prim_new.kind  = PrimLine;
          prim_new.v[0]  = prev_q;
          prim_new.v[1]  = vx_vertex;
        end
        TopoLineStrip: begin
          emit                = (held_q != 2'd0);
          prim_new.kind       = PrimLine;
          prim_new.v[0]       = prev_q;
          prim_new.v[1]       = vx_vertex;
          prim_new.strip_cont = (held_q == 2'd2);
        end
        TopoTriList: begin
          emit           = (phase_q == 2'd2);
          prim_new.kind  = PrimTri;
          prim_new.v[0]  = older_q;
          prim_new.v[1]  = prev_q;
          prim_new.v[2]  = vx_vertex;
        end
        TopoTriStrip: begin
          emit           = (held_q == 2'd2);
          prim_new.kind  = PrimTri;
          prim_new.v[0]  = odd_q ? prev_q : older_q;
          prim_new.v[1]  = odd_q ? older_q : prev_q;
          prim_new.v[2]  = vx_vertex;
        end
        TopoTriFan: begin
          emit           = (held_q == 2'd2);
          prim_new.kind  = PrimTri;
          prim_new.v[0]  = older_q;
          prim_new.v[1]  = prev_q;
          prim_new.v[2]  = vx_vertex;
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
        if (held_q == 2'd2 && info.topology == TopoTriStrip) begin
          odd_q <= !odd_q;
        end
        unique case (info.topology)
          TopoLineList: phase_q <= (phase_q == 2'd1) ? 2'd0 : phase_q + 1'b1;
          TopoTriList:  phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 1'b1;
          default:      phase_q <= '0;
        endcase
      end
    end
  end

  // Vertex history. The fan keeps its centre in older_q.
  always_ff @(posedge clk_i) begin
    if (take && !vx_restart && !vx_empty) begin
      prev_q <= vx_vertex;
      if (!(info.topology == TopoTriFan && held_q != 2'd0)) begin
        older_q <= prev_q;
      end
      if (info.topology == TopoTriFan && held_q == 2'd0) begin
        older_q <= vx_vertex;
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prim_valid_q <= 1'b0;
    end else if (slot_free) begin
      prim_valid_q <= take && emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_free && take && emit) begin
      prim_q <= prim_new;
    end
  end

  assign prim_valid_o = prim_valid_q;
  assign prim_o       = prim_q;

  assign idle_o = ix_idle && vx_idle && !info_valid && !prim_valid_q;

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
`endif

endmodule
