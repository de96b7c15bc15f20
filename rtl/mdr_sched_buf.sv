// Beat buffer in two single-port RAM banks that takes a write every cycle without a ready.
module mdr_sched_buf #(
  parameter int unsigned Width = 128,
  parameter int unsigned Depth = 64,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              flush_i,
  input  logic              in_valid_i,
  input  logic [Width-1:0]  in_data_i,
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output logic [Width-1:0]  out_data_o,
  output logic [CountW-1:0] count_o
);

  // Entries alternate between the banks. A write always gets its bank, and
  // the reader takes two entries in a cycle without a write, so it keeps up
  // with one entry a cycle either way.
  localparam int unsigned BankWords = Depth / 2;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrW = 2;
  localparam int unsigned OutCountW = 3;

  logic [PtrW-1:0]    wr_ptr_q;
  logic [PtrW-1:0]    rd_ptr_q;
  logic [CountW-1:0]  ram_count_q;
  logic [1:0]         ram_req;
  logic [1:0]         ram_we;
  logic [1:0][PtrW-2:0] ram_addr;
  logic [1:0][Width-1:0] ram_rdata;
  logic [PtrW-2:0]    rd_next_word;
  logic               rd_first;
  logic               rd_second;
  logic [1:0]         fetched_q;   // reads landing this cycle, in order
  logic               fetched_bank_q;

  logic [OutDepth-1:0][Width-1:0] out_q;
  logic [OutPtrW-1:0]   out_head_q;
  logic [OutCountW-1:0] out_count_q;
  logic [OutCountW-1:0] out_room;
  logic                 pop;

  // READ SCHEDULE
  assign out_room  = OutCountW'(OutDepth) - out_count_q - OutCountW'(fetched_q[0]) -
                     OutCountW'(fetched_q[1]);
  assign rd_first  = (ram_count_q != '0) && (out_room != '0) &&
                     !(in_valid_i && (wr_ptr_q[0] == rd_ptr_q[0]));
  assign rd_second = rd_first && !in_valid_i && (ram_count_q > CountW'(1)) &&
                     (out_room > OutCountW'(1));

  assign rd_next_word = rd_ptr_q[PtrW-1:1] + (PtrW - 1)'(rd_ptr_q[0]);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ram_req[b]  = 1'b0;
      ram_we[b]   = 1'b0;
      ram_addr[b] = '0;
      if (in_valid_i && (wr_ptr_q[0] == b[0])) begin
        ram_req[b]  = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = wr_ptr_q[PtrW-1:1];
      end else if (rd_first && (rd_ptr_q[0] == b[0])) begin
        ram_req[b]  = 1'b1;
        ram_addr[b] = rd_ptr_q[PtrW-1:1];
      end else if (rd_second) begin
        ram_req[b]  = 1'b1;
        ram_addr[b] = rd_next_word;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    mdr_ram_sp #(
      .Words(BankWords),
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
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      fetched_q      <= '0;
      fetched_bank_q <= 1'b0;
    end else if (flush_i) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      fetched_q      <= '0;
      fetched_bank_q <= 1'b0;
    end else begin
      wr_ptr_q       <= wr_ptr_q + PtrW'(in_valid_i);
      rd_ptr_q       <= rd_ptr_q + PtrW'(rd_first) + PtrW'(rd_second);
      ram_count_q    <= ram_count_q + CountW'(in_valid_i) - CountW'(rd_first) -
                        CountW'(rd_second);
      fetched_q      <= {rd_second, rd_first};
      fetched_bank_q <= rd_ptr_q[0];
    end
  end

  // OUTPUT QUEUE
  assign pop         = out_valid_o && out_ready_i;
  assign out_valid_o = (out_count_q != '0);
  assign out_data_o  = out_q[out_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_q  <= '0;
      out_count_q <= '0;
    end else if (flush_i) begin
      out_head_q  <= '0;
      out_count_q <= '0;
    end else begin
      out_head_q  <= out_head_q + OutPtrW'(pop);
      out_count_q <= out_count_q + OutCountW'(fetched_q[0]) + OutCountW'(fetched_q[1]) -
                     OutCountW'(pop);
    end
  end

  logic [OutPtrW-1:0] out_tail;

  assign out_tail = out_head_q + OutPtrW'(out_count_q);

  always_ff @(posedge clk_i) begin
    if (fetched_q[0]) begin
      out_q[out_tail] <= ram_rdata[fetched_bank_q];
    end
    if (fetched_q[1]) begin
      out_q[out_tail+1'b1] <= ram_rdata[!fetched_bank_q];
    end
  end

  assign count_o = ram_count_q + CountW'(fetched_q[0]) + CountW'(fetched_q[1]) +
                   CountW'(out_count_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> (count_o < CountW'(Depth)));
  a_out_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_count_q <= OutCountW'(OutDepth));
`endif

endmodule
