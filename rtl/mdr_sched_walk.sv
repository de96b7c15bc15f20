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

  logic issue;
  logic last_issue;
  logic skip;
  logic take;
  logic flush_held;

  assign issue      = active_q && !abort_i &&
                      ((CountW + 1)'(tile_count_i) + (CountW + 1)'(s1_valid_q) + (CountW + 1)'(s2_valid_q) <
                       (CountW + 1)'(Depth));
  assign last_issue = ({1'b0, tx_q} == tiles_x_q - 1'b1) && ({1'b0, ty_q} == tiles_y_q - 1'b1);

  // An empty tile of a color-load pass is neither loaded nor stored
  assign skip       = !ts_rdata_i.nonempty && pass_i.color_load;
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
`endif

endmodule
