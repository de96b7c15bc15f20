// Plane beat buffer in two single-port RAM banks whose read registers form the output stage.
module mdr_sched_buf #(
  parameter int unsigned Width = 128,
  parameter int unsigned Depth = 128,   // power of two, both banks together
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic              flush_i,
  input  logic              in_valid_i,
  input  logic [Width-1:0]  in_data_i,
  input  logic              in_last_i,
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output logic [Width-1:0]  out_data_o,
  output logic              out_last_o,
  output logic [CountW-1:0] count_o      // beats written and not yet taken
);

  localparam int unsigned PtrW  = $clog2(Depth);
  localparam int unsigned Words = Depth / 2;
  localparam int unsigned WordW = PtrW - 1;

  // Beat k sits in bank k[0]. Each bank keeps its last read on its data
  // output, so the two outputs hold the next two beats without a flop stage,
  // and the output ready moves only pointers and the RAM enables.
  logic [PtrW:0]         wr_ptr_q;
  logic [PtrW:0]         rd_ptr_q;    // next beat to read from the RAM
  logic [PtrW:0]         out_ptr_q;   // beat on the output
  logic [Depth-1:0]      last_q;
  logic [PtrW:0]         held;
  logic                  pop;
  logic                  read;
  logic [1:0]            ram_req;
  logic [1:0]            ram_we;
  logic [1:0][WordW-1:0] ram_addr;
  logic [1:0][Width-1:0] ram_rdata;

  assign held = rd_ptr_q - out_ptr_q;
  assign pop  = out_valid_o && out_ready_i;

  // READ SCHEDULE
  // A write keeps its bank, and a read waits while both outputs hold beats.
  assign read = (wr_ptr_q != rd_ptr_q) && !(in_valid_i && (wr_ptr_q[0] == rd_ptr_q[0])) &&
                ((held < (PtrW + 1)'(2)) || pop) && !flush_i;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ram_req[b]  = 1'b0;
      ram_we[b]   = 1'b0;
      ram_addr[b] = rd_ptr_q[PtrW-1:1];
      if (in_valid_i && (wr_ptr_q[0] == b[0])) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = wr_ptr_q[PtrW-1:1];
      end else if (read && (rd_ptr_q[0] == b[0])) begin
        ram_req[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    mdr_ram_sp #(
      .Words(Words),
      .Width(Width)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req[b]),
      .we_i   (ram_we[b]),
      .addr_i (ram_addr[b]),
      .wdata_i(in_data_i),
      .wmask_i('1),
      .rdata_o(ram_rdata[b])
    );
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      out_ptr_q <= '0;
    end else if (flush_i) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      out_ptr_q <= '0;
    end else begin
      wr_ptr_q  <= wr_ptr_q + (PtrW + 1)'(in_valid_i);
      rd_ptr_q  <= rd_ptr_q + (PtrW + 1)'(read);
      out_ptr_q <= out_ptr_q + (PtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      last_q[wr_ptr_q[PtrW-1:0]] <= in_last_i;
    end
  end

  // OUTPUT
  assign out_valid_o = (held != '0);
  assign out_data_o  = ram_rdata[out_ptr_q[0]];
  assign out_last_o  = last_q[out_ptr_q[PtrW-1:0]];
  assign count_o     = wr_ptr_q - out_ptr_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> (count_o < CountW'(Depth)));
  a_held_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held <= (PtrW + 1)'(2));
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    (out_valid_o && !out_ready_i) |=> out_valid_o && $stable(out_data_o) && $stable(out_last_o));
  a_read_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_ptr_q - out_ptr_q) <= (wr_ptr_q - out_ptr_q));
`endif

endmodule
