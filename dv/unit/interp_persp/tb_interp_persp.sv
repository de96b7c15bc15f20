// Interpolator for the perspective attribute tests, and the binary32 helpers it uses, with flat ports.
module tb_interp_persp
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                tok_valid_i,
  output logic                                tok_ready_o,
  input  logic [$bits(mdr_rtok_t)-1:0]        tok_i,
  input  logic                                plane_valid_i,
  output logic                                plane_ready_o,
  input  logic [$bits(mdr_plane_beat_t)-1:0]  plane_i,
  output logic                                out_valid_o,
  input  logic                                out_ready_i,
  output logic [$bits(mdr_ftok_t)-1:0]        out_o,
  output logic                                attr_valid_o,
  input  logic                                attr_ready_i,
  output logic [$bits(mdr_attr_quad_t)-1:0]   attr_o,
  output logic                                idle_o,

  // Binary32 helpers, combinational
  input  logic [31:0]                         fp_a_i,
  input  logic [31:0]                         fp_b_i,
  input  logic [63:0]                         fp_int_i,
  input  logic [7:0]                          fp_frac_i,
  output logic [31:0]                         fp_mul_o,
  output logic [31:0]                         fp_add_o,
  output logic [31:0]                         fp_sub_o,
  output logic [31:0]                         fp_from_int_o,
  output logic [31:0]                         fp_mul_int_o
);

  assign fp_mul_o      = fp_mul(fp_a_i, fp_b_i);
  assign fp_add_o      = fp_add(fp_a_i, fp_b_i);
  assign fp_sub_o      = fp_sub(fp_a_i, fp_b_i);
  assign fp_from_int_o = fp_from_int(fp_int_i, int'(fp_frac_i));
  assign fp_mul_int_o  = fp_mul_int(fp_a_i, fp_b_i[23:0]);

  mdr_ftok_t      out;
  mdr_attr_quad_t attr;

  assign out_o  = out;
  assign attr_o = attr;

  mdr_interp u_interp (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tok_valid_i  (tok_valid_i),
    .tok_ready_o  (tok_ready_o),
    .tok_i        (tok_i),
    .plane_valid_i(plane_valid_i),
    .plane_ready_o(plane_ready_o),
    .plane_i      (plane_i),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .out_o        (out),
    .attr_valid_o (attr_valid_o),
    .attr_ready_i (attr_ready_i),
    .attr_o       (attr),
    .idle_o       (idle_o)
  );

endmodule
