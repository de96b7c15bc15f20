// Quad walk: tokens and the covered quads of each queued block, one a cycle, in order.
module mdr_raster_emit
  import mdr_pkg::*;
#(
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                      clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                      abort_i,
  input  logic                                      in_valid_i,
  output logic                                      in_pop_o,
  input  logic                                      in_block_i,
  input  logic [2:0]                                in_kind_i,
  input  logic [BlkW-1:0]                           in_bx_i,
  input  logic [BlkW-1:0]                           in_by_i,
  input  logic [BlockQuads-1:0]                     in_quads_i,
  input  logic [BlockQuads-1:0][SamplesPerQuad-1:0] in_cov_i,
  input  logic                                      in_drop_i,  // a block dropped by hierarchical depth
  input  logic                                      credit_i,   // room in the output queue
  output logic                                      out_valid_o,
  output logic [2:0]                                out_kind_o,
  output logic [QuadCoordW-1:0]                     out_qx_o,
  output logic [QuadCoordW-1:0]                     out_qy_o,
  output logic [SamplesPerQuad-1:0]                 out_cov_o,
  output logic                                      idle_o
);

  logic                  alive_q;
  logic [BlockQuads-1:0] done_q;     // quads of the head block already out
  logic [BlockQuads-1:0] left;
  logic [BlockQuads-1:0] pick;
  logic [3:0]            pick_index;
  logic                  issue_quad;
  logic                  issue_token;
  logic                  drop_block;
  logic                  skip_block;
  logic                  last_quad;

  assign left        = in_quads_i & ~done_q;
  assign pick        = left & (~left + 1'b1);
  assign last_quad   = ((left & ~pick) == '0);
  assign issue_token = alive_q && in_valid_i && !in_block_i && credit_i;
  assign skip_block  = in_block_i && (abort_i || in_drop_i);
  assign issue_quad  = alive_q && in_valid_i && in_block_i && !skip_block && credit_i;
  assign drop_block  = alive_q && in_valid_i && skip_block;
  assign in_pop_o    = issue_token || drop_block || (issue_quad && last_quad);
  assign idle_o      = !in_valid_i && !out_valid_o;

  always_comb begin
    pick_index = '0;
    for (int q = BlockQuads - 1; q >= 0; q--) begin
      if (pick[q]) begin
        pick_index = 4'(q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q     <= 1'b0;
      done_q      <= '0;
      out_valid_o <= 1'b0;
    end else begin
      alive_q     <= 1'b1;
      out_valid_o <= issue_token || issue_quad;
      if (in_pop_o) begin
        done_q <= '0;
      end else if (issue_quad) begin
        done_q <= done_q | pick;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_token || issue_quad) begin
      out_kind_o <= issue_quad ? 3'(TokQuad) : in_kind_i;
    end
    if (issue_quad) begin
      out_qx_o   <= {in_bx_i, pick_index[1:0]};
      out_qy_o   <= {in_by_i, pick_index[3:2]};
      out_cov_o  <= in_cov_i[pick_index];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_pop_o && !out_valid_o);
  a_quad_covered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (out_kind_o == TokQuad) |-> (out_cov_o != '0));
  a_issue_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_token || issue_quad) |-> credit_i);
  a_done_subset : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> ((done_q & ~in_quads_i) == '0));
  a_drop_whole : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_block_i && in_drop_i |-> (done_q == '0) && (in_quads_i == '0));
  a_done_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_valid_i |-> (done_q == '0));
`endif

endmodule
