// FIFO of quads at shading or bypass items, in two single-port RAM banks with a small read-ahead buffer.
module mdr_color_pend #(
  parameter type          data_t = logic [7:0],
  parameter int unsigned  Depth  = 64,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              in_valid_i,
  output logic              in_ready_o,
  input  data_t             in_data_i,
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output data_t             out_data_o,
  output logic [CountW-1:0] count_o
);

  localparam int unsigned Width     = $bits(data_t);
  localparam int unsigned BankWords = Depth / 2;
  localparam int unsigned PtrW      = $clog2(Depth);
  localparam int unsigned BankAddrW = (BankWords > 1) ? $clog2(BankWords) : 1;
  localparam int unsigned Ahead     = 4;   // covers the read in flight and the pop
  localparam int unsigned AheadW    = $clog2(Ahead + 1);

  logic [PtrW-1:0]   wr_ptr_q;
  logic [PtrW-1:0]   rd_ptr_q;   // next entry to read from the banks
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;
  logic              read;
  logic              read_q;
  logic              read_bank_q;
  logic [AheadW-1:0] ahead_count;
  logic              ahead_ready;
  logic [1:0][Width-1:0] bank_rdata;
  logic              clash;
  logic              held_q;       // a push waits a cycle behind a read of its bank
  logic [PtrW-1:0]   held_ptr_q;
  data_t             held_data_q;

  assign in_ready_o = count_q != CountW'(Depth);
  assign push       = in_valid_i && in_ready_o;
  assign pop        = out_valid_o && out_ready_i;
  assign count_o    = count_q;

  // READ AHEAD
  // A read never gives way to a push. A lost read would cost the read-ahead
  // an entry that it cannot win back while the head leaves every cycle. A
  // push that meets a read of its bank is held for one cycle and written
  // then, when the read and the next push have both moved to the other bank.
  logic [CountW-1:0] in_banks;

  assign in_banks = count_q - CountW'(ahead_count) - CountW'(read_q) - CountW'(held_q);
  assign read     = (in_banks != '0) && ((32'(ahead_count) + 32'(read_q)) < Ahead);
  assign clash    = push && read && (wr_ptr_q[0] == rd_ptr_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      read_q      <= 1'b0;
      read_bank_q <= 1'b0;
      held_q      <= 1'b0;
      held_ptr_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      read_q      <= read;
      read_bank_q <= rd_ptr_q[0];
      held_q      <= clash;
      held_ptr_q  <= wr_ptr_q;
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= in_data_i;
  end

  // BANKS
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 bank_held;
    logic                 bank_push;
    logic                 bank_write;
    logic                 bank_read;
    logic [BankAddrW-1:0] bank_addr;
    data_t                bank_wdata;

    assign bank_held  = held_q && (held_ptr_q[0] == b[0]);
    assign bank_push  = push && !clash && (wr_ptr_q[0] == b[0]);
    assign bank_write = bank_held || bank_push;
    assign bank_read  = read && (rd_ptr_q[0] == b[0]);
    assign bank_addr  = bank_held ? BankAddrW'(held_ptr_q[PtrW-1:1]) :
                        bank_push ? BankAddrW'(wr_ptr_q[PtrW-1:1]) :
                                    BankAddrW'(rd_ptr_q[PtrW-1:1]);
    assign bank_wdata = bank_held ? held_data_q : in_data_i;

    mdr_ram_sp #(
      .Words(BankWords),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (bank_write || bank_read),
      .we_i   (bank_write),
      .addr_i (bank_addr),
      .wdata_i(bank_wdata),
      .wmask_i('1),
      .rdata_o(bank_rdata[b])
    );
  end

  logic ahead_in_ready;

  mdr_fifo #(
    .data_t(data_t),
    .Depth (Ahead)
  ) u_ahead (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (read_q),
    .in_ready_o (ahead_in_ready),
    .in_data_i  (data_t'(bank_rdata[read_bank_q])),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (ahead_count)
  );

  assign ahead_ready = ahead_in_ready;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 4 && (Depth & (Depth - 1)) == 0)
      else $error("mdr_color_pend: Depth must be a power of two, at least 4");
  end
  a_ahead_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q |-> ahead_ready);
  a_held_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q |-> !(read && (rd_ptr_q[0] == held_ptr_q[0])) &&
               !(push && (wr_ptr_q[0] == held_ptr_q[0])));
  a_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountW'(Depth));
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
`endif

endmodule
