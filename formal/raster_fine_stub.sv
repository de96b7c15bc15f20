// Fine-stage stand-in for the rasterizer proof: the block queue with its credit, blocks kept or not at will.
module mdr_raster_fine
  import mdr_pkg::*;
#(
  parameter int unsigned CoefW  = 22,
  parameter int unsigned BlockW = 32,
  parameter int unsigned Depth  = 4,
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned BlockPix   = 8,
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2,
  localparam int unsigned CountW     = $clog2(Depth + 1)
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  logic                                            abort_i,
  input  logic                                            in_valid_i,
  input  logic                                            in_block_i,
  input  logic [2:0]                                      in_kind_i,
  input  logic [BlkW-1:0]                                 in_bx_i,
  input  logic [BlkW-1:0]                                 in_by_i,
  input  logic [NumEdges-1:0]                             in_edge_en_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                  in_a_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                  in_b_i,
  input  logic [NumEdges-1:0][NumSamples-1:0][BlockW-1:0] in_be_i,
  input  logic [BlockPix*BlockPix-1:0]                    in_pix_i,
  output logic                                            credit_o,
  output logic                                            out_valid_o,
  input  logic                                            out_pop_i,
  output logic                                            out_block_o,
  output logic [2:0]                                      out_kind_o,
  output logic [BlkW-1:0]                                 out_bx_o,
  output logic [BlkW-1:0]                                 out_by_o,
  output logic [BlockQuads-1:0]                           out_quads_o,
  output logic [BlockQuads-1:0][SamplesPerQuad-1:0]       out_cov_o,
  output logic                                            idle_o
);

  logic unused;

  assign unused = ^{in_bx_i, in_by_i, in_edge_en_i, in_a_i, in_b_i, in_be_i, in_pix_i};

  // WRITE AND COMMIT
  // An item counts in the cycle after it arrives: a token always, a block when the
  // harness gives it coverage and abort did not drop it.
  logic       written_q;
  logic       block_q;
  logic       kept_q;
  logic [2:0] kind_q;
  logic       commit;

  assign commit = written_q && (!block_q || (kept_q && raster_check.fine_keep));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      block_q   <= 1'b0;
      kept_q    <= 1'b0;
      kind_q    <= '0;
    end else begin
      written_q <= in_valid_i;
      block_q   <= in_block_i;
      kept_q    <= !abort_i;
      kind_q    <= in_kind_i;
    end
  end

  // QUEUE
  logic [Depth-1:0]      block_queue_q;   // entry 0 is the head
  logic [Depth-1:0][2:0] kind_queue_q;
  logic [CountW-1:0]     count_q;
  logic                  pop;

  assign pop = out_pop_i && out_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_queue_q <= '0;
      kind_queue_q  <= '0;
      count_q       <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (pop) begin
          block_queue_q[i] <= (i + 1 < Depth) ? block_queue_q[i+1] : 1'b0;
          kind_queue_q[i]  <= (i + 1 < Depth) ? kind_queue_q[i+1] : '0;
        end
      end
      if (commit) begin
        block_queue_q[count_q - CountW'(pop)] <= block_q;
        kind_queue_q[count_q - CountW'(pop)]  <= kind_q;
      end
      count_q <= count_q + CountW'(commit) - CountW'(pop);
    end
  end

  assign out_valid_o = (count_q != '0);
  assign out_block_o = block_queue_q[0];
  assign out_kind_o  = kind_queue_q[0];
  assign out_bx_o    = '0;
  assign out_by_o    = '0;
  assign out_quads_o = {{(BlockQuads - 1){1'b0}}, block_queue_q[0]};
  assign out_cov_o   = '0;
  assign credit_o    = ((CountW + 1)'(count_q) + (CountW + 1)'(commit) +
                        (CountW + 1)'(in_valid_i)) < (CountW + 1)'(Depth);
  assign idle_o      = (count_q == '0) && !commit && !in_valid_i;

endmodule
