// Blend stand-in for the color write proof: the source color passes unchanged, registered.
module mdr_color_blend
  import mdr_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  valid_i,
  input  mdr_draw_state_t       draw_i,
  input  mdr_quad_addr_t        addr_i,
  input  logic [3:0][31:0]      src_i,
  input  logic [QuadBits-1:0]   dst_i,
  input  logic [15:0]           cov_i,
  output logic                  valid_o,
  output mdr_quad_addr_t        addr_o,
  output logic [QuadBits-1:0]   data_o,
  output logic [QuadBits/8-1:0] be_o
);

  logic                  unused;
  logic [QuadBits/8-1:0] be;

  assign unused = ^dst_i;

  for (genvar k = 0; k < SamplesPerQuad; k++) begin : g_sample
    assign be[4*k +: 4] = cov_i[k] ? draw_i.color_mask : 4'h0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_o <= addr_i;
    data_o <= {{4{src_i[3]}}, {4{src_i[2]}}, {4{src_i[1]}}, {4{src_i[0]}}};
    be_o   <= be;
  end

endmodule
