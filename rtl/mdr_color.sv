// Color back end: shading dispatch, in-order sequencer, late depth requests and color plane writes.
module mdr_color
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
) (
  input  logic                      clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                      abort_i,
  // verilator lint_off UNUSEDSIGNAL
  // The tile buffer applies the clear color, so the pass layout is not read here
  input  mdr_pass_t                 pass_i,
  // verilator lint_on UNUSEDSIGNAL

  input  logic                      tok_valid_i,
  output logic                      tok_ready_o,
  input  mdr_dtok_t                 tok_i,
  input  logic                      attr_valid_i,
  output logic                      attr_ready_o,
  input  mdr_attr_quad_t            attr_i,

  output logic                      sh_out_valid_o,
  input  logic                      sh_out_ready_i,
  output mdr_sh_out_t               sh_out_o,
  input  logic                      sh_ret_valid_i,
  output logic                      sh_ret_ready_o,
  input  mdr_sh_ret_t               sh_ret_i,

  output logic                      late_valid_o,
  input  logic                      late_ready_i,
  output logic [SamplesPerQuad-1:0] late_kill_o,
  input  logic                      late_in_valid_i,
  output logic                      late_in_ready_o,
  input  logic [SamplesPerQuad-1:0] late_in_cov_i,

  output mdr_tb_rd_req_t            tb_rd_req_o,
  input  mdr_tb_rd_rsp_t            tb_rd_rsp_i,
  output mdr_tb_wr_req_t            tb_wr_req_o,
  input  mdr_tb_wr_rsp_t            tb_wr_rsp_i,

  output logic                      tile_end_valid_o,
  input  logic                      tile_end_ready_i,
  output mdr_tile_info_t            tile_end_o,

  output logic                      backlog_o,   // the rasterizer holds its next tile begin
  output logic                      idle_o
);

  // DISPATCH
  logic             queue_valid;
  logic             queue_ready;
  mdr_color_entry_t queue;
  logic             dispatch_idle;

  mdr_color_dispatch #(
    .Cfg(Cfg)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (abort_i),
    .tok_valid_i   (tok_valid_i),
    .tok_ready_o   (tok_ready_o),
    .tok_i         (tok_i),
    .attr_valid_i  (attr_valid_i),
    .attr_ready_o  (attr_ready_o),
    .attr_i        (attr_i),
    .sh_out_valid_o(sh_out_valid_o),
    .sh_out_ready_i(sh_out_ready_i),
    .sh_out_o      (sh_out_o),
    .queue_valid_o (queue_valid),
    .queue_ready_i (queue_ready),
    .queue_o       (queue),
    .backlog_o     (backlog_o),
    .idle_o        (dispatch_idle)
  );

  // SEQUENCER
  logic            item_valid;
  logic            item_ready;
  mdr_color_item_t item;
  logic            seq_idle;

  mdr_color_seq u_seq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (abort_i),
    .queue_valid_i  (queue_valid),
    .queue_ready_o  (queue_ready),
    .queue_i        (queue),
    .sh_ret_valid_i (sh_ret_valid_i),
    .sh_ret_ready_o (sh_ret_ready_o),
    .sh_ret_i       (sh_ret_i),
    .late_valid_o   (late_valid_o),
    .late_ready_i   (late_ready_i),
    .late_kill_o    (late_kill_o),
    .late_in_valid_i(late_in_valid_i),
    .late_in_ready_o(late_in_ready_o),
    .late_in_cov_i  (late_in_cov_i),
    .out_valid_o    (item_valid),
    .out_ready_i    (item_ready),
    .out_o          (item),
    .idle_o         (seq_idle)
  );

  // COLOR WRITE
  logic write_idle;

  mdr_color_write u_write (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .in_valid_i      (item_valid),
    .in_ready_o      (item_ready),
    .in_i            (item),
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

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !attr_ready_o && !sh_out_valid_o && !sh_ret_ready_o && !late_valid_o &&
    !late_in_ready_o && !tile_end_valid_o);
  a_idle_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !sh_ret_ready_o && !late_valid_o && !tb_wr_req_o.valid && !tile_end_valid_o);
  a_sh_ret_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_ret_valid_i |-> !$isunknown(sh_ret_i));
`endif

endmodule
