// Quad emitter: queued blocks and tokens out in order, one covered quad a cycle.
module mdr_raster_emit
  import mdr_pkg::*;
#(
  parameter int unsigned Depth = 4,
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                       clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                       abort_i,
  input  logic                                       in_valid_i,
  output logic                                       in_ready_o,
  input  mdr_raster_tok_t                            in_tok_i,
  input  logic                                       in_block_i,
  input  logic [BlkW-1:0]                            in_bx_i,
  input  logic [BlkW-1:0]                            in_by_i,
  input  logic [BlockQuads-1:0]                      in_quads_i,
  input  logic [BlockQuads-1:0][SamplesPerQuad-1:0]  in_cov_i,
  output logic                                       out_valid_o,
  input  logic                                       out_ready_i,
  output mdr_raster_tok_t                            out_o,
  output logic                                       idle_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [7:0]  FullCoverage = 8'd255;

  typedef struct packed {
    mdr_raster_tok_t                           tok;
    logic                                      block;
    logic [BlkW-1:0]                           bx;
    logic [BlkW-1:0]                           by;
    logic [BlockQuads-1:0]                     quads;
    logic [BlockQuads-1:0][SamplesPerQuad-1:0] cov;
  } item_t;

  // QUEUE
  item_t             push_item;
  item_t             head;
  logic              head_valid;
  logic              head_pop;
  logic [CountW-1:0] count;
  logic              alive_q;
  logic              queue_ready;

  assign push_item.tok   = in_tok_i;
  assign push_item.block = in_block_i;
  assign push_item.bx    = in_bx_i;
  assign push_item.by    = in_by_i;
  assign push_item.quads = in_quads_i;
  assign push_item.cov   = in_cov_i;

  mdr_fifo #(
    .data_t(item_t),
    .Depth (Depth)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (in_valid_i && alive_q),
    .in_ready_o (queue_ready),
    .in_data_i  (push_item),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (count)
  );

  assign in_ready_o = alive_q && queue_ready;

  // QUAD WALK
  logic [BlockQuads-1:0] done_q;     // quads of the head block already out
  logic [BlockQuads-1:0] left;
  logic [BlockQuads-1:0] pick;
  logic [3:0]            pick_index;
  logic                  out_free;
  logic                  emit;
  logic                  emit_quad;
  mdr_raster_tok_t       cur_q;      // last token, source of the quads' fields

  assign left      = head.quads & ~done_q;
  assign pick      = left & (~left + 1'b1);
  assign out_free  = !out_valid_o || out_ready_i;
  assign emit      = head_valid && out_free;
  assign emit_quad = emit && head.block && !abort_i;
  assign head_pop  = emit && (!head.block || abort_i || ((left & ~pick) == '0));
  assign idle_o    = !head_valid && !out_valid_o;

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
      cur_q       <= '0;
    end else begin
      alive_q <= 1'b1;
      if (head_pop) begin
        done_q <= '0;
      end else if (emit_quad) begin
        done_q <= done_q | pick;
      end
      if (out_free) begin
        out_valid_o <= emit && (!head.block || !abort_i);
      end
      if (emit && !head.block) begin
        cur_q <= head.tok;
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i) begin
    if (emit) begin
      if (head.block) begin
        out_o             <= cur_q;
        out_o.kind        <= TokQuad;
        out_o.quad.qx     <= {head.bx, pick_index[1:0]};
        out_o.quad.qy     <= {head.by, pick_index[3:2]};
        out_o.quad.cov    <= head.cov[pick_index];
        out_o.quad.smooth <= {4{FullCoverage}};
      end else begin
        out_o <= head.tok;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_ready_o && !out_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
  a_quad_covered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_o.kind == TokQuad |-> out_o.quad.cov != '0);
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count <= CountW'(Depth));
  a_head_block : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head.block |-> (head.quads != '0));
  a_done_subset : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid |-> ((done_q & ~head.quads) == '0));
`endif

endmodule
