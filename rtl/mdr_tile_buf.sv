// Double-buffered tile buffer: depth and color planes, tile load, resolve and store.
module mdr_tile_buf
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      rd_req_t = mdr_rd_req_t,
  parameter type      rd_rsp_t = mdr_rd_rsp_t,
  parameter type      wr_req_t = mdr_wr_req_t,
  parameter type      wr_rsp_t = mdr_wr_rsp_t
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                abort_i,
  input  mdr_pass_t           pass_i,
  input  logic                pass_start_i,
  input  mdr_sig_pass_t       sig_pass_i,
  output mdr_sig_values_t     sig_o,
  output logic                sig_busy_o,

  input  logic                begin_valid_i,
  output logic                begin_ready_o,
  input  mdr_tb_begin_t       begin_i,
  output logic [1:0]          half_ready_o,
  output logic [1:0]          half_free_o,

  input  mdr_tb_rd_req_t [NumDepthLanes-1:0] zb_rd_req_i,
  output mdr_tb_rd_rsp_t [NumDepthLanes-1:0] zb_rd_rsp_o,
  input  mdr_tb_wr_req_t [NumDepthLanes-1:0] zb_wr_req_i,
  output mdr_tb_wr_rsp_t [NumDepthLanes-1:0] zb_wr_rsp_o,
  input  mdr_tb_rd_req_t      cb_rd_req_i,
  output mdr_tb_rd_rsp_t      cb_rd_rsp_o,
  input  mdr_tb_wr_req_t      cb_wr_req_i,
  output mdr_tb_wr_rsp_t      cb_wr_rsp_o,

  input  logic                tile_end_valid_i,
  output logic                tile_end_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // Only the half of an ended tile is needed here
  input  mdr_tile_info_t      tile_end_i,
  // verilator lint_on UNUSEDSIGNAL

  output rd_req_t             load_rd_req_o,
  input  rd_rsp_t             load_rd_rsp_i,
  output wr_req_t             store_wr_req_o,
  input  wr_rsp_t             store_wr_rsp_i,

  output logic                tile_stored_o,
  output logic [TileIdxW-1:0] tile_stored_idx_o,
  output logic                store_idle_o,
  output logic                idle_o
);

  localparam int unsigned NumBanks = 4;
  localparam int unsigned WordW = 6;
  localparam int unsigned ByteW = QuadBits / 8;

  typedef enum logic [2:0] {
    HalfFree,
    HalfLoad,
    HalfReady,
    HalfEnded,
    HalfStore,
    HalfStoreLoad   // store running, the next tile's load following it
  } half_state_e;

  half_state_e    [1:0] state_q;
  mdr_tile_info_t [1:0] tile_q;
  logic                 port_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_en_q <= 1'b0;
    end else begin
      port_en_q <= 1'b1;
    end
  end

  // PLANES
  logic [1:0] zb_pending;
  logic [1:0] cb_pending;
  logic       zb_idle;
  logic       cb_idle;
  logic [1:0][15:0] zb_clear_rows;
  logic [1:0][15:0] cb_clear_rows;

  logic                               st_half;
  logic [NumBanks-1:0]                st_en;
  logic [NumBanks-1:0][WordW-1:0]     st_word;
  logic [NumBanks-1:0][QuadBits-1:0]  st_rdata;
  logic                               ld_half;
  logic [NumBanks-1:0]                ld_en;
  logic [NumBanks-1:0][WordW-1:0]     ld_word;
  logic [NumBanks-1:0][QuadBits-1:0]  ld_wdata;
  logic [NumBanks-1:0][ByteW-1:0]     ld_be;

  mdr_depth_plane u_depth_plane (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_value_i({pass_i.clear_stencil, pass_i.clear_depth}),
    .clear_rows_i (zb_clear_rows),
    .rd_req_i     (zb_rd_req_i),
    .rd_rsp_o     (zb_rd_rsp_o),
    .wr_req_i     (zb_wr_req_i),
    .wr_rsp_o     (zb_wr_rsp_o),
    .pending_o    (zb_pending),
    .idle_o       (zb_idle)
  );

  mdr_tile_plane u_color_plane (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_value_i(pass_i.clear_color),
    .clear_rows_i (cb_clear_rows),
    .rd_req_i     (cb_rd_req_i),
    .rd_rsp_o     (cb_rd_rsp_o),
    .wr_req_i     (cb_wr_req_i),
    .wr_rsp_o     (cb_wr_rsp_o),
    .pending_o    (cb_pending),
    .st_half_i    (st_half),
    .st_en_i      (st_en),
    .st_word_i    (st_word),
    .st_rdata_o   (st_rdata),
    .ld_half_i    (ld_half),
    .ld_en_i      (ld_en),
    .ld_word_i    (ld_word),
    .ld_wdata_i   (ld_wdata),
    .ld_be_i      (ld_be),
    .idle_o       (cb_idle)
  );

  // LOAD
  logic       load_start;
  logic       load_busy;
  logic       load_done;
  logic [4:0] rows_read;
  logic [4:0] load_rows_free;

  mdr_tile_load #(
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t)
  ) u_load (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .abort_i   (abort_i),
    .pass_i    (pass_i),
    .start_i   (load_start),
    .tile_i    (begin_i.tile),
    .rows_free_i(load_rows_free),
    .busy_o    (load_busy),
    .done_o    (load_done),
    .half_o    (ld_half),
    .rd_req_o  (load_rd_req_o),
    .rd_rsp_i  (load_rd_rsp_i),
    .ld_en_o   (ld_en),
    .ld_word_o (ld_word),
    .ld_wdata_o(ld_wdata),
    .ld_be_o   (ld_be)
  );

  // STORE
  logic           store_start;
  logic           store_ready;
  logic           store_reading;
  logic           store_read_done;
  logic           store_idle;
  mdr_tile_info_t store_tile;
  logic           sig_valid;
  mdr_sig_beat_t  sig_beat;

  mdr_tile_store #(
    .wr_req_t(wr_req_t),
    .wr_rsp_t(wr_rsp_t)
  ) u_store (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pass_i      (pass_i),
    .start_i     (store_start),
    .tile_i      (store_tile),
    .ready_o     (store_ready),
    .reading_o   (store_reading),
    .read_done_o (store_read_done),
    .half_o      (st_half),
    .rows_read_o (rows_read),
    .ld_half_i   (ld_half),
    .ld_en_i     (ld_en),
    .st_en_o     (st_en),
    .st_word_o   (st_word),
    .st_rdata_i  (st_rdata),
    .wr_req_o    (store_wr_req_o),
    .wr_rsp_i    (store_wr_rsp_i),
    .stored_o    (tile_stored_o),
    .stored_idx_o(tile_stored_idx_o),
    .idle_o      (store_idle),
    .sig_valid_o (sig_valid),
    .sig_beat_o  (sig_beat)
  );

  // TILE BEGIN
  logic begin_half;
  logic begin_fire;

  assign begin_half    = begin_i.tile.half;
  // A half takes its next tile as soon as its resolve runs. Each color row is
  // cleared once the resolve has read it, and in a color-load pass the load
  // follows the resolve quad row by quad row. Without a load the half is
  // ready once the resolve has read its last row.
  logic       chase;
  logic       chase_q;
  logic       chase_half_q;
  logic [4:0] chase_cleared_q;
  logic [4:0] chase_rows;      // quad rows of the chased half read by the resolve
  logic [1:0] chase_load_q;    // the tile begun behind the resolve loads color

  assign chase          = state_q[begin_half] == HalfStore;
  assign chase_rows     = (store_reading && (st_half == chase_half_q)) ? rows_read : 5'd16;
  assign begin_ready_o  = port_en_q && !zb_pending[begin_half] && !cb_pending[begin_half] &&
                          ((state_q[begin_half] == HalfFree) || chase) &&
                          !(begin_i.load && load_busy);
  assign begin_fire     = begin_valid_i && begin_ready_o;
  assign load_start     = begin_fire && begin_i.load;
  assign load_rows_free = chase_q ? chase_rows : 5'd16;

  always_comb begin
    zb_clear_rows = '0;
    cb_clear_rows = '0;
    if (chase_q) begin
      for (int r = 0; r < 16; r++) begin
        cb_clear_rows[chase_half_q][r] = (5'(r) >= chase_cleared_q) && (5'(r) < chase_rows);
      end
    end
    if (begin_fire) begin
      zb_clear_rows[begin_half] = '1;
      if (!chase) begin
        cb_clear_rows[begin_half] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chase_load_q <= '0;
    end else if (begin_fire) begin
      chase_load_q[begin_half] <= begin_i.load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chase_q         <= 1'b0;
      chase_half_q    <= 1'b0;
      chase_cleared_q <= '0;
    end else if (begin_fire && chase) begin
      chase_q         <= 1'b1;
      chase_half_q    <= begin_half;
      chase_cleared_q <= '0;
    end else if (chase_q) begin
      chase_cleared_q <= chase_rows;
      if (chase_rows == 5'd16) begin
        chase_q <= 1'b0;
      end
    end
  end

  // TILE END AND STORE ORDER
  // Ended halves queue for the resolve in the order they ended
  logic end_fire;
  logic end_q_valid;
  logic end_q_ready;
  logic end_q_half;
  logic end_q_in_ready;
  logic store_go;
  logic [1:0] end_q_count;

  assign tile_end_ready_o = port_en_q && end_q_in_ready;
  assign end_fire         = tile_end_valid_i && tile_end_ready_o;

  mdr_fifo #(
    .data_t(logic),
    .Depth (2)
  ) u_end_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (end_fire),
    .in_ready_o (end_q_in_ready),
    .in_data_i  (tile_end_i.half),
    .out_valid_o(end_q_valid),
    .out_ready_i(end_q_ready),
    .out_data_o (end_q_half),
    .count_o    (end_q_count)
  );

  // The resolve of a half waits for its buffered color writes to retire
  assign store_go    = end_q_valid && store_ready && !cb_pending[end_q_half];
  assign end_q_ready = store_go;
  assign store_start = store_go && pass_i.store_en && !abort_i;
  assign store_tile  = tile_q[end_q_half];

  // HALF STATES
  logic [1:0] loaded_q;   // the load of a half under its resolve has finished
  logic [1:0] read_done;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      read_done[h] = store_read_done && (st_half == h[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (begin_fire && (begin_half == h[0])) begin
          loaded_q[h] <= 1'b0;
        end else if (load_done && (ld_half == h[0])) begin
          loaded_q[h] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {HalfFree, HalfFree};
    end else begin
      for (int h = 0; h < 2; h++) begin
        case (state_q[h])
          HalfFree: begin
            if (begin_fire && (begin_half == h[0])) begin
              state_q[h] <= begin_i.load ? HalfLoad : HalfReady;
            end
          end
          HalfLoad: begin
            if (load_done && (ld_half == h[0])) begin
              state_q[h] <= HalfReady;
            end
          end
          HalfReady: begin
            if (end_fire && (tile_end_i.half == h[0])) begin
              state_q[h] <= HalfEnded;
            end
          end
          HalfEnded: begin
            if (store_go && (end_q_half == h[0])) begin
              state_q[h] <= store_start ? HalfStore : HalfFree;
            end
          end
          HalfStore: begin
            if (begin_fire && (begin_half == h[0])) begin
              if (read_done[h]) begin
                state_q[h] <= begin_i.load ? HalfLoad : HalfReady;
              end else begin
                state_q[h] <= HalfStoreLoad;
              end
            end else if (read_done[h]) begin
              state_q[h] <= HalfFree;
            end
          end
          HalfStoreLoad: begin
            if (read_done[h]) begin
              if (!chase_load_q[h] || loaded_q[h] || (load_done && (ld_half == h[0]))) begin
                state_q[h] <= HalfReady;
              end else begin
                state_q[h] <= HalfLoad;
              end
            end
          end
          default: state_q[h] <= HalfFree;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (begin_fire) begin
      tile_q[begin_half] <= begin_i.tile;
    end
  end

  // OUTPUTS
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_ready_o[h] = (state_q[h] == HalfReady);
      half_free_o[h]  = port_en_q && ((state_q[h] == HalfFree) ||
                        ((state_q[h] == HalfStore) && !(pass_i.color_load && load_busy)));
    end
  end

  assign store_idle_o = store_idle && !end_q_valid;
  assign idle_o       = (state_q[0] == HalfFree) && (state_q[1] == HalfFree) && !load_busy &&
                        store_idle && !end_q_valid && zb_idle && cb_idle;

  // REGION SIGNATURES
  mdr_sig u_sig (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pass_i      (pass_i),
    .pass_start_i(pass_start_i),
    .sig_pass_i  (sig_pass_i),
    .beat_valid_i(sig_valid),
    .beat_i      (sig_beat),
    .sig_o       (sig_o),
    .busy_o      (sig_busy_o)
  );

  logic unused;
  assign unused = ^{Cfg, end_q_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !begin_ready_o && !tile_end_ready_o && !zb_rd_rsp_o[LaneEarly].ready &&
    !zb_rd_rsp_o[LaneLate].ready && !zb_wr_rsp_o[LaneEarly].ready && !zb_wr_rsp_o[LaneLate].ready &&
    !cb_rd_rsp_o.ready && !cb_wr_rsp_o.ready && !load_rd_req_o.ar_valid &&
    !store_wr_req_o.aw_valid && !store_wr_req_o.w_valid);
  a_end_of_ready_half : assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_fire |-> (state_q[tile_end_i.half] == HalfReady));
  for (genvar l = 0; l < NumDepthLanes; l++) begin : g_assert_lane
    a_render_in_ready_half_z : assert property (@(posedge clk_i) disable iff (!rst_ni)
      zb_rd_req_i[l].valid |-> (state_q[zb_rd_req_i[l].addr.half] inside {HalfReady, HalfEnded}));
  end
  a_render_in_ready_half_c : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cb_rd_req_i.valid |-> (state_q[cb_rd_req_i.addr.half] inside {HalfReady, HalfEnded}));
  a_begin_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (begin_valid_i && !begin_ready_o) |=> begin_valid_i && $stable(begin_i));
  a_load_start_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_start |-> !load_busy);
  a_store_of_ended_half : assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_start |-> (state_q[end_q_half] == HalfEnded));
  a_read_done_in_store : assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_read_done |-> (state_q[st_half] inside {HalfStore, HalfStoreLoad}));
  a_load_behind_resolve : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (store_reading && (ld_en != '0)) |-> (ld_half != st_half) || chase_q);
`endif

endmodule
