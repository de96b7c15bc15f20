// Fine rasterizer: sample coverage of a whole 8x8 block in one cycle, queued for the quad walk.
module mdr_raster_fine
  import mdr_pkg::*;
#(
  parameter int unsigned CoefW  = 22,
  parameter int unsigned BlockW = 32,
  parameter int unsigned Depth  = 4,   // block queue entries
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned BlockPix   = 8,
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                            rst_ni,
  // verilator lint_on SYNCASYNCNET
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
  output logic [BlockQuads-1:0]                           out_quads_o,  // quads with coverage
  output logic [BlockQuads-1:0][SamplesPerQuad-1:0]       out_cov_o,
  output logic                                            idle_o
);

  localparam int unsigned PtrW   = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic                                      block;
    logic [2:0]                                kind;
    logic [BlkW-1:0]                           bx;
    logic [BlkW-1:0]                           by;
    logic [BlockQuads-1:0]                     quads;
    logic [BlockQuads-1:0][SamplesPerQuad-1:0] cov;
  } entry_t;

  // SAMPLE TESTS
  // Sample s of pixel (i, j) passes edge e when be + 16*B*j >= -16*A*i. The row sums
  // and the column terms are formed side by side and compared.
  function automatic logic [BlockW-1:0] times_pixel(input logic [CoefW-1:0] coef, input int k);
    logic [BlockW-1:0] wide;
    wide = BlockW'($signed(coef)) <<< 4;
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

  logic [NumEdges-1:0][NumSamples-1:0][BlockPix-1:0][BlockW-1:0] row;
  logic [NumEdges-1:0][BlockPix-1:0][BlockW-1:0]                 col;
  logic [BlockQuads-1:0][SamplesPerQuad-1:0]                     cov;
  logic [BlockQuads-1:0]                                         quads;

  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      for (int k = 0; k < BlockPix; k++) begin
        col[e][k] = ~times_pixel(in_a_i[e], k) + 1'b1;
        for (int s = 0; s < NumSamples; s++) begin
          row[e][s][k] = in_be_i[e][s] + times_pixel(in_b_i[e], k);
        end
      end
    end
  end

  always_comb begin
    cov = '0;
    for (int j = 0; j < BlockPix; j++) begin
      for (int i = 0; i < BlockPix; i++) begin
        for (int s = 0; s < NumSamples; s++) begin
          logic hit;
          hit = in_pix_i[j*BlockPix+i];
          for (int e = 0; e < NumEdges; e++) begin
            if (in_edge_en_i[e] && ($signed(row[e][s][j]) < $signed(col[e][i]))) begin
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

  // BLOCK QUEUE
  // Every issued item is written at the next free slot. Whether it counts (a block
  // with coverage, outside abort) is registered and taken one cycle later, so the
  // coverage never reaches the pointers in the cycle it is formed.
  entry_t            entry_q [Depth];
  entry_t            entry_next;
  logic [PtrW-1:0]   wr_ptr_q;
  logic [PtrW-1:0]   rd_ptr_q;
  logic [PtrW-1:0]   slot;
  logic [CountW-1:0] count_q;
  logic              commit_q;   // the item written last cycle counts
  logic              pop;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  assign entry_next.block = in_block_i;
  assign entry_next.kind  = in_kind_i;
  assign entry_next.bx    = in_bx_i;
  assign entry_next.by    = in_by_i;
  assign entry_next.quads = in_block_i ? quads : '0;
  assign entry_next.cov   = cov;

  assign slot        = commit_q ? next_ptr(wr_ptr_q) : wr_ptr_q;
  assign pop         = out_pop_i && out_valid_o;
  assign out_valid_o = (count_q != '0);
  assign credit_o    = ((CountW + 1)'(count_q) + (CountW + 1)'(commit_q) +
                        (CountW + 1)'(in_valid_i)) < (CountW + 1)'(Depth);
  assign idle_o      = (count_q == '0) && !commit_q && !in_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      commit_q <= 1'b0;
    end else begin
      commit_q <= in_valid_i && (!in_block_i || ((quads != '0) && !abort_i));
      if (commit_q) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (commit_q && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !commit_q) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      entry_q[slot] <= entry_next;
    end
  end

  assign out_block_o = entry_q[rd_ptr_q].block;
  assign out_kind_o  = entry_q[rd_ptr_q].kind;
  assign out_bx_o    = entry_q[rd_ptr_q].bx;
  assign out_by_o    = entry_q[rd_ptr_q].by;
  assign out_quads_o = entry_q[rd_ptr_q].quads;
  assign out_cov_o   = entry_q[rd_ptr_q].cov;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_q |-> (count_q != CountW'(Depth)) || pop);
  a_slot_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> ((CountW + 1)'(count_q) + (CountW + 1)'(commit_q)) < (CountW + 1)'(Depth));
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountW'(Depth));
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_pop_i |-> out_valid_o);
  a_block_nonempty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_block_o |-> out_quads_o != '0);
  a_head_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown({out_block_o, out_kind_o, out_quads_o}));
`endif

endmodule
