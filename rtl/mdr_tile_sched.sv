// Tile scheduler: walks the tiles, fetches bin lists and records, and feeds the rasterizer.
module mdr_tile_sched
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      rd_req_t = mdr_rd_req_t,
  parameter type      rd_rsp_t = mdr_rd_rsp_t
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                abort_i,
  input  mdr_pass_t           pass_i,
  input  logic                render_start_i,
  output logic                render_done_o,

  output logic                ts_re_o,
  output logic [TileIdxW-1:0] ts_idx_o,
  input  mdr_tile_state_t     ts_rdata_i,
  output logic                ts_clr_o,
  output logic [TileIdxW-1:0] ts_clr_idx_o,

  output rd_req_t             bin_rd_req_o,
  input  rd_rsp_t             bin_rd_rsp_i,
  output rd_req_t             rec_rd_req_o,
  input  rd_rsp_t             rec_rd_rsp_i,

  output logic                dt_re_o,
  output logic [7:0]          dt_raddr_o,
  input  mdr_draw_state_t     dt_rdata_i,

  output logic                tb_begin_valid_o,
  input  logic                tb_begin_ready_i,
  output mdr_tb_begin_t       tb_begin_o,
  input  logic [1:0]          tb_half_ready_i,
  input  logic [1:0]          tb_half_free_i,
  input  logic                store_idle_i,

  output logic                tok_valid_o,
  input  logic                tok_ready_i,
  output mdr_sched_tok_t      tok_o,
  output logic                plane_valid_o,
  input  logic                plane_ready_i,
  output mdr_plane_beat_t     plane_o,
  output logic                idle_o
);

  localparam int unsigned TileQueueDepth = 4;
  localparam int unsigned TileCountW = $clog2(TileQueueDepth + 1);
  localparam int unsigned ListDepth = 16;
  localparam int unsigned ListCountW = $clog2(ListDepth + 1);
  localparam int unsigned ItemW = DataW + 6;
  localparam int unsigned PairDepth = 32;
  localparam int unsigned PairCountW = $clog2(PairDepth + 1);
  localparam int unsigned PlaneDepth = 64;
  localparam int unsigned PlaneCountW = $clog2(PlaneDepth + 1);
  localparam int unsigned PlaneW = DataW + 1;
  localparam int unsigned CmdW = 7;
  localparam int unsigned CreditW = 8;

  typedef struct packed {
    mdr_tile_info_t  tile;
    mdr_tile_state_t state;
  } tile_entry_t;

  logic flush;

  // TILE WALK
  logic              walk_valid;
  mdr_tile_info_t    walk_tile;
  mdr_tile_state_t   walk_state;
  logic              walk_none;
  logic              walk_idle;
  logic [TileCountW-1:0] begin_q_count;
  logic [TileCountW-1:0] fetch_q_count;
  logic [TileCountW-1:0] walk_count;

  assign walk_count = (begin_q_count > fetch_q_count) ? begin_q_count : fetch_q_count;

  mdr_sched_walk #(
    .Depth(TileQueueDepth)
  ) u_walk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .pass_i      (pass_i),
    .start_i     (render_start_i),
    .ts_re_o     (ts_re_o),
    .ts_idx_o    (ts_idx_o),
    .ts_rdata_i  (ts_rdata_i),
    .tile_valid_o(walk_valid),
    .tile_count_i(walk_count),
    .tile_o      (walk_tile),
    .tile_state_o(walk_state),
    .none_o      (walk_none),
    .idle_o      (walk_idle)
  );

  // TILE QUEUES
  // Every tile goes both to the begin side and to the list fetch.
  logic        begin_q_valid;
  logic        begin_q_ready;
  tile_entry_t begin_q_out;
  logic        begin_q_in_ready;
  logic        fetch_q_valid;
  logic        fetch_q_ready;
  tile_entry_t fetch_q_out;
  logic        fetch_q_in_ready;

  mdr_fifo #(
    .data_t(tile_entry_t),
    .Depth (TileQueueDepth)
  ) u_begin_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (walk_valid),
    .in_ready_o (begin_q_in_ready),
    .in_data_i  ({walk_tile, walk_state}),
    .out_valid_o(begin_q_valid),
    .out_ready_i(begin_q_ready),
    .out_data_o (begin_q_out),
    .count_o    (begin_q_count)
  );

  mdr_fifo #(
    .data_t(tile_entry_t),
    .Depth (TileQueueDepth)
  ) u_fetch_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (walk_valid),
    .in_ready_o (fetch_q_in_ready),
    .in_data_i  ({walk_tile, walk_state}),
    .out_valid_o(fetch_q_valid),
    .out_ready_i(fetch_q_ready),
    .out_data_o (fetch_q_out),
    .count_o    (fetch_q_count)
  );

  // TILE-BUFFER BEGIN
  // Halves alternate. A tile's begin waits until the tile buffer frees its half.
  logic          tb_valid_q;
  mdr_tb_begin_t tb_begin_q;
  logic          tb_fire;
  logic          tb_load;
  logic          begun_valid;
  logic          begun_ready;
  mdr_tile_info_t begun_tile;
  logic          begun_in_ready;
  logic [1:0]    begun_count;

  assign tb_fire       = tb_valid_q && tb_begin_ready_i;
  assign tb_load       = begin_q_valid && (!tb_valid_q || tb_fire) && !abort_i &&
                         tb_half_free_i[begin_q_out.tile.half] &&
                         (begun_count + 2'(tb_valid_q) < 2'd2);
  assign begin_q_ready = tb_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_valid_q <= 1'b0;
    end else if (tb_load) begin
      tb_valid_q <= 1'b1;
    end else if (tb_fire) begin
      tb_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tb_load) begin
      tb_begin_q.tile <= begin_q_out.tile;
      tb_begin_q.load <= pass_i.color_load;
    end
  end

  assign tb_begin_valid_o = tb_valid_q;
  assign tb_begin_o       = tb_begin_q;

  mdr_fifo #(
    .data_t(mdr_tile_info_t),
    .Depth (2)
  ) u_begun_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (tb_fire),
    .in_ready_o (begun_in_ready),
    .in_data_i  (tb_begin_q.tile),
    .out_valid_o(begun_valid),
    .out_ready_i(begun_ready),
    .out_data_o (begun_tile),
    .count_o    (begun_count)
  );

  // BIN LISTS
  logic                  item_in_valid;
  logic [ItemW-1:0]      item_in;
  logic                  item_valid;
  logic                  item_ready;
  logic [ItemW-1:0]      item;
  logic [ListCountW-1:0] list_count;
  logic                  list_idle;

  mdr_sched_list #(
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t),
    .BufDepth(ListDepth)
  ) u_list (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .pass_i      (pass_i),
    .tile_valid_i(fetch_q_valid),
    .tile_ready_o(fetch_q_ready),
    .tile_i      (fetch_q_out.tile),
    .tile_state_i(fetch_q_out.state),
    .rd_req_o    (bin_rd_req_o),
    .rd_rsp_i    (bin_rd_rsp_i),
    .item_valid_o(item_in_valid),
    .item_o      (item_in),
    .buf_count_i (list_count),
    .ts_clr_o    (ts_clr_o),
    .ts_clr_idx_o(ts_clr_idx_o),
    .idle_o      (list_idle)
  );

  mdr_sched_buf #(
    .Width(ItemW),
    .Depth(ListDepth)
  ) u_list_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (item_in_valid),
    .in_data_i  (item_in),
    .out_valid_o(item_valid),
    .out_ready_i(item_ready),
    .out_data_o (item),
    .count_o    (list_count)
  );

  // RECORDS
  logic                   pair_in_valid;
  logic [2*DataW-1:0]     pair_in;
  logic                   pair_valid;
  logic                   pair_ready;
  logic [2*DataW-1:0]     pair;
  logic [PairCountW-1:0]  pair_count;
  logic                   plane_in_valid;
  mdr_plane_beat_t        plane_in;
  logic                   plane_buf_valid;
  logic                   plane_buf_ready;
  logic [PlaneW-1:0]      plane_buf_out;
  logic [PlaneCountW-1:0] plane_count;
  logic                   cmd_valid;
  logic                   cmd_ready;
  logic [CmdW-1:0]        cmd;
  logic                   rec_drained;
  logic                   rec_idle;

  mdr_sched_rec #(
    .rd_req_t  (rd_req_t),
    .rd_rsp_t  (rd_rsp_t),
    .ItemW     (ItemW),
    .TokDepth  (PairDepth),
    .PlaneDepth(PlaneDepth)
  ) u_rec (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .flush_i      (flush),
    .item_valid_i (item_valid),
    .item_ready_o (item_ready),
    .item_i       (item),
    .rd_req_o     (rec_rd_req_o),
    .rd_rsp_i     (rec_rd_rsp_i),
    .tok_valid_o  (pair_in_valid),
    .tok_o        (pair_in),
    .tok_count_i  (pair_count),
    .plane_valid_o(plane_in_valid),
    .plane_o      (plane_in),
    .plane_count_i(plane_count),
    .cmd_valid_o  (cmd_valid),
    .cmd_ready_i  (cmd_ready),
    .cmd_o        (cmd),
    .drained_o    (rec_drained),
    .idle_o       (rec_idle)
  );

  mdr_sched_buf #(
    .Width(2 * DataW),
    .Depth(PairDepth)
  ) u_pair_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (pair_in_valid),
    .in_data_i  (pair_in),
    .out_valid_o(pair_valid),
    .out_ready_i(pair_ready),
    .out_data_o (pair),
    .count_o    (pair_count)
  );

  mdr_sched_buf #(
    .Width(PlaneW),
    .Depth(PlaneDepth)
  ) u_plane_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (plane_in_valid),
    .in_data_i  (plane_in),
    .out_valid_o(plane_buf_valid),
    .out_ready_i(plane_buf_ready),
    .out_data_o (plane_buf_out),
    .count_o    (plane_count)
  );

  // TOKENS
  logic               plane_grant;
  logic [RecLenW-1:0] plane_beats;
  logic               last_end;
  logic               emit_idle;

  mdr_sched_emit u_emit (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .tile_valid_i (begun_valid),
    .tile_ready_o (begun_ready),
    .tile_i       (begun_tile),
    .half_ready_i (tb_half_ready_i),
    .cmd_valid_i  (cmd_valid),
    .cmd_ready_o  (cmd_ready),
    .cmd_i        (cmd),
    .pair_valid_i (pair_valid),
    .pair_ready_o (pair_ready),
    .pair_i       (pair),
    .dt_re_o      (dt_re_o),
    .dt_raddr_o   (dt_raddr_o),
    .dt_rdata_i   (dt_rdata_i),
    .tok_valid_o  (tok_valid_o),
    .tok_ready_i  (tok_ready_i),
    .tok_o        (tok_o),
    .plane_grant_o(plane_grant),
    .plane_beats_o(plane_beats),
    .last_end_o   (last_end),
    .idle_o       (emit_idle)
  );

  // PLANE BEATS
  // Only beats of records whose token went out are passed on.
  logic [CreditW-1:0] credit_q;

  assign plane_valid_o   = plane_buf_valid && (credit_q != '0);
  assign plane_o         = mdr_plane_beat_t'(plane_buf_out);
  assign plane_buf_ready = plane_ready_i && (credit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + (plane_grant ? CreditW'(plane_beats) : '0) -
                  CreditW'(plane_valid_o && plane_ready_i);
    end
  end

  // ABORT DRAIN
  // Once nothing is in flight and every begun tile has ended, whatever is
  // left on chip belongs to records that were never emitted.
  assign flush = abort_i && walk_idle && list_idle && rec_drained && emit_idle && !tb_valid_q &&
                 !begun_valid && (credit_q == '0);

  // RENDER DONE
  logic done_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q   <= 1'b0;
      render_done_o <= 1'b0;
    end else begin
      render_done_o <= 1'b0;
      if (abort_i) begin
        done_wait_q <= 1'b0;
      end else if (last_end || walk_none) begin
        done_wait_q <= 1'b1;
      end else if (done_wait_q && store_idle_i && (tb_half_free_i == 2'b11)) begin
        done_wait_q   <= 1'b0;
        render_done_o <= 1'b1;
      end
    end
  end

  assign idle_o = walk_idle && list_idle && rec_idle && emit_idle && !tb_valid_q && !begun_valid &&
                  !begin_q_valid && !fetch_q_valid && (list_count == '0) && (pair_count == '0) &&
                  (plane_count == '0) && (credit_q == '0) && !done_wait_q && !render_done_o;

  logic unused;
  assign unused = ^{Cfg, begin_q_in_ready, fetch_q_in_ready, begin_q_out.state};

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_valid_o && !plane_valid_o && !tb_begin_valid_o && !bin_rd_req_o.ar_valid &&
    !rec_rd_req_o.ar_valid);
  a_tb_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tb_begin_valid_o && !tb_begin_ready_i) |=> tb_begin_valid_o && $stable(tb_begin_o));
  a_plane_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (plane_valid_o && !plane_ready_i) |=> plane_valid_o && $stable(plane_o));
  a_queues_in_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid |-> begin_q_in_ready && fetch_q_in_ready);
  a_begun_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_fire |-> begun_in_ready);
`endif

endmodule
