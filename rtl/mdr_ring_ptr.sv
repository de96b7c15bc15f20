// Read and write indices and fill count of a ring queue whose storage sits with its user.
module mdr_ring_ptr #(
  parameter int unsigned  Depth  = 4,
  localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic              flush_i,   // empties the queue, over a push or pop of the same cycle
  input  logic              push_i,
  input  logic              pop_i,
  output logic [PtrW-1:0]   wr_idx_o,
  output logic [PtrW-1:0]   rd_idx_o,
  output logic [CountW-1:0] count_o,
  output logic              full_o,
  output logic              empty_o
);

  logic [PtrW-1:0]   wr_ptr_q;
  logic [PtrW-1:0]   rd_ptr_q;
  logic [CountW-1:0] count_q;

  assign wr_idx_o = wr_ptr_q;
  assign rd_idx_o = rd_ptr_q;
  assign count_o  = count_q;
  assign full_o   = (count_q == CountW'(Depth));
  assign empty_o  = (count_q == '0);

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (CountW + 1)'(count_q) <= (CountW + 1)'(Depth));
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i && !pop_i && !flush_i |-> !full_o);
  a_no_underflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i && !flush_i |-> !empty_o);
  a_ptr_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((PtrW + 1)'(rd_ptr_q) < (PtrW + 1)'(Depth)) && ((PtrW + 1)'(wr_ptr_q) < (PtrW + 1)'(Depth)));
`endif

endmodule
