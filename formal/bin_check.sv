// Bin-chain integrity of the binner's cache, tile-state table and allocator, with a tracked entry.
module bin_check
  import mdr_pkg::*;
#(
  localparam int unsigned Tiles   = 3,
  localparam int unsigned TileW   = 2,
  localparam int unsigned OrdW    = 6,
  localparam int unsigned Tail64W = AddrW - 6
)
`ifdef FORMAL
(
  input logic             clk_i,
  input logic             offer,       // new append offered
  input logic [TileW-1:0] tile,
  input logic             eop,
  input logic             drain,       // the writer takes an eviction
  input logic [TileW-1:0] pick_tile,   // sampled in reset
  input logic [OrdW-1:0]  pick_index,  // sampled in reset
  input logic [Tail64W-1:0] pick_block // sampled in reset
)
`endif
;

  localparam mdr_cfg_t ProofCfg = '{
    TargetMax:     64,
    TileSize:      32,
    Attrs:         8,
    ClipRects:     8,
    DrawStates:    16,
    RdOutstanding: 4,
    WrOutstanding: 4,
    ShadeInFlight: 8,
    TileStates:    Tiles,
    BinCacheLines: 2,
    VertexCache:   4
  };

  // Bin table at 16 KB, pool from 32 KB to 64 KB, all in 64-byte units
  localparam logic [Tail64W-1:0] BinBase  = Tail64W'(32'h4000 >> 6);
  localparam logic [AddrW-1:0]   PoolBase = 32'h8000;
  localparam logic [AddrW-1:0]   PoolEnd  = 32'h1_0000;
  localparam int unsigned        Words    = 16;
  localparam int unsigned        LinkWord = Words - 1;

  int unsigned appended = 0;  // over every pass, for the log

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 400;
  localparam int unsigned Runs   = 50;

  logic             clk_i = 1'b0;
  logic             rst_ni;
  logic             offer;
  logic [TileW-1:0] tile;
  logic             eop;
  logic             drain;
  logic [TileW-1:0] pick_tile;
  logic [OrdW-1:0]  pick_index;
  logic [Tail64W-1:0] pick_block;
  int unsigned      cycle = 0;
  int unsigned      run = 0;

  always #5 clk_i = ~clk_i;

  // RANDOM STIMULUS
  // Every run is one pass with a fresh tracked tile, entry and block, and
  // starts with a reset. One tile gets most appends so that its chain grows.
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end

  always @(negedge clk_i) begin
    offer      = ($urandom_range(3) != 0);
    tile       = ($urandom_range(1) == 0) ? TileW'(run) : TileW'($urandom);
    eop        = (cycle > Cycles - 40) && ($urandom_range(15) == 0);
    drain      = ($urandom_range(3) != 0);
    cycle      = cycle + 1;
    if (cycle == 1) begin
      pick_tile  = TileW'($urandom);
      pick_index = OrdW'($urandom_range(2 * BinEntriesPerBlock - 1));
      pick_block = Tail64W'((PoolEnd >> 6) - 1 - $urandom_range(3));
    end
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      cycle  = 0;
      run    = run + 1;
      rst_ni = 1'b0;
      if (run == Runs) begin
        $display("bin_check: %0d passes, %0d appends, no assertion failed", Runs, appended);
        $finish;
      end
    end
  end
`endif

  // TRACKED CHOICES
  // Held from reset on, so that they act as free constants
  logic [TileW-1:0]   track_tile_q;
  logic [OrdW-1:0]    track_index_q;
  logic [Tail64W-1:0] track_block_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_tile_q  <= (pick_tile == TileW'(Tiles)) ? '0 : pick_tile;
      track_index_q <= pick_index;
      track_block_q <= pick_block;
    end
  end

  // PASS START
  logic started_q;
  logic pass_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  assign pass_start = !started_q;

  // DUT PORTS
  logic                   in_valid;
  logic                   in_ready;
  logic [TileW-1:0]       in_tile;
  mdr_bin_entry_t         in_entry;
  logic                   in_eop;
  logic                   eop_done;
  logic                   ev_valid;
  logic                   ev_ready;
  logic [AddrW-1:0]       ev_addr;
  logic [511:0]           ev_data;
  logic [63:0]            ev_strb;
  logic                   ts_req;
  logic                   ts_we;
  logic [TileW-1:0]       ts_idx;
  mdr_tile_state_t        ts_wdata;
  logic                   ts_gnt;
  mdr_tile_state_t        ts_rdata;
  logic                   blk_req;
  logic                   blk_gnt;
  logic [Tail64W-1:0]     blk_addr;
  logic                   cache_idle;
  logic                   ts_idle;
  logic                   rec_gnt;
  logic [AddrW-1:0]       rec_addr;
  logic                   pool_stall;
  mdr_tile_state_t        sched_rdata;

  // APPEND SOURCE
  // Appends start once the table is swept, as in the binner, and stop after
  // the end of pass. Entry n of the pass holds n as its record address.
  logic            hold_q;
  logic [TileW-1:0] hold_tile_q;
  logic            hold_eop_q;
  logic            swept_q;
  logic            ended_q;
  logic            take;
  logic [OrdW-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_tile_q <= '0;
      hold_eop_q  <= 1'b0;
      swept_q     <= 1'b0;
      ended_q     <= 1'b0;
      taken_q     <= '0;
    end else begin
      hold_q      <= in_valid && !in_ready;
      hold_tile_q <= in_tile;
      hold_eop_q  <= in_eop;
      swept_q     <= swept_q || (started_q && ts_idle);
      ended_q     <= ended_q || (take && in_eop);
      if (take && !in_eop) begin
        taken_q  <= taken_q + 1'b1;
        appended <= appended + 1;
      end
    end
  end

  assign in_valid        = hold_q || (offer && swept_q && !ended_q && (taken_q != '1));
  assign in_tile         = hold_q ? hold_tile_q : ((tile == TileW'(Tiles)) ? '0 : tile);
  assign in_eop          = hold_q ? hold_eop_q : eop;
  assign in_entry.len    = RecLenW'(1);
  assign in_entry.addr16 = 28'(taken_q);
  assign take            = in_valid && in_ready;

  // EVICTION SINK
  // A two-entry queue in place of the writer, drained at any rate
  logic       ev_push;
  logic       ev_out_valid;
  logic       ev_out;
  logic [1:0] ev_count;

  assign ev_push = ev_valid && ev_ready;

  mdr_fifo #(
    .data_t(logic),
    .Depth (2)
  ) u_ev_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ev_valid),
    .in_ready_o (ev_ready),
    .in_data_i  (1'b0),
    .out_valid_o(ev_out_valid),
    .out_ready_i(drain),
    .out_data_o (ev_out),
    .count_o    (ev_count)
  );

  // CACHE, TABLE AND ALLOCATOR
  // Wired as in the binner. Records are not allocated here.
  mdr_bin_cache #(
    .Cfg(ProofCfg)
  ) u_cache (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .abort_i   (1'b0),
    .bin_base_i(BinBase),
    .in_valid_i(in_valid),
    .in_ready_o(in_ready),
    .in_tile_i (TileIdxW'(in_tile)),
    .in_entry_i(in_entry),
    .in_eop_i  (in_eop),
    .eop_done_o(eop_done),
    .ev_valid_o(ev_valid),
    .ev_ready_i(ev_ready),
    .ev_addr_o (ev_addr),
    .ev_data_o (ev_data),
    .ev_strb_o (ev_strb),
    .ts_req_o  (ts_req),
    .ts_we_o   (ts_we),
    .ts_idx_o  (ts_idx),
    .ts_wdata_o(ts_wdata),
    .ts_gnt_i  (ts_gnt),
    .ts_rdata_i(ts_rdata),
    .blk_req_o (blk_req),
    .blk_gnt_i (blk_gnt),
    .blk_addr_i(blk_addr),
    .idle_o    (cache_idle)
  );

  mdr_tile_state #(
    .Cfg(ProofCfg)
  ) u_tile_state (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (1'b0),
    .pass_start_i(pass_start),
    .pass_tiles_i((TileIdxW + 1)'(Tiles)),
    .bin_req_i   (ts_req),
    .bin_we_i    (ts_we),
    .bin_idx_i   (ts_idx),
    .bin_wdata_i (ts_wdata),
    .bin_gnt_o   (ts_gnt),
    .bin_rdata_o (ts_rdata),
    .ts_re_i     (1'b0),
    .ts_idx_i    ('0),
    .ts_rdata_o  (sched_rdata),
    .ts_clr_i    (1'b0),
    .ts_clr_idx_i('0),
    .idle_o      (ts_idle)
  );

  mdr_bin_alloc u_alloc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (1'b0),
    .pass_start_i   (pass_start),
    .pool_base_i    (PoolBase),
    .pool_end_i     (PoolEnd),
    .rec_req_i      (1'b0),
    .rec_len_i      ('0),
    .rec_gnt_o      (rec_gnt),
    .rec_take_i     (1'b0),
    .rec_addr_o     (rec_addr),
    .blk_req_i      (blk_req),
    .blk_gnt_o      (blk_gnt),
    .blk_addr_o     (blk_addr),
    .pool_ext_base_i('0),
    .pool_ext_end_i ('0),
    .pool_arm_i     (1'b0),
    .pool_stall_o   (pool_stall)
  );

  // SHADOW CHAIN OF THE TRACKED TILE
  // Entry k of a tile belongs in word k mod 15 of block k / 15 of its chain.
  // Block 0 is the tile's first block, and block 1 is where the link word of
  // block 0 points. The shadow follows the chain as the link is evicted.
  logic [OrdW-1:0]    count_q;        // appends to the tracked tile so far
  logic               appended_q;     // the tracked entry has been appended
  logic [27:0]        value_q;        // its record address
  logic               written_q;      // its word has been evicted
  logic               link_q;         // block 0's link is out
  logic [Tail64W-1:0] next_q;         // block 1
  logic               block_used_q;   // the tracked block has been granted

  logic               track_take;
  logic               second;
  logic [3:0]         word;
  logic [Tail64W-1:0] first_block;
  logic [Tail64W-1:0] ev_block;
  logic               ev_link;
  logic [31:0]        ev_link_data;
  logic               ev_word;
  logic [31:0]        ev_word_data;
  logic               want_block;

  assign track_take   = take && !in_eop && (in_tile == track_tile_q);
  assign second       = (track_index_q >= OrdW'(BinEntriesPerBlock));
  assign word         = 4'(second ? track_index_q - OrdW'(BinEntriesPerBlock) : track_index_q);
  assign first_block  = BinBase + Tail64W'(track_tile_q);
  assign ev_block     = ev_addr[AddrW-1:6];
  assign ev_link      = ev_push && ev_strb[4*LinkWord];
  assign ev_link_data = ev_data[32*LinkWord+:32];
  assign ev_word      = ev_push && ev_strb[4*word];
  assign ev_word_data = ev_data[32*word+:32];
  assign want_block   = second ? (link_q && (ev_block == next_q)) : (ev_block == first_block);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      appended_q   <= 1'b0;
      value_q      <= '0;
      written_q    <= 1'b0;
      link_q       <= 1'b0;
      next_q       <= '0;
      block_used_q <= 1'b0;
    end else begin
      if (track_take) begin
        count_q <= count_q + 1'b1;
        if (count_q == track_index_q) begin
          appended_q <= 1'b1;
          value_q    <= in_entry.addr16;
        end
      end
      if (ev_word && want_block) begin
        written_q <= 1'b1;
      end
      if (ev_link && (ev_block == first_block)) begin
        link_q <= 1'b1;
        next_q <= ev_link_data[Tail64W-1:0];
      end
      if (blk_gnt && (blk_addr == track_block_q)) begin
        block_used_q <= 1'b1;
      end
    end
  end

  // CHECKS
  logic link_once_ok;
  logic link_pool_ok;
  logic grant_once_ok;
  logic chain_ok;
  logic value_ok;

  // The tracked word is written only after its append, and only with its entry
  assign value_ok      = !(ev_word && want_block) ||
                         (appended_q && (ev_word_data == {RecLenW'(1), value_q}));
  // Block 0 is linked once, and every link points into the pool
  assign link_once_ok  = !(ev_link && (ev_block == first_block)) || !link_q;
  assign link_pool_ok  = !ev_link ||
                         ((ev_link_data >= 32'(PoolBase >> 6)) && (ev_link_data < 32'(PoolEnd >> 6)));
  // No block is granted twice
  assign grant_once_ok = !(blk_gnt && (blk_addr == track_block_q)) || !block_used_q;
  // At the end of the pass the tracked entry is reachable
  assign chain_ok      = !eop_done || !appended_q ||
                         ((written_q || (ev_word && want_block)) && (!second || link_q));

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_value      : assert (value_ok);
      a_link_once  : assert (link_once_ok);
      a_link_pool  : assert (link_pool_ok);
      a_grant_once : assert (grant_once_ok);
      a_chain      : assert (chain_ok);
      a_stall      : assert (!pool_stall);
    end
  end

  always_comb begin
    assume (track_index_q < OrdW'(2 * BinEntriesPerBlock));
  end

`ifdef COVER
  // Reached within the proof depth: an entry of block 1 evicted behind its
  // link, and the end of pass with such an entry
  always_comb begin
    if (rst_ni) begin
      c_link  : cover (link_q && appended_q && second && written_q);
      c_chain : cover (eop_done && appended_q && second);
    end
  end
`endif
`else
  a_value : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_word && want_block |-> appended_q && (ev_word_data == {RecLenW'(1), value_q}));
  a_link_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_link && (ev_block == first_block) |-> !link_q);
  a_link_pool : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_link |-> (ev_link_data >= 32'(PoolBase >> 6)) && (ev_link_data < 32'(PoolEnd >> 6)));
  a_grant_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    blk_gnt && (blk_addr == track_block_q) |-> !block_used_q);
  a_chain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    eop_done && appended_q && (track_index_q < OrdW'(2 * BinEntriesPerBlock)) |->
      (written_q || (ev_word && want_block)) && (!second || link_q));
  a_stall : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pool_stall);
`endif

endmodule
