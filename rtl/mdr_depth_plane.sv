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
  output logic [1:0]                 pending_o,      // a write to the half is not yet in its bank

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

  // WRITE REGISTERS
  // Each bank takes its writes through a register of its own, so that the
  // write ports reach only registers and the macro pins see no port. The
  // register writes its bank in any cycle without a read of the bank. A read
  // never shares a cycle with a new write of its bank, so the register is
  // free again whenever the next write of its bank arrives, and a read that
  // finds it full takes its bytes from it.
  logic  [1:0][NumBanks-1:0]            slot_valid_q;
  logic  [1:0][NumBanks-1:0][WordW-1:0] slot_word_q;
  quad_t [1:0][NumBanks-1:0]            slot_data_q;
  be_t   [1:0][NumBanks-1:0]            slot_be_q;
  logic  [1:0][NumBanks-1:0]            slot_load;
  logic  [1:0][NumBanks-1:0]            slot_take;
  logic  [1:0][NumBanks-1:0]            slot_late;

  // BANK ACCESS
  logic  [1:0][NumBanks-1:0]            bank_rd;
  logic  [1:0][NumBanks-1:0][WordW-1:0] bank_rd_word;
  logic  [1:0][NumBanks-1:0]            bank_wr;
  quad_t [1:0][NumBanks-1:0]            bank_rdata;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumBanks; b++) begin
        logic [Lanes-1:0] rd_hit;
        logic [Lanes-1:0] wr_want;

        for (int l = 0; l < Lanes; l++) begin
          rd_hit[l]  = rd_fire[l] && (bank_of(rd_req_i[l].addr) == b[1:0]) &&
                       (rd_req_i[l].addr.half == h[0]);
          wr_want[l] = wr_req_i[l].valid && (bank_of(wr_req_i[l].addr) == b[1:0]) &&
                       (wr_req_i[l].addr.half == h[0]);
        end

        bank_rd[h][b]      = rd_hit != '0;
        bank_rd_word[h][b] = rd_hit[LaneLate] ? word_of(rd_req_i[LaneLate].addr) :
                                                word_of(rd_req_i[LaneEarly].addr);
        bank_wr[h][b]      = slot_valid_q[h][b] && !bank_rd[h][b];

        // The late lane's write wins the bank, as at the ready
        slot_late[h][b] = wr_want[LaneLate];
        slot_load[h][b] = wr_want != '0;
        slot_take[h][b] = (wr_want[LaneLate] && wr_fire[LaneLate]) ||
                          (wr_want[LaneEarly] && wr_fire[LaneEarly]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (slot_take[h][b]) begin
            slot_valid_q[h][b] <= 1'b1;
          end else if (bank_wr[h][b]) begin
            slot_valid_q[h][b] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_slot_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_slot_bank
      always_ff @(posedge clk_i) begin
        if (slot_load[h][b]) begin
          if (slot_late[h][b]) begin
            slot_word_q[h][b] <= word_of(wr_req_i[LaneLate].addr);
            slot_data_q[h][b] <= wr_req_i[LaneLate].data;
            slot_be_q[h][b]   <= wr_req_i[LaneLate].be;
          end else begin
            slot_word_q[h][b] <= word_of(wr_req_i[LaneEarly].addr);
            slot_data_q[h][b] <= wr_req_i[LaneEarly].data;
            slot_be_q[h][b]   <= wr_req_i[LaneEarly].be;
          end
        end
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
    .wr_word_i    (slot_word_q),
    .wdata_i      (slot_data_q),
    .be_i         (slot_be_q),
    .rdata_o      (bank_rdata)
  );

  // READ DATA
  // The bank and its write register hold every write taken before the read,
  // because a read never shares a cycle with a new write of its bank. The
  // register keeps its write through the cycle after such a read, when its
  // bytes are merged. Data leaves from a register two cycles after the read.
  logic           [Lanes-1:0] rd_busy_q;
  logic           [Lanes-1:0] rd_out_valid_q;
  mdr_quad_addr_t [Lanes-1:0] rd_addr_q;
  logic           [Lanes-1:0] rd_slot_hit_q;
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
    logic [1:0]       rd_bank;
    logic             rd_half;
    logic [1:0]       busy_bank;
    logic             busy_half;
    be_t              slot_be;

    assign rd_bank   = bank_of(rd_req_i[l].addr);
    assign rd_half   = rd_req_i[l].addr.half;
    assign busy_bank = bank_of(rd_addr_q[l]);
    assign busy_half = rd_addr_q[l].half;
    assign slot_be   = rd_slot_hit_q[l] ? slot_be_q[busy_half][busy_bank] : '0;

    always_ff @(posedge clk_i) begin
      if (rd_fire[l]) begin
        rd_addr_q[l]     <= rd_req_i[l].addr;
        rd_slot_hit_q[l] <= slot_valid_q[rd_half][rd_bank] &&
                            (slot_word_q[rd_half][rd_bank] == word_of(rd_req_i[l].addr));
      end
      if (rd_busy_q[l]) begin
        rd_out_data_q[l] <= merge_quad_bytes(bank_rdata[busy_half][busy_bank],
                                        slot_data_q[busy_half][busy_bank], slot_be);
      end
    end

    assign rd_rsp_o[l].data_valid = rd_out_valid_q[l];
    assign rd_rsp_o[l].data       = rd_out_data_q[l];
  end

  // A half is pending while a write to it waits at a port or in a register
  always_comb begin
    pending_o = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (wr_req_i[l].valid) begin
        pending_o[wr_req_i[l].addr.half] = 1'b1;
      end
    end
    for (int h = 0; h < 2; h++) begin
      if (slot_valid_q[h] != '0) begin
        pending_o[h] = 1'b1;
      end
    end
  end

  assign idle_o = (rd_busy_q == '0) && (rd_out_valid_q == '0) && (slot_valid_q == '0);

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
  for (genvar h = 0; h < 2; h++) begin : g_assert_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_assert_bank
      a_slot_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_take[h][b] |-> (!slot_valid_q[h][b] || bank_wr[h][b]));
      a_slot_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (slot_valid_q[h][b] && bank_rd[h][b]) |=> (slot_valid_q[h][b] && $stable(slot_data_q[h][b])));
    end
  end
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
