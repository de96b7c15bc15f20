// Reciprocal testbench top.
module tb_recip (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        stall_i,
  input  logic        valid_i,
  input  logic [47:0] a_i,
  output logic        valid_o,
  output logic [31:0] r_o,
  output logic [5:0]  e_o
);

  mdr_recip u_recip (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .stall_i(stall_i),
    .valid_i(valid_i),
    .a_i    (a_i),
    .valid_o(valid_o),
    .r_o    (r_o),
    .e_o    (e_o)
  );

endmodule
