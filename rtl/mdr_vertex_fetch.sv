// Vertex reads in index order for the vertex store, with a cache of stored vertices keyed by index.
module mdr_vertex_fetch
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t    Cfg        = MdrDefaultCfg,
  parameter type         rd_req_t   = mdr_rd_req_t,
  parameter type         rd_rsp_t   = mdr_rd_rsp_t,
  parameter int unsigned Slots      = 10,  // vertex store, at least the cache entries and two
  parameter int unsigned BufBeats   = 128, // vertex beat buffer, two banks of macros
  parameter int unsigned OrderDepth = 64,  // elements between request and decode
  parameter int unsigned MaxBurst   = 16,  // beats per burst of a vertex run
  parameter int unsigned QueueDepth = 4,   // decoded elements ahead of the assembly, a power of two
  localparam int unsigned SlotW     = $clog2(Slots)
) (
  input  logic             clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic             rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic             abort_i,

  // Index elements
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [31:0]      in_index_i,
  input  logic             in_restart_i,
  input  logic             in_empty_i,
  input  logic             in_first_i,
  input  logic             in_last_i,
  input  logic [31:0]      in_count_i,
  input  logic [AddrW-1:0] in_vertex_base_i,
  input  logic [11:0]      in_stride_i,
  input  logic [3:0]       in_attr_count_i,
  input  logic             in_indexed_i,

  // Vertex read client
  output rd_req_t          rd_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // Bus errors are reported by the arbiter, and bursts are counted in beats
  input  rd_rsp_t          rd_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Vertex elements in index order, by store slot
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [SlotW-1:0] out_slot_o,
  output logic             out_restart_o,
  output logic             out_empty_o,
  output logic             out_last_o,

  // Store write of a decoded vertex, in the cycle its element is taken
  output logic             store_write_o,
  output logic [SlotW-1:0] store_slot_o,
  output mdr_vertex_t      store_vertex_o,
  input  logic [Slots-1:0] held_slots_i,   // slots the assembly still reads

  output logic             idle_o
);

  localparam int unsigned Entries     = (Cfg.VertexCache > 1) ? Cfg.VertexCache : 2;
  localparam int unsigned EntryW      = $clog2(Entries);
  localparam int unsigned BufCountW   = $clog2(BufBeats + 1);
  localparam int unsigned BeatIdxW    = AddrW - 4;
  localparam int unsigned SpanW       = 44;  // bytes of a run, count times stride
  localparam int unsigned RunLeftW    = SpanW - 4;
  localparam int unsigned BurstW      = $clog2(MaxBurst + 1);
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  typedef struct packed {
    logic              hit;
    logic              fill;         // a miss that the cache keeps
    logic              first;        // first element of a draw
    logic              shared;       // first beat is the final beat of the vertex before
    logic              restart;
    logic              empty;
    logic              last;
    logic [EntryW-1:0] entry;
    logic [2:0]        beats;
    logic [1:0]        word_offset;
    logic [3:0]        attr_count;
  } order_t;

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [3:0]       len;
  } ar_t;

  // ADDRESS STAGE
  logic             a_valid_q;
  logic [31:0]      a_index_q;
  logic             a_restart_q;
  logic             a_empty_q;
  logic             a_first_q;
  logic             a_last_q;
  logic [31:0]      a_count_q;
  logic [AddrW-1:0] a_vertex_base_q;
  logic [11:0]      a_stride_q;
  logic [3:0]       a_attr_count_q;
  logic             a_indexed_q;
  logic             a_ready;

  assign in_ready_o = (!a_valid_q || a_ready) && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (abort_i) begin
      a_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      a_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      a_index_q       <= in_index_i;
      a_restart_q     <= in_restart_i;
      a_empty_q       <= in_empty_i;
      a_first_q       <= in_first_i;
      a_last_q        <= in_last_i;
      a_count_q       <= in_count_i;
      a_vertex_base_q <= in_vertex_base_i;
      a_stride_q      <= in_stride_i;
      a_attr_count_q  <= in_attr_count_i;
      a_indexed_q     <= in_indexed_i;
    end
  end

  logic [AddrW-1:0] a_addr;

  assign a_addr = a_vertex_base_q + AddrW'(a_index_q * {20'd0, a_stride_q});

  // Plain draws whose vertices follow each other with less than a beat
  // between them are read as one run of long bursts. Then at most one beat is
  // shared by two neighbouring vertices and no beat of the run goes unused.
  logic [12:0] a_gap;
  logic        a_stream;
  logic        a_run_start;
  logic        run_busy;

  assign a_gap       = {1'b0, a_stride_q} - {7'd0, a_attr_count_q, 2'b00} - 13'd16;
  assign a_stream    = !a_indexed_q && !a_restart_q && !a_empty_q &&
                       (a_attr_count_q <= 4'(MaxAttrs)) && (a_gap[12:4] == '0);
  assign a_run_start = a_valid_q && a_first_q && a_stream;

  // REQUEST STAGE
  logic             b_valid_q;
  logic [31:0]      b_index_q;
  logic             b_restart_q;
  logic             b_empty_q;
  logic             b_first_q;
  logic             b_last_q;
  logic [AddrW-1:0] b_addr_q;
  logic [3:0]       b_attr_count_q;
  logic             b_indexed_q;
  logic             b_stream_q;
  logic             b_second_q;   // first burst sent, second burst of a page split pending
  logic             b_done;

  // A run starts only once the run before it has issued all its bursts
  assign a_ready = (!b_valid_q || b_done) && !(a_run_start && run_busy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (abort_i) begin
      b_valid_q <= 1'b0;
    end else if (a_valid_q && a_ready) begin
      b_valid_q <= 1'b1;
    end else if (b_done) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q && a_ready) begin
      b_index_q      <= a_index_q;
      b_restart_q    <= a_restart_q;
      b_empty_q      <= a_empty_q;
      b_first_q      <= a_first_q;
      b_last_q       <= a_last_q;
      b_addr_q       <= a_addr;
      b_attr_count_q <= a_attr_count_q;
      b_indexed_q    <= a_indexed_q;
      b_stream_q     <= a_stream;
    end
  end

  // Burst split
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat and page of the last byte matter
  logic [AddrW-1:0] b_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0]       b_beats;
  logic [2:0]       b_page_beats;
  logic             b_split;

  assign b_end        = b_addr_q + {26'd0, b_attr_count_q, 2'b00} + AddrW'(15);
  assign b_beats      = 3'(b_end[AddrW-1:4] - b_addr_q[AddrW-1:4]) + 3'd1;
  assign b_split      = (b_end[AddrW-1:12] != b_addr_q[AddrW-1:12]);
  assign b_page_beats = 3'(9'd256 - {1'b0, b_addr_q[11:4]});

  // CACHE TAGS
  logic [Entries-1:0]       tag_valid_q;
  logic [Entries-1:0][31:0] tag_index_q;
  logic [EntryW-1:0]        alloc_q;
  logic [Entries-1:0]       tag_match;
  logic                     b_hit;
  logic [EntryW-1:0]        hit_entry;

  always_comb begin
    hit_entry = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      tag_match[e] = tag_valid_q[e] && (tag_index_q[e] == b_index_q);
      if (tag_match[e]) begin
        hit_entry = EntryW'(e);
      end
    end
  end

  assign b_hit = b_indexed_q && !b_first_q && !b_restart_q && !b_empty_q && (|tag_match);

  // Requests
  logic                   order_in_ready;
  logic [OrderCountW-1:0] order_count;
  logic                   order_push;
  logic                   order_pop;
  order_t                 order_in;
  logic                   ar_slot_free;
  logic [BufCountW:0]     outstanding_q;
  logic [BufCountW-1:0]   buf_count;
  logic [BufCountW:0]     credit;
  logic                   b_fetch;
  logic                   issue_first;
  logic                   issue_second;
  logic                   issue_run;
  logic                   issue_open;
  logic                   issue;
  logic                   beat_in;
  logic [BurstW-1:0]      run_burst;
  logic [BeatIdxW-1:0]    run_beat_q;   // next beat of the run to request
  logic [BeatIdxW-1:0]    prev_end_q;   // last beat of the vertex before, inside a run
  logic                   b_shared;
  logic [BeatIdxW-1:0]    b_first_beat;
  logic [BeatIdxW-1:0]    b_last_beat;

  assign credit       = (BufCountW + 1)'(BufBeats) - {1'b0, buf_count} - outstanding_q;
  assign b_fetch      = b_valid_q && !b_restart_q && !b_empty_q && !b_hit && !b_stream_q;
  assign b_shared     = b_stream_q && !b_first_q && (b_addr_q[AddrW-1:4] == prev_end_q);
  assign b_first_beat = b_addr_q[AddrW-1:4];
  assign b_last_beat  = b_end[AddrW-1:4];

  // OPEN BURST
  // Misses outside a run collect into one burst while each starts in the last
  // beat of the one before or in the beat after it, so that vertices that lie
  // together in memory take one read slot instead of one each. A miss that
  // shares the last beat takes it from the decode, like a run vertex. The
  // burst is issued in the first cycle in which the request stage does not
  // add to it. A full order queue holds it back only while elements older
  // than the burst are queued, because those drain without it and their room
  // lets the burst grow, where issuing at once would spend a read slot on each
  // vertex.
  logic                   open_valid_q;
  logic [BeatIdxW-1:0]    open_beat_q;    // first beat
  logic [BeatIdxW-1:0]    open_end_q;     // last beat
  logic [BeatIdxW-1:0]    open_next_q;    // beat after the last
  logic [BurstW-1:0]      open_len_q;
  logic [OrderCountW-1:0] open_older_q;   // queued elements older than the burst
  logic                   extend_shared;
  logic                   extend_next;
  logic [BurstW:0]        extend_len;
  logic                   extend;
  logic                   open_start;
  logic                   open_wait;

  assign extend_shared = (b_first_beat == open_end_q) && (b_beats != 3'd1);
  assign extend_next   = (b_first_beat == open_next_q) && (b_first_beat[7:0] != 8'h00);
  assign extend_len    = (BurstW + 1)'(open_len_q) + (BurstW + 1)'(b_beats) -
                         (BurstW + 1)'(extend_shared);

  assign extend = open_valid_q && b_fetch && !b_split && !run_busy && order_in_ready && !abort_i &&
                  (extend_shared || extend_next) && (extend_len <= (BurstW + 1)'(MaxBurst));

  assign open_wait  = !order_in_ready && (open_older_q != '0);
  assign issue_open = open_valid_q && !extend && !open_wait && ar_slot_free && !abort_i &&
                      (credit >= (BufCountW + 1)'(open_len_q));

  assign open_start = b_fetch && !b_split && !extend && !run_busy && order_in_ready && !abort_i &&
                      (!open_valid_q || issue_open);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_older_q <= '0;
    end else if (abort_i) begin
      open_valid_q <= 1'b0;
      open_older_q <= '0;
    end else if (open_start) begin
      open_valid_q <= 1'b1;
      open_older_q <= order_count - OrderCountW'(order_pop);
    end else begin
      if (issue_open) begin
        open_valid_q <= 1'b0;
      end
      if (order_pop && (open_older_q != '0)) begin
        open_older_q <= open_older_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_start) begin
      open_beat_q <= b_first_beat;
      open_len_q  <= BurstW'(b_beats);
    end else if (extend) begin
      open_len_q <= BurstW'(extend_len);
    end
    if (open_start || extend) begin
      open_end_q  <= b_last_beat;
      open_next_q <= b_last_beat + 1'b1;
    end
  end

  // A vertex over a page end is read as two bursts of its own. Single bursts
  // and the open burst wait for the run before them, to keep the beats in order.
  assign issue_first  = b_fetch && b_split && !b_second_q && !open_valid_q && ar_slot_free &&
                        order_in_ready && !abort_i && !run_busy &&
                        (credit >= (BufCountW + 1)'(b_beats));
  assign issue_second = b_valid_q && b_second_q && ar_slot_free && !abort_i;
  assign issue        = issue_first || issue_second || issue_run || issue_open;

  // Beats of the burst being issued
  logic [2:0]         burst_beats;
  logic [BufCountW:0] issue_beats;

  assign burst_beats = issue_second ? (b_beats - b_page_beats) : b_page_beats;

  always_comb begin
    issue_beats = (BufCountW + 1)'(burst_beats);
    if (issue_run) begin
      issue_beats = (BufCountW + 1)'(run_burst);
    end else if (issue_open) begin
      issue_beats = (BufCountW + 1)'(open_len_q);
    end
  end

  assign b_done = b_fetch ? (extend || open_start || issue_second)
                          : (b_valid_q && order_in_ready && !abort_i);

  assign order_push           = b_done;
  assign order_in.hit         = b_hit;
  assign order_in.fill        = b_fetch && b_indexed_q;
  assign order_in.first       = b_first_q;
  assign order_in.shared      = b_shared || (extend && extend_shared);
  assign order_in.restart     = b_restart_q;
  assign order_in.empty       = b_empty_q;
  assign order_in.last        = b_last_q;
  assign order_in.entry       = b_hit ? hit_entry : alloc_q;
  assign order_in.beats       = b_beats;
  assign order_in.word_offset = b_addr_q[3:2];
  assign order_in.attr_count  = b_attr_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_second_q    <= 1'b0;
      outstanding_q <= '0;
      tag_valid_q   <= '0;
      alloc_q       <= '0;
    end else begin
      if (abort_i) begin
        b_second_q <= 1'b0;
      end else if (issue_first) begin
        b_second_q <= 1'b1;
      end else if (issue_second) begin
        b_second_q <= 1'b0;
      end

      outstanding_q <= outstanding_q + (issue ? issue_beats : '0)
                                     - (beat_in ? (BufCountW + 1)'(1) : '0);

      // A new draw may use another vertex base, so its first element clears the tags
      if (b_valid_q && b_first_q && b_done) begin
        tag_valid_q <= '0;
      end
      if (b_done && b_fetch) begin
        alloc_q <= (alloc_q == EntryW'(Entries - 1)) ? '0 : alloc_q + 1'b1;
        tag_valid_q[alloc_q] <= b_indexed_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_done && b_fetch) begin
      tag_index_q[alloc_q] <= b_index_q;
    end
    if (b_done && b_stream_q) begin
      prev_end_q <= b_end[AddrW-1:4];
    end
  end

  // AR REGISTER
  // One request at a time, so that the arbiter's ready clears only the valid
  // flag and an abort finds no request queued behind the one offered.
  ar_t  ar_in;
  ar_t  ar_q;
  logic ar_valid_q;

  always_comb begin
    ar_in.addr = {b_addr_q[AddrW-1:4], 4'h0};
    ar_in.len  = 4'(burst_beats - 3'd1);
    if (issue_run) begin
      ar_in.addr = {run_beat_q, 4'h0};
      ar_in.len  = 4'(run_burst - 1'b1);
    end else if (issue_open) begin
      ar_in.addr = {open_beat_q, 4'h0};
      ar_in.len  = 4'(open_len_q - 1'b1);
    end else if (issue_second) begin
      ar_in.addr = {b_end[AddrW-1:12], 12'h000};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (rd_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_q <= ar_in;
    end
  end

  assign ar_slot_free      = !ar_valid_q;
  assign rd_req_o.ar_valid = ar_valid_q;
  assign rd_req_o.ar_addr  = ar_q.addr;
  assign rd_req_o.ar_len   = ar_q.len;

  // RUN BURSTS
  // The run is sized from the draw count while its first vertex enters the
  // request stage, then issued in bursts that end at MaxBurst beats or a page.
  typedef enum logic [1:0] {
    RunIdle,
    RunSize,
    RunIssue
  } run_state_e;

  run_state_e          run_state_q;
  logic [SpanW-1:0]    run_span_q;     // count times stride
  logic [3:0]          run_lo_q;       // byte offset of the first vertex in its beat
  logic [3:0]          run_pad_q;      // vertex size plus 15 less the stride
  logic [RunLeftW-1:0] run_left_q;     // beats still to request
  logic [8:0]          run_page_left;
  logic                run_load;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat count of the run end matters
  logic [SpanW-1:0]    run_end;        // offset of the last byte plus 16, from the first beat
  /* verilator lint_on UNUSEDSIGNAL */

  assign run_load      = a_run_start && a_ready && !abort_i;
  assign run_busy      = (run_state_q != RunIdle);
  assign run_page_left = 9'd256 - {1'b0, run_beat_q[7:0]};
  assign run_end       = run_span_q + SpanW'(run_lo_q) + SpanW'(run_pad_q);

  always_comb begin
    run_burst = BurstW'(MaxBurst);
    if (run_left_q < RunLeftW'(MaxBurst)) begin
      run_burst = BurstW'(run_left_q);
    end
    if (run_page_left < 9'(run_burst)) begin
      run_burst = BurstW'(run_page_left);
    end
  end

  // The open burst holds misses from before the run, so it goes first
  assign issue_run = (run_state_q == RunIssue) && !open_valid_q && ar_slot_free && !abort_i &&
                     (credit >= (BufCountW + 1)'(run_burst));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q <= RunIdle;
    end else if (abort_i) begin
      run_state_q <= RunIdle;
    end else begin
      unique case (run_state_q)
        RunIdle: begin
          if (run_load) begin
            run_state_q <= RunSize;
          end
        end
        RunSize: begin
          run_state_q <= RunIssue;
        end
        RunIssue: begin
          if (issue_run && (run_left_q == RunLeftW'(run_burst))) begin
            run_state_q <= RunIdle;
          end
        end
        default: begin
          run_state_q <= RunIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_load) begin
      run_beat_q <= a_addr[AddrW-1:4];
      run_lo_q   <= a_addr[3:0];
      run_span_q <= SpanW'(a_count_q * {20'd0, a_stride_q});
      run_pad_q  <= 4'd15 - a_gap[3:0];
    end
    if (run_state_q == RunSize) begin
      run_left_q <= run_end[SpanW-1:4];
    end else if (issue_run) begin
      run_beat_q <= run_beat_q + BeatIdxW'(run_burst);
      run_left_q <= run_left_q - RunLeftW'(run_burst);
    end
  end

  // ORDER QUEUE AND BEAT BUFFER
  logic             order_valid;
  order_t           order_head;
  logic             buf_in_ready;
  logic             buf_valid;
  logic             buf_pop;
  logic [DataW-1:0] buf_data;

  assign beat_in = rd_rsp_i.r_valid;

  mdr_fifo #(
    .data_t(order_t),
    .Depth (OrderDepth)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (order_push),
    .in_ready_o (order_in_ready),
    .in_data_i  (order_in),
    .out_valid_o(order_valid),
    .out_ready_i(order_pop),
    .out_data_o (order_head),
    .count_o    (order_count)
  );

  // Credit was reserved at the request, so a returning beat always finds
  // room. At 64 beats, which cover the read latency, each bank would hold
  // exactly 4096 bits and be built from flops. At 128 beats each bank maps to
  // two 64-word macros.
  mdr_beat_buf #(
    .Width(DataW),
    .Depth(BufBeats)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (beat_in && !abort_i),
    .in_ready_o (buf_in_ready),
    .in_data_i  (rd_rsp_i.r_data),
    .out_valid_o(buf_valid),
    .out_ready_i(buf_pop),
    .out_data_o (buf_data),
    .count_o    (buf_count)
  );

  // DECODE
  logic decode_busy;

  mdr_vertex_decode #(
    .Cfg       (Cfg),
    .Slots     (Slots),
    .QueueDepth(QueueDepth)
  ) u_decode (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .abort_i            (abort_i),
    .order_valid_i      (order_valid),
    .order_pop_o        (order_pop),
    .order_hit_i        (order_head.hit),
    .order_fill_i       (order_head.fill),
    .order_first_i      (order_head.first),
    .order_shared_i     (order_head.shared),
    .order_restart_i    (order_head.restart),
    .order_empty_i      (order_head.empty),
    .order_last_i       (order_head.last),
    .order_entry_i      (order_head.entry),
    .order_beats_i      (order_head.beats),
    .order_word_offset_i(order_head.word_offset),
    .order_attr_count_i (order_head.attr_count),
    .beat_valid_i       (buf_valid),
    .beat_pop_o         (buf_pop),
    .beat_data_i        (buf_data),
    .out_valid_o        (out_valid_o),
    .out_ready_i        (out_ready_i),
    .out_slot_o         (out_slot_o),
    .out_restart_o      (out_restart_o),
    .out_empty_o        (out_empty_o),
    .out_last_o         (out_last_o),
    .store_write_o      (store_write_o),
    .store_slot_o       (store_slot_o),
    .store_vertex_o     (store_vertex_o),
    .held_slots_i       (held_slots_i),
    .busy_o             (decode_busy)
  );

  assign idle_o = !a_valid_q && !b_valid_q && !open_valid_q && !ar_valid_q && !run_busy &&
                  (outstanding_q == '0) &&
                  !order_valid && !buf_valid && !decode_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o.ar_valid && !rd_rsp_i.ar_ready |=> rd_req_o.ar_valid && $stable(rd_req_o));
  a_no_4k_cross : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o.ar_valid |-> ({1'b0, rd_req_o.ar_addr[11:4]} + {5'd0, rd_req_o.ar_len}) < 9'd256);
  a_beat_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_i.r_valid && !abort_i |-> buf_in_ready);
  a_beat_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_i.r_valid |-> outstanding_q != '0);
  a_one_issuer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_run |-> !issue_first && !issue_second && !b_second_q && !issue_open);
  a_request_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_done && !(a_valid_q && a_ready) |=> !b_valid_q);
  a_open_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_open |-> !issue_first && !issue_second && !b_second_q);
  a_open_len : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_q |-> (open_len_q != '0) && (open_len_q <= BurstW'(MaxBurst)) &&
                     ((BeatIdxW + 1)'(open_end_q) - (BeatIdxW + 1)'(open_beat_q) + 1'b1 ==
                      (BeatIdxW + 1)'(open_len_q)));
  a_open_older : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_q |-> open_older_q < order_count);
  a_open_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_q |-> open_end_q[BeatIdxW-1:8] == open_beat_q[BeatIdxW-1:8]);
  a_issue_one_ar : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> !ar_valid_q);
  a_no_issue_in_abort : assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i |-> !issue);
  a_run_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_run |-> (run_burst != '0) && (run_left_q != '0));
  a_run_loads_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_load |-> !run_busy);
`endif

endmodule
