// Tile walk: reads each tile's state in row-major order and hands on the tiles to render.
module mdr_sched_walk
  import mdr_pkg::*;
#(
  parameter int unsigned Depth = 4,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                abort_i,
  // verilator lint_off UNUSEDSIGNAL
  // The walk needs the target size and the load flag only
  input  mdr_pass_t           pass_i,
  // verilator lint_on UNUSEDSIGNAL
  input  mdr_sig_pass_t       sig_pass_i,
  input  logic                start_i,

  output logic                ts_re_o,
  output logic [TileIdxW-1:0] ts_idx_o,
  input  mdr_tile_state_t     ts_rdata_i,

  // Tiles with their half, last marked
  output logic                tile_valid_o,
  input  logic [CountW-1:0]   tile_count_i,   // occupancy of the queue fed by tile_o
  output mdr_tile_info_t      tile_o,
  output mdr_tile_state_t     tile_state_o,

  output logic                none_o,         // the walk ended without a tile
  output logic                idle_o
);

  localparam int unsigned TilesW = TileCoordW + 1;   // up to 128 tiles per axis
  localparam int unsigned SpanW = CoordW - 5;        // pixel coordinate in tiles

  logic                  active_q;
  logic [TilesW-1:0]     tiles_x_q;
  logic [TilesW-1:0]     tiles_y_q;
  logic [TileCoordW-1:0] tx_q;
  logic [TileCoordW-1:0] ty_q;
  logic [TileIdxW-1:0]   index_q;
  logic                  half_q;

  // Tile whose state is being read
  logic                  s1_valid_q;
  mdr_tile_info_t        s1_tile_q;

  // Tile whose state is on ts_rdata_i, which the table registers a cycle
  // after its read
  logic                  s2_valid_q;
  mdr_tile_info_t        s2_tile_q;

  // Kept back until the next tile shows that it is not the last one
  logic                  held_valid_q;
  mdr_tile_info_t        held_tile_q;
  mdr_tile_state_t       held_state_q;
  logic                  any_q;

  // Regions clipped to the target, then as tile spans
  logic [SigRegions-1:0]             clip_en_q;
  logic [SigRegions-1:0][CoordW-1:0] clip_x0_q;
  logic [SigRegions-1:0][CoordW-1:0] clip_y0_q;
  logic [SigRegions-1:0][CoordW-1:0] clip_x1_q;
  logic [SigRegions-1:0][CoordW-1:0] clip_y1_q;
  logic [SigRegions-1:0]             span_en_q;
  logic [SigRegions-1:0][SpanW-1:0]  span_x0_q;
  logic [SigRegions-1:0][SpanW-1:0]  span_y0_q;
  logic [SigRegions-1:0][SpanW-1:0]  span_x1_q;   // last tile column, inclusive
  logic [SigRegions-1:0][SpanW-1:0]  span_y1_q;
  logic [SigRegions-1:0]             s1_meet;
  logic                              s2_meet_q;   // s2 tile meets an enabled region

  logic issue;
  logic last_issue;
  logic skip;
  logic take;
  logic flush_held;

  assign issue      = active_q && !abort_i &&
                      ((CountW + 1)'(tile_count_i) + (CountW + 1)'(s1_valid_q) + (CountW + 1)'(s2_valid_q) <
                       (CountW + 1)'(Depth));
  assign last_issue = ({1'b0, tx_q} == tiles_x_q - 1'b1) && ({1'b0, ty_q} == tiles_y_q - 1'b1);

  // An empty tile of a color-load pass is neither loaded nor stored, unless
  // it meets an enabled region
  assign skip       = !ts_rdata_i.nonempty && pass_i.color_load && !s2_meet_q;
  assign take       = s2_valid_q && !skip && !abort_i;
  assign flush_held = !active_q && !s1_valid_q && !s2_valid_q && held_valid_q && !abort_i &&
                      (tile_count_i < CountW'(Depth));

  // WALK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      tx_q         <= '0;
      ty_q         <= '0;
      index_q      <= '0;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      held_valid_q <= 1'b0;
      half_q       <= 1'b0;
      any_q        <= 1'b0;
      none_o       <= 1'b0;
    end else begin
      none_o <= 1'b0;
      if (start_i) begin
        active_q     <= 1'b1;
        tx_q         <= '0;
        ty_q         <= '0;
        index_q      <= '0;
        half_q       <= 1'b0;
        any_q        <= 1'b0;
        held_valid_q <= 1'b0;
      end else if (abort_i) begin
        active_q     <= 1'b0;
        held_valid_q <= 1'b0;
        any_q        <= 1'b1;
      end else if (issue) begin
        index_q <= index_q + 1'b1;
        if (last_issue) begin
          active_q <= 1'b0;
        end else if ({1'b0, tx_q} == tiles_x_q - 1'b1) begin
          tx_q <= '0;
          ty_q <= ty_q + 1'b1;
        end else begin
          tx_q <= tx_q + 1'b1;
        end
      end

      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q && !abort_i;

      if (take) begin
        held_valid_q <= 1'b1;
        half_q       <= !half_q;
        any_q        <= 1'b1;
      end else if (flush_held) begin
        held_valid_q <= 1'b0;
      end

      if (!start_i && !abort_i && !active_q && !s1_valid_q && !s2_valid_q && !held_valid_q &&
          !any_q &&
          tiles_x_q != '0) begin
        none_o <= 1'b1;
        any_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_x_q <= '0;
      tiles_y_q <= '0;
    end else if (start_i) begin
      tiles_x_q <= TilesW'((pass_i.target_w + CoordW'(31)) >> 5);
      tiles_y_q <= TilesW'((pass_i.target_h + CoordW'(31)) >> 5);
    end
  end

  // REGION TEST
  // The rectangles are clipped at the start and turned into tile spans the
  // cycle after, ready when the first tile reaches s1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_en_q <= '0;
      span_en_q <= '0;
    end else begin
      if (start_i) begin
        clip_en_q <= sig_pass_i.enable;
      end
      for (int unsigned r = 0; r < SigRegions; r++) begin
        span_en_q[r] <= clip_en_q[r] && (clip_x0_q[r] < clip_x1_q[r]) &&
                        (clip_y0_q[r] < clip_y1_q[r]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < SigRegions; r++) begin
      if (start_i) begin
        clip_x0_q[r] <= sig_pass_i.rect[r].x0;
        clip_y0_q[r] <= sig_pass_i.rect[r].y0;
        clip_x1_q[r] <= (sig_pass_i.rect[r].x1 < pass_i.target_w) ? sig_pass_i.rect[r].x1 :
                                                                      pass_i.target_w;
        clip_y1_q[r] <= (sig_pass_i.rect[r].y1 < pass_i.target_h) ? sig_pass_i.rect[r].y1 :
                                                                      pass_i.target_h;
      end
      span_x0_q[r] <= clip_x0_q[r][CoordW-1:5];
      span_y0_q[r] <= clip_y0_q[r][CoordW-1:5];
      span_x1_q[r] <= SpanW'((clip_x1_q[r] - 1'b1) >> 5);
      span_y1_q[r] <= SpanW'((clip_y1_q[r] - 1'b1) >> 5);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < SigRegions; r++) begin
      s1_meet[r] = span_en_q[r] &&
                   (span_x0_q[r] <= SpanW'(s1_tile_q.tx)) && (span_x1_q[r] >= SpanW'(s1_tile_q.tx)) &&
                   (span_y0_q[r] <= SpanW'(s1_tile_q.ty)) && (span_y1_q[r] >= SpanW'(s1_tile_q.ty));
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_meet_q <= |s1_meet;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_tile_q.index <= index_q;
      s1_tile_q.tx    <= tx_q;
      s1_tile_q.ty    <= ty_q;
      s1_tile_q.half  <= 1'b0;
      s1_tile_q.last  <= last_issue;
    end
    if (s1_valid_q) begin
      s2_tile_q <= s1_tile_q;
    end
    if (take) begin
      held_tile_q      <= s2_tile_q;
      held_tile_q.half <= half_q;
      held_tile_q.last <= 1'b0;
      held_state_q     <= ts_rdata_i;
    end
  end

  assign ts_re_o  = issue;
  assign ts_idx_o = index_q;

  // OUTPUT
  // The held tile goes out when the next one is taken, or marked last when
  // the walk has ended.
  assign tile_valid_o = held_valid_q && (take || flush_held);
  always_comb begin
    tile_o       = held_tile_q;
    tile_o.last  = flush_held;
    tile_state_o = held_state_q;
  end

  assign idle_o = !active_q && !s1_valid_q && !s2_valid_q && !held_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_valid_o |-> (tile_count_i < CountW'(Depth)));
  a_start_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !active_q && !s1_valid_q && !s2_valid_q);
  // The region spans are ready two cycles after the start
  a_span_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |=> !s1_valid_q);
`endif

endmodule
