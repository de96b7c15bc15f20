// Blend stand-in for the color proof: the source color passes unchanged.
module mdr_color_blend
  import mdr_pkg::*;
(
  input  mdr_draw_state_t draw_i,
  input  logic [31:0]     src_i,
  input  logic [31:0]     dst_i,
  output logic [31:0]     color_o
);

  logic unused;

  assign unused  = ^{draw_i, dst_i};
  assign color_o = src_i;

endmodule
