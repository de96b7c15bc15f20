// Primitive assembly with its structured ports flattened for the testbench.
module tb_prim_asm
  import mdr_pkg::*;
#(
  localparam int unsigned DrawW = $bits(mdr_draw_cmd_t),
  localparam int unsigned PrimW = $bits(mdr_prim_t)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             abort_i,
  input  logic             draw_valid_i,
  output logic             draw_ready_o,
  input  logic [DrawW-1:0] draw_i,
  output logic             idx_ar_valid_o,
  output logic [31:0]      idx_ar_addr_o,
  output logic [3:0]       idx_ar_len_o,
  input  logic             idx_ar_ready_i,
  input  logic             idx_r_valid_i,
  input  logic [127:0]     idx_r_data_i,
  input  logic             idx_r_last_i,
  output logic             vtx_ar_valid_o,
  output logic [31:0]      vtx_ar_addr_o,
  output logic [3:0]       vtx_ar_len_o,
  input  logic             vtx_ar_ready_i,
  input  logic             vtx_r_valid_i,
  input  logic [127:0]     vtx_r_data_i,
  input  logic             vtx_r_last_i,
  output logic             prim_valid_o,
  input  logic             prim_ready_i,
  output logic [PrimW-1:0] prim_o,
  output logic             idle_o
);

  mdr_rd_req_t idx_req;
  mdr_rd_rsp_t idx_rsp;
  mdr_rd_req_t vtx_req;
  mdr_rd_rsp_t vtx_rsp;
  mdr_prim_t   prim;

  assign idx_ar_valid_o   = idx_req.ar_valid;
  assign idx_ar_addr_o    = idx_req.ar_addr;
  assign idx_ar_len_o     = idx_req.ar_len;
  assign idx_rsp.ar_ready = idx_ar_ready_i;
  assign idx_rsp.r_valid  = idx_r_valid_i;
  assign idx_rsp.r_data   = idx_r_data_i;
  assign idx_rsp.r_last   = idx_r_last_i;
  assign idx_rsp.r_err    = 1'b0;
  assign vtx_ar_valid_o   = vtx_req.ar_valid;
  assign vtx_ar_addr_o    = vtx_req.ar_addr;
  assign vtx_ar_len_o     = vtx_req.ar_len;
  assign vtx_rsp.ar_ready = vtx_ar_ready_i;
  assign vtx_rsp.r_valid  = vtx_r_valid_i;
  assign vtx_rsp.r_data   = vtx_r_data_i;
  assign vtx_rsp.r_last   = vtx_r_last_i;
  assign vtx_rsp.r_err    = 1'b0;
  assign prim_o           = prim;

  mdr_prim_asm #(
    .Cfg     (MdrDefaultCfg),
    .rd_req_t(mdr_rd_req_t),
    .rd_rsp_t(mdr_rd_rsp_t)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .draw_valid_i(draw_valid_i),
    .draw_ready_o(draw_ready_o),
    .draw_i      (mdr_draw_cmd_t'(draw_i)),
    .idx_rd_req_o(idx_req),
    .idx_rd_rsp_i(idx_rsp),
    .vtx_rd_req_o(vtx_req),
    .vtx_rd_rsp_i(vtx_rsp),
    .prim_valid_o(prim_valid_o),
    .prim_ready_i(prim_ready_i),
    .prim_o      (prim),
    .idle_o      (idle_o)
  );

endmodule
