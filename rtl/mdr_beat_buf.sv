// Beat FIFO in two single-port RAM banks, even and odd entries, with a small flop queue at the output.
module mdr_beat_buf #(
  parameter int unsigned Width  = 128,
  parameter int unsigned Depth  = 16,   // power of two, at least 4
  localparam int unsigned CountW = $clog2(Depth + 4)
) (
  input  logic              clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic              flush_i,
  input  logic              in_valid_i,
  output logic              in_ready_o,
  input  logic [Width-1:0]  in_data_i,
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output logic [Width-1:0]  out_data_o,
  output logic [CountW-1:0] count_o      // every entry held, RAM and output queue
);

  localparam int unsigned PtrW     = $clog2(Depth);
  localparam int unsigned RowW     = PtrW - 1;
  localparam int unsigned Rows     = Depth / 2;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCntW  = $clog2(OutDepth + 1);

  logic [PtrW-1:0]    wr_ptr_q;
  logic [PtrW-1:0]    rd_ptr_q;
  logic [PtrW:0]      ram_count_q;
  logic               inflight_q;     // a read returns this cycle
  logic               inflight_bank_q;
  logic               push;
  logic               read;
  logic [OutCntW-1:0] out_count;
  logic               out_in_ready;
  logic [OutCntW:0]   out_held;       // output queue entries and the read on its way

  assign out_held = {1'b0, out_count} + {{OutCntW{1'b0}}, inflight_q};

  // A write always wins its bank, so the read client never waits on a read
  assign in_ready_o = (ram_count_q != (PtrW + 1)'(Depth));
  assign push       = in_valid_i && in_ready_o;
  assign read       = (ram_count_q != '0) && !(push && (wr_ptr_q[0] == rd_ptr_q[0])) &&
                      (out_held < (OutCntW + 1)'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      inflight_q  <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      inflight_q  <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + {{PtrW{1'b0}}, push} - {{PtrW{1'b0}}, read};
      inflight_q  <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      inflight_bank_q <= rd_ptr_q[0];
    end
  end

  // BANKS
  logic [1:0][Width-1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic           bank_write;
    logic           bank_read;
    logic [RowW-1:0] bank_addr;

    assign bank_write = push && (wr_ptr_q[0] == 1'(b));
    assign bank_read  = read && (rd_ptr_q[0] == 1'(b));
    assign bank_addr  = bank_write ? wr_ptr_q[PtrW-1:1] : rd_ptr_q[PtrW-1:1];

    mdr_ram_sp #(
      .Words(Rows),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (bank_write || bank_read),
      .we_i   (bank_write),
      .addr_i (bank_addr),
      .wdata_i(in_data_i),
      .wmask_i({Width{1'b1}}),
      .rdata_o(bank_rdata[b])
    );
  end

  // OUTPUT QUEUE
  mdr_fifo #(
    .data_t(logic [Width-1:0]),
    .Depth (OutDepth)
  ) u_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (inflight_q && !flush_i),
    .in_ready_o (out_in_ready),
    .in_data_i  (bank_rdata[inflight_bank_q]),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (out_count)
  );

  assign count_o = CountW'(ram_count_q) + CountW'(inflight_q) + CountW'(out_count);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_depth_pow2 : assert property (@(posedge clk_i) (Depth & (Depth - 1)) == 0 && Depth >= 4);
  a_out_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    inflight_q && !flush_i |-> out_in_ready);
  a_ram_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_count_q <= (PtrW + 1)'(Depth));
`endif

endmodule
