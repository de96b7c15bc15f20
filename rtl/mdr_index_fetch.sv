// Index stream of one draw at a time: counted for plain draws, read from memory for indexed draws.
module mdr_index_fetch
  import mdr_pkg::*;
#(
  parameter type         rd_req_t  = mdr_rd_req_t,
  parameter type         rd_rsp_t  = mdr_rd_rsp_t,
  parameter int unsigned BufBeats  = 8,   // index beat buffer
  parameter int unsigned MaxBurst  = 4    // beats per read burst
) (
  input  logic            clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic            abort_i,

  // Draw to walk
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

  typedef enum logic [1:0] {
    StIdle,
    StSpan,
    StRun
  } state_e;

  // DRAW REGISTERS
  state_e             state_q;
  logic               indexed_q;
  logic               wide_q;        // 32-bit indices
  logic               restart_en_q;
  logic [31:0]        restart_index_q;
  logic               empty_q;
  logic [31:0]        remaining_q;
  logic [31:0]        next_index_q;
  logic               first_q;
  logic [AddrW-1:0]   index_addr_q;  // byte address of the first index
  logic [BeatIdxW-1:0] index_end_q;  // beat holding the last index
  logic [AddrW-1:0]   vertex_base_q;
  logic [11:0]        stride_q;
  logic [3:0]         attr_count_q;
  logic               draw_take;

  assign draw_ready_o = (state_q == StIdle) && !abort_i;
  assign draw_take    = draw_valid_i && draw_ready_o;

  // REQUEST STATE
  logic [BeatIdxW-1:0]  req_beat_q;      // next beat to request
  logic [BeatIdxW:0]    req_left_q;      // beats still to request
  logic [BufCountW:0]   outstanding_q;   // beats requested and not yet returned
  logic [BufCountW-1:0] buf_count;
  logic [BufCountW:0]   credit;
  logic [8:0]           page_left;
  logic [BeatIdxW:0]    burst;
  logic                 ar_slot_free;
  logic                 issue;
  logic                 beat_in;
  logic                 draw_done;

  assign page_left    = 9'd256 - {1'b0, req_beat_q[7:0]};
  assign credit       = (BufCountW + 1)'(BufBeats) - {1'b0, buf_count} - outstanding_q;

  always_comb begin
    burst = (BeatIdxW + 1)'(MaxBurst);
    if (req_left_q < burst) begin
      burst = req_left_q;
    end
    if ({{(BeatIdxW - 8){1'b0}}, page_left} < burst) begin
      burst = {{(BeatIdxW - 8){1'b0}}, page_left};
    end
  end

  assign issue = (state_q == StRun) && indexed_q && !abort_i && ar_slot_free &&
                 (req_left_q != '0) && ({{(BeatIdxW - BufCountW){1'b0}}, credit} >= burst);
  assign beat_in = rd_rsp_i.r_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (issue ? (BufCountW + 1)'(burst) : '0)
                                     - (beat_in ? (BufCountW + 1)'(1) : '0);
    end
  end

  // Read requests wait in a slice with a registered ready, so that the
  // arbiter's ready never reaches the request counters.
  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [3:0]       len;
  } ar_t;

  ar_t  ar_in;
  ar_t  ar_out;
  logic ar_valid;

  assign ar_in.addr = {req_beat_q, 4'h0};
  assign ar_in.len  = 4'(burst - 1'b1);

  mdr_skid #(
    .data_t(ar_t)
  ) u_ar (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (issue),
    .in_ready_o (ar_slot_free),
    .in_data_i  (ar_in),
    .out_valid_o(ar_valid),
    .out_ready_i(rd_rsp_i.ar_ready),
    .out_data_o (ar_out)
  );

  assign rd_req_o.ar_valid = ar_valid;
  assign rd_req_o.ar_addr  = ar_out.addr;
  assign rd_req_o.ar_len   = ar_out.len;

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

  // UNPACK
  logic [3:0]  lane_q;     // byte offset of the next index in the head beat
  logic [15:0] beat_half;
  logic [31:0] beat_word;
  logic [31:0] value;
  logic [3:0]  lane_next;
  logic        take;

  // Indices are aligned to their size, so a 16-bit index is read by halfword
  // and a 32-bit index by word, and neither read leaves the beat.
  assign beat_half = buf_data[{lane_q[3:1], 4'b0000} +: 16];
  assign beat_word = buf_data[{lane_q[3:2], 5'b00000} +: 32];
  assign value     = wide_q ? beat_word : {16'h0000, beat_half};
  assign lane_next = lane_q + (wide_q ? 4'd4 : 4'd2);

  assign out_valid_o   = (state_q == StRun) && !abort_i && (empty_q || !indexed_q || buf_valid);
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

  // DRAW SEQUENCE
  logic [AddrW-1:0] span_bytes;

  assign span_bytes = wide_q ? {remaining_q[29:0], 2'b00} : {remaining_q[30:0], 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else if (abort_i) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (draw_take) begin
            state_q <= StSpan;
          end
        end
        StSpan: begin
          state_q <= StRun;
        end
        StRun: begin
          if (draw_done) begin
            state_q <= StIdle;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (draw_take) begin
      indexed_q       <= (draw_i.index_type != IdxNone) && !draw_i.eop;
      wide_q          <= (draw_i.index_type == Idx32);
      restart_en_q    <= draw_i.restart_en;
      restart_index_q <= draw_i.restart_index;
      empty_q         <= draw_i.eop || (draw_i.count == '0);
      remaining_q     <= draw_i.count;
      next_index_q    <= draw_i.first;
      first_q         <= 1'b1;
      index_addr_q    <= draw_i.index_base +
                         ((draw_i.index_type == Idx32) ? {draw_i.first[29:0], 2'b00} :
                                                         {draw_i.first[30:0], 1'b0});
      vertex_base_q   <= draw_i.vertex_base;
      stride_q        <= draw_i.vertex_stride;
      attr_count_q    <= draw_i.state.attr_count;
    end else if (state_q == StSpan) begin
      index_end_q <= BeatIdxW'((index_addr_q + span_bytes - 1'b1) >> 4);
      lane_q      <= index_addr_q[3:0];
    end else if (take) begin
      remaining_q  <= remaining_q - 1'b1;
      next_index_q <= next_index_q + 1'b1;
      first_q      <= 1'b0;
      lane_q       <= lane_next;
    end
  end

  // Span in beats, set once the end address is known
  logic span_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_ready_q <= 1'b0;
    end else begin
      span_ready_q <= (state_q == StSpan);
    end
  end

  always_ff @(posedge clk_i) begin
    if (draw_take) begin
      req_left_q <= '0;
    end else if (span_ready_q) begin
      req_beat_q <= index_addr_q[AddrW-1:4];
      req_left_q <= (empty_q || !indexed_q) ? '0 :
                    {1'b0, index_end_q} - {1'b0, index_addr_q[AddrW-1:4]} + 1'b1;
    end else if (issue) begin
      req_beat_q <= req_beat_q + BeatIdxW'(burst);
      req_left_q <= req_left_q - burst;
    end
  end

  assign idle_o = (state_q == StIdle) && !ar_valid && (outstanding_q == '0) && !buf_valid;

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
  // The halfword and word reads rely on indices aligned to their size
  a_lane_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && indexed_q && !empty_q |-> (wide_q ? (lane_q[1:0] == 2'd0) : !lane_q[0]));
`endif

endmodule
