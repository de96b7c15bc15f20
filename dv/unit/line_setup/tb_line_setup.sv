// Line setup with its structured ports flattened for the testbench.
module tb_line_setup
  import mdr_pkg::*;
#(
  localparam int unsigned PrimW = $bits(mdr_prim_t),
  localparam int unsigned RecW  = $bits(mdr_setup_rec_t)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              abort_i,
  input  logic [CoordW-1:0] target_w_i,
  input  logic [CoordW-1:0] target_h_i,
  input  logic              prim_valid_i,
  output logic              prim_ready_o,
  input  logic [PrimW-1:0]  prim_i,
  output logic              rec_valid_o,
  input  logic              rec_ready_i,
  output logic [RecW-1:0]   rec_o,
  output logic              reject_o,
  output logic              cull_o,
  output logic              idle_o
);

  mdr_pass_t      pass;
  mdr_setup_rec_t rec;

  always_comb begin
    pass          = '0;
    pass.target_w = target_w_i;
    pass.target_h = target_h_i;
  end

  assign rec_o = rec;

  mdr_line_setup #(
    .Cfg(MdrDefaultCfg)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .pass_i      (pass),
    .prim_valid_i(prim_valid_i),
    .prim_ready_o(prim_ready_o),
    .prim_i      (mdr_prim_t'(prim_i)),
    .rec_valid_o (rec_valid_o),
    .rec_ready_i (rec_ready_i),
    .rec_o       (rec),
    .reject_o    (reject_o),
    .cull_o      (cull_o),
    .idle_o      (idle_o)
  );

endmodule
