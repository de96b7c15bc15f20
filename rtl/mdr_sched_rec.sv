// Record fetch: turns bin entries into merged record bursts and sorts the returned beats.
module mdr_sched_rec
  import mdr_pkg::*;
#(
  parameter type          rd_req_t   = mdr_rd_req_t,
  parameter type          rd_rsp_t   = mdr_rd_rsp_t,
  parameter int unsigned  ItemW      = DataW + 6,
  parameter int unsigned  TokDepth   = 32,
  parameter int unsigned  PlaneDepth = 128,
  parameter int unsigned  CmdDepth   = 32,
  localparam int unsigned TokCountW  = $clog2(TokDepth + 1),
  localparam int unsigned PlaneCountW = $clog2(PlaneDepth + 1),
  localparam int unsigned CmdW       = 7
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   abort_i,
  input  logic                   flush_i,

  // List items: {data, entry mask, first, last}
  input  logic                   item_valid_i,
  output logic                   item_ready_o,
  input  logic [ItemW-1:0]       item_i,

  output rd_req_t                rd_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Beats are counted, and a bus error is handled by the abort
  input  rd_rsp_t                rd_rsp_i,
  // verilator lint_on UNUSEDSIGNAL

  // Header, geometry and depth plane, flagged where the draw slot changes
  output logic                   tok_valid_o,
  output logic [3*DataW-1:0]     tok_o,
  output logic                   tok_new_draw_o,
  input  logic [TokCountW-1:0]   tok_count_i,

  // Plane beats
  output logic                   plane_valid_o,
  output logic [DataW-1:0]       plane_o,
  output logic                   plane_last_o,
  input  logic [PlaneCountW-1:0] plane_count_i,

  // Commands to the emitter: {kind, has records, length}
  output logic                   cmd_valid_o,
  input  logic                   cmd_ready_i,
  output logic [CmdW-1:0]        cmd_o,

  output logic                   drained_o,   // no burst requested or in flight
  output logic                   idle_o
);

  localparam logic [1:0] CmdBegin = 2'd0;
  localparam logic [1:0] CmdRec   = 2'd1;
  localparam logic [1:0] CmdEnd   = 2'd2;
  localparam int unsigned BurstMax = 16;
  localparam int unsigned LenDepth = 32;
  localparam int unsigned LenCountW = $clog2(LenDepth + 1);
  localparam int unsigned CmdCountW = $clog2(CmdDepth + 1);
  localparam int unsigned RecLenMin = 3;     // header, geometry and depth plane
  localparam int unsigned PageBeats = 256;   // 16-byte beats in a 4 KB page

  // ITEM
  logic [DataW-1:0] item_data;
  logic [3:0]       item_mask;
  logic             item_first;
  logic             item_last;

  assign {item_data, item_mask, item_first, item_last} = item_i;

  logic [3:0]  done_mask_q;
  logic        begun_q;
  logic [3:0]  remaining;
  logic [1:0]  entry_slot;
  logic        has_entry;
  mdr_bin_entry_t entry;

  assign remaining = item_mask & ~done_mask_q;
  assign has_entry = item_valid_i && (remaining != '0);

  always_comb begin
    entry_slot = '0;
    for (int i = 3; i >= 0; i--) begin
      if (remaining[i]) begin
        entry_slot = i[1:0];
      end
    end
  end

  assign entry = item_data[32*entry_slot+:32];

  // RECORD OF AN ENTRY
  // The entry's length alone sets how many beats the record has on every
  // stream, and the header the record takes on carries it. An entry that a
  // store overwrote is taken up to the shortest or down to the longest record,
  // and moved down to end on its page where it would cross one, so that it
  // gives wrong values for its own primitive only.
  logic [RecLenW-1:0] rec_len;
  logic [27:0]        rec_addr16;
  logic [8:0]         rec_page_end;

  always_comb begin
    rec_len = entry.len;
    if (entry.len < RecLenW'(RecLenMin)) begin
      rec_len = RecLenW'(RecLenMin);
    end else if (entry.len > RecLenW'(MaxRecBeats)) begin
      rec_len = RecLenW'(MaxRecBeats);
    end
    rec_page_end = {1'b0, entry.addr16[7:0]} + 9'(rec_len);
    rec_addr16   = entry.addr16;
    if (rec_page_end > 9'(PageBeats)) begin
      rec_addr16[7:0] = 8'(9'(PageBeats) - 9'(rec_len));
    end
  end

  // PENDING BURST
  logic        pend_valid_q;
  logic [27:0] pend_addr16_q;
  logic [4:0]  pend_beats_q;
  logic [3:0]  pend_recs_q;
  logic        ar_valid_q;
  logic [AddrW-1:0] ar_addr_q;
  logic [3:0]  ar_len_q;
  logic [TokCountW:0]   tok_reserved_q;
  logic [PlaneCountW:0] plane_reserved_q;

  logic        ar_free;
  logic        mergeable;
  logic        can_issue;
  logic [27:0] pend_end16;
  logic [4:0]  pend_planes;

  logic        cmd_push;
  logic [CmdW-1:0] cmd_in;
  logic        cmd_in_ready;
  logic [CmdCountW-1:0] cmd_count;
  logic        len_push;
  logic        len_in_ready;
  logic        len_out_valid;
  logic        len_out_first;
  logic [RecLenW-1:0] len_out;
  logic        fresh_q;        // the tile has no record taken yet
  logic [LenCountW-1:0] len_count;
  logic        len_pop;

  logic        take_entry;
  logic        start_pend;
  logic        extend_pend;
  logic        issue;
  logic        push_begin;
  logic        push_end;

  assign ar_free     = !ar_valid_q || rd_rsp_i.ar_ready;
  assign pend_end16  = pend_addr16_q + 28'(pend_beats_q);
  assign pend_planes = pend_beats_q - {pend_recs_q, 1'b0};
  assign mergeable   = pend_valid_q && (rec_addr16 == pend_end16) &&
                       (pend_beats_q + 5'(rec_len) <= 5'(BurstMax)) &&
                       (rec_addr16[27:8] == pend_addr16_q[27:8]);
  assign can_issue   = pend_valid_q && ar_free &&
                       ((TokCountW + 1)'(tok_count_i) + tok_reserved_q +
                        (TokCountW + 1)'(pend_recs_q) <= (TokCountW + 1)'(TokDepth)) &&
                       ((PlaneCountW + 1)'(plane_count_i) + plane_reserved_q +
                        (PlaneCountW + 1)'(pend_planes) <= (PlaneCountW + 1)'(PlaneDepth));

  // ENTRY STEP
  // One entry a cycle. An entry that continues the pending burst in memory
  // joins it, otherwise the pending burst goes out first.
  always_comb begin
    take_entry   = 1'b0;
    start_pend   = 1'b0;
    extend_pend  = 1'b0;
    issue        = 1'b0;
    push_begin   = 1'b0;
    push_end     = 1'b0;
    item_ready_o = 1'b0;
    if (!abort_i && !flush_i) begin
      if (item_valid_i && item_first && !begun_q) begin
        push_begin = cmd_in_ready;
      end else if (has_entry) begin
        if (cmd_in_ready && len_in_ready) begin
          if (mergeable) begin
            extend_pend = 1'b1;
            take_entry  = 1'b1;
          end else if (!pend_valid_q) begin
            start_pend = 1'b1;
            take_entry = 1'b1;
          end else if (can_issue) begin
            issue      = 1'b1;
            start_pend = 1'b1;
            take_entry = 1'b1;
          end
        end
      end else if (item_valid_i) begin
        if (!item_last) begin
          item_ready_o = 1'b1;
        end else if (pend_valid_q) begin
          issue = can_issue;
        end else begin
          push_end     = cmd_in_ready;
          item_ready_o = cmd_in_ready;
        end
      end else begin
        issue = can_issue;
      end
    end
  end

  assign cmd_push = push_begin || push_end || take_entry;
  assign len_push = take_entry;

  always_comb begin
    if (push_begin) begin
      cmd_in = {CmdBegin, item_mask != '0, 4'd0};
    end else if (push_end) begin
      cmd_in = {CmdEnd, 1'b0, 4'd0};
    end else begin
      cmd_in = {CmdRec, 1'b1, rec_len};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_mask_q  <= '0;
      begun_q      <= 1'b0;
      fresh_q      <= 1'b0;
      pend_valid_q <= 1'b0;
      ar_valid_q   <= 1'b0;
    end else begin
      if (issue) begin
        ar_valid_q <= 1'b1;
      end else if (rd_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (flush_i) begin
        done_mask_q  <= '0;
        begun_q      <= 1'b0;
        fresh_q      <= 1'b0;
        pend_valid_q <= 1'b0;
      end else if (abort_i) begin
        pend_valid_q <= 1'b0;
      end else begin
        if (item_ready_o) begin
          done_mask_q <= '0;
        end else if (take_entry) begin
          done_mask_q[entry_slot] <= 1'b1;
        end
        if (push_begin) begin
          begun_q <= 1'b1;
        end else if (push_end) begin
          begun_q <= 1'b0;
        end
        if (push_begin) begin
          fresh_q <= 1'b1;
        end else if (take_entry) begin
          fresh_q <= 1'b0;
        end
        if (start_pend) begin
          pend_valid_q <= 1'b1;
        end else if (issue) begin
          pend_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_addr_q <= {pend_addr16_q, 4'd0};
      ar_len_q  <= 4'(pend_beats_q - 1'b1);
    end
    if (start_pend) begin
      pend_addr16_q <= rec_addr16;
      pend_beats_q  <= 5'(rec_len);
      pend_recs_q   <= 4'd1;
    end else if (extend_pend) begin
      pend_beats_q <= pend_beats_q + 5'(rec_len);
      pend_recs_q  <= pend_recs_q + 1'b1;
    end
  end

  assign rd_req_o.ar_valid = ar_valid_q;
  assign rd_req_o.ar_addr  = ar_addr_q;
  assign rd_req_o.ar_len   = ar_len_q;

  // COMMANDS AND LENGTHS
  mdr_fifo #(
    .data_t(logic [CmdW-1:0]),
    .Depth (CmdDepth)
  ) u_cmd_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (cmd_push),
    .in_ready_o (cmd_in_ready),
    .in_data_i  (cmd_in),
    .out_valid_o(cmd_valid_o),
    .out_ready_i(cmd_ready_i),
    .out_data_o (cmd_o),
    .count_o    (cmd_count)
  );

  mdr_fifo #(
    .data_t(logic [RecLenW:0]),
    .Depth (LenDepth)
  ) u_len_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (len_push),
    .in_ready_o (len_in_ready),
    .in_data_i  ({fresh_q, rec_len}),
    .out_valid_o(len_out_valid),
    .out_ready_i(len_pop),
    .out_data_o ({len_out_first, len_out}),
    .count_o    (len_count)
  );

  // RETURNED BEATS
  // Beats 0 to 2 of a record form its token. Beat 2 also starts the plane beats.
  logic [RecLenW-1:0]  rbeat_q;
  logic [DataW-1:0]    hdr_q;
  logic [DataW-1:0]    geom_q;
  logic [DrawIdxW-1:0] last_draw_q;   // draw slot of the record before
  logic                rec_last_beat;
  // verilator lint_off UNUSEDSIGNAL
  // Only the draw slot of the held header is compared here
  mdr_rec_hdr_t        hdr;
  // verilator lint_on UNUSEDSIGNAL

  assign hdr = mdr_rec_hdr_t'(hdr_q);

  // The held header takes the entry's length, and the fields that the units
  // behind count or select by are brought into range: at most a 1/w plane and
  // one plane per attribute, and a perspective reference that the kind has.
  mdr_rec_hdr_t r_hdr;

  always_comb begin
    r_hdr     = mdr_rec_hdr_t'(rd_rsp_i.r_data);
    r_hdr.len = len_out;
    if (r_hdr.nplanes > 4'(MaxAttrs + 1)) begin
      r_hdr.nplanes = 4'(MaxAttrs + 1);
    end
    if ((r_hdr.persp_ref == 2'd3) || ((r_hdr.persp_ref == 2'd2) && (r_hdr.kind != RecTri))) begin
      r_hdr.persp_ref = 2'd0;
    end
  end

  assign rec_last_beat = (rbeat_q == len_out - 1'b1);
  assign len_pop       = rd_rsp_i.r_valid && rec_last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbeat_q          <= '0;
      tok_reserved_q   <= '0;
      plane_reserved_q <= '0;
    end else begin
      if (flush_i) begin
        rbeat_q <= '0;
      end else if (rd_rsp_i.r_valid) begin
        rbeat_q <= rec_last_beat ? '0 : rbeat_q + 1'b1;
      end
      tok_reserved_q   <= tok_reserved_q + (issue ? (TokCountW + 1)'(pend_recs_q) : '0) -
                          (TokCountW + 1)'(tok_valid_o);
      plane_reserved_q <= plane_reserved_q + (issue ? (PlaneCountW + 1)'(pend_planes) : '0) -
                          (PlaneCountW + 1)'(plane_valid_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_i.r_valid && (rbeat_q == '0)) begin
      hdr_q <= r_hdr;
    end
    if (rd_rsp_i.r_valid && (rbeat_q == RecLenW'(1))) begin
      geom_q <= rd_rsp_i.r_data;
    end
    if (tok_valid_o) begin
      last_draw_q <= hdr.draw_idx;
    end
  end

  // The first record of a tile always gets its draw token
  assign tok_valid_o    = rd_rsp_i.r_valid && (rbeat_q == RecLenW'(2));
  assign tok_o          = {rd_rsp_i.r_data, geom_q, hdr_q};
  assign tok_new_draw_o = len_out_first || (hdr.draw_idx != last_draw_q);
  assign plane_valid_o  = rd_rsp_i.r_valid && (rbeat_q > RecLenW'(1));
  assign plane_o        = rd_rsp_i.r_data;
  assign plane_last_o   = rec_last_beat;

  assign drained_o = !ar_valid_q && (tok_reserved_q == '0) && (plane_reserved_q == '0);
  assign idle_o    = drained_o && !pend_valid_q && !begun_q && !item_valid_i &&
                     (cmd_count == '0) && (len_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_valid_q && !rd_rsp_i.ar_ready) |=> ar_valid_q && $stable(ar_addr_q) && $stable(ar_len_q));
  a_ar_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q |-> ({1'b0, ar_addr_q[11:4]} + 9'(ar_len_q) < 9'h100));
  a_r_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_i.r_valid |-> len_out_valid);
  a_record_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    len_out_valid |-> (len_out >= RecLenW'(3)));
  a_issue_with_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> ar_free);
`endif

endmodule
