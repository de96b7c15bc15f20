// Fixed delay of an enabled pipeline, held in two single-port RAM banks.
module mdr_interp_delay #(
  parameter type         data_t = logic [7:0],
  parameter int unsigned Delay  = 20
) (
  input  logic  clk_i,
  input  logic  rst_ni,
  input  logic  adv_i,
  input  data_t in_i,
  output data_t out_o
);

  // Slot i lives in bank i mod 2. Each step writes slot p and reads slot
  // p + 1, which always sits in the other bank, so one port per bank is enough.
  // The ring needs an even number of slots, and an odd delay takes its last
  // step in an output register.
  localparam int unsigned Width     = $bits(data_t);
  localparam int unsigned RingSlots = Delay - (Delay % 2);
  localparam int unsigned BankWords = RingSlots / 2;
  localparam int unsigned PtrW      = $clog2(RingSlots);
  localparam int unsigned BankAddrW = (BankWords > 1) ? $clog2(BankWords) : 1;

  logic [PtrW-1:0]       wr_ptr_q;
  logic [PtrW-1:0]       rd_ptr;
  logic                  rd_bank_q;
  logic [1:0][Width-1:0] bank_rdata;

  assign rd_ptr = (wr_ptr_q == PtrW'(RingSlots - 1)) ? '0 : wr_ptr_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_bank_q <= 1'b0;
    end else if (adv_i) begin
      wr_ptr_q  <= rd_ptr;
      rd_bank_q <= rd_ptr[0];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                 bank_write;
    logic                 bank_read;
    logic [BankAddrW-1:0] bank_addr;

    assign bank_write = adv_i && (wr_ptr_q[0] == 1'(b));
    assign bank_read  = adv_i && (rd_ptr[0] == 1'(b));
    assign bank_addr  = bank_write ? BankAddrW'(wr_ptr_q[PtrW-1:1]) :
                                     BankAddrW'(rd_ptr[PtrW-1:1]);

    mdr_ram_sp #(
      .Words(BankWords),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (bank_write || bank_read),
      .we_i   (bank_write),
      .addr_i (bank_addr),
      .wdata_i(in_i),
      .wmask_i('1),
      .rdata_o(bank_rdata[b])
    );
  end

  if (Delay % 2 == 1) begin : g_odd
    data_t out_q;

    always_ff @(posedge clk_i) begin
      if (adv_i) begin
        out_q <= data_t'(bank_rdata[rd_bank_q]);
      end
    end

    assign out_o = out_q;
  end else begin : g_even
    assign out_o = data_t'(bank_rdata[rd_bank_q]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Delay >= 2)
      else $error("mdr_interp_delay: Delay must be at least 2");
  end
  a_banks_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    adv_i |-> wr_ptr_q[0] != rd_ptr[0]);
`endif

endmodule
