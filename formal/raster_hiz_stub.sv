// Hierarchical depth stand-in for the rasterizer proof: every item passes in two cycles, no block dropped.
module mdr_raster_hiz
  import mdr_pkg::*;
#(
  parameter int unsigned PlaneW = 64,
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      abort_i,
  input  logic                                      enable_i,
  input  logic [ZW-1:0]                             clear_depth_i,
  input  logic                                      in_valid_i,
  input  logic                                      in_block_i,
  input  logic [2:0]                                in_kind_i,
  input  logic [BlkW-1:0]                           in_bx_i,
  input  logic [BlkW-1:0]                           in_by_i,
  input  logic [BlockQuads-1:0]                     in_quads_i,
  input  logic [BlockQuads-1:0][SamplesPerQuad-1:0] in_cov_i,
  input  mdr_draw_state_t                           in_draw_i,
  input  logic                                      in_smooth_i,
  input  logic signed [PlaneW-1:0]                  in_zbase_i,
  input  logic signed [ZGradW-1:0]                  in_gx_i,
  input  logic signed [ZGradW-1:0]                  in_gy_i,
  output logic                                      out_valid_o,
  output logic                                      out_block_o,
  output logic [2:0]                                out_kind_o,
  output logic [BlkW-1:0]                           out_bx_o,
  output logic [BlkW-1:0]                           out_by_o,
  output logic [BlockQuads-1:0]                     out_quads_o,
  output logic [BlockQuads-1:0][SamplesPerQuad-1:0] out_cov_o,
  output logic                                      out_drop_o,
  output logic                                      idle_o
);

  logic unused;

  assign unused = ^{abort_i, enable_i, clear_depth_i, in_bx_i, in_by_i, in_quads_i, in_cov_i,
                    in_draw_i, in_smooth_i, in_zbase_i, in_gx_i, in_gy_i};

  // The proof carries only the kind of each item
  logic [1:0] valid_q;
  logic [1:0] block_q;
  logic [2:0] kind_q [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      block_q   <= '0;
      kind_q[0] <= '0;
      kind_q[1] <= '0;
    end else begin
      valid_q   <= {valid_q[0], in_valid_i};
      block_q   <= {block_q[0], in_block_i};
      kind_q[0] <= in_kind_i;
      kind_q[1] <= kind_q[0];
    end
  end

  assign out_valid_o = valid_q[1];
  assign out_block_o = block_q[1];
  assign out_kind_o  = kind_q[1];
  assign out_bx_o    = '0;
  assign out_by_o    = '0;
  assign out_quads_o = BlockQuads'(1);
  assign out_cov_o   = '0;
  assign out_drop_o  = 1'b0;
  assign idle_o      = !in_valid_i && (valid_q == '0);

endmodule
