// Tile store: resolves a half into the staging RAM and writes the tile's rows to the target from it.
module mdr_tile_store
  import mdr_pkg::*;
#(
  parameter type wr_req_t = mdr_wr_req_t,
  parameter type wr_rsp_t = mdr_wr_rsp_t,
  localparam int unsigned NumBanks = 4,
  localparam int unsigned WordW = 6
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Only the target fields of the pass and the tile position are used
  input  mdr_pass_t                         pass_i,
  input  logic                              start_i,
  input  mdr_tile_info_t                    tile_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                              ready_o,       // a tile may start
  output logic                              reading_o,     // the resolve reads a half
  output logic                              read_done_o,   // the resolve has read its whole half
  output logic                              half_o,
  output logic [4:0]                        rows_read_o,   // quad rows read to the end

  // Load writes into the same half win their banks
  input  logic                              ld_half_i,
  input  logic [NumBanks-1:0]               ld_en_i,

  output logic [NumBanks-1:0]               st_en_o,
  output logic [NumBanks-1:0][WordW-1:0]    st_word_o,
  input  logic [NumBanks-1:0][QuadBits-1:0] st_rdata_i,

  output wr_req_t                           wr_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // A bus error is handled by the abort
  input  wr_rsp_t                           wr_rsp_i,
  // verilator lint_on UNUSEDSIGNAL

  output logic                              stored_o,
  output logic [TileIdxW-1:0]               stored_idx_o,
  output logic                              idle_o,

  // Every beat at its write handshake, for the region signatures
  output logic                              sig_valid_o,
  output mdr_sig_beat_t                     sig_beat_o
);

  localparam int unsigned RowW        = 6;              // 0..32
  localparam int unsigned BeatW       = 3;
  localparam int unsigned PixelW      = 6;
  localparam int unsigned EntryW      = 4 * DataW;      // four beats of one pixel row
  localparam int unsigned HalfEntryW  = EntryW / 2;
  localparam int unsigned StageWords  = 64;             // one whole tile
  localparam int unsigned StagePtrW   = $clog2(StageWords);
  localparam int unsigned StageCountW = StagePtrW + 1;
  localparam int unsigned JobDepth    = 2;
  localparam int unsigned BurstDepth  = 4;
  localparam int unsigned DoneDepth   = 2;
  localparam int unsigned BurstCountW = 7;              // bursts of one tile, at most 64
  localparam int unsigned OpenCountW  = 3;
  localparam int unsigned OutCountW   = 8;              // responses outstanding

  typedef struct packed {
    logic [TileIdxW-1:0]   index;
    logic [TileCoordW-1:0] tx;
    logic [TileCoordW-1:0] ty;
    logic [RowW-1:0]       rows;
    logic [BeatW-1:0]      last_beat;
    logic [StrbW-1:0]      last_strb;
  } job_t;

  typedef struct packed {
    logic [TileCoordW-1:0] tx;
    logic [TileCoordW-1:0] ty;
    logic [4:0]            row;
    logic [BeatW-1:0]      first_beat;  // beat of the row at the start of the burst
    logic [BeatW-1:0]      last_beat;   // beats - 1
    logic [StrbW-1:0]      last_strb;
  } burst_t;

  typedef struct packed {
    logic [TileIdxW-1:0]    index;
    logic [BurstCountW-1:0] bursts;
  } done_t;

  // TILE EXTENT
  logic [CoordW-1:0] x_left;
  logic [CoordW-1:0] y_left;
  logic [PixelW-1:0] width;
  logic [RowW-1:0]   rows;
  job_t              job_in;

  assign x_left = pass_i.target_w - {tile_i.tx, 5'd0};
  assign y_left = pass_i.target_h - {tile_i.ty, 5'd0};
  assign width  = (x_left >= CoordW'(32)) ? PixelW'(32) : PixelW'(x_left);
  assign rows   = (y_left >= CoordW'(32)) ? RowW'(32) : RowW'(y_left);

  always_comb begin
    job_in.index     = tile_i.index;
    job_in.tx        = tile_i.tx;
    job_in.ty        = tile_i.ty;
    job_in.rows      = rows;
    job_in.last_beat = BeatW'((width - 1'b1) >> 2);
    for (int i = 0; i < 4; i++) begin
      job_in.last_strb[4*i+:4] = (PixelW'(i) <= ((width - 1'b1) & PixelW'(2'd3))) ? 4'hf : 4'h0;
    end
  end

  // STAGING SLOTS
  // The staging RAM takes a resolved entry only in write slots and gives one to
  // the burst side only in the read slots between them, so neither side ever
  // waits on the other's access.
  logic slot_q;   // 1: write slot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
    end else begin
      slot_q <= !slot_q;
    end
  end

  // RESOLVE
  // An entry is four beats of one pixel row, read as two groups of four quads
  // (one from each bank). Group 0 issues in a read slot and group 1 in the
  // following write slot, so the entry reaches the RAM two cycles later in a
  // write slot as well.
  logic                   res_busy_q;
  logic                   res_half_q;
  logic [RowW-1:0]        res_rows_q;
  logic                   res_wide_q;    // two entries a row
  logic [RowW-1:0]        res_row_q;
  logic                   res_entry_q;
  logic                   res_group_q;
  logic                   res_clash;
  logic                   res_issue;
  logic                   res_row_end;
  logic                   res_last;
  logic                   read_done_q;
  logic [StageCountW-1:0] stage_free_q;  // entries not yet claimed by the resolve
  logic                   stage_read;

  assign res_clash   = (ld_half_i == res_half_q) && (ld_en_i != '0);
  assign res_issue   = res_busy_q && !res_clash &&
                       (res_group_q ? slot_q : (!slot_q && (stage_free_q != '0)));
  assign res_row_end = res_group_q && (res_entry_q == res_wide_q);
  assign res_last    = res_row_end && (res_row_q == res_rows_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_busy_q   <= 1'b0;
      res_half_q   <= 1'b0;
      res_row_q    <= '0;
      res_entry_q  <= 1'b0;
      res_group_q  <= 1'b0;
      read_done_q  <= 1'b0;
      stage_free_q <= StageCountW'(StageWords);
    end else begin
      read_done_q  <= res_issue && res_last;
      stage_free_q <= stage_free_q - StageCountW'(res_issue && !res_group_q) +
                      StageCountW'(stage_read);
      if (!res_busy_q) begin
        if (start_i) begin
          res_busy_q  <= 1'b1;
          res_half_q  <= tile_i.half;
          res_row_q   <= '0;
          res_entry_q <= 1'b0;
          res_group_q <= 1'b0;
        end
      end else if (res_issue) begin
        res_group_q <= !res_group_q;
        if (res_group_q) begin
          res_entry_q <= !res_row_end;
          if (res_row_end) begin
            res_row_q <= res_row_q + 1'b1;
          end
        end
        if (res_last) begin
          res_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!res_busy_q && start_i) begin
      res_rows_q <= rows;
      res_wide_q <= job_in.last_beat[2];
    end
  end

  // Group g of entry e reads quads 8e+4g to 8e+4g+3, one in each bank
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      st_en_o[b]   = res_issue;
      st_word_o[b] = {res_row_q[4:1], res_entry_q, res_group_q};
    end
  end

  function automatic logic [31:0] resolve(input logic [127:0] sample);
    logic [31:0] pixel;
    for (int c = 0; c < 4; c++) begin
      logic [9:0] sum;
      sum = 10'd2;
      for (int s = 0; s < 4; s++) begin
        sum = sum + 10'(sample[32*s+8*c+:8]);
      end
      pixel[8*c+:8] = sum[9:2];
    end
    return pixel;
  endfunction

  logic                  s1_valid_q;
  logic                  s1_group_q;
  logic                  s1_dy_q;
  logic                  s1_qy_odd_q;
  logic [HalfEntryW-1:0] s1_pixels;
  logic [HalfEntryW-1:0] low_q;
  logic [HalfEntryW-1:0] high_q;
  logic                  stage_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      stage_write_q <= 1'b0;
    end else begin
      s1_valid_q    <= res_issue;
      stage_write_q <= s1_valid_q && s1_group_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_issue) begin
      s1_group_q  <= res_group_q;
      s1_dy_q     <= res_row_q[0];
      s1_qy_odd_q <= res_row_q[1];
    end
  end

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic [QuadBits-1:0] quad;
      quad = st_rdata_i[quad_bank(2'(i), s1_qy_odd_q)];
      for (int dx = 0; dx < 2; dx++) begin
        s1_pixels[32*(2*i+dx)+:32] = resolve(quad[128*(2*s1_dy_q+dx)+:128]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !s1_group_q) begin
      low_q <= s1_pixels;
    end
    if (s1_valid_q && s1_group_q) begin
      high_q <= s1_pixels;
    end
  end

  // STAGING RAM
  logic [StagePtrW-1:0]   stage_wr_ptr_q;
  logic [StagePtrW-1:0]   stage_rd_ptr_q;
  logic [StageCountW-1:0] stage_unread_q;  // written, not yet given to the burst side
  logic [EntryW-1:0]      stage_rdata;
  logic                   pre_inflight_q;
  logic                   pre_in_ready;
  logic                   pre_valid;
  logic                   pre_pop;
  logic [EntryW-1:0]      pre_entry;
  logic [1:0]             pre_count;

  assign stage_read = !slot_q && (stage_unread_q != '0) &&
                      ({1'b0, pre_count} + 3'(pre_inflight_q) < 3'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_wr_ptr_q <= '0;
      stage_rd_ptr_q <= '0;
      stage_unread_q <= '0;
      pre_inflight_q <= 1'b0;
    end else begin
      pre_inflight_q <= stage_read;
      stage_unread_q <= stage_unread_q + StageCountW'(stage_write_q) - StageCountW'(stage_read);
      if (stage_write_q) begin
        stage_wr_ptr_q <= stage_wr_ptr_q + 1'b1;
      end
      if (stage_read) begin
        stage_rd_ptr_q <= stage_rd_ptr_q + 1'b1;
      end
    end
  end

  mdr_ram_sp #(
    .Words(StageWords),
    .Width(EntryW)
  ) u_stage (
    .clk_i  (clk_i),
    .req_i  (stage_write_q || stage_read),
    .we_i   (stage_write_q),
    .addr_i (stage_write_q ? stage_wr_ptr_q : stage_rd_ptr_q),
    .wdata_i({high_q, low_q}),
    .wmask_i('1),
    .rdata_o(stage_rdata)
  );

  // Two entries ahead of the W channel, filled from the read slots
  mdr_fifo #(
    .data_t(logic [EntryW-1:0]),
    .Depth (2)
  ) u_prefetch (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pre_inflight_q),
    .in_ready_o (pre_in_ready),
    .in_data_i  (stage_rdata),
    .out_valid_o(pre_valid),
    .out_ready_i(pre_pop),
    .out_data_o (pre_entry),
    .count_o    (pre_count)
  );

  // JOBS
  // The burst side takes a tile once the resolve has started it
  logic job_in_ready;
  logic job_valid;
  logic job_pop;
  job_t job_head;
  logic [1:0] job_count;

  mdr_fifo #(
    .data_t(job_t),
    .Depth (JobDepth)
  ) u_jobs (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (start_i && !res_busy_q),
    .in_ready_o (job_in_ready),
    .in_data_i  (job_in),
    .out_valid_o(job_valid),
    .out_ready_i(job_pop),
    .out_data_o (job_head),
    .count_o    (job_count)
  );

  assign ready_o     = !res_busy_q && job_in_ready;
  assign reading_o   = res_busy_q;
  assign read_done_o = read_done_q;
  assign half_o      = res_half_q;
  assign rows_read_o = res_busy_q ? {1'b0, res_row_q[4:1]} : 5'd16;

  // BURSTS
  // A burst is requested only once all its entries are in the staging RAM, so
  // its beats follow without a gap. The AW register loads only while empty,
  // which keeps the write ready away from its enables.
  typedef enum logic [1:0] {
    AwIdle,
    AwOffset,
    AwBase,
    AwRun
  } aw_state_e;

  aw_state_e              aw_state_q;
  job_t                   job_q;
  logic [22:0]            row_offset_q;
  logic [AddrW-1:0]       row_addr_q;
  logic [RowW-1:0]        row_q;
  logic                   second_q;          // second burst of a split row is next
  logic [BurstCountW-1:0] bursts_q;          // bursts of the tile so far
  logic [StageCountW-1:0] stage_avail_q;     // written entries not yet given to a burst
  logic                   aw_valid_q;
  logic [AddrW-1:0]       aw_addr_q;
  logic [3:0]             aw_len_q;
  logic                   row_split;
  logic [1:0]             burst_entries;
  logic                   aw_go;
  logic                   aw_row_end;
  logic                   aw_tile_end;
  logic                   burst_in_ready;
  logic                   burst_valid;
  logic                   burst_pop;
  burst_t                 burst_in;
  burst_t                 burst_head;
  logic [2:0]             burst_count;
  logic                   done_in_ready;
  logic                   done_valid;
  logic                   done_pop;
  done_t                  done_head;
  logic [1:0]             done_count;

  // A row starts on a 64-byte boundary, so it can only cross a 4 KB page
  // after its fourth beat. Such a row goes out as two bursts of one entry each.
  assign row_split     = (row_addr_q[11:6] == '1) && job_q.last_beat[2];
  assign burst_entries = (row_split || second_q || !job_q.last_beat[2]) ? 2'd1 : 2'd2;
  assign aw_go         = (aw_state_q == AwRun) && !aw_valid_q && burst_in_ready &&
                         (stage_avail_q >= StageCountW'(burst_entries));
  assign aw_row_end    = !row_split || second_q;
  assign aw_tile_end   = aw_row_end && (row_q == job_q.rows - 1'b1);
  assign job_pop       = (aw_state_q == AwIdle) && job_valid && done_in_ready;

  always_comb begin
    burst_in.tx         = job_q.tx;
    burst_in.ty         = job_q.ty;
    burst_in.row        = row_q[4:0];
    burst_in.first_beat = second_q ? BeatW'(4) : '0;
    burst_in.last_beat  = job_q.last_beat;
    burst_in.last_strb  = job_q.last_strb;
    if (row_split && !second_q) begin
      burst_in.last_beat = BeatW'(3);
      burst_in.last_strb = '1;
    end else if (second_q) begin
      burst_in.last_beat = job_q.last_beat - BeatW'(4);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_state_q    <= AwIdle;
      aw_valid_q    <= 1'b0;
      second_q      <= 1'b0;
      row_q         <= '0;
      bursts_q      <= '0;
      stage_avail_q <= '0;
    end else begin
      stage_avail_q <= stage_avail_q + StageCountW'(stage_write_q) -
                       (aw_go ? StageCountW'(burst_entries) : '0);
      if (aw_go) begin
        aw_valid_q <= 1'b1;
      end else if (wr_rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      case (aw_state_q)
        AwIdle: begin
          if (job_pop) begin
            aw_state_q <= AwOffset;
            row_q      <= '0;
            second_q   <= 1'b0;
            bursts_q   <= '0;
          end
        end
        AwOffset: begin
          aw_state_q <= AwBase;
        end
        AwBase: begin
          aw_state_q <= AwRun;
        end
        AwRun: begin
          if (aw_go) begin
            bursts_q <= bursts_q + 1'b1;
            second_q <= !aw_row_end;
            if (aw_row_end) begin
              row_q <= row_q + 1'b1;
            end
            if (aw_tile_end) begin
              aw_state_q <= AwIdle;
            end
          end
        end
        default: aw_state_q <= AwIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_pop) begin
      job_q <= job_head;
    end
    if (aw_state_q == AwOffset) begin
      row_offset_q <= 23'(job_q.ty * pass_i.target_stride);
    end
    if (aw_state_q == AwBase) begin
      row_addr_q <= pass_i.target_base + AddrW'({row_offset_q, 5'd0}) + AddrW'({job_q.tx, 7'd0});
    end
    if (aw_go) begin
      if (second_q) begin
        aw_addr_q <= row_addr_q + AddrW'(64);
        aw_len_q  <= 4'(job_q.last_beat - BeatW'(4));
      end else begin
        aw_addr_q <= row_addr_q;
        aw_len_q  <= row_split ? 4'd3 : 4'(job_q.last_beat);
      end
      if (aw_row_end) begin
        row_addr_q <= row_addr_q + AddrW'(pass_i.target_stride);
      end
    end
  end

  mdr_fifo #(
    .data_t(burst_t),
    .Depth (BurstDepth)
  ) u_bursts (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_go),
    .in_ready_o (burst_in_ready),
    .in_data_i  (burst_in),
    .out_valid_o(burst_valid),
    .out_ready_i(burst_pop),
    .out_data_o (burst_head),
    .count_o    (burst_count)
  );

  // WRITE BEATS
  logic [OpenCountW-1:0] open_q;        // bursts with AW accepted and W not finished
  logic [BeatW-1:0]      beat_q;        // beat of the burst
  logic [1:0]            entry_beat_q;  // beat of the entry
  logic                  w_valid;
  logic                  w_last;
  logic                  w_fire;

  assign w_valid   = pre_valid && burst_valid && (open_q != '0);
  assign w_last    = (beat_q == burst_head.last_beat);
  assign w_fire    = w_valid && wr_rsp_i.w_ready;
  assign pre_pop   = w_fire && (w_last || (entry_beat_q == 2'd3));
  assign burst_pop = w_fire && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      beat_q       <= '0;
      entry_beat_q <= '0;
    end else begin
      open_q <= open_q + OpenCountW'(aw_valid_q && wr_rsp_i.aw_ready) -
                OpenCountW'(burst_pop);
      if (w_fire) begin
        beat_q       <= w_last ? '0 : beat_q + 1'b1;
        entry_beat_q <= w_last ? '0 : entry_beat_q + 1'b1;
      end
    end
  end

  assign wr_req_o.aw_valid = aw_valid_q;
  assign wr_req_o.aw_addr  = aw_addr_q;
  assign wr_req_o.aw_len   = aw_len_q;
  assign wr_req_o.w_valid  = w_valid;
  assign wr_req_o.w_data   = pre_entry[DataW*entry_beat_q+:DataW];
  assign wr_req_o.w_strb   = w_last ? burst_head.last_strb : '1;
  assign wr_req_o.w_last   = w_last;

  // SIGNATURE TAP
  assign sig_valid_o     = w_fire;
  assign sig_beat_o.tx   = burst_head.tx;
  assign sig_beat_o.ty   = burst_head.ty;
  assign sig_beat_o.row  = burst_head.row;
  assign sig_beat_o.beat = burst_head.first_beat + beat_q;
  assign sig_beat_o.data = wr_req_o.w_data;

  // RESPONSES
  // A tile is stored once the responses of all its bursts are in
  logic [BurstCountW-1:0] b_seen_q;
  logic [OutCountW-1:0]   b_wait_q;   // bursts with AW accepted and no response yet
  logic                   stored_q;
  done_t                  done_in;

  assign done_in.index  = job_q.index;
  assign done_in.bursts = bursts_q + 1'b1;
  logic [TileIdxW-1:0]    stored_idx_q;

  mdr_fifo #(
    .data_t(done_t),
    .Depth (DoneDepth)
  ) u_done (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_go && aw_tile_end),
    .in_ready_o (done_in_ready),
    .in_data_i  (done_in),
    .out_valid_o(done_valid),
    .out_ready_i(done_pop),
    .out_data_o (done_head),
    .count_o    (done_count)
  );

  assign done_pop = done_valid && (b_seen_q == done_head.bursts);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_seen_q <= '0;
      b_wait_q <= '0;
      stored_q <= 1'b0;
    end else begin
      b_seen_q <= b_seen_q + BurstCountW'(wr_rsp_i.b_valid) - (done_pop ? done_head.bursts : '0);
      b_wait_q <= b_wait_q + OutCountW'(aw_valid_q && wr_rsp_i.aw_ready) -
                  OutCountW'(wr_rsp_i.b_valid);
      stored_q <= done_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_pop) begin
      stored_idx_q <= done_head.index;
    end
  end

  assign stored_o     = stored_q;
  assign stored_idx_o = stored_idx_q;
  assign idle_o       = !res_busy_q && !s1_valid_q && !stage_write_q && (stage_unread_q == '0) &&
                        !pre_inflight_q && !pre_valid && !job_valid && (aw_state_q == AwIdle) &&
                        !aw_valid_q && !burst_valid && (open_q == '0) && !done_valid &&
                        (b_wait_q == '0) && !stored_q;

  logic unused;
  assign unused = ^{job_count, burst_count, done_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> ready_o);
  a_stage_slots : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_write_q |-> slot_q) and (stage_read |-> !slot_q));
  a_stage_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_free_q <= StageCountW'(StageWords)) &&
    ({1'b0, stage_free_q} + {1'b0, stage_unread_q} <= (StageCountW + 1)'(StageWords)));
  a_prefetch_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pre_inflight_q |-> pre_in_ready);
  // Entries not yet given to a burst are still in the staging RAM or the prefetch
  a_avail_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, stage_avail_q} <= {1'b0, stage_unread_q} + (StageCountW + 1)'(pre_inflight_q) +
                             (StageCountW + 1)'(pre_count));
  a_aw_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_valid_q && !wr_rsp_i.aw_ready) |=> aw_valid_q && $stable(aw_addr_q) && $stable(aw_len_q));
  a_w_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_valid && !wr_rsp_i.w_ready) |=> w_valid && $stable(wr_req_o.w_data) &&
    $stable(wr_req_o.w_last));
  // The beats of a burst follow one another without a gap
  a_w_no_gap : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_fire && !w_last) |=> w_valid);
  a_b_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_i.b_valid |-> (b_wait_q != '0));
  a_b_of_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid |-> (b_seen_q <= done_head.bursts));
  a_burst_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q |-> ({1'b0, aw_addr_q[11:4]} + 9'(aw_len_q) < 9'h100));
`endif

endmodule
