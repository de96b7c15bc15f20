// In-order split of primitives between triangle and line setup, and merge of their records.
module mdr_setup_route
  import mdr_pkg::*;
#(
  // Kept for a uniform instantiation at the top, nothing here depends on it
  /* verilator lint_off UNUSEDPARAM */
  parameter mdr_cfg_t    Cfg        = MdrDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter int unsigned OrderDepth = 16
) (
  input  logic           clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Primitives from assembly
  input  logic           prim_valid_i,
  output logic           prim_ready_o,
  input  mdr_prim_t      prim_i,

  // Toward the setup units
  output logic           tri_valid_o,
  input  logic           tri_ready_i,
  output mdr_prim_t      tri_o,
  output logic           line_valid_o,
  input  logic           line_ready_i,
  output mdr_prim_t      line_o,

  // Tokens back from the setup units
  input  logic           tri_rec_valid_i,
  output logic           tri_rec_ready_o,
  input  mdr_setup_rec_t tri_rec_i,
  input  logic           line_rec_valid_i,
  output logic           line_rec_ready_o,
  input  mdr_setup_rec_t line_rec_i,

  // Merged records toward the binner
  output logic           rec_valid_o,
  input  logic           rec_ready_i,
  output mdr_setup_rec_t rec_o,

  output logic           idle_o
);

  localparam int unsigned CountW = $clog2(OrderDepth + 1);

  // Out of reset only after the first clock, so that no valid or ready is high in reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // SPLIT
  logic              to_line;
  logic              order_in_ready;
  logic              dest_ready;
  logic              take_prim;
  logic              order_out_valid;
  logic              order_out_line;
  logic              order_pop;
  logic [CountW-1:0] order_count;

  assign to_line = !prim_i.eop &&
                   ((prim_i.kind != PrimTri) || (prim_i.state.fill == FillOutline));

  assign dest_ready   = to_line ? line_ready_i : tri_ready_i;
  assign prim_ready_o = live_q && order_in_ready && dest_ready;
  assign take_prim    = prim_valid_i && prim_ready_o;

  assign tri_valid_o  = live_q && prim_valid_i && order_in_ready && !to_line;
  assign line_valid_o = live_q && prim_valid_i && order_in_ready && to_line;
  assign tri_o        = prim_i;
  assign line_o       = prim_i;

  // ORDER FIFO
  mdr_fifo #(
    .data_t(logic),
    .Depth (OrderDepth)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (take_prim),
    .in_ready_o (order_in_ready),
    .in_data_i  (to_line),
    .out_valid_o(order_out_valid),
    .out_ready_i(order_pop),
    .out_data_o (order_out_line),
    .count_o    (order_count)
  );

  // MERGE
  logic           head_valid;
  mdr_setup_rec_t head;
  logic           forward;
  logic           head_take;
  logic           head_free;

  assign head_valid = live_q && order_out_valid &&
                      (order_out_line ? line_rec_valid_i : tri_rec_valid_i);
  assign head       = order_out_line ? line_rec_i : tri_rec_i;

  // Empty tokens of a primitive that ended in nothing are consumed here
  assign forward   = head.present || head.eop;
  assign head_take = head_valid && (!forward || rec_ready_i);
  assign order_pop = head_take && head.prim_last;

  assign rec_valid_o      = head_valid && forward;
  assign rec_o            = head;
  assign head_free        = live_q && order_out_valid && (!forward || rec_ready_i);
  assign tri_rec_ready_o  = head_free && !order_out_line;
  assign line_rec_ready_o = head_free && order_out_line;

  assign idle_o = (order_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_prim_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_i && !prim_ready_o |=> prim_valid_i && $stable(prim_i));
  a_rec_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o));
  a_one_dest : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tri_valid_o && line_valid_o));
  a_no_stray_tri : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tri_rec_valid_i |-> order_out_valid);
  a_no_stray_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_rec_valid_i |-> order_out_valid);
  a_no_stray_tri_eop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_rec_valid_i && order_out_line |-> !line_rec_i.eop);
`endif

endmodule
