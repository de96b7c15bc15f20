// Triangle setup testbench top with flat struct ports.
module tb_tri_setup
  import mdr_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          abort_i,
  input  logic [$bits(mdr_pass_t)-1:0]  pass_i,
  input  logic                          prim_valid_i,
  output logic                          prim_ready_o,
  input  logic [$bits(mdr_prim_t)-1:0]  prim_i,
  output logic                          rec_valid_o,
  input  logic                          rec_ready_i,
  output logic [$bits(mdr_setup_rec_t)-1:0] rec_o,
  output logic                          reject_o,
  output logic                          cull_o,
  output logic                          idle_o
);

  mdr_setup_rec_t rec;

  assign rec_o = rec;

  mdr_tri_setup u_tri_setup (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .pass_i      (mdr_pass_t'(pass_i)),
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
