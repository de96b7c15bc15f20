// Binner: writes setup records to the pool and appends them to the bin lists of their tiles.
module mdr_binner
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      wr_req_t = mdr_wr_req_t,
  parameter type      wr_rsp_t = mdr_wr_rsp_t
) (
  input  logic                clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset synchronously in their disable condition.
  input  logic                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                abort_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the target width and the bin and pool addresses concern the binner.
  input  mdr_pass_t           pass_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                pass_start_i,

  // Setup records
  input  logic                rec_valid_i,
  output logic                rec_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // The conservative and prim_last flags play no part in binning.
  input  mdr_setup_rec_t      rec_i,
  // verilator lint_on UNUSEDSIGNAL

  // Memory writes
  output wr_req_t             wr_req_o,
  input  wr_rsp_t             wr_rsp_i,

  // Pool extension
  input  logic [AddrW-1:0]    pool_ext_base_i,
  input  logic [AddrW-1:0]    pool_ext_end_i,
  input  logic                pool_arm_i,
  output logic                pool_stall_o,
  output logic                geom_done_o,
  output logic [31:0]         prims_o,       // records written in the pass

  // Tile-state table, scheduler side
  input  logic                ts_re_i,
  input  logic [TileIdxW-1:0] ts_idx_i,
  output mdr_tile_state_t     ts_rdata_o,
  input  logic                ts_clr_i,
  input  logic [TileIdxW-1:0] ts_clr_idx_i,

  output logic                idle_o
);

  localparam int unsigned IdxW       = (Cfg.TileStates > 1) ? $clog2(Cfg.TileStates) : 1;
  localparam int unsigned BoxW       = CoordW - 1;
  localparam int unsigned Edges      = 4;
  localparam int unsigned TilesW     = TileCoordW + 1;
  localparam int unsigned BlockW     = 512;
  localparam int unsigned BlockStrbW = BlockW / 8;
  localparam int unsigned JobDepth   = 2;
  localparam int unsigned AppDepth   = 2;
  localparam int unsigned SeqLsb     = 21;  // seq field of beat 0

  typedef struct packed {
    logic [TileCoordW-1:0] tx0;
    logic [TileCoordW-1:0] tx1;
    logic [TileCoordW-1:0] ty0;
    logic [TileCoordW-1:0] ty1;
    mdr_edge_t [Edges-1:0] edges;
    logic [Edges-1:0]      edge_en;
    mdr_bin_entry_t        entry;
    logic                  eop;
  } walk_job_t;

  typedef struct packed {
    logic [TileIdxW-1:0] tile;
    mdr_bin_entry_t      entry;
    logic                eop;
  } append_t;

  // PASS LAYOUT
  logic [TilesW-1:0]   tiles_x_q;
  logic [AddrW-7:0]    bin_base_q;  // 64-byte units
  logic [TilesW-1:0]   tiles_x;
  logic [TilesW-1:0]   tiles_y;
  logic [TileIdxW:0]   pass_tiles;

  assign tiles_x    = TilesW'((pass_i.target_w + CoordW'(5'd31)) >> 5);
  assign tiles_y    = TilesW'((pass_i.target_h + CoordW'(5'd31)) >> 5);
  assign pass_tiles = (TileIdxW + 1)'(tiles_x * tiles_y);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_x_q  <= '0;
      bin_base_q <= '0;
    end else if (pass_start_i) begin
      tiles_x_q  <= tiles_x;
      bin_base_q <= pass_i.bin_base[AddrW-1:6];
    end
  end

  // INTAKE
  logic                live_q;
  logic                stream_q;
  logic [RecLenW-1:0]  beat_idx_q;
  logic [AddrW-1:0]    rec_addr_q;
  logic [SeqW-1:0]     seq_q;
  logic [31:0]         prims_q;
  logic                wait_done_q;

  // verilator lint_off UNUSEDSIGNAL
  // The header passes through whole. Only its length and box are decoded.
  mdr_rec_hdr_t        hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                rec_live;
  logic                is_rec;
  logic                is_eop;
  logic                is_drop;
  logic                rec_req;
  logic                rec_gnt;
  logic [AddrW-1:0]    rec_addr;
  logic                first_valid;
  logic                beat_valid;
  logic                beat_ready;
  logic [AddrW-1:0]    beat_addr;
  logic [DataW-1:0]    beat_data;
  logic                beat_take;
  logic                last_beat;
  logic                eop_take;
  logic                ts_idle;
  logic                blk_req;
  logic                blk_gnt;
  logic [AddrW-7:0]    blk_addr;

  logic                job_in_valid;
  logic                job_in_ready;
  walk_job_t           job_in;
  logic                job_valid;
  logic                job_ready;
  walk_job_t           job;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  assign hdr      = mdr_rec_hdr_t'(rec_i.beat[0]);
  assign rec_live = live_q && rec_valid_i && !abort_i;
  assign is_rec   = rec_live && rec_i.present;
  assign is_eop   = rec_live && !rec_i.present && rec_i.eop;
  assign is_drop  = rec_live && !rec_i.present && !rec_i.eop;

  // The first beat also allocates the record and queues its walk job.
  assign rec_req     = is_rec && !stream_q && ts_idle && job_in_ready;
  assign first_valid = rec_req && rec_gnt;
  assign beat_valid  = stream_q ? (rec_valid_i && !abort_i) : first_valid;
  assign beat_addr   = stream_q ? rec_addr_q + AddrW'({beat_idx_q, 4'b0}) : rec_addr;
  assign beat_take   = beat_valid && beat_ready;
  assign last_beat   = (beat_idx_q == hdr.len - 1'b1);
  assign eop_take    = is_eop && job_in_ready;

  // BEAT SELECT
  // Padded to a power of two so that every beat index selects a defined beat.
  typedef logic [2**RecLenW-1:0][DataW-1:0] beats_pad_t;

  beats_pad_t beats_pad;

  assign beats_pad = beats_pad_t'(rec_i.beat);

  always_comb begin
    beat_data = beats_pad[beat_idx_q];
    if (!stream_q) begin
      beat_data = rec_i.beat[0];
      beat_data[SeqLsb+:SeqW] = seq_q;
    end
  end

  assign prims_o = prims_q;

  assign rec_ready_o = live_q && (abort_i || is_drop || eop_take || (beat_take && last_beat));

  // WALK JOB
  // Tile coordinates are the box corners over 32. An eop token is queued as
  // a job so that it reaches the cache behind every append.
  assign job_in_valid        = (beat_take && !stream_q) || eop_take;
  assign job_in.tx0          = hdr.xmin[BoxW-1-:TileCoordW];
  assign job_in.tx1          = hdr.xmax[BoxW-1-:TileCoordW];
  assign job_in.ty0          = hdr.ymin[BoxW-1-:TileCoordW];
  assign job_in.ty1          = hdr.ymax[BoxW-1-:TileCoordW];
  assign job_in.edges        = rec_i.edges;
  assign job_in.edge_en      = rec_i.edge_en;
  assign job_in.entry.len    = hdr.len;
  assign job_in.entry.addr16 = rec_addr[AddrW-1:4];
  assign job_in.eop          = !rec_i.present;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= 1'b0;
      stream_q   <= 1'b0;
      beat_idx_q <= '0;
      rec_addr_q <= '0;
      seq_q      <= '0;
      prims_q    <= '0;
    end else begin
      live_q <= 1'b1;
      if (pass_start_i) begin
        seq_q   <= '0;
        prims_q <= '0;
      end
      if (abort_i) begin
        stream_q   <= 1'b0;
        beat_idx_q <= '0;
      end else if (beat_take) begin
        if (!stream_q) begin
          rec_addr_q <= rec_addr;
          seq_q      <= seq_q + 1'b1;
          prims_q    <= prims_q + 1'b1;
        end
        if (last_beat) begin
          stream_q   <= 1'b0;
          beat_idx_q <= '0;
        end else begin
          stream_q   <= 1'b1;
          beat_idx_q <= beat_idx_q + 1'b1;
        end
      end
    end
  end

  // POOL
  mdr_bin_alloc u_alloc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (abort_i),
    .pass_start_i   (pass_start_i),
    .pool_base_i    (pass_i.pool_base),
    .pool_end_i     (pass_i.pool_end),
    .rec_req_i      (rec_req),
    .rec_len_i      (hdr.len),
    .rec_gnt_o      (rec_gnt),
    .rec_take_i     (beat_take && !stream_q),
    .rec_addr_o     (rec_addr),
    .blk_req_i      (blk_req),
    .blk_gnt_o      (blk_gnt),
    .blk_addr_o     (blk_addr),
    .pool_ext_base_i(pool_ext_base_i),
    .pool_ext_end_i (pool_ext_end_i),
    .pool_arm_i     (pool_arm_i),
    .pool_stall_o   (pool_stall_o)
  );

  // WALK JOBS
  mdr_fifo #(
    .data_t(walk_job_t),
    .Depth (JobDepth)
  ) u_job_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (job_in_valid),
    .in_ready_o (job_in_ready),
    .in_data_i  (job_in),
    .out_valid_o(job_valid),
    .out_ready_i(job_ready),
    .out_data_o (job),
    .count_o    (job_count)
  );

  logic                tiles_idle;
  logic                walk_valid;
  logic                walk_ready;
  append_t             walk_out;

  mdr_bin_tiles u_tiles (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .tiles_x_i    (tiles_x_q),
    .job_valid_i  (job_valid),
    .job_ready_o  (job_ready),
    .job_tx0_i    (job.tx0),
    .job_tx1_i    (job.tx1),
    .job_ty0_i    (job.ty0),
    .job_ty1_i    (job.ty1),
    .job_edges_i  (job.edges),
    .job_edge_en_i(job.edge_en),
    .job_entry_i  (job.entry),
    .job_eop_i    (job.eop),
    .out_valid_o  (walk_valid),
    .out_ready_i  (walk_ready),
    .out_tile_o   (walk_out.tile),
    .out_entry_o  (walk_out.entry),
    .out_eop_o    (walk_out.eop),
    .idle_o       (tiles_idle)
  );

  // APPENDS
  logic                          app_valid;
  logic                          app_ready;
  append_t                       app;
  logic [$clog2(AppDepth+1)-1:0] app_count;

  mdr_fifo #(
    .data_t(append_t),
    .Depth (AppDepth)
  ) u_app_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (abort_i),
    .in_valid_i (walk_valid),
    .in_ready_o (walk_ready),
    .in_data_i  (walk_out),
    .out_valid_o(app_valid),
    .out_ready_i(app_ready),
    .out_data_o (app),
    .count_o    (app_count)
  );

  // BIN CACHE
  logic                  eop_done;
  logic                  ev_valid;
  logic                  ev_ready;
  logic [AddrW-1:0]      ev_addr;
  logic [BlockW-1:0]     ev_data;
  logic [BlockStrbW-1:0] ev_strb;
  logic                  cts_req;
  logic                  cts_we;
  logic [IdxW-1:0]       cts_idx;
  mdr_tile_state_t       cts_wdata;
  logic                  cts_gnt;
  mdr_tile_state_t       cts_rdata;
  logic                  cache_idle;

  mdr_bin_cache #(
    .Cfg(Cfg)
  ) u_cache (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .abort_i    (abort_i),
    .bin_base_i (bin_base_q),
    .in_valid_i (app_valid),
    .in_ready_o (app_ready),
    .in_tile_i  (app.tile),
    .in_entry_i (app.entry),
    .in_eop_i   (app.eop),
    .eop_done_o (eop_done),
    .ev_valid_o (ev_valid),
    .ev_ready_i (ev_ready),
    .ev_addr_o  (ev_addr),
    .ev_data_o  (ev_data),
    .ev_strb_o  (ev_strb),
    .ts_req_o   (cts_req),
    .ts_we_o    (cts_we),
    .ts_idx_o   (cts_idx),
    .ts_wdata_o (cts_wdata),
    .ts_gnt_i   (cts_gnt),
    .ts_rdata_i (cts_rdata),
    .blk_req_o  (blk_req),
    .blk_gnt_i  (blk_gnt),
    .blk_addr_i (blk_addr),
    .idle_o     (cache_idle)
  );

  // TILE-STATE TABLE
  mdr_tile_state #(
    .Cfg(Cfg)
  ) u_tile_state (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .pass_start_i(pass_start_i),
    .pass_tiles_i(pass_tiles),
    .bin_req_i   (cts_req),
    .bin_we_i    (cts_we),
    .bin_idx_i   (cts_idx),
    .bin_wdata_i (cts_wdata),
    .bin_gnt_o   (cts_gnt),
    .bin_rdata_o (cts_rdata),
    .ts_re_i     (ts_re_i),
    .ts_idx_i    (ts_idx_i),
    .ts_rdata_o  (ts_rdata_o),
    .ts_clr_i    (ts_clr_i),
    .ts_clr_idx_i(ts_clr_idx_i),
    .idle_o      (ts_idle)
  );

  // WRITE CLIENT
  logic writer_idle;

  mdr_bin_writer #(
    .Cfg     (Cfg),
    .wr_req_t(wr_req_t),
    .wr_rsp_t(wr_rsp_t)
  ) u_writer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .beat_valid_i(beat_valid),
    .beat_ready_o(beat_ready),
    .beat_addr_i (beat_addr),
    .beat_data_i (beat_data),
    .flush_i     (eop_take),
    .ev_valid_i  (ev_valid),
    .ev_ready_o  (ev_ready),
    .ev_addr_i   (ev_addr),
    .ev_data_i   (ev_data),
    .ev_strb_i   (ev_strb),
    .wr_req_o    (wr_req_o),
    .wr_rsp_i    (wr_rsp_i),
    .idle_o      (writer_idle)
  );

  // END OF GEOMETRY
  // The cache has flushed every line at eop_done. The phase ends once the
  // writer has drained and every B response is in.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_done_q <= 1'b0;
      geom_done_o <= 1'b0;
    end else begin
      geom_done_o <= 1'b0;
      if (abort_i) begin
        wait_done_q <= 1'b0;
      end else if (eop_done) begin
        wait_done_q <= 1'b1;
      end else if (wait_done_q && writer_idle) begin
        wait_done_q <= 1'b0;
        geom_done_o <= 1'b1;
      end
    end
  end

  assign idle_o = live_q && !stream_q && (job_count == '0) && tiles_idle && (app_count == '0) &&
                  cache_idle && writer_idle && ts_idle && !pool_stall_o && !wait_done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_stable : assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(rec_i));
  a_rec_len : assert property (@(posedge clk_i) disable iff (!rst_ni)
    is_rec |-> (hdr.len != '0) && (hdr.len <= RecLenW'(MaxRecBeats)));
  a_job_push : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_in_valid |-> job_in_ready);
  a_no_pass_start_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_start_i |-> !stream_q);
  a_done_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    geom_done_o |=> !geom_done_o);
`endif

endmodule
