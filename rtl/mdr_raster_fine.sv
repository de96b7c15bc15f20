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
  input  logic [NumEdges-1:0]                             in_edge_en_i,  // with a primitive token
  input  logic [NumEdges-1:0][CoefW-1:0]                  in_a_i,        // with a primitive token
  input  logic [NumEdges-1:0][CoefW-1:0]                  in_b_i,        // with a primitive token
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

  localparam int unsigned Steps  = BlockPix - 1;
  localparam int unsigned StepW  = CoefW + 7;   // 16 * 7 * coefficient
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

  // PIXEL STEPS OF THE PRIMITIVE
  // Sample s of pixel (i, j) passes edge e when be + 16*B*j >= -16*A*i. Both sides but
  // be are multiples of the coefficients, formed once as the primitive token passes.
  function automatic logic [StepW-1:0] times_pixel(input logic [CoefW-1:0] coef, input int k);
    logic [StepW-1:0] wide;
    wide = StepW'($signed(coef)) <<< 4;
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

  logic                                      load_prim;
  logic [NumEdges-1:0]                       edge_en_q;
  logic [NumEdges-1:0][Steps-1:0][StepW-1:0] row_step_q;   // 16*B*j for j = 1 to 7
  logic [NumEdges-1:0][Steps-1:0][StepW-1:0] col_bound_q;  // -16*A*i for i = 1 to 7

  assign load_prim = in_valid_i && !in_block_i && (in_kind_i == TokPrim);

  always_ff @(posedge clk_i) begin
    if (load_prim) begin
      edge_en_q <= in_edge_en_i;
      for (int e = 0; e < NumEdges; e++) begin
        for (int k = 1; k <= Steps; k++) begin
          row_step_q[e][k-1]  <= times_pixel(in_b_i[e], k);
          col_bound_q[e][k-1] <= '0 - times_pixel(in_a_i[e], k);
        end
      end
    end
  end

  // SAMPLE TESTS
  logic [NumEdges-1:0][NumSamples-1:0][BlockPix-1:0][BlockW-1:0] row;
  logic [NumEdges-1:0][BlockPix-1:0][BlockW-1:0]                 col;
  logic [BlockQuads-1:0][SamplesPerQuad-1:0]                     cov;
  logic [BlockQuads-1:0]                                         quads;

  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      col[e][0] = '0;
      for (int s = 0; s < NumSamples; s++) begin
        row[e][s][0] = in_be_i[e][s];
      end
      for (int k = 1; k <= Steps; k++) begin
        col[e][k] = BlockW'($signed(col_bound_q[e][k-1]));
        for (int s = 0; s < NumSamples; s++) begin
          row[e][s][k] = in_be_i[e][s] + BlockW'($signed(row_step_q[e][k-1]));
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
            if (edge_en_q[e] && ($signed(row[e][s][j]) < $signed(col[e][i]))) begin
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
  // with coverage, outside abort) is decided in the next cycle from registered quad
  // flags, so neither the pointers nor the credit wait on the sample arithmetic.
  entry_t                entry_q [Depth];
  entry_t                entry_next;
  logic [PtrW-1:0]       wr_ptr_q;
  logic [PtrW-1:0]       rd_ptr_q;
  logic [PtrW-1:0]       slot;
  logic [CountW-1:0]     count_q;
  logic                  written_q;   // an item was written last cycle
  logic                  token_q;     // it was a token
  logic                  kept_q;      // it was not dropped by abort
  logic [BlockQuads-1:0] quads_q;
  logic                  commit;      // the item written last cycle counts
  logic                  pop;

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

  assign commit      = written_q && (token_q || (kept_q && (quads_q != '0)));
  assign slot        = commit ? next_ptr(wr_ptr_q) : wr_ptr_q;
  assign pop         = out_pop_i && out_valid_o;
  assign out_valid_o = (count_q != '0);
  assign credit_o    = ((CountW + 1)'(count_q) + (CountW + 1)'(commit) +
                        (CountW + 1)'(in_valid_i)) < (CountW + 1)'(Depth);
  assign idle_o      = (count_q == '0) && !commit && !in_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      count_q   <= '0;
      written_q <= 1'b0;
      token_q   <= 1'b0;
      kept_q    <= 1'b0;
    end else begin
      written_q <= in_valid_i;
      token_q   <= !in_block_i;
      kept_q    <= !abort_i;
      if (commit) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (commit && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !commit) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    quads_q <= quads;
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
    commit |-> (count_q != CountW'(Depth)) || pop);
  a_slot_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> ((CountW + 1)'(count_q) + (CountW + 1)'(commit)) < (CountW + 1)'(Depth));
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountW'(Depth));
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_pop_i |-> out_valid_o);
  a_block_nonempty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_block_o |-> out_quads_o != '0);
  a_head_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown({out_block_o, out_kind_o, out_quads_o}));
  a_commit_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    written_q |-> !$isunknown(commit));
  a_block_after_prim : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_block_i |-> !$isunknown({edge_en_q, row_step_q, col_bound_q}));
`endif

endmodule
