// Synchronous FIFO with valid/ready on both sides, flops or RAM free.
module mdr_fifo #(
  parameter type         data_t = logic [7:0],
  parameter int unsigned Depth  = 4,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic              flush_i,
  input  logic              in_valid_i,
  output logic              in_ready_o,
  input  data_t             in_data_i,
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output data_t             out_data_o,
  output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  data_t             mem_q [Depth];
  logic [PtrW-1:0]   rd_ptr;
  logic [PtrW-1:0]   wr_ptr;
  logic              full;
  logic              empty;
  logic              push;
  logic              pop;
  logic              live_q;

  // Input ready stays low in reset and in the first cycle after it
  assign in_ready_o  = live_q && !full;
  assign out_valid_o = !empty;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // POINTERS
  mdr_ring_ptr #(
    .Depth(Depth)
  ) u_ptr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush_i (flush_i),
    .push_i  (push),
    .pop_i   (pop),
    .wr_idx_o(wr_ptr),
    .rd_idx_o(rd_ptr),
    .count_o (count_o),
    .full_o  (full),
    .empty_o (empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr] <= in_data_i;
    end
  end

  // The read goes through a view padded to every pointer value, so that a
  // depth that is not a power of two leaves no index past the end. The padding
  // repeats the last entry, which keeps the read mux as small as a plain read.
  data_t mem_view [2**PtrW];

  for (genvar i = 0; i < 2 ** PtrW; i++) begin : g_view
    if (i < Depth) begin : g_entry
      assign mem_view[i] = mem_q[i];
    end else begin : g_pad
      assign mem_view[i] = mem_q[Depth-1];
    end
  end

  assign out_data_o = mem_view[rd_ptr];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_stable : assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    in_valid_i && !in_ready_o |=> in_valid_i);
  a_out_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown(rd_ptr));
`endif

endmodule
