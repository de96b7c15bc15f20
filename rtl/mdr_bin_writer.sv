// Write client of the binner: write-combining record bursts and bin block evictions.
module mdr_bin_writer
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      wr_req_t = mdr_wr_req_t,
  parameter type      wr_rsp_t = mdr_wr_rsp_t,
  localparam int unsigned BlockW     = 512,
  localparam int unsigned BlockStrbW = BlockW / 8
) (
  input  logic                  clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset synchronously in their disable condition.
  input  logic                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                  abort_i,

  // Record beats in address order
  input  logic                  beat_valid_i,
  output logic                  beat_ready_o,
  input  logic [AddrW-1:0]      beat_addr_i,
  input  logic [DataW-1:0]      beat_data_i,
  input  logic                  flush_i,

  // Block evictions
  input  logic                  ev_valid_i,
  output logic                  ev_ready_o,
  input  logic [AddrW-1:0]      ev_addr_i,
  input  logic [BlockW-1:0]     ev_data_i,
  input  logic [BlockStrbW-1:0] ev_strb_i,

  output wr_req_t               wr_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Bus errors reach the command processor through the arbiter.
  input  wr_rsp_t               wr_rsp_i,
  // verilator lint_on UNUSEDSIGNAL

  output logic                  idle_o
);

  localparam int unsigned Banks      = 3;
  localparam int unsigned BankW      = $clog2(Banks);
  localparam int unsigned Slots      = 2 ** BankW;  // bank state padded to the pointer range
  localparam int unsigned MaxBeats   = 16;
  localparam int unsigned BeatIdxW   = $clog2(MaxBeats);
  localparam int unsigned FillW      = BeatIdxW + 1;
  localparam int unsigned BlockBeats = BlockW / DataW;
  localparam int unsigned BlockBeatW = $clog2(BlockBeats);
  localparam int unsigned WordsPer   = DataW / 32;  // words a beat
  localparam int unsigned EvBeats    = 16;
  localparam int unsigned EvPtrW     = $clog2(EvBeats);
  localparam int unsigned EvCntW     = $clog2(EvBeats + 1);
  localparam int unsigned Bursts     = 3;           // issued and not yet through W
  localparam int unsigned BurstPtrW  = $clog2(Bursts);
  localparam int unsigned BurstSlots = 2 ** BurstPtrW;  // queue padded to the pointer range
  localparam int unsigned BurstCntW  = $clog2(BurstSlots + 1);
  localparam int unsigned AwAhead    = 2;           // issued and not yet through AW
  localparam int unsigned Reserve    = 2;           // response slots kept for a waiting record burst
  localparam int unsigned Lead       = 2;           // W beats queued when the next burst issues
  localparam int unsigned AheadW     = $clog2(Bursts * MaxBeats + 1);
  localparam int unsigned OutW       = $clog2(Cfg.WrOutstanding + 1);
  localparam int unsigned PageBeatW  = 8;

  function automatic logic [BankW-1:0] next_bank(input logic [BankW-1:0] bank);
    return (bank == BankW'(Banks - 1)) ? '0 : bank + 1'b1;
  endfunction

  // FILL SIDE
  logic [BankW-1:0]            fill_bank_q;
  logic [FillW-1:0]            fill_count_q;
  logic [AddrW-1:0]            fill_addr_q;
  logic [Slots-1:0]            bank_closed_q;
  logic [Slots-1:0][AddrW-1:0] bank_addr_q;
  logic [Slots-1:0][3:0]       bank_len_q;
  logic                        live_q;

  logic             discont;
  logic             beat_push;
  logic             page_last;
  logic [FillW-1:0] fill_count_next;
  logic [AddrW-1:0] run_addr;
  logic             close_run;

  assign discont         = (fill_count_q != '0) &&
                           (beat_addr_i != fill_addr_q + AddrW'({fill_count_q, 4'b0}));
  assign beat_ready_o    = live_q && !abort_i && !bank_closed_q[fill_bank_q] && !discont;
  assign beat_push       = beat_valid_i && beat_ready_o;
  assign page_last       = (beat_addr_i[4+:PageBeatW] == '1);
  assign fill_count_next = fill_count_q + FillW'(beat_push);
  assign run_addr        = (fill_count_q == '0) ? beat_addr_i : fill_addr_q;

  // A run closes at 16 beats, at the end of a page, before a beat that does
  // not follow it, and on flush.
  assign close_run = (fill_count_next != '0) &&
                     ((beat_push && (fill_count_next == FillW'(MaxBeats) || page_last)) ||
                      (beat_valid_i && discont) ||
                      flush_i);

  // EVICTION BEATS
  // An eviction is split into the beats that hold appended words, and each
  // such beat is written as a burst of its own with word strobes. A block
  // opened for one new entry so costs one beat. Beats leave in push order,
  // so the eviction beat at the head of W is always the one at the retire
  // pointer. Room for a whole block is kept free, because the cache commits
  // to a push a cycle before it knows how many beats the victim has.
  typedef struct packed {
    logic [AddrW-5:0]        addr16;  // 16-byte units
    logic [WordsPer-1:0] words;
    logic [DataW-1:0]        data;
  } ev_beat_t;

  ev_beat_t [EvBeats-1:0] ev_q;
  logic [EvPtrW-1:0]      ev_wr_ptr_q;
  logic [EvPtrW-1:0]      ev_iss_ptr_q;
  logic [EvPtrW-1:0]      ev_ret_ptr_q;
  logic [EvCntW-1:0]      ev_count_q;  // held until written
  logic [EvCntW-1:0]      ev_wait_q;   // not issued yet

  logic                                  ev_push;
  logic [BlockBeats-1:0]                 ev_used;
  logic [BlockBeats-1:0][EvPtrW-1:0]     ev_slot;
  logic [BlockBeatW:0]                   ev_used_count;

  assign ev_ready_o = live_q &&
                      (ev_count_q <= EvCntW'(EvBeats - BlockBeats));
  assign ev_push    = ev_valid_i && ev_ready_o;

  // Each used beat takes the next entry after the used beats below it
  always_comb begin
    ev_used_count = '0;
    for (int unsigned b = 0; b < BlockBeats; b++) begin
      ev_used[b]    = |ev_strb_i[b*StrbW+:StrbW];
      ev_slot[b]    = ev_wr_ptr_q + EvPtrW'(ev_used_count);
      ev_used_count = ev_used_count + (BlockBeatW + 1)'(ev_used[b]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < BlockBeats; b++) begin
      if (ev_push && ev_used[b]) begin
        ev_q[ev_slot[b]].addr16 <= {ev_addr_i[AddrW-1:6], BlockBeatW'(b)};
        ev_q[ev_slot[b]].data   <= ev_data_i[b*DataW+:DataW];
        for (int unsigned w = 0; w < WordsPer; w++) begin
          ev_q[ev_slot[b]].words[w] <= ev_strb_i[b*StrbW+4*w];
        end
      end
    end
  end

  // BURST QUEUE
  // Issued bursts wait here for their address and then their data, in issue
  // order. A burst issues when W has at most two beats left before it, which
  // is just enough for one-beat evictions to follow each other every cycle.
  // Issuing any earlier would hold a response slot without moving data. The
  // entries load without depending on the port's ready.
  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [3:0]       len;
    logic             ev;
    logic [BankW-1:0] bank;
  } burst_t;

  burst_t [BurstSlots-1:0] burst_q;
  logic [BurstPtrW-1:0] bq_wr_ptr_q;
  logic [BurstPtrW-1:0] bq_aw_ptr_q;
  logic [BurstPtrW-1:0] bq_w_ptr_q;
  logic [BurstCntW-1:0] aw_count_q;  // issued, address not taken
  logic [BurstCntW-1:0] w_count_q;   // address taken, data not done
  logic [BankW-1:0]     issue_bank_q;
  logic [Slots-1:0]     bank_issued_q;
  logic [OutW-1:0]      outstanding_q;
  logic [BeatIdxW-1:0]  w_idx_q;
  logic [AheadW-1:0]    ahead_q;     // W beats issued and not yet taken

  burst_t               aw_burst;
  logic                 head_ev;
  logic [BankW-1:0]     head_bank;
  logic [3:0]           head_len;
  burst_t               new_burst;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 w_last;
  logic                 w_done;
  logic                 drained;
  logic                 can_issue;
  logic                 rec_issuable;
  logic                 ev_issuable;
  logic                 start_ev;
  logic                 start_rec;
  logic                 start;
  logic [OutW:0]        out_room;
  logic [BurstCntW-1:0] aw_kept;

  assign aw_burst  = burst_q[bq_aw_ptr_q];
  assign head_ev   = burst_q[bq_w_ptr_q].ev;
  assign head_bank = burst_q[bq_w_ptr_q].bank;
  assign head_len  = burst_q[bq_w_ptr_q].len;
  assign aw_fire   = (aw_count_q != '0) && wr_rsp_i.aw_ready;
  assign w_fire    = (w_count_q != '0) && wr_rsp_i.w_ready;
  assign w_last    = (w_idx_q == head_len);
  assign w_done    = w_fire && w_last;
  assign drained   = (aw_count_q == '0) && (w_count_q == '0);

  assign can_issue    = !abort_i && (aw_count_q < BurstCntW'(AwAhead)) &&
                        (ahead_q <= AheadW'(Lead)) &&
                        ((aw_count_q + w_count_q) < BurstCntW'(Bursts)) &&
                        ((OutW + 1)'(outstanding_q) + (OutW + 1)'(aw_count_q) <
                         (OutW + 1)'(Cfg.WrOutstanding));
  assign rec_issuable = bank_closed_q[issue_bank_q] && !bank_issued_q[issue_bank_q];
  assign ev_issuable  = (ev_wait_q != '0);
  assign out_room     = (OutW + 1)'(Cfg.WrOutstanding) - (OutW + 1)'(outstanding_q) -
                        (OutW + 1)'(aw_count_q);

  // ISSUE ORDER
  // Evictions go first, so that the cache and the intake behind it never wait
  // while a long record burst holds W. A one-beat eviction holds a response
  // slot for as long as a 16-beat record burst, though, so when slots run
  // short a waiting record burst goes first and keeps W busy on one slot.
  assign start_ev     = can_issue && ev_issuable &&
                        (!rec_issuable || (out_room > (OutW + 1)'(Reserve)));
  assign start_rec    = can_issue && !start_ev && rec_issuable;
  assign start        = start_ev || start_rec;

  always_comb begin
    new_burst = '0;
    if (start_ev) begin
      new_burst.addr = {ev_q[ev_iss_ptr_q].addr16, 4'b0};
      new_burst.ev   = 1'b1;
    end else begin
      new_burst.addr = bank_addr_q[issue_bank_q];
      new_burst.len  = bank_len_q[issue_bank_q];
      new_burst.bank = issue_bank_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      burst_q[bq_wr_ptr_q] <= new_burst;
    end
  end

  // An abort keeps the address already on the port and drops the issued
  // bursts behind it, which the port has not seen.
  assign aw_kept = ((aw_count_q != '0) && !aw_fire) ? BurstCntW'(1) : '0;

  // BEAT AHEAD
  // The bank RAM is read for the beat that W presents in the next cycle, so
  // that a burst never waits for its data.
  logic                        rd_valid;
  logic                        rd_ev;
  logic [BankW-1:0]            rd_bank;
  logic [BeatIdxW-1:0]         rd_idx;
  logic [Slots-1:0][DataW-1:0] bank_rdata;

  always_comb begin
    rd_valid = 1'b0;
    rd_ev    = head_ev;
    rd_bank  = head_bank;
    rd_idx   = '0;
    if ((w_count_q != '0) && !w_done) begin
      rd_valid = 1'b1;
      rd_idx   = w_fire ? w_idx_q + 1'b1 : w_idx_q;
    end else if (w_done && (w_count_q > BurstCntW'(1))) begin
      rd_valid = 1'b1;
      rd_ev    = burst_q[bq_w_ptr_q + 1'b1].ev;
      rd_bank  = burst_q[bq_w_ptr_q + 1'b1].bank;
    end else if (aw_fire) begin
      rd_valid = 1'b1;
      rd_ev    = aw_burst.ev;
      rd_bank  = aw_burst.bank;
    end
  end

  // RECORD BANKS
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    localparam logic [BankW-1:0] Bank = b;

    logic                wr;
    logic                rd;
    logic [BeatIdxW-1:0] addr;

    assign wr   = beat_push && (fill_bank_q == Bank);
    assign rd   = rd_valid && !rd_ev && (rd_bank == Bank);
    assign addr = wr ? fill_count_q[BeatIdxW-1:0] : rd_idx;

    mdr_ram_sp #(
      .Words(MaxBeats),
      .Width(DataW)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (wr || rd),
      .we_i   (wr),
      .addr_i (addr),
      .wdata_i(beat_data_i),
      .wmask_i({DataW{1'b1}}),
      .rdata_o(bank_rdata[b])
    );
  end

  for (genvar b = Banks; b < Slots; b++) begin : g_no_bank
    assign bank_rdata[b] = '0;
  end

  // FILL CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      fill_bank_q   <= '0;
      fill_count_q  <= '0;
      fill_addr_q   <= '0;
      bank_closed_q <= '0;
      bank_addr_q   <= '0;
      bank_len_q    <= '0;
    end else begin
      live_q <= 1'b1;
      if (abort_i && drained) begin
        fill_count_q  <= '0;
        bank_closed_q <= '0;
        fill_bank_q   <= issue_bank_q;
      end else begin
        if (beat_push && (fill_count_q == '0)) begin
          fill_addr_q <= beat_addr_i;
        end
        if (close_run) begin
          bank_closed_q[fill_bank_q] <= 1'b1;
          bank_addr_q[fill_bank_q]   <= run_addr;
          bank_len_q[fill_bank_q]    <= 4'(fill_count_next - 1'b1);
          fill_bank_q                <= next_bank(fill_bank_q);
          fill_count_q               <= '0;
        end else begin
          fill_count_q <= fill_count_next;
        end
        if (w_done && !head_ev) begin
          bank_closed_q[head_bank] <= 1'b0;
        end
      end
    end
  end

  // EVICTION CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_wr_ptr_q  <= '0;
      ev_iss_ptr_q <= '0;
      ev_ret_ptr_q <= '0;
      ev_count_q   <= '0;
      ev_wait_q    <= '0;
    end else if (abort_i && drained) begin
      ev_wr_ptr_q  <= '0;
      ev_iss_ptr_q <= '0;
      ev_ret_ptr_q <= '0;
      ev_count_q   <= '0;
      ev_wait_q    <= '0;
    end else begin
      if (start_ev) begin
        ev_iss_ptr_q <= ev_iss_ptr_q + 1'b1;
      end
      if (w_done && head_ev) begin
        ev_ret_ptr_q <= ev_ret_ptr_q + 1'b1;
      end
      if (ev_push) begin
        ev_wr_ptr_q <= ev_wr_ptr_q + EvPtrW'(ev_used_count);
      end
      ev_count_q <= ev_count_q + (ev_push ? EvCntW'(ev_used_count) : '0) -
                    EvCntW'(w_done && head_ev);
      ev_wait_q  <= ev_wait_q + (ev_push ? EvCntW'(ev_used_count) : '0) - EvCntW'(start_ev);
    end
  end

  // SEND CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_wr_ptr_q   <= '0;
      bq_aw_ptr_q   <= '0;
      bq_w_ptr_q    <= '0;
      aw_count_q    <= '0;
      w_count_q     <= '0;
      issue_bank_q  <= '0;
      bank_issued_q <= '0;
      outstanding_q <= '0;
      w_idx_q       <= '0;
      ahead_q       <= '0;
    end else begin
      // issue
      if (start) begin
        bq_wr_ptr_q <= bq_wr_ptr_q + 1'b1;
      end
      if (start_rec) begin
        bank_issued_q[issue_bank_q] <= 1'b1;
        issue_bank_q                <= next_bank(issue_bank_q);
      end

      // address and data
      if (aw_fire) begin
        bq_aw_ptr_q <= bq_aw_ptr_q + 1'b1;
      end
      if (w_done) begin
        bq_w_ptr_q <= bq_w_ptr_q + 1'b1;
        if (!head_ev) begin
          bank_issued_q[head_bank] <= 1'b0;
        end
      end
      if (abort_i) begin
        aw_count_q  <= aw_kept;
        bq_wr_ptr_q <= bq_aw_ptr_q + BurstPtrW'(aw_fire) + BurstPtrW'(aw_kept);
      end else begin
        aw_count_q <= aw_count_q + BurstCntW'(start) - BurstCntW'(aw_fire);
      end
      w_count_q <= w_count_q + BurstCntW'(aw_fire) - BurstCntW'(w_done);
      if (w_done) begin
        w_idx_q <= '0;
      end else if (w_fire) begin
        w_idx_q <= w_idx_q + 1'b1;
      end
      ahead_q <= ahead_q + (start ? AheadW'(new_burst.len) + 1'b1 : '0) - AheadW'(w_fire);

      if (abort_i && drained) begin
        bank_issued_q <= '0;
        ahead_q       <= '0;
      end

      if (aw_fire && !wr_rsp_i.b_valid) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!aw_fire && wr_rsp_i.b_valid) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // REQUEST
  logic [DataW-1:0]    ev_data;
  logic [WordsPer-1:0] ev_words;
  logic [StrbW-1:0]    ev_strb;

  assign ev_data  = ev_q[ev_ret_ptr_q].data;
  assign ev_words = ev_q[ev_ret_ptr_q].words;

  always_comb begin
    for (int unsigned w = 0; w < WordsPer; w++) begin
      ev_strb[4*w+:4] = {4{ev_words[w]}};
    end
  end

  always_comb begin
    wr_req_o          = '0;
    wr_req_o.aw_addr  = aw_burst.addr;
    wr_req_o.aw_len   = aw_burst.len;
    wr_req_o.aw_valid = (aw_count_q != '0);
    wr_req_o.w_valid  = (w_count_q != '0);
    wr_req_o.w_last   = w_last;
    if (head_ev) begin
      wr_req_o.w_data = ev_data;
      wr_req_o.w_strb = ev_strb;
    end else begin
      wr_req_o.w_data = bank_rdata[head_bank];
      wr_req_o.w_strb = '1;
    end
  end

  assign idle_o = drained && (fill_count_q == '0) && (bank_closed_q == '0) &&
                  (ev_count_q == '0) && (outstanding_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.aw_valid && !wr_rsp_i.aw_ready |=>
      wr_req_o.aw_valid && $stable(wr_req_o.aw_addr) && $stable(wr_req_o.aw_len));
  a_w_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.w_valid && !wr_rsp_i.w_ready |=>
      wr_req_o.w_valid && $stable(wr_req_o.w_data) && $stable(wr_req_o.w_strb) &&
      $stable(wr_req_o.w_last));
  a_no_4k_cross : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.aw_valid |->
      ({1'b0, wr_req_o.aw_addr[11:4]} + 9'(wr_req_o.aw_len)) < 9'd256);
  a_aw_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.aw_valid |-> wr_req_o.aw_addr[3:0] == '0);
  a_b_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_i.b_valid |-> (outstanding_q != '0) || aw_fire);
  a_outstanding_max : assert property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding_q <= OutW'(Cfg.WrOutstanding));
  a_ev_block : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_push |-> (ev_addr_i[5:0] == '0) && (ev_used != '0));
  a_ev_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ev_count_q <= EvCntW'(EvBeats)) && (ev_wait_q <= ev_count_q));
  a_burst_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_count_q <= BurstCntW'(AwAhead)) &&
    ((BurstCntW + 1)'(aw_count_q) + (BurstCntW + 1)'(w_count_q) <= (BurstCntW + 1)'(Bursts)));
  a_ev_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.w_valid && head_ev |-> (ev_count_q != ev_wait_q) && (head_len == '0) &&
      (ev_words != '0));
  a_fill_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_push |-> !bank_closed_q[fill_bank_q] &&
      !(rd_valid && !rd_ev && (rd_bank == fill_bank_q)));
`endif

endmodule
