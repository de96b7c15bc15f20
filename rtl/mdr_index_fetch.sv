// Index stream of queued draws: counted for plain draws, read from memory for indexed draws.
module mdr_index_fetch
  import mdr_pkg::*;
#(
  parameter type         rd_req_t   = mdr_rd_req_t,
  parameter type         rd_rsp_t   = mdr_rd_rsp_t,
  parameter int unsigned BufBeats   = 16,  // index beat buffer
  parameter int unsigned MaxBurst   = 8,   // beats per read burst
  parameter int unsigned DrawQueue  = 2    // draws between intake and the walk
) (
  input  logic            clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic            abort_i,

  // Draws to walk
  input  logic            draw_valid_i,
  output logic            draw_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the index and vertex fields of the draw are used here
  input  mdr_draw_cmd_t   draw_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Index read client
  output rd_req_t         rd_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // Bus errors are reported by the arbiter, and bursts are counted in beats
  input  rd_rsp_t         rd_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Index elements in draw order
  output logic            out_valid_o,
  input  logic            out_ready_i,
  output logic [31:0]     out_index_o,
  output logic            out_restart_o,
  output logic            out_empty_o,    // no vertex: empty draw or end-of-pass marker
  output logic            out_first_o,
  output logic            out_last_o,
  output logic [31:0]     out_count_o,    // elements left in the draw, the draw count on the first
  output logic [AddrW-1:0] out_vertex_base_o,
  output logic [11:0]     out_stride_o,
  output logic [3:0]      out_attr_count_o,
  output logic            out_indexed_o,

  output logic            idle_o
);

  localparam int unsigned BufCountW = $clog2(BufBeats + 1);
  localparam int unsigned BeatIdxW  = AddrW - 4;
  localparam int unsigned QueueCntW = $clog2(DrawQueue + 1);

  // Fields of a draw that the walk reads
  typedef struct packed {
    logic             indexed;
    logic             wide;          // 32-bit indices
    logic             restart_en;
    logic [31:0]      restart_index;
    logic             empty;
    logic [31:0]      count;
    logic [31:0]      first;
    logic [3:0]       lane;          // byte offset of the first index in its beat
    logic [AddrW-1:0] vertex_base;
    logic [11:0]      stride;
    logic [3:0]       attr_count;
  } walk_t;

  // Index beats of an indexed draw
  typedef struct packed {
    logic [BeatIdxW-1:0] start;
    logic [BeatIdxW-1:0] last;
  } span_t;

  // INTAKE
  logic             in_valid_q;
  walk_t            in_walk_q;
  logic [AddrW-1:0] in_addr_q;      // byte address of the first index
  logic             in_move;
  logic             draw_take;

  // Registered ready: a draw is taken only into an empty intake register
  assign draw_ready_o = !in_valid_q && !abort_i;
  assign draw_take    = draw_valid_i && draw_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (abort_i) begin
      in_valid_q <= 1'b0;
    end else if (draw_take) begin
      in_valid_q <= 1'b1;
    end else if (in_move) begin
      in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (draw_take) begin
      in_walk_q.indexed       <= (draw_i.index_type != IdxNone) && !draw_i.eop;
      in_walk_q.wide          <= (draw_i.index_type == Idx32);
      in_walk_q.restart_en    <= draw_i.restart_en;
      in_walk_q.restart_index <= draw_i.restart_index;
      in_walk_q.empty         <= draw_i.eop || (draw_i.count == '0);
      in_walk_q.count         <= draw_i.count;
      in_walk_q.first         <= draw_i.first;
      in_walk_q.lane          <= '0;
      in_walk_q.vertex_base   <= draw_i.vertex_base;
      in_walk_q.stride        <= draw_i.vertex_stride;
      in_walk_q.attr_count    <= draw_i.state.attr_count;
      in_addr_q               <= draw_i.index_base +
                                 ((draw_i.index_type == Idx32) ? {draw_i.first[29:0], 2'b00} :
                                                                 {draw_i.first[30:0], 1'b0});
    end
  end

  // SPAN
  // The draw goes to the walk queue, and an indexed draw with indices also
  // to the request queue, in the same cycle.
  logic             walk_in_ready;
  logic             span_in_ready;
  logic             needs_span;
  walk_t            walk_in;
  span_t            span_in;
  logic [AddrW-1:0] span_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the beat of the last byte matters
  logic [AddrW-1:0] last_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  assign needs_span = in_walk_q.indexed && !in_walk_q.empty;
  assign span_bytes = in_walk_q.wide ? {in_walk_q.count[29:0], 2'b00} :
                                       {in_walk_q.count[30:0], 1'b0};
  assign last_byte  = in_addr_q + span_bytes - 1'b1;
  assign in_move    = in_valid_q && !abort_i && walk_in_ready && (span_in_ready || !needs_span);

  always_comb begin
    walk_in      = in_walk_q;
    walk_in.lane = in_addr_q[3:0];
  end

  assign span_in.start = in_addr_q[AddrW-1:4];
  assign span_in.last  = last_byte[AddrW-1:4];

  logic                 walk_q_valid;
  logic                 walk_pop;
  walk_t                walk_head;
  logic                 span_q_valid;
  logic                 span_pop;
  span_t                span_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is tracked by the ready outputs
  logic [QueueCntW-1:0] walk_count;
  logic [QueueCntW-1:0] span_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mdr_fifo #(
    .data_t(walk_t),
    .Depth (DrawQueue)
  ) u_walk_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (in_move),
    .in_ready_o (walk_in_ready),
    .in_data_i  (walk_in),
    .out_valid_o(walk_q_valid),
    .out_ready_i(walk_pop),
    .out_data_o (walk_head),
    .count_o    (walk_count)
  );

  mdr_fifo #(
    .data_t(span_t),
    .Depth (DrawQueue)
  ) u_span_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (in_move && needs_span),
    .in_ready_o (span_in_ready),
    .in_data_i  (span_in),
    .out_valid_o(span_q_valid),
    .out_ready_i(span_pop),
    .out_data_o (span_head),
    .count_o    (span_count)
  );

  // REQUESTS
  // The requests run one draw ahead of the walk or more, as far as the beat
  // buffer has room, so the indices of the next draw are on their way while
  // the draw before is still walked.
  logic [BeatIdxW-1:0]  req_beat_q;      // next beat to request
  logic [BeatIdxW:0]    req_left_q;      // beats still to request
  logic [BufCountW:0]   outstanding_q;   // beats requested and not yet returned
  logic [BufCountW-1:0] buf_count;
  logic [BufCountW:0]   credit;
  logic [8:0]           page_left;
  logic [BeatIdxW:0]    burst;
  logic                 ar_valid_q;
  logic                 issue;
  logic                 beat_in;

  assign span_pop  = span_q_valid && (req_left_q == '0) && !abort_i;
  assign page_left = 9'd256 - {1'b0, req_beat_q[7:0]};
  assign credit    = (BufCountW + 1)'(BufBeats) - {1'b0, buf_count} - outstanding_q;

  always_comb begin
    burst = (BeatIdxW + 1)'(MaxBurst);
    if (req_left_q < burst) begin
      burst = req_left_q;
    end
    if ({{(BeatIdxW - 8){1'b0}}, page_left} < burst) begin
      burst = {{(BeatIdxW - 8){1'b0}}, page_left};
    end
  end

  assign issue   = !ar_valid_q && !abort_i && (req_left_q != '0) &&
                   ({{(BeatIdxW - BufCountW){1'b0}}, credit} >= burst);
  assign beat_in = rd_rsp_i.r_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_left_q    <= '0;
      outstanding_q <= '0;
    end else begin
      if (abort_i) begin
        req_left_q <= '0;
      end else if (span_pop) begin
        req_left_q <= {1'b0, span_head.last} - {1'b0, span_head.start} + 1'b1;
      end else if (issue) begin
        req_left_q <= req_left_q - burst;
      end
      outstanding_q <= outstanding_q + (issue ? (BufCountW + 1)'(burst) : '0)
                                     - (beat_in ? (BufCountW + 1)'(1) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (span_pop) begin
      req_beat_q <= span_head.start;
    end else if (issue) begin
      req_beat_q <= req_beat_q + BeatIdxW'(burst);
    end
  end

  // AR REGISTER
  // One request at a time, so that the arbiter's ready clears only the valid
  // flag and an abort finds no request queued behind the one offered.
  logic [AddrW-1:0] ar_addr_q;
  logic [3:0]       ar_len_q;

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
      ar_addr_q <= {req_beat_q, 4'h0};
      ar_len_q  <= 4'(burst - 1'b1);
    end
  end

  assign rd_req_o.ar_valid = ar_valid_q;
  assign rd_req_o.ar_addr  = ar_addr_q;
  assign rd_req_o.ar_len   = ar_len_q;

  // BEAT BUFFER
  // Credit was reserved at the request, so a returning beat always finds room.
  logic             buf_in_ready;
  logic             buf_valid;
  logic             buf_pop;
  logic [DataW-1:0] buf_data;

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

  // WALK
  // The draw at the head of the walk queue is loaded into the walk registers
  // in the cycle after the last element of the draw before has left.
  logic             walk_valid_q;
  logic             indexed_q;
  logic             wide_q;
  logic             restart_en_q;
  logic [31:0]      restart_index_q;
  logic             empty_q;
  logic [AddrW-1:0] vertex_base_q;
  logic [11:0]      stride_q;
  logic [3:0]       attr_count_q;
  logic [31:0]      remaining_q;
  logic [31:0]      next_index_q;
  logic             first_q;
  logic [3:0]       lane_q;     // byte offset of the next index in the head beat
  logic             take;
  logic             draw_done;

  assign walk_pop = walk_q_valid && !walk_valid_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
    end else if (abort_i) begin
      walk_valid_q <= 1'b0;
    end else if (walk_pop) begin
      walk_valid_q <= 1'b1;
    end else if (draw_done) begin
      walk_valid_q <= 1'b0;
    end
  end

  // UNPACK
  logic [15:0] beat_half;
  logic [31:0] beat_word;
  logic [31:0] value;
  logic [3:0]  lane_next;

  // Indices are aligned to their size, so a 16-bit index is read by halfword
  // and a 32-bit index by word, and neither read leaves the beat.
  assign beat_half = buf_data[{lane_q[3:1], 4'b0000} +: 16];
  assign beat_word = buf_data[{lane_q[3:2], 5'b00000} +: 32];
  assign value     = wide_q ? beat_word : {16'h0000, beat_half};
  assign lane_next = lane_q + (wide_q ? 4'd4 : 4'd2);

  assign out_valid_o   = walk_valid_q && !abort_i && (empty_q || !indexed_q || buf_valid);
  assign out_index_o   = indexed_q ? value : next_index_q;
  assign out_restart_o = indexed_q && restart_en_q && (value == restart_index_q) && !empty_q;
  assign out_empty_o   = empty_q;
  assign out_first_o   = first_q;
  assign out_last_o    = empty_q || (remaining_q == 32'd1);
  assign out_count_o   = remaining_q;
  assign out_vertex_base_o = vertex_base_q;
  assign out_stride_o      = stride_q;
  assign out_attr_count_o  = attr_count_q;
  assign out_indexed_o     = indexed_q;

  assign take      = out_valid_o && out_ready_i;
  assign draw_done = take && out_last_o;
  assign buf_pop   = take && indexed_q && !empty_q && ((lane_next == 4'd0) || out_last_o);

  always_ff @(posedge clk_i) begin
    if (walk_pop) begin
      indexed_q       <= walk_head.indexed;
      wide_q          <= walk_head.wide;
      restart_en_q    <= walk_head.restart_en;
      restart_index_q <= walk_head.restart_index;
      empty_q         <= walk_head.empty;
      vertex_base_q   <= walk_head.vertex_base;
      stride_q        <= walk_head.stride;
      attr_count_q    <= walk_head.attr_count;
      remaining_q     <= walk_head.count;
      next_index_q    <= walk_head.first;
      first_q         <= 1'b1;
      lane_q          <= walk_head.lane;
    end else if (take) begin
      remaining_q  <= remaining_q - 1'b1;
      next_index_q <= next_index_q + 1'b1;
      first_q      <= 1'b0;
      lane_q       <= lane_next;
    end
  end

  assign idle_o = !in_valid_q && !walk_q_valid && !span_q_valid && !walk_valid_q &&
                  (req_left_q == '0) && !ar_valid_q && (outstanding_q == '0) && !buf_valid;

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
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_index_o) && $stable(out_last_o));
  a_no_issue_in_abort : assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i |-> !issue);
  a_burst_nonzero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> burst != '0);
  // Beats of a draw are requested before any beat of a later draw
  a_span_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_pop |-> req_left_q == '0);
  // The halfword and word reads rely on indices aligned to their size
  a_lane_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && indexed_q && !empty_q |-> (wide_q ? (lane_q[1:0] == 2'd0) : !lane_q[0]));
`endif

endmodule
