// Quad-walk stand-in for the rasterizer proof: tokens in order, any number of quads from a block.
module mdr_raster_emit
  import mdr_pkg::*;
#(
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      abort_i,
  input  logic                                      in_valid_i,
  output logic                                      in_pop_o,
  input  logic                                      in_block_i,
  input  logic [2:0]                                in_kind_i,
  input  logic [BlkW-1:0]                           in_bx_i,
  input  logic [BlkW-1:0]                           in_by_i,
  input  logic [BlockQuads-1:0]                     in_quads_i,
  input  logic [BlockQuads-1:0][SamplesPerQuad-1:0] in_cov_i,
  input  logic                                      in_drop_i,
  input  logic                                      credit_i,
  output logic                                      out_valid_o,
  output logic [2:0]                                out_kind_o,
  output logic [QuadCoordW-1:0]                     out_qx_o,
  output logic [QuadCoordW-1:0]                     out_qy_o,
  output logic [SamplesPerQuad-1:0]                 out_cov_o,
  output logic                                      idle_o
);

  logic unused;

  assign unused = ^{in_bx_i, in_by_i, in_quads_i, in_cov_i, in_drop_i};

  // ISSUE
  // As in the real walk, one item a cycle against the credit, registered. The harness
  // says which quad of a block is its last.
  logic issue_token;
  logic issue_quad;
  logic drop_block;

  assign issue_token = in_valid_i && !in_block_i && credit_i;
  assign issue_quad  = in_valid_i && in_block_i && !abort_i && credit_i;
  assign drop_block  = in_valid_i && in_block_i && abort_i;
  assign in_pop_o    = issue_token || drop_block || (issue_quad && raster_check.emit_last);
  assign idle_o      = !in_valid_i && !out_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_kind_o  <= '0;
    end else begin
      out_valid_o <= issue_token || issue_quad;
      if (issue_token || issue_quad) begin
        out_kind_o <= issue_quad ? 3'(TokQuad) : in_kind_i;
      end
    end
  end

  assign out_qx_o  = '0;
  assign out_qy_o  = '0;
  assign out_cov_o = SamplesPerQuad'(1);

endmodule
