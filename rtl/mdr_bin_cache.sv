// Cache of open bin tail blocks: appends entries, links overflow blocks, evicts dirty words.
module mdr_bin_cache
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg,
  localparam int unsigned IdxW       = (Cfg.TileStates > 1) ? $clog2(Cfg.TileStates) : 1,
  localparam int unsigned BlockW     = 512,
  localparam int unsigned BlockStrbW = BlockW / 8,
  localparam int unsigned Tail64W    = AddrW - 6
) (
  input  logic                  clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset synchronously in their disable condition.
  input  logic                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                  abort_i,
  input  logic [Tail64W-1:0]    bin_base_i,  // 64-byte units

  // Appends in primitive order, then the end of pass
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  logic [TileIdxW-1:0]   in_tile_i,
  input  mdr_bin_entry_t        in_entry_i,
  input  logic                  in_eop_i,
  output logic                  eop_done_o,

  // Evictions
  output logic                  ev_valid_o,
  input  logic                  ev_ready_i,
  output logic [AddrW-1:0]      ev_addr_o,
  output logic [BlockW-1:0]     ev_data_o,
  output logic [BlockStrbW-1:0] ev_strb_o,

  // Tile-state table
  output logic                  ts_req_o,
  output logic                  ts_we_o,
  output logic [IdxW-1:0]       ts_idx_o,
  output mdr_tile_state_t       ts_wdata_o,
  input  logic                  ts_gnt_i,
  input  mdr_tile_state_t       ts_rdata_i,

  // Overflow block allocation
  output logic                  blk_req_o,
  input  logic                  blk_gnt_i,
  input  logic [Tail64W-1:0]    blk_addr_i,  // 64-byte units

  output logic                  idle_o
);

  localparam int unsigned Lines    = Cfg.BinCacheLines;
  localparam int unsigned LineW    = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int unsigned Words    = BlockW / 32;
  localparam int unsigned WordW    = $clog2(Words);
  localparam int unsigned LinkWord = Words - 1;

  typedef enum logic [2:0] {
    Run,
    OvfPush,
    MissRead,
    MissFill,
    FlushEvict,
    FlushPush,
    FlushDone
  } cache_state_e;

  cache_state_e                    state_q;
  logic                            live_q;
  logic [Lines-1:0]                line_valid_q;
  logic [Lines-1:0][TileIdxW-1:0]  line_tile_q;
  logic [Lines-1:0][Tail64W-1:0]   line_tail_q;
  logic [Lines-1:0][WordW-1:0]     line_count_q;
  logic [Lines-1:0][Words-1:0]     line_dirty_q;
  logic [LineW-1:0]                cur_q;
  logic [LineW-1:0]                victim_q;
  logic [Tail64W-1:0]              link_q;
  logic                            evict_q;  // a victim's state is still to be written
  logic                            push_q;   // the victim's words are on the RAM output
  logic                            fresh_q;  // the new tile's state is on the table output
  mdr_tile_state_t                 fill_q;

  // LOOKUP
  logic [Lines-1:0] hit_vec;
  logic             hit;
  logic [LineW-1:0] hit_line;
  logic [LineW-1:0] free_line;
  logic             any_free;
  logic [WordW-1:0] hit_count;
  logic             hit_full;

  always_comb begin
    hit_line  = '0;
    free_line = '0;
    any_free  = 1'b0;
    for (int unsigned l = 0; l < Lines; l++) begin
      hit_vec[l] = line_valid_q[l] && (line_tile_q[l] == in_tile_i);
      if (hit_vec[l]) begin
        hit_line = LineW'(l);
      end
      if (!line_valid_q[l] && !any_free) begin
        free_line = LineW'(l);
        any_free  = 1'b1;
      end
    end
  end

  assign hit       = |hit_vec;
  assign hit_count = line_count_q[hit_line];
  assign hit_full  = (hit_count == WordW'(BinEntriesPerBlock));

  // FILL FROM THE TABLE
  // The new tile's state, read in the cycle of the miss, is registered in
  // MissRead and goes into the line in MissFill, together with the append
  // that missed unless its block is already full. The register keeps the slow
  // output of the table macro away from the line RAM's write enables.
  logic [WordW-1:0]   fill_count;
  logic [Tail64W-1:0] fill_tail;
  logic               fill_append;

  always_comb begin
    fill_count = '0;
    fill_tail  = bin_base_i + Tail64W'(in_tile_i);
    if (fill_q.nonempty) begin
      fill_count = fill_q.count;
      fill_tail  = fill_q.tail64;
    end
  end

  assign fill_append = live_q && !abort_i && (state_q == MissFill) &&
                       (fill_count != WordW'(BinEntriesPerBlock));

  // STEP DECODE
  // In the cycle of a miss the new tile's state is read from the table and
  // the victim's words from the line RAM. MissRead pushes the words and
  // writes the victim's state back, and MissFill opens the new line. A miss
  // costs three cycles.
  logic run_take;
  logic do_append;
  logic do_ovf;
  logic do_eop;
  logic do_miss;
  logic victim_dirty;
  logic miss_go;
  logic miss_evict;
  logic cur_dirty;
  logic evict_go;
  logic last_line;

  assign run_take     = live_q && !abort_i && (state_q == Run) && in_valid_i;
  assign do_eop       = run_take && in_eop_i;
  assign do_append    = run_take && !in_eop_i && hit && !hit_full;
  assign do_ovf       = run_take && !in_eop_i && hit && hit_full && blk_gnt_i;
  assign do_miss      = run_take && !in_eop_i && !hit;
  assign blk_req_o    = run_take && !in_eop_i && hit && hit_full && ev_ready_i;

  assign victim_dirty = (line_dirty_q[victim_q] != '0);
  assign miss_evict   = do_miss && !any_free;
  assign miss_go      = do_miss && ts_gnt_i && (any_free || ev_ready_i || !victim_dirty);

  assign cur_dirty    = (line_dirty_q[cur_q] != '0);
  assign evict_go     = ts_gnt_i && (ev_ready_i || !cur_dirty) && !abort_i;
  assign last_line    = (cur_q == LineW'(Lines - 1));

  // TILE-STATE ACCESS
  // Misses read the new tile's state, evictions write the line's state back.
  // The victim is another tile than the one read, so the order is free.
  always_comb begin
    ts_req_o   = 1'b0;
    ts_we_o    = 1'b0;
    ts_idx_o   = in_tile_i[IdxW-1:0];
    ts_wdata_o = '0;
    if (do_miss) begin
      ts_req_o = any_free || ev_ready_i || !victim_dirty;
    end else if (!abort_i && (state_q == FlushEvict)) begin
      ts_req_o            = line_valid_q[cur_q] && (ev_ready_i || !cur_dirty);
      ts_we_o             = 1'b1;
      ts_idx_o            = line_tile_q[cur_q][IdxW-1:0];
      ts_wdata_o.tail64   = line_tail_q[cur_q];
      ts_wdata_o.count    = line_count_q[cur_q];
      ts_wdata_o.nonempty = 1'b1;
    end else if (!abort_i && (state_q == MissRead)) begin
      ts_req_o            = evict_q;
      ts_we_o             = 1'b1;
      ts_idx_o            = line_tile_q[cur_q][IdxW-1:0];
      ts_wdata_o.tail64   = line_tail_q[cur_q];
      ts_wdata_o.count    = line_count_q[cur_q];
      ts_wdata_o.nonempty = 1'b1;
    end
  end

  // LINE DATA
  logic              ram_req;
  logic              ram_we;
  logic [LineW-1:0]  ram_addr;
  logic [WordW-1:0]  ram_word;
  logic [BlockW-1:0] ram_wmask;
  logic [BlockW-1:0] ram_rdata;

  always_comb begin
    ram_req  = 1'b0;
    ram_we   = 1'b0;
    ram_addr = hit_line;
    ram_word = hit_count;
    if (do_append) begin
      ram_req = 1'b1;
      ram_we  = 1'b1;
    end else if (fill_append) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = cur_q;
      ram_word = fill_count;
    end else if (do_ovf) begin
      ram_req = 1'b1;
    end else if (miss_go && miss_evict && victim_dirty) begin
      ram_req  = 1'b1;
      ram_addr = victim_q;
    end else if ((state_q == FlushEvict) && evict_go && line_valid_q[cur_q] && cur_dirty) begin
      ram_req  = 1'b1;
      ram_addr = cur_q;
    end
    ram_wmask = {{(BlockW - 32){1'b0}}, 32'hFFFF_FFFF} << {ram_word, 5'd0};
  end

  mdr_ram_sp #(
    .Words(Lines),
    .Width(BlockW)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i({Words{in_entry_i}}),
    .wmask_i(ram_wmask),
    .rdata_o(ram_rdata)
  );

  // EVICTION
  // Only words appended since the block was opened here carry strobes, so a
  // reopened block keeps the entries written by its earlier evictions. Words
  // without strobes are driven as zero because the line RAM never wrote them.
  // The line fields of cur_q still describe the victim in MissRead, because
  // only MissFill overwrites them.
  logic [Words-1:0]  ev_words;
  logic [BlockW-1:0] ev_data;

  always_comb begin
    ev_words = line_dirty_q[cur_q];
    ev_data  = ram_rdata;
    if (state_q == OvfPush) begin
      ev_words[LinkWord]         = 1'b1;
      ev_data[LinkWord*32+:32]   = 32'(link_q);
    end
    for (int unsigned w = 0; w < Words; w++) begin
      ev_strb_o[4*w+:4]   = {4{ev_words[w]}};
      ev_data_o[32*w+:32] = ev_words[w] ? ev_data[32*w+:32] : 32'd0;
    end
  end

  assign ev_valid_o = !abort_i && ((state_q == OvfPush) || (state_q == FlushPush) ||
                                   ((state_q == MissRead) && push_q));
  assign ev_addr_o  = {line_tail_q[cur_q], 6'b0};

  assign in_ready_o = live_q && (abort_i || do_append || fill_append || (state_q == FlushDone));
  assign eop_done_o = (state_q == FlushDone) && !abort_i;
  assign idle_o     = (state_q == Run) && (line_valid_q == '0);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= Run;
      live_q       <= 1'b0;
      line_valid_q <= '0;
      cur_q        <= '0;
      victim_q     <= '0;
      evict_q      <= 1'b0;
      push_q       <= 1'b0;
      fresh_q      <= 1'b0;
    end else begin
      live_q  <= 1'b1;
      push_q  <= 1'b0;
      fresh_q <= 1'b0;
      if (abort_i) begin
        state_q      <= Run;
        line_valid_q <= '0;
        evict_q      <= 1'b0;
      end else begin
        case (state_q)
          Run: begin
            if (do_eop) begin
              state_q <= FlushEvict;
              cur_q   <= '0;
            end else if (do_ovf) begin
              state_q <= OvfPush;
              cur_q   <= hit_line;
            end else if (miss_go) begin
              state_q <= MissRead;
              fresh_q <= 1'b1;
              evict_q <= miss_evict;
              if (any_free) begin
                cur_q <= free_line;
              end else begin
                cur_q                  <= victim_q;
                push_q                 <= victim_dirty;
                line_valid_q[victim_q] <= 1'b0;
                victim_q <= (victim_q == LineW'(Lines - 1)) ? '0 : victim_q + 1'b1;
              end
            end
          end
          OvfPush: begin
            state_q <= Run;
          end
          MissRead: begin
            if (ts_gnt_i || !evict_q) begin
              state_q <= MissFill;
              evict_q <= 1'b0;
            end
          end
          MissFill: begin
            line_valid_q[cur_q] <= 1'b1;
            state_q             <= Run;
          end
          FlushEvict: begin
            if (!line_valid_q[cur_q]) begin
              state_q <= last_line ? FlushDone : FlushEvict;
              cur_q   <= cur_q + 1'b1;
            end else if (evict_go) begin
              line_valid_q[cur_q] <= 1'b0;
              if (cur_dirty) begin
                state_q <= FlushPush;
              end else begin
                state_q <= last_line ? FlushDone : FlushEvict;
                cur_q   <= cur_q + 1'b1;
              end
            end
          end
          FlushPush: begin
            state_q <= last_line ? FlushDone : FlushEvict;
            cur_q   <= cur_q + 1'b1;
          end
          FlushDone: begin
            state_q <= Run;
          end
          default: begin
            state_q <= Run;
          end
        endcase
      end
    end
  end

  // LINE FIELDS
  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      fill_q <= ts_rdata_i;
    end
    if (do_ovf) begin
      link_q <= blk_addr_i;
    end
    if (do_append) begin
      line_count_q[hit_line]            <= hit_count + 1'b1;
      line_dirty_q[hit_line][hit_count] <= 1'b1;
    end
    if (state_q == OvfPush) begin
      line_tail_q[cur_q]  <= link_q;
      line_count_q[cur_q] <= '0;
      line_dirty_q[cur_q] <= '0;
    end
    if (state_q == MissFill) begin
      line_tile_q[cur_q]  <= in_tile_i;
      line_tail_q[cur_q]  <= fill_tail;
      line_count_q[cur_q] <= fill_count;
      line_dirty_q[cur_q] <= '0;
      if (fill_append) begin
        line_count_q[cur_q]             <= fill_count + 1'b1;
        line_dirty_q[cur_q][fill_count] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_hit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(hit_vec));
  a_ev_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_o |-> ev_ready_i);
  a_in_stable : assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_tile_i) && $stable(in_eop_i));
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_append |-> hit_count < WordW'(BinEntriesPerBlock));
  a_fill_miss : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == MissFill |-> !hit);
  a_push_dirty : assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    ev_valid_o |-> ev_strb_o != '0);
  a_miss_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_q || fresh_q || evict_q) |-> state_q == MissRead);
`endif

endmodule
