// Coarse-stage stand-in for the rasterizer proof: tokens in order, any number of blocks after a primitive.
module mdr_raster_coarse
  import mdr_pkg::*;
#(
  parameter int unsigned EdgeW  = 36,
  parameter int unsigned CoefW  = 22,
  parameter int unsigned BoundW = 6,
  parameter int unsigned BlockW = 32,
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned NumRects   = 8,
  localparam int unsigned TilePix    = 32,
  localparam int unsigned BlockPix   = 8,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic                                           abort_i,
  input  mdr_pass_t                                      pass_i,
  input  logic                                           in_valid_i,
  output logic                                           in_pop_o,
  input  logic [2:0]                                     in_kind_i,
  input  logic [TileCoordW-1:0]                          in_tx_i,
  input  logic [TileCoordW-1:0]                          in_ty_i,
  input  logic [NumEdges-1:0]                            in_edge_en_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                 in_a_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                 in_b_i,
  input  logic [NumEdges-1:0][EdgeW-1:0]                 in_e0_i,
  input  logic                                           in_pixel_i,
  input  logic                                           in_msaa4_i,
  input  logic [NumSamples-1:0][7:0]                     in_samples_i,
  input  logic [BoundW-1:0]                              in_x0_i,
  input  logic [BoundW-1:0]                              in_x1_i,
  input  logic [BoundW-1:0]                              in_y0_i,
  input  logic [BoundW-1:0]                              in_y1_i,
  input  logic [NumRects-1:0]                            in_incl_i,
  input  logic [NumRects-1:0]                            in_excl_i,
  input  logic [TilePix-1:0]                             in_stip_bits_i,
  input  logic [4:0]                                     in_stip_base_i,
  input  logic                                           in_stip_reverse_i,
  input  logic                                           in_stip_columns_i,
  input  logic                                           in_stip_en_i,
  input  logic                                           credit_i,
  output logic                                           out_valid_o,
  output logic                                           out_block_o,
  output logic [2:0]                                     out_kind_o,
  output logic [BlkW-1:0]                                out_bx_o,
  output logic [BlkW-1:0]                                out_by_o,
  output logic [NumEdges-1:0]                            out_edge_en_o,
  output logic [NumEdges-1:0][CoefW-1:0]                 out_a_o,
  output logic [NumEdges-1:0][CoefW-1:0]                 out_b_o,
  output logic [NumEdges-1:0][NumSamples-1:0][BlockW-1:0] out_be_o,
  output logic [BlockPix*BlockPix-1:0]                   out_pix_o,
  output logic                                           idle_o
);

  logic unused;

  assign unused = ^{pass_i, in_tx_i, in_ty_i, in_edge_en_i, in_a_i, in_b_i, in_e0_i, in_pixel_i,
                    in_msaa4_i, in_samples_i, in_x0_i, in_x1_i, in_y0_i, in_y1_i, in_incl_i,
                    in_excl_i, in_stip_bits_i, in_stip_base_i, in_stip_reverse_i,
                    in_stip_columns_i, in_stip_en_i};

  // ISSUE CONTROL
  // The harness decides in every cycle whether an item goes and whether a primitive
  // has blocks left. Abort drops the blocks and lets the tokens go, as the real stage does.
  logic go;
  logic more;
  logic pend_q;
  logic issue_block;
  logic issue_token;

  assign go          = raster_check.coarse_go;
  assign more        = raster_check.coarse_more;
  assign issue_block = credit_i && !abort_i && pend_q && go;
  assign issue_token = credit_i && (abort_i || !pend_q) && in_valid_i && go;
  assign in_pop_o    = issue_token;
  assign idle_o      = !pend_q && !out_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= 1'b0;
      out_valid_o <= 1'b0;
      out_block_o <= 1'b0;
      out_kind_o  <= '0;
    end else begin
      out_valid_o <= issue_block || issue_token;
      if (issue_block || issue_token) begin
        out_block_o <= issue_block;
        out_kind_o  <= issue_block ? 3'(TokQuad) : in_kind_i;
      end
      if (abort_i) begin
        pend_q <= 1'b0;
      end else if (issue_token) begin
        pend_q <= (in_kind_i == TokPrim) && more;
      end else if (issue_block) begin
        pend_q <= more;
      end
    end
  end

  assign out_bx_o      = '0;
  assign out_by_o      = '0;
  assign out_edge_en_o = '0;
  assign out_a_o       = '0;
  assign out_b_o       = '0;
  assign out_be_o      = '0;
  assign out_pix_o     = '0;

endmodule
