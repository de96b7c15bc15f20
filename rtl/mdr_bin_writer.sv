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
  localparam int unsigned EvDepth    = 2;
  localparam int unsigned OutW       = $clog2(Cfg.WrOutstanding + 1);
  localparam int unsigned PageBeatW  = 8;

  typedef struct packed {
    logic [AddrW-1:0]      addr;
    logic [BlockW-1:0]     data;
    logic [BlockStrbW-1:0] strb;
  } evict_t;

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

  // SEND SIDE
  // An address is issued while the previous burst's data still runs, and up
  // to two bursts wait for their data in issue order.
  typedef struct packed {
    logic             ev;
    logic [BankW-1:0] bank;
    logic [3:0]       len;
  } burst_t;

  logic                         aw_valid_q;
  logic [AddrW-1:0]             aw_addr_q;
  burst_t                       aw_burst_q;
  logic [BankW-1:0]             issue_bank_q;
  logic [Slots-1:0]             bank_issued_q;
  logic                         ev_claimed_q;
  logic                         prefer_ev_q;
  logic [OutW-1:0]              outstanding_q;
  logic                         head_valid_q;
  burst_t                       head_q;
  logic                         next_valid_q;
  burst_t                       next_q;
  logic [BeatIdxW-1:0]          w_idx_q;

  logic                         ev_valid;
  evict_t                       ev_in;
  evict_t                       ev_head;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the assertions only.
  logic [$clog2(EvDepth+1)-1:0] ev_count;
  // verilator lint_on UNUSEDSIGNAL

  logic                         aw_fire;
  logic                         w_fire;
  logic                         w_last;
  logic                         w_done;
  logic                         drained;
  logic                         can_issue;
  logic                         rec_issuable;
  logic                         start_ev;
  logic                         start_rec;
  logic                         rd_valid;
  logic                         rd_ev;
  logic [BankW-1:0]             rd_bank;
  logic [BeatIdxW-1:0]          rd_idx;
  logic [Slots-1:0][DataW-1:0]  bank_rdata;

  assign aw_fire = aw_valid_q && wr_rsp_i.aw_ready;
  assign w_fire  = head_valid_q && wr_rsp_i.w_ready;
  assign w_last  = (w_idx_q == head_q.len);
  assign w_done  = w_fire && w_last;
  assign drained = !aw_valid_q && !head_valid_q;

  assign can_issue    = !aw_valid_q && !next_valid_q && !abort_i &&
                        (outstanding_q != OutW'(Cfg.WrOutstanding));
  assign rec_issuable = bank_closed_q[issue_bank_q] && !bank_issued_q[issue_bank_q];
  assign start_ev     = can_issue && ev_valid && !ev_claimed_q && (prefer_ev_q || !rec_issuable);
  assign start_rec    = can_issue && !start_ev && rec_issuable;

  // BEAT AHEAD
  // The bank RAM is read for the beat that W presents in the next cycle, so
  // that a burst never waits for its data.
  always_comb begin
    rd_valid = 1'b0;
    rd_ev    = head_q.ev;
    rd_bank  = head_q.bank;
    rd_idx   = '0;
    if (head_valid_q && !w_done) begin
      rd_valid = 1'b1;
      rd_idx   = w_fire ? w_idx_q + 1'b1 : w_idx_q;
    end else if (w_done && next_valid_q) begin
      rd_valid = 1'b1;
      rd_ev    = next_q.ev;
      rd_bank  = next_q.bank;
    end else if (aw_fire) begin
      rd_valid = 1'b1;
      rd_ev    = aw_burst_q.ev;
      rd_bank  = aw_burst_q.bank;
    end
  end

  // EVICTION QUEUE
  assign ev_in.addr = ev_addr_i;
  assign ev_in.data = ev_data_i;
  assign ev_in.strb = ev_strb_i;

  mdr_fifo #(
    .data_t(evict_t),
    .Depth (EvDepth)
  ) u_ev_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i && drained),
    .in_valid_i (ev_valid_i),
    .in_ready_o (ev_ready_o),
    .in_data_i  (ev_in),
    .out_valid_o(ev_valid),
    .out_ready_i(w_done && head_q.ev),
    .out_data_o (ev_head),
    .count_o    (ev_count)
  );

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
        if (w_done && !head_q.ev) begin
          bank_closed_q[head_q.bank] <= 1'b0;
        end
      end
    end
  end

  // SEND CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q    <= 1'b0;
      aw_addr_q     <= '0;
      aw_burst_q    <= '0;
      issue_bank_q  <= '0;
      bank_issued_q <= '0;
      ev_claimed_q  <= 1'b0;
      prefer_ev_q   <= 1'b0;
      outstanding_q <= '0;
      head_valid_q  <= 1'b0;
      head_q        <= '0;
      next_valid_q  <= 1'b0;
      next_q        <= '0;
      w_idx_q       <= '0;
    end else begin
      // address
      if (start_ev) begin
        aw_valid_q      <= 1'b1;
        aw_addr_q       <= ev_head.addr;
        aw_burst_q.ev   <= 1'b1;
        aw_burst_q.bank <= '0;
        aw_burst_q.len  <= 4'(BlockBeats - 1);
        ev_claimed_q    <= 1'b1;
        prefer_ev_q     <= 1'b0;
      end else if (start_rec) begin
        aw_valid_q                  <= 1'b1;
        aw_addr_q                   <= bank_addr_q[issue_bank_q];
        aw_burst_q.ev               <= 1'b0;
        aw_burst_q.bank             <= issue_bank_q;
        aw_burst_q.len              <= bank_len_q[issue_bank_q];
        bank_issued_q[issue_bank_q] <= 1'b1;
        issue_bank_q                <= next_bank(issue_bank_q);
        prefer_ev_q                 <= 1'b1;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end

      // bursts waiting for data
      if (w_done) begin
        head_valid_q <= next_valid_q || aw_fire;
        head_q       <= next_valid_q ? next_q : aw_burst_q;
        next_valid_q <= next_valid_q && aw_fire;
        next_q       <= aw_burst_q;
        if (head_q.ev) begin
          ev_claimed_q <= 1'b0;
        end else begin
          bank_issued_q[head_q.bank] <= 1'b0;
        end
      end else if (aw_fire) begin
        if (head_valid_q) begin
          next_valid_q <= 1'b1;
          next_q       <= aw_burst_q;
        end else begin
          head_valid_q <= 1'b1;
          head_q       <= aw_burst_q;
        end
      end
      if (w_done) begin
        w_idx_q <= '0;
      end else if (w_fire) begin
        w_idx_q <= w_idx_q + 1'b1;
      end

      if (abort_i && drained) begin
        bank_issued_q <= '0;
        ev_claimed_q  <= 1'b0;
      end

      if (aw_fire && !wr_rsp_i.b_valid) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!aw_fire && wr_rsp_i.b_valid) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // REQUEST
  typedef logic [BlockBeats-1:0][DataW-1:0] ev_beats_t;
  typedef logic [BlockBeats-1:0][StrbW-1:0] ev_strbs_t;

  ev_beats_t ev_beats;
  ev_strbs_t ev_strbs;

  assign ev_beats = ev_beats_t'(ev_head.data);
  assign ev_strbs = ev_strbs_t'(ev_head.strb);

  always_comb begin
    wr_req_o          = '0;
    wr_req_o.aw_addr  = aw_addr_q;
    wr_req_o.aw_len   = aw_burst_q.len;
    wr_req_o.aw_valid = aw_valid_q;
    wr_req_o.w_valid  = head_valid_q;
    wr_req_o.w_last   = w_last;
    if (head_q.ev) begin
      wr_req_o.w_data = ev_beats[w_idx_q[1:0]];
      wr_req_o.w_strb = ev_strbs[w_idx_q[1:0]];
    end else begin
      wr_req_o.w_data = bank_rdata[head_q.bank];
      wr_req_o.w_strb = '1;
    end
  end

  assign idle_o = drained && (fill_count_q == '0) && (bank_closed_q == '0) && !ev_valid &&
                  (outstanding_q == '0);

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
  a_ev_beats : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_i && ev_ready_o |-> ev_addr_i[5:0] == '0);
  a_queue_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_valid_q |-> head_valid_q);
  a_fill_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_push |-> !bank_closed_q[fill_bank_q] && !(rd_valid && !rd_ev && (rd_bank == fill_bank_q)));
  a_ev_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_count <= ($clog2(EvDepth + 1))'(EvDepth));
`endif

endmodule
