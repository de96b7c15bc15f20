// Hierarchical-depth stage with flat ports for the testbench.
module tb_raster_hiz
  import mdr_pkg::*;
#(
  parameter int unsigned PlaneW = 64
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic                                    abort_i,
  input  logic                                    enable_i,
  input  logic [ZW-1:0]                           clear_depth_i,
  input  logic                                    in_valid_i,
  input  logic                                    in_block_i,
  input  logic [2:0]                              in_kind_i,
  input  logic [1:0]                              in_bx_i,
  input  logic [1:0]                              in_by_i,
  input  logic [15:0]                             in_quads_i,
  input  logic [16*SamplesPerQuad-1:0]            in_cov_i,
  input  logic [$bits(mdr_draw_state_t)-1:0]      in_draw_i,
  input  logic                                    in_smooth_i,
  input  logic [PlaneW-1:0]                       in_zbase_i,
  input  logic [ZGradW-1:0]                       in_gx_i,
  input  logic [ZGradW-1:0]                       in_gy_i,
  output logic                                    out_valid_o,
  output logic                                    out_block_o,
  output logic [2:0]                              out_kind_o,
  output logic [1:0]                              out_bx_o,
  output logic [1:0]                              out_by_o,
  output logic [15:0]                             out_quads_o,
  output logic [16*SamplesPerQuad-1:0]            out_cov_o,
  output logic                                    out_drop_o,
  output logic                                    idle_o
);

  localparam int unsigned Quads = 16;

  logic [Quads-1:0][SamplesPerQuad-1:0] in_cov;
  logic [Quads-1:0][SamplesPerQuad-1:0] out_cov;
  mdr_draw_state_t                      in_draw;
  logic signed [PlaneW-1:0]             in_zbase;
  logic signed [ZGradW-1:0]             in_gx;
  logic signed [ZGradW-1:0]             in_gy;

  assign in_cov    = in_cov_i;
  assign in_draw   = mdr_draw_state_t'(in_draw_i);
  assign in_zbase  = $signed(in_zbase_i);
  assign in_gx     = $signed(in_gx_i);
  assign in_gy     = $signed(in_gy_i);
  assign out_cov_o = out_cov;

  mdr_raster_hiz #(
    .PlaneW(PlaneW)
  ) u_hiz (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .enable_i     (enable_i),
    .clear_depth_i(clear_depth_i),
    .in_valid_i   (in_valid_i),
    .in_block_i   (in_block_i),
    .in_kind_i    (in_kind_i),
    .in_bx_i      (in_bx_i),
    .in_by_i      (in_by_i),
    .in_quads_i   (in_quads_i),
    .in_cov_i     (in_cov),
    .in_draw_i    (in_draw),
    .in_smooth_i  (in_smooth_i),
    .in_zbase_i   (in_zbase),
    .in_gx_i      (in_gx),
    .in_gy_i      (in_gy),
    .out_valid_o  (out_valid_o),
    .out_block_o  (out_block_o),
    .out_kind_o   (out_kind_o),
    .out_bx_o     (out_bx_o),
    .out_by_o     (out_by_o),
    .out_quads_o  (out_quads_o),
    .out_cov_o    (out_cov),
    .out_drop_o   (out_drop_o),
    .idle_o       (idle_o)
  );

endmodule
