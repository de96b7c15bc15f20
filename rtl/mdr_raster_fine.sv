// Fine rasterizer: sample coverage of a whole 8x8 block, a block a cycle, empty blocks dropped.
module mdr_raster_fine
  import mdr_pkg::*;
#(
  parameter int unsigned EdgeW = 36,
  parameter int unsigned CoefW = 22,
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned BlockPix   = 8,
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                              abort_i,
  input  logic                                              in_valid_i,
  output logic                                              in_ready_o,
  input  mdr_raster_tok_t                                   in_tok_i,
  input  logic                                              in_block_i,
  input  logic [BlkW-1:0]                                   in_bx_i,
  input  logic [BlkW-1:0]                                   in_by_i,
  input  logic [NumEdges-1:0]                               in_edge_en_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                    in_a_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                    in_b_i,
  input  logic [NumEdges-1:0][NumSamples-1:0][EdgeW-1:0]    in_es_i,
  input  logic [BlockPix*BlockPix-1:0]                      in_pix_i,
  output logic                                              out_valid_o,
  input  logic                                              out_ready_i,
  output mdr_raster_tok_t                                   out_tok_o,
  output logic                                              out_block_o,
  output logic [BlkW-1:0]                                   out_bx_o,
  output logic [BlkW-1:0]                                   out_by_o,
  output logic [BlockQuads-1:0]                             out_quads_o,  // quads with coverage
  output logic [BlockQuads-1:0][SamplesPerQuad-1:0]         out_cov_o,
  output logic                                              idle_o
);

  typedef logic [NumEdges-1:0][BlockPix-1:0][EdgeW-1:0] step_t;

  // PIPELINE CONTROL
  logic alive_q;
  logic row_valid_q;
  logic row_free;
  logic out_free;
  logic take;

  assign out_free   = !out_valid_o || out_ready_i;
  assign row_free   = !row_valid_q || out_free;
  assign in_ready_o = alive_q && row_free;
  assign take       = in_valid_i && in_ready_o;
  assign idle_o     = !row_valid_q && !out_valid_o;

  // STAGE 1: ROW VALUES AND COLUMN STEPS
  // Pixel (i, j) of block (bx, by) has E = es + 128*(A*bx + B*by) + 16*(B*j + A*i).
  // The rows are summed here and the column term is compared against in the next stage.
  function automatic logic [EdgeW-1:0] times_block(input logic [CoefW-1:0] coef,
                                                   input logic [BlkW-1:0]  k);
    logic [EdgeW-1:0] wide;
    wide = EdgeW'($signed(coef)) <<< 7;
    case (k)
      2'd1:    return wide;
      2'd2:    return wide <<< 1;
      2'd3:    return (wide <<< 1) + wide;
      default: return '0;
    endcase
  endfunction

  function automatic logic [EdgeW-1:0] times_pixel(input logic [CoefW-1:0] coef, input int k);
    logic [EdgeW-1:0] wide;
    wide = EdgeW'($signed(coef)) <<< 4;
    case (k)
      1:       return wide;
      2:       return wide <<< 1;
      3:       return (wide <<< 1) + wide;
      4:       return wide <<< 2;
      5:       return (wide <<< 2) + wide;
      6:       return (wide <<< 2) + (wide <<< 1);
      7:       return (wide <<< 3) - wide;
      default: return '0;
    endcase
  endfunction

  logic [NumEdges-1:0][NumSamples-1:0][BlockPix-1:0][EdgeW-1:0] row_q;
  step_t                                                         col_q;   // -16*A*i
  logic [NumEdges-1:0]                                           row_en_q;
  logic [BlockPix*BlockPix-1:0]                                  row_pix_q;
  logic                                                          row_block_q;
  logic [BlkW-1:0]                                               row_bx_q;
  logic [BlkW-1:0]                                               row_by_q;
  mdr_raster_tok_t                                               row_tok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q     <= 1'b0;
      row_valid_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (row_free) begin
        row_valid_q <= take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      row_block_q <= in_block_i;
      row_bx_q    <= in_bx_i;
      row_by_q    <= in_by_i;
      row_en_q    <= in_edge_en_i;
      row_pix_q   <= in_pix_i;
      if (!in_block_i) begin
        row_tok_q <= in_tok_i;
      end
      for (int e = 0; e < NumEdges; e++) begin
        for (int k = 0; k < BlockPix; k++) begin
          col_q[e][k] <= ~times_pixel(in_a_i[e], k) + 1'b1;
          for (int s = 0; s < NumSamples; s++) begin
            row_q[e][s][k] <= in_es_i[e][s] + times_block(in_a_i[e], in_bx_i) +
                              times_block(in_b_i[e], in_by_i) + times_pixel(in_b_i[e], k);
          end
        end
      end
    end
  end

  // STAGE 2: SAMPLE TESTS
  logic [BlockQuads-1:0][SamplesPerQuad-1:0] cov;
  logic [BlockQuads-1:0]                     quads;
  logic                                      keep;

  always_comb begin
    cov = '0;
    for (int j = 0; j < BlockPix; j++) begin
      for (int i = 0; i < BlockPix; i++) begin
        for (int s = 0; s < NumSamples; s++) begin
          logic hit;
          hit = row_pix_q[j*BlockPix+i];
          for (int e = 0; e < NumEdges; e++) begin
            if (row_en_q[e] && ($signed(row_q[e][s][j]) < $signed(col_q[e][i]))) begin
              hit = 1'b0;
            end
          end
          cov[(j/2)*4+(i/2)][4*(2*(j%2)+(i%2))+s] = hit;
        end
      end
    end
    for (int q = 0; q < BlockQuads; q++) begin
      quads[q] = (cov[q] != '0);
    end
  end

  // A block without coverage, or any block during abort, goes no further
  assign keep = !row_block_q || ((quads != '0) && !abort_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (out_free) begin
      out_valid_o <= row_valid_q && keep;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && row_valid_q) begin
      out_block_o <= row_block_q;
      out_bx_o    <= row_bx_q;
      out_by_o    <= row_by_q;
      out_quads_o <= quads;
      out_cov_o   <= cov;
      if (!row_block_q) begin
        out_tok_o <= row_tok_q;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_ready_o && !out_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_block_o) && $stable(out_cov_o) &&
                                    $stable(out_tok_o));
  a_block_nonempty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_block_o |-> out_quads_o != '0);
`endif

endmodule
