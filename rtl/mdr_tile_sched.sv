// Tile scheduler: walks the tiles, fetches bin lists and records, and feeds the rasterizer.
module mdr_tile_sched
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      rd_req_t = mdr_rd_req_t,
  parameter type      rd_rsp_t = mdr_rd_rsp_t
) (
  input  logic                clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                abort_i,
  input  mdr_pass_t           pass_i,
  input  mdr_sig_pass_t       sig_pass_i,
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

  localparam int unsigned RingDepth = 4;
  localparam int unsigned RingPtrW = $clog2(RingDepth);
  localparam int unsigned RingCountW = $clog2(RingDepth + 1);
  localparam int unsigned ListDepth = 8;
  localparam int unsigned ListCountW = $clog2(ListDepth + 1);
  localparam int unsigned ItemW = DataW + 6;
  localparam int unsigned LeadDepth = 32;
  localparam int unsigned LeadCountW = $clog2(LeadDepth + 1);
  localparam int unsigned PlaneDepth = 128;
  localparam int unsigned PlaneCountW = $clog2(PlaneDepth + 1);
  localparam int unsigned CmdW = 7;
  localparam int unsigned CreditW = 8;
  localparam int unsigned BegunMax = 2;   // tiles begun in the tile buffer ahead of the tokens

  typedef struct packed {
    mdr_tile_info_t  tile;
    mdr_tile_state_t state;
  } tile_entry_t;

  logic flush;

  // TILE WALK
  logic                  walk_valid;
  mdr_tile_info_t        walk_tile;
  mdr_tile_state_t       walk_state;
  logic                  walk_none;
  logic                  walk_idle;
  logic [RingCountW-1:0] ring_count;

  mdr_sched_walk #(
    .Depth(RingDepth)
  ) u_walk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .pass_i      (pass_i),
    .sig_pass_i  (sig_pass_i),
    .start_i     (render_start_i),
    .ts_re_o     (ts_re_o),
    .ts_idx_o    (ts_idx_o),
    .ts_rdata_i  (ts_rdata_i),
    .tile_valid_o(walk_valid),
    .tile_count_i(ring_count),
    .tile_o      (walk_tile),
    .tile_state_o(walk_state),
    .none_o      (walk_none),
    .idle_o      (walk_idle)
  );

  // TILE RING
  // One entry per tile, read in place by the list fetch, the tile-buffer
  // begin and the token emit. An entry is free once both the list fetch and
  // the emit have passed it.
  tile_entry_t         ring_q [RingDepth];
  logic [RingPtrW:0]   ring_wr_q;
  logic [RingPtrW:0]   ring_fetch_q;
  logic [RingPtrW:0]   ring_begin_q;
  logic [RingPtrW:0]   ring_emit_q;
  logic [RingPtrW:0]   fetch_count;
  logic [RingPtrW:0]   emit_count;
  logic [RingPtrW:0]   begun_count;
  logic [RingPtrW:0]   ring_keep;
  tile_entry_t         fetch_entry;
  mdr_tile_info_t      begin_tile;
  mdr_tile_info_t      emit_tile;
  logic                fetch_valid;
  logic                fetch_ready;
  logic                begin_valid;
  logic                emit_tile_valid;
  logic                emit_tile_ready;

  assign fetch_count     = ring_wr_q - ring_fetch_q;
  assign emit_count      = ring_wr_q - ring_emit_q;
  assign begun_count     = ring_begin_q - ring_emit_q;
  assign ring_count      = (fetch_count > emit_count) ? fetch_count : emit_count;
  assign fetch_entry     = ring_q[ring_fetch_q[RingPtrW-1:0]];
  assign begin_tile      = ring_q[ring_begin_q[RingPtrW-1:0]].tile;
  assign emit_tile       = ring_q[ring_emit_q[RingPtrW-1:0]].tile;
  assign fetch_valid     = (ring_fetch_q != ring_wr_q);
  assign begin_valid     = (ring_begin_q != ring_wr_q);
  assign emit_tile_valid = (ring_emit_q != ring_begin_q);

  always_ff @(posedge clk_i) begin
    if (walk_valid) begin
      ring_q[ring_wr_q[RingPtrW-1:0]] <= {walk_tile, walk_state};
    end
  end

  // TILE-BUFFER BEGIN
  // Halves alternate. A tile's begin waits until the tile buffer frees its half.
  logic tb_valid_q;
  logic tb_load_q;
  logic tb_fire;
  logic tb_load;

  assign tb_fire = tb_valid_q && tb_begin_ready_i;
  assign tb_load = !tb_valid_q && begin_valid && !abort_i &&
                   tb_half_free_i[begin_tile.half] &&
                   (begun_count < (RingPtrW + 1)'(BegunMax));

  // An abort drops the tiles that have no begin yet
  assign ring_keep = ring_begin_q + (RingPtrW + 1)'(tb_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_valid_q   <= 1'b0;
      ring_wr_q    <= '0;
      ring_fetch_q <= '0;
      ring_begin_q <= '0;
      ring_emit_q  <= '0;
    end else begin
      if (tb_load) begin
        tb_valid_q <= 1'b1;
      end else if (tb_fire) begin
        tb_valid_q <= 1'b0;
      end

      if (abort_i) begin
        ring_wr_q    <= ring_keep;
        ring_fetch_q <= ring_keep;
      end else begin
        ring_wr_q    <= ring_wr_q + (RingPtrW + 1)'(walk_valid);
        ring_fetch_q <= ring_fetch_q + (RingPtrW + 1)'(fetch_ready);
      end
      ring_begin_q <= ring_begin_q + (RingPtrW + 1)'(tb_fire);
      ring_emit_q  <= ring_emit_q + (RingPtrW + 1)'(emit_tile_ready);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tb_load) begin
      tb_load_q <= pass_i.color_load;
    end
  end

  assign tb_begin_valid_o = tb_valid_q;
  assign tb_begin_o.tile  = begin_tile;
  assign tb_begin_o.load  = tb_load_q;

  // BIN LISTS
  logic                  item_in_valid;
  logic [ItemW-1:0]      item_in;
  logic                  item_in_ready;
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
    .tile_valid_i(fetch_valid),
    .tile_ready_o(fetch_ready),
    .tile_i      (fetch_entry.tile),
    .tile_state_i(fetch_entry.state),
    .rd_req_o    (bin_rd_req_o),
    .rd_rsp_i    (bin_rd_rsp_i),
    .item_valid_o(item_in_valid),
    .item_o      (item_in),
    .buf_count_i (list_count),
    .ts_clr_o    (ts_clr_o),
    .ts_clr_idx_o(ts_clr_idx_o),
    .idle_o      (list_idle)
  );

  mdr_fifo #(
    .data_t(logic [ItemW-1:0]),
    .Depth (ListDepth)
  ) u_list_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (item_in_valid),
    .in_ready_o (item_in_ready),
    .in_data_i  (item_in),
    .out_valid_o(item_valid),
    .out_ready_i(item_ready),
    .out_data_o (item),
    .count_o    (list_count)
  );

  // RECORDS
  logic                   lead_valid;
  logic [3*DataW-1:0]     lead;
  logic                   lead_new_draw;
  logic [LeadCountW-1:0]  lead_count;
  logic                   plane_in_valid;
  logic [DataW-1:0]       plane_in;
  logic                   plane_in_last;
  logic                   plane_buf_valid;
  logic                   plane_buf_ready;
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
    .TokDepth  (LeadDepth),
    .PlaneDepth(PlaneDepth)
  ) u_rec (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (abort_i),
    .flush_i       (flush),
    .item_valid_i  (item_valid),
    .item_ready_o  (item_ready),
    .item_i        (item),
    .rd_req_o      (rec_rd_req_o),
    .rd_rsp_i      (rec_rd_rsp_i),
    .tok_valid_o   (lead_valid),
    .tok_o         (lead),
    .tok_new_draw_o(lead_new_draw),
    .tok_count_i   (lead_count),
    .plane_valid_o (plane_in_valid),
    .plane_o       (plane_in),
    .plane_last_o  (plane_in_last),
    .plane_count_i (plane_count),
    .cmd_valid_o   (cmd_valid),
    .cmd_ready_i   (cmd_ready),
    .cmd_o         (cmd),
    .drained_o     (rec_drained),
    .idle_o        (rec_idle)
  );

  mdr_sched_buf #(
    .Width(DataW),
    .Depth(PlaneDepth)
  ) u_plane_buf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush),
    .in_valid_i (plane_in_valid),
    .in_data_i  (plane_in),
    .in_last_i  (plane_in_last),
    .out_valid_o(plane_buf_valid),
    .out_ready_i(plane_buf_ready),
    .out_data_o (plane_o.data),
    .out_last_o (plane_o.last),
    .count_o    (plane_count)
  );

  // TOKENS
  logic               plane_grant;
  logic [RecLenW-1:0] plane_beats;
  logic               last_end;
  logic               emit_idle;

  mdr_sched_emit #(
    .LeadDepth(LeadDepth)
  ) u_emit (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (abort_i),
    .flush_i        (flush),
    .tile_valid_i   (emit_tile_valid),
    .tile_ready_o   (emit_tile_ready),
    .tile_i         (emit_tile),
    .half_ready_i   (tb_half_ready_i),
    .cmd_valid_i    (cmd_valid),
    .cmd_ready_o    (cmd_ready),
    .cmd_i          (cmd),
    .lead_valid_i   (lead_valid),
    .lead_i         (lead),
    .lead_new_draw_i(lead_new_draw),
    .lead_count_o   (lead_count),
    .dt_re_o        (dt_re_o),
    .dt_raddr_o     (dt_raddr_o),
    .dt_rdata_i     (dt_rdata_i),
    .tok_valid_o    (tok_valid_o),
    .tok_ready_i    (tok_ready_i),
    .tok_o          (tok_o),
    .plane_grant_o  (plane_grant),
    .plane_beats_o  (plane_beats),
    .last_end_o     (last_end),
    .idle_o         (emit_idle)
  );

  // PLANE BEATS
  // Only beats of records whose token went out are passed on.
  logic [CreditW-1:0] credit_q;

  assign plane_valid_o   = plane_buf_valid && (credit_q != '0);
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
                 !emit_tile_valid && (credit_q == '0);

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

  assign idle_o = walk_idle && list_idle && rec_idle && emit_idle && !tb_valid_q &&
                  (ring_count == '0) && (list_count == '0) && (lead_count == '0) &&
                  (plane_count == '0) && (credit_q == '0) && !done_wait_q && !render_done_o;

  logic unused;
  assign unused = ^{Cfg, item_in_ready};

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
  a_ring_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid |-> (ring_count < RingCountW'(RingDepth)));
  a_ring_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (begun_count <= emit_count) && (begun_count <= (RingPtrW + 1)'(BegunMax)));
  a_list_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_in_valid |-> item_in_ready);
  a_begin_tile : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_valid_q |-> begin_valid);
`endif

endmodule
