// Depth plane of both tile-buffer halves, with a read and a write port for each of two lanes.
module mdr_depth_plane
  import mdr_pkg::*;
#(
  localparam int unsigned NumBanks  = 4,
  localparam int unsigned BankWords = 64,
  localparam int unsigned WordW     = 6,
  localparam int unsigned ByteW     = QuadBits / 8,
  localparam int unsigned Lanes     = NumDepthLanes
) (
  input  logic                       clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic                       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [31:0]                clear_value_i,
  input  logic [1:0][15:0]           clear_rows_i,   // quad rows to clear, per half

  input  mdr_tb_rd_req_t [Lanes-1:0] rd_req_i,
  output mdr_tb_rd_rsp_t [Lanes-1:0] rd_rsp_o,
  input  mdr_tb_wr_req_t [Lanes-1:0] wr_req_i,
  output mdr_tb_wr_rsp_t [Lanes-1:0] wr_rsp_o,
  output logic [1:0]                 pending_o,      // a write to the half lands in this cycle

  output logic                       idle_o
);

  typedef logic [QuadBits-1:0] quad_t;
  typedef logic [ByteW-1:0]    be_t;

  // verilator lint_off UNUSEDSIGNAL
  // The half selects the RAM, the bank and word are taken from the position
  function automatic logic [1:0] bank_of(input mdr_quad_addr_t addr);
    return quad_bank(addr.qx[1:0], addr.qy[0]);
  endfunction

  // The word inside a bank is the quad row and the upper column bits
  function automatic logic [WordW-1:0] word_of(input mdr_quad_addr_t addr);
    return {addr.qy, addr.qx[3:2]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic same_bank(input mdr_quad_addr_t a, input mdr_quad_addr_t b);
    return (a.half == b.half) && (bank_of(a) == bank_of(b));
  endfunction

  logic port_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q <= 1'b0;
    end else begin
      port_en_q <= 1'b1;
    end
  end

  // PORTS
  // Writes go first, the late lane's before the early lane's, and a read
  // waits while a write holds its bank. Neither ready depends on a read
  // request, so the bank data and enables see the writes alone. The client
  // keeps two reads out of one bank.
  logic [Lanes-1:0] rd_fire;
  logic [Lanes-1:0] wr_fire;
  logic [Lanes-1:0] rd_blocked;
  logic             wr_blocked;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      rd_blocked[l] = 1'b0;
      for (int k = 0; k < Lanes; k++) begin
        if (wr_req_i[k].valid && same_bank(wr_req_i[k].addr, rd_req_i[l].addr)) begin
          rd_blocked[l] = 1'b1;
        end
      end
    end
  end

  assign wr_blocked = wr_req_i[LaneLate].valid &&
                      same_bank(wr_req_i[LaneLate].addr, wr_req_i[LaneEarly].addr);

  for (genvar l = 0; l < Lanes; l++) begin : g_port
    assign rd_rsp_o[l].ready = port_en_q && !rd_blocked[l];
    assign rd_fire[l]        = rd_req_i[l].valid && rd_rsp_o[l].ready;
    assign wr_fire[l]        = wr_req_i[l].valid && wr_rsp_o[l].ready;
  end

  assign wr_rsp_o[LaneLate].ready  = port_en_q;
  assign wr_rsp_o[LaneEarly].ready = port_en_q && !wr_blocked;

  // BANK ACCESS
  // At most one lane reaches a bank in a cycle.
  logic  [1:0][NumBanks-1:0]            ram_req;
  logic  [1:0][NumBanks-1:0]            ram_we;
  logic  [1:0][NumBanks-1:0][WordW-1:0] ram_word;
  quad_t [1:0][NumBanks-1:0]            ram_wdata;
  be_t   [1:0][NumBanks-1:0]            ram_be;
  quad_t [1:0][NumBanks-1:0]            ram_rdata;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumBanks; b++) begin
        logic [Lanes-1:0] rd_hit;
        logic [Lanes-1:0] wr_hit;
        logic [WordW-1:0] wr_word;

        for (int l = 0; l < Lanes; l++) begin
          rd_hit[l] = rd_fire[l] && (bank_of(rd_req_i[l].addr) == b[1:0]) &&
                      (rd_req_i[l].addr.half == h[0]);
          wr_hit[l] = wr_fire[l] && (bank_of(wr_req_i[l].addr) == b[1:0]) &&
                      (wr_req_i[l].addr.half == h[0]);
        end

        if (wr_hit[LaneLate]) begin
          wr_word         = word_of(wr_req_i[LaneLate].addr);
          ram_wdata[h][b] = wr_req_i[LaneLate].data;
          ram_be[h][b]    = wr_req_i[LaneLate].be;
        end else begin
          wr_word         = word_of(wr_req_i[LaneEarly].addr);
          ram_wdata[h][b] = wr_req_i[LaneEarly].data;
          ram_be[h][b]    = wr_req_i[LaneEarly].be;
        end

        ram_req[h][b] = (rd_hit != '0) || (wr_hit != '0);
        ram_we[h][b]  = wr_hit != '0;
        if (wr_hit != '0) begin
          ram_word[h][b] = wr_word;
        end else if (rd_hit[LaneLate]) begin
          ram_word[h][b] = word_of(rd_req_i[LaneLate].addr);
        end else begin
          ram_word[h][b] = word_of(rd_req_i[LaneEarly].addr);
        end
      end
    end
  end

  // BANKS
  mdr_plane_bank #(
    .NumBanks (NumBanks),
    .BankWords(BankWords),
    .Width    (QuadBits)
  ) u_bank (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_value_i(clear_value_i),
    .clear_rows_i (clear_rows_i),
    .req_i        (ram_req),
    .we_i         (ram_we),
    .word_i       (ram_word),
    .wdata_i      (ram_wdata),
    .be_i         (ram_be),
    .rdata_o      (ram_rdata)
  );

  // READ DATA
  // The bank holds every write taken before the read, because a read never
  // shares a cycle with a write of its bank. Data leaves from a register two
  // cycles after the read.
  logic           [Lanes-1:0] rd_busy_q;
  logic           [Lanes-1:0] rd_out_valid_q;
  mdr_quad_addr_t [Lanes-1:0] rd_addr_q;
  quad_t          [Lanes-1:0] rd_out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q      <= '0;
      rd_out_valid_q <= '0;
    end else begin
      rd_busy_q      <= rd_fire;
      rd_out_valid_q <= rd_busy_q;
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_read
    always_ff @(posedge clk_i) begin
      if (rd_fire[l]) begin
        rd_addr_q[l] <= rd_req_i[l].addr;
      end
      if (rd_busy_q[l]) begin
        rd_out_data_q[l] <= ram_rdata[rd_addr_q[l].half][bank_of(rd_addr_q[l])];
      end
    end

    assign rd_rsp_o[l].data_valid = rd_out_valid_q[l];
    assign rd_rsp_o[l].data       = rd_out_data_q[l];
  end

  always_comb begin
    pending_o = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (wr_req_i[l].valid) begin
        pending_o[wr_req_i[l].addr.half] = 1'b1;
      end
    end
  end

  assign idle_o = (rd_busy_q == '0) && (rd_out_valid_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !rd_rsp_o[LaneEarly].ready && !rd_rsp_o[LaneLate].ready &&
    !wr_rsp_o[LaneEarly].ready && !wr_rsp_o[LaneLate].ready);
  a_reads_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_fire[LaneEarly] && rd_fire[LaneLate]) |->
      !same_bank(rd_req_i[LaneEarly].addr, rd_req_i[LaneLate].addr));
  a_writes_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_fire[LaneEarly] && wr_fire[LaneLate]) |->
      !same_bank(wr_req_i[LaneEarly].addr, wr_req_i[LaneLate].addr));
  for (genvar l = 0; l < Lanes; l++) begin : g_assert_lane
    a_read_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_req_i[l].valid && !rd_rsp_o[l].ready) |=> rd_req_i[l].valid && $stable(rd_req_i[l].addr));
    a_write_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_req_i[l].valid && !wr_rsp_o[l].ready) |=> wr_req_i[l].valid && $stable(wr_req_i[l].addr));
    a_write_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_i[l].valid |-> !$isunknown({wr_req_i[l].addr, wr_req_i[l].be}));
    a_read_not_on_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_fire[l] |->
        !(wr_fire[LaneEarly] && same_bank(wr_req_i[LaneEarly].addr, rd_req_i[l].addr)) &&
        !(wr_fire[LaneLate] && same_bank(wr_req_i[LaneLate].addr, rd_req_i[l].addr)));
    a_read_addr_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i[l].valid |-> !$isunknown(rd_req_i[l].addr));
  end
`endif

endmodule
