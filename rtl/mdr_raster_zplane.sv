// Depth plane of each primitive rebased to the tile origin, queued in primitive order.
module mdr_raster_zplane
  import mdr_pkg::*;
#(
  parameter int unsigned PlaneW = 64,   // rebased plane, signed, 16 fraction bits
  parameter int unsigned Depth  = 8     // primitives inside the rasterizer
) (
  input  logic                     clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                     rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                     in_valid_i,     // an admitted token
  input  logic [2:0]               in_kind_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the tile position, the first vertex and the depth plane are read
  input  mdr_sched_tok_t           in_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                     out_valid_o,
  input  logic                     out_pop_i,
  output logic signed [PlaneW-1:0] out_zbase_o,
  output logic signed [ZGradW-1:0] out_gx_o,
  output logic signed [ZGradW-1:0] out_gy_o,
  output logic                     idle_o
);

  localparam int unsigned DistW  = SubW + 2;    // 512 * tile - vertex
  localparam int unsigned HalfW  = DistW / 2;   // the distance is multiplied in two halves
  localparam int unsigned ProdW  = ZGradW + HalfW + 1;
  localparam int unsigned PtrW   = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic signed [PlaneW-1:0] zbase;
    logic signed [ZGradW-1:0] gx;
    logic signed [ZGradW-1:0] gy;
  } entry_t;

  // TILE
  logic [TileCoordW-1:0] tile_tx_q;
  logic [TileCoordW-1:0] tile_ty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_tx_q <= '0;
      tile_ty_q <= '0;
    end else if (in_valid_i && (in_kind_i == TokTileBegin)) begin
      tile_tx_q <= in_i.tile.tx;
      tile_ty_q <= in_i.tile.ty;
    end
  end

  // STAGE 1: DISTANCES
  // Triangles and lines both hold X0 and Y0 in bits 39:0 of the geometry.
  // verilator lint_off UNUSEDSIGNAL
  // The plane beat has reserved bits, and only the first vertex of the geometry is read
  mdr_z_plane_t             plane;
  mdr_tri_geom_t            geom;
  // verilator lint_on UNUSEDSIGNAL
  logic                     take;
  logic [1:0]               valid_q;
  logic [ZW-1:0]            s1_z0;
  logic signed [ZGradW-1:0] s1_gx;
  logic signed [ZGradW-1:0] s1_gy;
  logic signed [DistW-1:0]  s1_dx;
  logic signed [DistW-1:0]  s1_dy;

  assign plane = mdr_z_plane_t'(in_i.zplane);
  assign geom  = mdr_tri_geom_t'(in_i.geom);
  assign take  = in_valid_i && (in_kind_i == TokPrim);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_z0 <= plane.z0;
      s1_gx <= plane.gx;
      s1_gy <= plane.gy;
      s1_dx <= $signed(DistW'({tile_tx_q, 9'd0})) - DistW'(geom.x0);
      s1_dy <= $signed(DistW'({tile_ty_q, 9'd0})) - DistW'(geom.y0);
    end
  end

  // STAGE 2: PRODUCTS
  // The low half of a distance is unsigned, so gradient times distance is hi * 2^HalfW + lo.
  logic [ZW-1:0]            s2_z0;
  logic signed [ZGradW-1:0] s2_gx;
  logic signed [ZGradW-1:0] s2_gy;
  logic signed [ProdW-1:0]  s2_px_hi;
  logic signed [ProdW-1:0]  s2_px_lo;
  logic signed [ProdW-1:0]  s2_py_hi;
  logic signed [ProdW-1:0]  s2_py_lo;

  function automatic logic signed [ProdW-1:0] times_high(input logic signed [ZGradW-1:0] grad,
                                                        input logic signed [HalfW-1:0]  half);
    return ProdW'(grad) * ProdW'(half);
  endfunction

  function automatic logic signed [ProdW-1:0] times_low(input logic signed [ZGradW-1:0] grad,
                                                       input logic [HalfW-1:0]         half);
    return ProdW'(grad) * $signed(ProdW'(half));
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_z0    <= s1_z0;
      s2_gx    <= s1_gx;
      s2_gy    <= s1_gy;
      s2_px_hi <= times_high(s1_gx, $signed(s1_dx[DistW-1:HalfW]));
      s2_px_lo <= times_low(s1_gx, s1_dx[HalfW-1:0]);
      s2_py_hi <= times_high(s1_gy, $signed(s1_dy[DistW-1:HalfW]));
      s2_py_lo <= times_low(s1_gy, s1_dy[HalfW-1:0]);
    end
  end

  // QUEUE
  // The payload table admits at most Depth tokens, so the queue cannot overflow and has no credit.
  entry_t            entry_q [Depth];
  entry_t            entry_next;
  logic [PtrW-1:0]   wr_idx;
  logic [PtrW-1:0]   rd_idx;
  logic [CountW-1:0] count;
  logic              full;
  logic              empty;
  logic              push;
  logic              pop;
  logic              load;
  logic              head_valid_q;
  entry_t            head_q;

  assign push             = valid_q[1];
  assign pop              = load;
  assign entry_next.zbase = $signed(PlaneW'({s2_z0, 16'd0})) +
                            (PlaneW'(s2_px_hi) <<< HalfW) + PlaneW'(s2_px_lo) +
                            (PlaneW'(s2_py_hi) <<< HalfW) + PlaneW'(s2_py_lo);
  assign entry_next.gx    = s2_gx;
  assign entry_next.gy    = s2_gy;

  mdr_ring_ptr #(
    .Depth(Depth)
  ) u_ptr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush_i (1'b0),
    .push_i  (push),
    .pop_i   (pop),
    .wr_idx_o(wr_idx),
    .rd_idx_o(rd_idx),
    .count_o (count),
    .full_o  (full),
    .empty_o (empty)
  );

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[wr_idx] <= entry_next;
    end
  end

  // HEAD REGISTER
  // The head leaves a register, so the stage behind does not see the read of the queue.
  assign load = !empty && (!head_valid_q || out_pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (load) begin
      head_valid_q <= 1'b1;
    end else if (out_pop_i) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      head_q <= entry_q[rd_idx];
    end
  end

  assign out_valid_o = head_valid_q;
  assign out_zbase_o = head_q.zbase;
  assign out_gx_o    = head_q.gx;
  assign out_gy_o    = head_q.gy;
  assign idle_o      = empty && (valid_q == '0) && !head_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && !pop |-> !full);
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count <= CountW'(Depth));
  a_halves : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[1] |-> ((PlaneW'(s2_px_hi) <<< HalfW) + PlaneW'(s2_px_lo)) ==
                   (PlaneW'(s2_gx) * PlaneW'($past(s1_dx))));
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_pop_i |-> out_valid_o);
  a_head_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown({out_zbase_o, out_gx_o, out_gy_o}));
`endif

endmodule
