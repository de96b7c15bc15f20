// Color back end: shading dispatch, in-order sequencer, late depth and color plane writes.
module mdr_color
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
) (
  input  logic           clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic           rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic           abort_i,
  input  mdr_pass_t      pass_i,

  input  logic           tok_valid_i,
  output logic           tok_ready_o,
  input  mdr_frag_tok_t  tok_i,

  output logic           sh_out_valid_o,
  input  logic           sh_out_ready_i,
  output mdr_sh_out_t    sh_out_o,
  input  logic           sh_ret_valid_i,
  output logic           sh_ret_ready_o,
  input  mdr_sh_ret_t    sh_ret_i,

  output logic           late_valid_o,
  input  logic           late_ready_i,
  output mdr_frag_tok_t  late_o,
  input  logic           late_in_valid_i,
  output logic           late_in_ready_o,
  input  mdr_frag_tok_t  late_in_i,

  output mdr_tb_rd_req_t tb_rd_req_o,
  input  mdr_tb_rd_rsp_t tb_rd_rsp_i,
  output mdr_tb_wr_req_t tb_wr_req_o,
  input  mdr_tb_wr_rsp_t tb_wr_rsp_i,

  output logic           tile_end_valid_o,
  input  logic           tile_end_ready_i,
  output mdr_tile_info_t tile_end_o,

  output logic           idle_o
);

  // DISPATCH
  logic          tag_valid;
  logic          tag_ready;
  logic          tag;
  logic          pend_valid;
  logic          pend_ready;
  mdr_frag_tok_t pend;
  logic          byp_valid;
  logic          byp_ready;
  mdr_frag_tok_t byp;
  logic          dispatch_idle;

  // Bypass quads and tokens wait for the shaded quads ahead of them, so the
  // bypass FIFO covers the shading return.
  mdr_color_dispatch #(
    .Cfg        (Cfg),
    .BypassDepth(16)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (abort_i),
    .tok_valid_i   (tok_valid_i),
    .tok_ready_o   (tok_ready_o),
    .tok_i         (tok_i),
    .sh_out_valid_o(sh_out_valid_o),
    .sh_out_ready_i(sh_out_ready_i),
    .sh_out_o      (sh_out_o),
    .tag_valid_o   (tag_valid),
    .tag_ready_i   (tag_ready),
    .tag_o         (tag),
    .pend_valid_o  (pend_valid),
    .pend_ready_i  (pend_ready),
    .pend_o        (pend),
    .byp_valid_o   (byp_valid),
    .byp_ready_i   (byp_ready),
    .byp_o         (byp),
    .idle_o        (dispatch_idle)
  );

  // SEQUENCER
  logic          wr_valid;
  logic          wr_ready;
  mdr_frag_tok_t wr_tok;
  logic          seq_idle;

  mdr_color_seq u_seq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (abort_i),
    .tag_valid_i    (tag_valid),
    .tag_ready_o    (tag_ready),
    .tag_i          (tag),
    .pend_valid_i   (pend_valid),
    .pend_ready_o   (pend_ready),
    .pend_i         (pend),
    .byp_valid_i    (byp_valid),
    .byp_ready_o    (byp_ready),
    .byp_i          (byp),
    .sh_ret_valid_i (sh_ret_valid_i),
    .sh_ret_ready_o (sh_ret_ready_o),
    .sh_ret_i       (sh_ret_i),
    .late_valid_o   (late_valid_o),
    .late_ready_i   (late_ready_i),
    .late_o         (late_o),
    .late_in_valid_i(late_in_valid_i),
    .late_in_ready_o(late_in_ready_o),
    .late_in_i      (late_in_i),
    .out_valid_o    (wr_valid),
    .out_ready_i    (wr_ready),
    .out_o          (wr_tok),
    .idle_o         (seq_idle)
  );

  // COLOR WRITE
  logic write_idle;

  mdr_color_write u_write (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_valid_i      (wr_valid),
    .in_ready_o      (wr_ready),
    .in_i            (wr_tok),
    .tb_rd_req_o     (tb_rd_req_o),
    .tb_rd_rsp_i     (tb_rd_rsp_i),
    .tb_wr_req_o     (tb_wr_req_o),
    .tb_wr_rsp_i     (tb_wr_rsp_i),
    .tile_end_valid_o(tile_end_valid_o),
    .tile_end_ready_i(tile_end_ready_i),
    .tile_end_o      (tile_end_o),
    .idle_o          (write_idle)
  );

  assign idle_o = dispatch_idle && seq_idle && write_idle;

  // The tile buffer applies the clear color, so the pass layout is not read here
  logic unused_pass;
  assign unused_pass = ^pass_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !sh_out_valid_o && !sh_ret_ready_o && !late_valid_o && !late_in_ready_o &&
    !tile_end_valid_o);
`endif

endmodule
