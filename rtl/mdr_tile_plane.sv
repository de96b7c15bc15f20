// One tile-buffer plane: quad banks of both halves, fast-clear bits and the write buffer.
module mdr_tile_plane
  import mdr_pkg::*;
#(
  parameter int unsigned QueueDepth = 2,
  localparam int unsigned NumBanks = 4,
  localparam int unsigned BankWords = 64,
  localparam int unsigned WordW = 6,
  localparam int unsigned ByteW = QuadBits / 8
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic [31:0]                         clear_value_i,
  input  logic [1:0][15:0]                    clear_rows_i,   // quad rows to clear, per half

  // Render port
  input  mdr_tb_rd_req_t                      rd_req_i,
  output mdr_tb_rd_rsp_t                      rd_rsp_o,
  input  mdr_tb_wr_req_t                      wr_req_i,
  output mdr_tb_wr_rsp_t                      wr_rsp_o,
  output logic [1:0]                          pending_o,

  // Store reads, data one cycle after the request
  input  logic                                st_half_i,
  input  logic [NumBanks-1:0]                 st_en_i,
  input  logic [NumBanks-1:0][WordW-1:0]      st_word_i,
  output logic [NumBanks-1:0][QuadBits-1:0]   st_rdata_o,

  // Load writes
  input  logic                                ld_half_i,
  input  logic [NumBanks-1:0]                 ld_en_i,
  input  logic [NumBanks-1:0][WordW-1:0]      ld_word_i,
  input  logic [NumBanks-1:0][QuadBits-1:0]   ld_wdata_i,
  input  logic [NumBanks-1:0][ByteW-1:0]      ld_be_i,

  output logic                                idle_o
);

  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef logic [QuadBits-1:0] quad_t;
  typedef logic [ByteW-1:0]    be_t;


  logic port_en_q;

  // PORT ENABLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q <= 1'b0;
    end else begin
      port_en_q <= 1'b1;
    end
  end

  // WRITE BUFFER
  // One queue per bank. A queue holds writes of both halves in order, so the
  // head retires whenever its own bank in its own half is not otherwise used.
  // Every write passes the queue, because a write port wired on to the macro
  // pins takes the hold buffers of the port on a path that also needs the
  // whole cycle.
  mdr_quad_addr_t [NumBanks-1:0][QueueDepth-1:0] q_addr_q;
  quad_t          [NumBanks-1:0][QueueDepth-1:0] q_data_q;
  be_t            [NumBanks-1:0][QueueDepth-1:0] q_be_q;
  logic           [NumBanks-1:0][CountW-1:0]     q_count_q;
  logic           [NumBanks-1:0]                 q_push;
  logic           [NumBanks-1:0]                 q_pop;

  logic [1:0] wr_bank;
  logic       wr_fire;

  assign wr_bank        = quad_bank(wr_req_i.addr.qx[1:0], wr_req_i.addr.qy[0]);

  // A full queue still takes a write in a cycle in which its head retires
  assign wr_rsp_o.ready = port_en_q &&
                          ((q_count_q[wr_bank] < CountW'(QueueDepth)) || q_pop[wr_bank]);
  assign wr_fire        = wr_req_i.valid && wr_rsp_o.ready;

  // RENDER READ, STAGE 0
  // The word inside a bank is the quad row and the upper column bits
  logic [1:0]       rd_bank;
  logic [WordW-1:0] rd_word;
  logic             rd_fire;

  assign rd_bank        = quad_bank(rd_req_i.addr.qx[1:0], rd_req_i.addr.qy[0]);
  assign rd_word        = {rd_req_i.addr.qy, rd_req_i.addr.qx[3:2]};
  assign rd_rsp_o.ready = port_en_q;
  assign rd_fire        = rd_req_i.valid && port_en_q;

  // BANK ARBITRATION
  // Load and store own their half while they run, so the render side never
  // meets them, and the store gives way to a load write in the same bank.
  // Within the render side a read wins over a buffered write. The write data
  // is chosen by the load alone, so the render ports do not reach it.
  logic  [1:0][NumBanks-1:0]            bank_rd;
  logic  [1:0][NumBanks-1:0][WordW-1:0] bank_rd_word;
  logic  [1:0][NumBanks-1:0]            bank_wr;
  logic  [1:0][NumBanks-1:0][WordW-1:0] bank_wr_word;
  quad_t [1:0][NumBanks-1:0]            bank_wdata;
  be_t   [1:0][NumBanks-1:0]            bank_be;
  quad_t [1:0][NumBanks-1:0]            bank_rdata;
  logic  [1:0][NumBanks-1:0]            ram_busy;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumBanks; b++) begin
        ram_busy[h][b] = (ld_en_i[b] && (ld_half_i == h[0])) ||
                         (st_en_i[b] && (st_half_i == h[0])) ||
                         (rd_fire && (rd_bank == b[1:0]) && (rd_req_i.addr.half == h[0]));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      q_pop[b] = (q_count_q[b] != '0) && !ram_busy[q_addr_q[b][0].half][b];
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumBanks; b++) begin
        logic ld_hit;
        logic st_hit;
        logic rd_hit;
        logic rt_hit;

        ld_hit = ld_en_i[b] && (ld_half_i == h[0]);
        st_hit = st_en_i[b] && (st_half_i == h[0]);
        rd_hit = rd_fire && (rd_bank == b[1:0]) && (rd_req_i.addr.half == h[0]);
        rt_hit = q_pop[b] && (q_addr_q[b][0].half == h[0]);

        if (ld_hit) begin
          bank_wr_word[h][b] = ld_word_i[b];
          bank_wdata[h][b]   = ld_wdata_i[b];
          bank_be[h][b]      = ld_be_i[b];
        end else begin
          bank_wr_word[h][b] = {q_addr_q[b][0].qy, q_addr_q[b][0].qx[3:2]};
          bank_wdata[h][b]   = q_data_q[b][0];
          bank_be[h][b]      = q_be_q[b][0];
        end

        bank_wr[h][b]      = ld_hit || rt_hit;
        bank_rd[h][b]      = !ld_hit && (st_hit || rd_hit);
        bank_rd_word[h][b] = st_hit ? st_word_i[b] : rd_word;
      end
    end
  end

  // BANKS
  mdr_plane_bank #(
    .NumBanks (NumBanks),
    .BankWords(BankWords)
  ) u_bank (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_value_i(clear_value_i),
    .clear_rows_i (clear_rows_i),
    .rd_i         (bank_rd),
    .rd_word_i    (bank_rd_word),
    .wr_i         (bank_wr),
    .wr_word_i    (bank_wr_word),
    .wdata_i      (bank_wdata),
    .be_i         (bank_be),
    .rdata_o      (bank_rdata)
  );

  // QUEUE UPDATE
  always_comb begin
    q_push = '0;
    for (int b = 0; b < NumBanks; b++) begin
      q_push[b] = wr_fire && (wr_bank == b[1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_count_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        q_count_q[b] <= q_count_q[b] + CountW'(q_push[b]) - CountW'(q_pop[b]);
      end
    end
  end

  logic [NumBanks-1:0][CountW-1:0] q_push_slot;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      q_push_slot[b] = q_count_q[b] - CountW'(q_pop[b]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (q_pop[b]) begin
        for (int s = 0; s < QueueDepth - 1; s++) begin
          q_addr_q[b][s] <= q_addr_q[b][s+1];
          q_data_q[b][s] <= q_data_q[b][s+1];
          q_be_q[b][s]   <= q_be_q[b][s+1];
        end
      end
      if (q_push[b]) begin
        q_addr_q[b][q_push_slot[b]] <= wr_req_i.addr;
        q_data_q[b][q_push_slot[b]] <= wr_req_i.data;
        q_be_q[b][q_push_slot[b]]   <= wr_req_i.be;
      end
    end
  end

  always_comb begin
    pending_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < QueueDepth; s++) begin
        if (CountW'(s) < q_count_q[b]) begin
          pending_o[q_addr_q[b][s].half] = 1'b1;
        end
      end
    end
  end

  // RENDER READ, STAGE 1
  // The bank holds every write retired before the read. The queue of the bank
  // holds every later one, because a read blocks retirement in its own bank.
  logic           rd_busy_q;
  mdr_quad_addr_t rd_addr_q;
  logic           rd_out_valid_q;
  quad_t          rd_out_data_q;
  quad_t          rd_merged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q      <= 1'b0;
      rd_out_valid_q <= 1'b0;
    end else begin
      rd_busy_q      <= rd_fire;
      rd_out_valid_q <= rd_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      rd_addr_q <= rd_req_i.addr;
    end
    if (rd_busy_q) begin
      rd_out_data_q <= rd_merged;
    end
  end

  always_comb begin
    logic [1:0] bank;
    bank      = quad_bank(rd_addr_q.qx[1:0], rd_addr_q.qy[0]);
    rd_merged = bank_rdata[rd_addr_q.half][bank];
    for (int s = 0; s < QueueDepth; s++) begin
      if ((CountW'(s) < q_count_q[bank]) && (q_addr_q[bank][s] == rd_addr_q)) begin
        rd_merged = merge_quad_bytes(rd_merged, q_data_q[bank][s], q_be_q[bank][s]);
      end
    end
  end

  assign rd_rsp_o.data_valid = rd_out_valid_q;
  assign rd_rsp_o.data       = rd_out_data_q;

  // STORE READ, STAGE 1
  logic st_half_q;

  always_ff @(posedge clk_i) begin
    st_half_q <= st_half_i;
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      st_rdata_o[b] = bank_rdata[st_half_q][b];
    end
  end

  assign idle_o = (q_count_q == '0) && !rd_busy_q && !rd_out_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_engines_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ld_half_i == st_half_i) |-> ((ld_en_i & st_en_i) == '0));
  a_read_not_in_load : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_fire && (ld_en_i != '0)) |-> (rd_req_i.addr.half != ld_half_i));
  a_read_not_in_store : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_fire && (st_en_i != '0)) |-> (rd_req_i.addr.half != st_half_i));
  a_write_not_in_load : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_fire && (ld_en_i != '0)) |-> (wr_req_i.addr.half != ld_half_i));
  a_write_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_req_i.valid && !wr_rsp_o.ready) |=> wr_req_i.valid && $stable(wr_req_i.addr));
  for (genvar b = 0; b < NumBanks; b++) begin : g_assert_bank
    a_queue_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      q_count_q[b] <= CountW'(QueueDepth));
  end
`endif

endmodule
