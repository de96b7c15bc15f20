// Perspective attribute evaluator testbench top with flat ports.
module tb_interp_persp
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          stall_i,
  input  logic          prim_load_i,
  input  logic [863:0]  planes_i,
  input  logic [3:0]    nplanes_i,
  input  logic [127:0]  geom_i,
  input  logic [1:0]    kind_i,
  input  logic          in_valid_i,
  input  logic [167:0]  pos_i,
  output logic          out_valid_o,
  output logic [1023:0] attr_o,

  // Binary32 helpers, combinational
  input  logic [31:0]   fp_a_i,
  input  logic [31:0]   fp_b_i,
  input  logic [63:0]   fp_int_i,
  input  logic [7:0]    fp_frac_i,
  output logic [31:0]   fp_mul_o,
  output logic [31:0]   fp_add_o,
  output logic [31:0]   fp_sub_o,
  output logic [31:0]   fp_from_int_o,
  output logic [31:0]   fp_mul_int_o
);

  assign fp_mul_o      = fp_mul(fp_a_i, fp_b_i);
  assign fp_add_o      = fp_add(fp_a_i, fp_b_i);
  assign fp_sub_o      = fp_sub(fp_a_i, fp_b_i);
  assign fp_from_int_o = fp_from_int(fp_int_i, int'(fp_frac_i));
  assign fp_mul_int_o  = fp_mul_int(fp_a_i, fp_b_i[23:0]);

  logic [3:0][7:0][31:0] attr;

  assign attr_o = attr;

  mdr_interp_persp u_interp_persp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .stall_i    (stall_i),
    .prim_load_i(prim_load_i),
    .planes_i   (planes_i),
    .nplanes_i  (nplanes_i),
    .geom_i     (geom_i),
    .kind_i     (kind_i),
    .in_valid_i (in_valid_i),
    .pos_i      (pos_i),
    .out_valid_o(out_valid_o),
    .attr_o     (attr)
  );

endmodule
