// Bin list fetch: follows each tile's chain of bin blocks and queues their beats.
module mdr_sched_list
  import mdr_pkg::*;
#(
  parameter type          rd_req_t = mdr_rd_req_t,
  parameter type          rd_rsp_t = mdr_rd_rsp_t,
  parameter int unsigned  BufDepth = 16,
  localparam int unsigned BufCountW = $clog2(BufDepth + 1),
  localparam int unsigned ItemW = DataW + 6
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 abort_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the bin table base is used here
  input  mdr_pass_t            pass_i,
  // verilator lint_on UNUSEDSIGNAL

  // Tiles in render order, each held until its last block is requested
  input  logic                 tile_valid_i,
  output logic                 tile_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // The list needs the tile index only
  input  mdr_tile_info_t       tile_i,
  // verilator lint_on UNUSEDSIGNAL
  input  mdr_tile_state_t      tile_state_i,

  output rd_req_t              rd_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Beats are counted, and a bus error is handled by the abort
  input  rd_rsp_t              rd_rsp_i,
  // verilator lint_on UNUSEDSIGNAL

  // Items into the list buffer: {data, entry mask, first, last}
  output logic                 item_valid_o,
  output logic [ItemW-1:0]     item_o,
  input  logic [BufCountW-1:0] buf_count_i,

  output logic                 ts_clr_o,
  output logic [TileIdxW-1:0]  ts_clr_idx_o,
  output logic                 idle_o
);

  localparam int unsigned TagDepth = 4;
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);
  localparam int unsigned BlockBeats = 4;
  localparam int unsigned Addr64W = AddrW - 6;

  typedef struct packed {
    logic                first;
    logic                tail;
    logic [3:0]          count;
    logic [TileIdxW-1:0] index;
  } tag_t;

  typedef enum logic [1:0] {
    ListIdle,
    ListLink,
    ListEmpty
  } list_state_e;

  list_state_e         state_q;
  logic                ar_valid_q;
  logic [Addr64W-1:0]  ar_addr64_q;
  logic [BufCountW:0]  reserved_q;     // beats requested and not yet in the buffer
  logic [1:0]          beat_q;

  logic                tag_in_valid;
  logic                tag_in_ready;
  tag_t                tag_in;
  logic                tag_out_valid;
  tag_t                tag_out;
  logic [TagCountW-1:0] tag_count;

  logic                ar_fire;
  logic                room;
  logic                ar_free;
  logic                link_valid;
  logic [Addr64W-1:0]  link_addr64;
  logic                link_seen_q;    // link arrived while the request was blocked
  logic [Addr64W-1:0]  link_q;
  logic                next_valid;
  logic [Addr64W-1:0]  next_addr64;
  logic [Addr64W-1:0]  first_addr64;
  logic                start_block;
  logic [Addr64W-1:0]  block_addr64;
  logic                block_first;
  logic                next_tail;
  logic                next_loop;

  // LOOP GUARD
  // A legal list never comes back to a block it has passed, but a link that a
  // store overwrote can. The walk keeps one block it passed, moved forward
  // after 1, 2, 4 ... links, and a link back to it goes to the tail block
  // instead, so that a cycle of links ends the list.
  logic [Addr64W-1:0]  mark_q;
  logic [Addr64W:0]    mark_steps_q;    // links followed since the mark moved
  logic [Addr64W:0]    mark_span_q;     // links after which it moves again

  assign ar_fire      = ar_valid_q && rd_rsp_i.ar_ready;
  assign ar_free      = !ar_valid_q || ar_fire;
  assign room         = ((BufCountW + 1)'(buf_count_i) + reserved_q + (BufCountW + 1)'(BlockBeats)
                         <= (BufCountW + 1)'(BufDepth)) && tag_in_ready;
  assign first_addr64 = pass_i.bin_base[AddrW-1:6] + Addr64W'(tile_i.index);

  // The link is word 15, in the last beat of a block that is not the tail
  assign link_valid   = rd_rsp_i.r_valid && (beat_q == 2'd3) && !tag_out.tail;
  assign link_addr64  = rd_rsp_i.r_data[96+:Addr64W];
  assign next_valid   = link_valid || link_seen_q;
  assign next_addr64  = link_seen_q ? link_q : link_addr64;
  assign next_tail    = (next_addr64 == tile_state_i.tail64);
  assign next_loop    = (next_addr64 == mark_q);

  // BLOCK REQUESTS
  always_comb begin
    start_block  = 1'b0;
    block_addr64 = first_addr64;
    block_first  = 1'b1;
    tile_ready_o = 1'b0;
    case (state_q)
      ListIdle: begin
        if (tile_valid_i && tile_state_i.nonempty && ar_free && room && !abort_i) begin
          start_block  = 1'b1;
          tile_ready_o = (first_addr64 == tile_state_i.tail64);
        end
      end
      ListLink: begin
        block_addr64 = next_loop ? tile_state_i.tail64 : next_addr64;
        block_first  = 1'b0;
        if (next_valid && ar_free && room && !abort_i) begin
          start_block  = 1'b1;
          tile_ready_o = next_tail || next_loop;
        end
      end
      ListEmpty: begin
        // An empty tile becomes one marker item once no block is in flight
        tile_ready_o = (tag_count == '0) && !ar_valid_q && !abort_i &&
                       ((BufCountW + 1)'(buf_count_i) < (BufCountW + 1)'(BufDepth));
      end
      default: ;
    endcase
  end

  assign tag_in_valid = start_block;
  always_comb begin
    tag_in.first = block_first;
    tag_in.index = tile_i.index;
    tag_in.count = tile_state_i.count;
    tag_in.tail  = (state_q == ListLink) ? (next_tail || next_loop) :
                   (first_addr64 == tile_state_i.tail64);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ListIdle;
      ar_valid_q <= 1'b0;
      reserved_q <= '0;
      beat_q     <= '0;
      link_seen_q <= 1'b0;
    end else begin
      if (start_block || abort_i) begin
        link_seen_q <= 1'b0;
      end else if (link_valid) begin
        link_seen_q <= 1'b1;
      end

      if (start_block) begin
        ar_valid_q <= 1'b1;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end

      reserved_q <= reserved_q + ((BufCountW + 1)'(BlockBeats) & {(BufCountW + 1){start_block}}) -
                    (BufCountW + 1)'(rd_rsp_i.r_valid);

      if (rd_rsp_i.r_valid) begin
        beat_q <= beat_q + 1'b1;
      end

      case (state_q)
        ListIdle: begin
          if (tile_valid_i && !abort_i) begin
            if (!tile_state_i.nonempty) begin
              state_q <= ListEmpty;
            end else if (start_block && !tag_in.tail) begin
              state_q <= ListLink;
            end
          end
        end
        ListLink: begin
          if (abort_i) begin
            state_q <= ListIdle;
          end else if (start_block && tag_in.tail) begin
            state_q <= ListIdle;
          end
        end
        ListEmpty: begin
          if (tile_ready_o || abort_i) begin
            state_q <= ListIdle;
          end
        end
        default: state_q <= ListIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_steps_q <= '0;
      mark_span_q  <= '0;
    end else if (start_block) begin
      if (block_first || (mark_steps_q == mark_span_q)) begin
        mark_steps_q <= (Addr64W + 1)'(1);
        mark_span_q  <= block_first ? (Addr64W + 1)'(1) : {mark_span_q[Addr64W-1:0], 1'b0};
      end else begin
        mark_steps_q <= mark_steps_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_block && (block_first || (mark_steps_q == mark_span_q))) begin
      mark_q <= block_addr64;
    end
    if (start_block) begin
      ar_addr64_q <= block_addr64;
    end
    if (link_valid) begin
      link_q <= link_addr64;
    end
  end

  mdr_fifo #(
    .data_t(tag_t),
    .Depth (TagDepth)
  ) u_tag_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (tag_in_valid),
    .in_ready_o (tag_in_ready),
    .in_data_i  (tag_in),
    .out_valid_o(tag_out_valid),
    .out_ready_i(rd_rsp_i.r_valid && (beat_q == 2'd3)),
    .out_data_o (tag_out),
    .count_o    (tag_count)
  );

  assign rd_req_o.ar_valid = ar_valid_q;
  assign rd_req_o.ar_addr  = {ar_addr64_q, 6'd0};
  assign rd_req_o.ar_len   = 4'(BlockBeats - 1);

  // ITEMS
  // Word 15 of a block is the link and never an entry. The tail block holds
  // count entries.
  logic [3:0] entry_mask;
  logic       item_first;
  logic       item_last;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic [3:0] slot;
      slot          = {beat_q, i[1:0]};
      entry_mask[i] = tag_out.tail ? (slot < tag_out.count) : (slot != 4'd15);
    end
    item_first = tag_out.first && (beat_q == 2'd0);
    item_last  = tag_out.tail && (beat_q == 2'd3);
  end

  assign item_valid_o = rd_rsp_i.r_valid || ((state_q == ListEmpty) && tile_ready_o);
  assign item_o       = rd_rsp_i.r_valid ? {rd_rsp_i.r_data, entry_mask, item_first, item_last}
                                         : {DataW'(0), 4'd0, 1'b1, 1'b1};

  // The tile state entry is cleared once its tail block is in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_clr_o <= 1'b0;
    end else begin
      ts_clr_o <= rd_rsp_i.r_valid && item_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_i.r_valid && item_last) begin
      ts_clr_idx_o <= tag_out.index;
    end
  end

  assign idle_o = (state_q == ListIdle) && !ar_valid_q && (tag_count == '0) && !ts_clr_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_valid_q && !rd_rsp_i.ar_ready) |=> ar_valid_q && $stable(ar_addr64_q));
  a_r_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_i.r_valid |-> tag_out_valid);
  a_no_item_clash : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_rsp_i.r_valid && (state_q == ListEmpty) && tile_ready_o));
  a_buffer_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_valid_o |-> (buf_count_i < BufCountW'(BufDepth)));
  a_tile_held : assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    (state_q == ListLink) |-> tile_valid_i);
`endif

endmodule
