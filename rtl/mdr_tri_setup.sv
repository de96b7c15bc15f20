// Triangle setup: snap, cull, bounding box and planes into setup records.
module mdr_tri_setup
  import mdr_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // The configuration sets no size here; the port is kept uniform with the other units
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
  // verilator lint_on UNUSEDPARAM
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic           abort_i,
  // Only the target size is used
  // verilator lint_off UNUSEDSIGNAL
  input  mdr_pass_t      pass_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic           prim_valid_i,
  output logic           prim_ready_o,
  input  mdr_prim_t      prim_i,
  output logic           rec_valid_o,
  input  logic           rec_ready_i,
  output mdr_setup_rec_t rec_o,
  output logic           reject_o,
  output logic           cull_o,
  output logic           idle_o
);

  // SCHEDULE
  // A triangle is taken at most every Interval cycles. Offset t counts the
  // cycles after it was taken. Every register below is written at one fixed
  // offset and read within the Interval cycles after it, so a triangle needs
  // no pipeline register of its own between those points. Copies relay data
  // that is needed later.
  localparam int unsigned Interval   = 4;
  localparam int unsigned TSnap      = 0;
  localparam int unsigned TBox       = 1;
  localparam int unsigned TArea      = 2;
  localparam int unsigned TDecide    = 3;
  localparam int unsigned TSwap      = 4;
  localparam int unsigned TRecipOut  = 14;
  localparam int unsigned TOut       = 25;
  localparam int unsigned RelayCount = 6;
  localparam int unsigned FifoDepth  = 2;

  localparam int unsigned DiffW  = SubW + 1;
  localparam int unsigned AreaW  = 2 * DiffW + 1;
  localparam int unsigned DzW    = ZW + 1;
  localparam int unsigned BoxW   = CoordW - 1;
  localparam int unsigned PixW   = SubW - 3;   // signed pixel coordinate

  typedef logic signed [SubW-1:0]  sub_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [DzW-1:0]   dz_t;
  typedef logic signed [PixW-1:0]  pix_t;
  typedef logic [3:0][7:0]         rgba_t;

  typedef struct packed {
    sub_t [2:0]         x;
    sub_t [2:0]         y;
    diff_t              dx1;
    diff_t              dy1;
    diff_t              dx2;
    diff_t              dy2;
    logic [ZW-1:0]      z0;
    dz_t                dz1;
    dz_t                dz2;
    rgba_t [2:0]        color;
    logic [BoxW-1:0]    xmin;
    logic [BoxW-1:0]    xmax;
    logic [BoxW-1:0]    ymin;
    logic [BoxW-1:0]    ymax;
    logic               front;
    logic               flat;
    logic               drop;
    logic               eop;
    logic               shade_ext;
    logic               conservative;
    logic [3:0]         attr_count;
    logic [DrawIdxW-1:0] draw_idx;
  } tri_hold_t;

  // FLOW CONTROL
  // Every register moves only while run is set. The output FIFO stops the
  // whole schedule when it is full, so no triangle in flight needs a place
  // of its own to wait.
  logic                        run;
  logic                        accept;
  logic [TOut:0]               tok_q;
  logic [1:0]                  gap_q;
  logic                        started_q;
  logic                        fifo_in_ready;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;
  mdr_setup_rec_t              rec_d;

  assign run          = fifo_count != ($clog2(FifoDepth+1))'(FifoDepth);
  assign prim_ready_o = started_q && run && (gap_q == '0);
  assign accept       = prim_valid_i && prim_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      tok_q     <= '0;
      gap_q     <= '0;
    end else begin
      started_q <= 1'b1;
      if (run) begin
        tok_q <= {tok_q[TOut-1:0], accept};
        if (accept) begin
          gap_q <= 2'(Interval - 1);
        end else if (gap_q != '0) begin
          gap_q <= gap_q - 1'b1;
        end
      end
    end
  end

  // INPUT
  // The kind, strip flag and edge flags play no part in triangle setup
  // verilator lint_off UNUSEDSIGNAL
  mdr_prim_t prim_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i) begin
    if (accept) begin
      prim_q <= prim_i;
    end
  end

  // SNAP AND GUARD BAND
  function automatic logic in_guard(input logic [31:0] coord);
    return ($signed(coord) >= -32'sd4194304) && ($signed(coord) <= 32'sd4194304);
  endfunction

  function automatic sub_t snap(input logic [31:0] coord);
    logic signed [31:0] sum;
    sum = $signed(coord) + 32'sd8;
    return SubW'(sum >>> 4);
  endfunction

  // Binary32 to unorm8, floor(f*255 + 1/2) for 0 < f < 1
  function automatic logic [7:0] to_unorm8(input logic [31:0] value);
    logic [7:0]  exp_field;
    logic [31:0] scaled;
    logic [33:0] rounded;
    int unsigned shift;
    exp_field = value[30:23];
    if ((exp_field == 8'hff) && (value[22:0] != '0)) begin
      return 8'd0;
    end
    if (value[31] || (exp_field == 8'd0)) begin
      return 8'd0;
    end
    if (exp_field >= 8'd127) begin
      return 8'd255;
    end
    shift = 150 - 32'(exp_field);
    if (shift > 33) begin
      return 8'd0;
    end
    scaled  = {1'b1, value[22:0], 8'd0} - 32'({1'b1, value[22:0]});
    rounded = 34'(scaled) + (34'd1 << (shift - 1));
    return 8'(rounded >> shift);
  endfunction

  typedef struct packed {
    sub_t [2:0]          x;
    sub_t [2:0]          y;
    logic [2:0][ZW-1:0]  z;
    rgba_t [2:0]         color;
    logic                guard_fail;
    logic                eop;
    logic                shade_ext;
    logic                conservative;
    logic                front_cw;
    logic [1:0]          cull;
    logic [3:0]          attr_count;
    logic [DrawIdxW-1:0] draw_idx;
  } snap_t;

  snap_t snap_q;

  always_ff @(posedge clk_i) begin
    if (run && tok_q[TSnap]) begin
      snap_q.guard_fail   <= 1'b0;
      snap_q.eop          <= prim_q.eop;
      snap_q.shade_ext    <= prim_q.state.shade_ext;
      snap_q.conservative <= prim_q.state.fill == FillConservative;
      snap_q.front_cw     <= prim_q.state.front_cw;
      snap_q.cull         <= prim_q.state.cull;
      snap_q.attr_count   <= (prim_q.state.attr_count > 4'(MaxAttrs)) ? 4'(MaxAttrs) :
                             prim_q.state.attr_count;
      snap_q.draw_idx     <= prim_q.draw_idx;
      for (int vtx = 0; vtx < 3; vtx++) begin
        snap_q.x[vtx] <= snap(prim_q.v[vtx].x);
        snap_q.y[vtx] <= snap(prim_q.v[vtx].y);
        snap_q.z[vtx] <= prim_q.v[vtx].z;
        for (int chan = 0; chan < 4; chan++) begin
          snap_q.color[vtx][chan] <= to_unorm8(prim_q.v[vtx].attr[chan]);
        end
        if (!in_guard(prim_q.v[vtx].x) || !in_guard(prim_q.v[vtx].y)) begin
          snap_q.guard_fail <= 1'b1;
        end
      end
    end
  end

  // DIFFERENCES AND EXTENTS
  diff_t dx1_q;
  diff_t dy1_q;
  diff_t dx2_q;
  diff_t dy2_q;
  sub_t  xlo_q;
  sub_t  xhi_q;
  sub_t  ylo_q;
  sub_t  yhi_q;

  function automatic sub_t min3(input sub_t a, input sub_t b, input sub_t c);
    sub_t low;
    low = (a < b) ? a : b;
    return (c < low) ? c : low;
  endfunction

  function automatic sub_t max3(input sub_t a, input sub_t b, input sub_t c);
    sub_t high;
    high = (a > b) ? a : b;
    return (c > high) ? c : high;
  endfunction

  always_ff @(posedge clk_i) begin
    if (run && tok_q[TBox]) begin
      dx1_q <= DiffW'(snap_q.x[1]) - DiffW'(snap_q.x[0]);
      dy1_q <= DiffW'(snap_q.y[1]) - DiffW'(snap_q.y[0]);
      dx2_q <= DiffW'(snap_q.x[2]) - DiffW'(snap_q.x[0]);
      dy2_q <= DiffW'(snap_q.y[2]) - DiffW'(snap_q.y[0]);
      xlo_q <= min3(snap_q.x[0], snap_q.x[1], snap_q.x[2]);
      xhi_q <= max3(snap_q.x[0], snap_q.x[1], snap_q.x[2]);
      ylo_q <= min3(snap_q.y[0], snap_q.y[1], snap_q.y[2]);
      yhi_q <= max3(snap_q.y[0], snap_q.y[1], snap_q.y[2]);
    end
  end

  // AREA PRODUCTS AND BOUNDING BOX
  logic signed [AreaW-1:0] prod1_q;
  logic signed [AreaW-1:0] prod2_q;
  logic [BoxW-1:0]         xmin_q;
  logic [BoxW-1:0]         xmax_q;
  logic [BoxW-1:0]         ymin_q;
  logic [BoxW-1:0]         ymax_q;
  logic                    box_empty_q;

  function automatic pix_t box_low(input sub_t low, input logic widen);
    if (widen) begin
      return PixW'((SubW'(low) + SubW'(15)) >>> 4) - PixW'(1);
    end
    return PixW'(low >>> 4);
  endfunction

  function automatic logic [BoxW-1:0] clip_box(input pix_t value, input logic [CoordW-1:0] size);
    pix_t limit;
    limit = PixW'(size) - PixW'(1);
    if (value < 0) begin
      return '0;
    end
    if (value > limit) begin
      return BoxW'(limit);
    end
    return BoxW'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (run && tok_q[TArea]) begin
      pix_t x_low;
      pix_t x_high;
      pix_t y_low;
      pix_t y_high;
      prod1_q <= AreaW'(dx1_q) * AreaW'(dy2_q);
      prod2_q <= AreaW'(dx2_q) * AreaW'(dy1_q);
      x_low  = box_low(xlo_q, snap_q.conservative);
      y_low  = box_low(ylo_q, snap_q.conservative);
      x_high = PixW'(xhi_q >>> 4);
      y_high = PixW'(yhi_q >>> 4);
      xmin_q <= clip_box(x_low, pass_i.target_w);
      xmax_q <= clip_box(x_high, pass_i.target_w);
      ymin_q <= clip_box(y_low, pass_i.target_h);
      ymax_q <= clip_box(y_high, pass_i.target_h);
      box_empty_q <= (x_high < 0) || (y_high < 0) ||
                     (x_low > pix_t'(signed'(PixW'(pass_i.target_w)) - PixW'(1))) ||
                     (y_low > pix_t'(signed'(PixW'(pass_i.target_h)) - PixW'(1)));
    end
  end

  // DECISION
  logic                    swap_q;
  logic                    drop_q;
  logic                    front_q;
  logic                    flat_q;
  logic [47:0]             area_abs_q;
  logic                    reject_q;
  logic                    cull_q;

  always_ff @(posedge clk_i) begin
    if (run && tok_q[TDecide]) begin
      logic signed [AreaW-1:0] area2;
      logic                    zero;
      logic                    front;
      logic                    culled;
      area2  = prod1_q - prod2_q;
      zero   = area2 == '0;
      front  = snap_q.front_cw ? (area2 < 0) : (area2 > 0);
      culled = ((snap_q.cull == CullBack) && !front) ||
               ((snap_q.cull == CullFront) && front);
      swap_q     <= area2 < 0;
      front_q    <= front;
      drop_q     <= snap_q.eop || snap_q.guard_fail || zero || culled || box_empty_q;
      // Both differences in parallel, to keep one carry chain in the stage
      area_abs_q <= (area2 < 0) ? 48'(prod2_q - prod1_q) : 48'(area2);
      flat_q     <= (snap_q.color[0] == snap_q.color[1]) && (snap_q.color[0] == snap_q.color[2]);
    end
  end

  // Counter pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_q <= 1'b0;
      cull_q   <= 1'b0;
    end else begin
      reject_q <= 1'b0;
      cull_q   <= 1'b0;
      if (run && tok_q[TDecide] && !snap_q.eop && !abort_i) begin
        logic signed [AreaW-1:0] area2;
        logic                    front;
        logic                    culled;
        area2  = prod1_q - prod2_q;
        front  = snap_q.front_cw ? (area2 < 0) : (area2 > 0);
        culled = ((snap_q.cull == CullBack) && !front) ||
                 ((snap_q.cull == CullFront) && front);
        reject_q <= snap_q.guard_fail;
        cull_q   <= !snap_q.guard_fail && ((area2 == '0) || culled || box_empty_q);
      end
    end
  end

  assign reject_o = reject_q;
  assign cull_o   = cull_q;

  // SWAP
  // v1 and v2 trade places with all their data when area2 < 0
  tri_hold_t hold_q [RelayCount];
  tri_hold_t swapped;

  always_comb begin
    logic [1:0] v1;
    logic [1:0] v2;
    v1 = swap_q ? 2'd2 : 2'd1;
    v2 = swap_q ? 2'd1 : 2'd2;
    swapped.x[0]        = snap_q.x[0];
    swapped.y[0]        = snap_q.y[0];
    swapped.x[1]        = snap_q.x[v1];
    swapped.y[1]        = snap_q.y[v1];
    swapped.x[2]        = snap_q.x[v2];
    swapped.y[2]        = snap_q.y[v2];
    swapped.dx1         = swap_q ? dx2_q : dx1_q;
    swapped.dy1         = swap_q ? dy2_q : dy1_q;
    swapped.dx2         = swap_q ? dx1_q : dx2_q;
    swapped.dy2         = swap_q ? dy1_q : dy2_q;
    swapped.z0          = snap_q.z[0];
    swapped.dz1         = DzW'({1'b0, snap_q.z[v1]}) - DzW'({1'b0, snap_q.z[0]});
    swapped.dz2         = DzW'({1'b0, snap_q.z[v2]}) - DzW'({1'b0, snap_q.z[0]});
    swapped.color[0]    = snap_q.color[0];
    swapped.color[1]    = snap_q.color[v1];
    swapped.color[2]    = snap_q.color[v2];
    swapped.xmin        = xmin_q;
    swapped.xmax        = xmax_q;
    swapped.ymin        = ymin_q;
    swapped.ymax        = ymax_q;
    swapped.front       = front_q;
    swapped.flat        = flat_q;
    swapped.drop        = drop_q;
    swapped.eop         = snap_q.eop;
    swapped.shade_ext   = snap_q.shade_ext;
    swapped.conservative = snap_q.conservative;
    swapped.attr_count  = snap_q.attr_count;
    swapped.draw_idx    = snap_q.draw_idx;
  end

  // RELAYS
  // Copies at offsets 4, 8, 12, 14, 18 and 22 cover the readers at 15 to 18
  // (numerators, plane scale), 20 to 22 (edges) and 25 (record).
  localparam int unsigned RelayAt [RelayCount] = '{4, 8, 12, 14, 18, 22};
  localparam int unsigned HoldNum   = 3;  // read at 15 to 18
  localparam int unsigned HoldEdge  = 4;  // read at 20 to 22
  localparam int unsigned HoldOut   = 5;  // read at 25

  always_ff @(posedge clk_i) begin
    if (run) begin
      if (tok_q[RelayAt[0]]) begin
        hold_q[0] <= swapped;
      end
      for (int relay = 1; relay < RelayCount; relay++) begin
        if (tok_q[RelayAt[relay]]) begin
          hold_q[relay] <= hold_q[relay-1];
        end
      end
    end
  end

  // RECIPROCAL OF AREA2
  logic        recip_valid;
  logic [31:0] recip_r;
  logic [5:0]  recip_e;

  mdr_recip u_recip (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .stall_i(!run),
    .valid_i(tok_q[TSwap] && !drop_q),
    .a_i    (drop_q ? 48'd1 : area_abs_q),
    .valid_o(recip_valid),
    .r_o    (recip_r),
    .e_o    (recip_e)
  );

  // DEPTH AND COLOR PLANES
  logic signed [ZGradW-1:0]           zgx;
  logic signed [ZGradW-1:0]           zgy;
  logic [3:0][CGradW-1:0]             cgx;
  logic [3:0][CGradW-1:0]             cgy;

  mdr_tri_planes u_planes (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .run_i  (run),
    .tok_i  (tok_q),
    .dx1_i  (hold_q[HoldNum].dx1),
    .dy1_i  (hold_q[HoldNum].dy1),
    .dx2_i  (hold_q[HoldNum].dx2),
    .dy2_i  (hold_q[HoldNum].dy2),
    .dz1_i  (hold_q[HoldNum].dz1),
    .dz2_i  (hold_q[HoldNum].dz2),
    .color_i(hold_q[HoldNum].color),
    .r_i    (recip_r),
    .e_i    (recip_e),
    .zgx_o  (zgx),
    .zgy_o  (zgy),
    .cgx_o  (cgx),
    .cgy_o  (cgy)
  );

  // PERSPECTIVE PLANES
  mdr_persp_plane_t [MaxAttrs:0] persp;

  mdr_tri_persp u_persp (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .run_i  (run),
    .tok_i  (tok_q),
    .vtx_i  (prim_q.v),
    .swap_i (swap_q),
    .dx1_i  (hold_q[HoldNum].dx1),
    .dy1_i  (hold_q[HoldNum].dy1),
    .dx2_i  (hold_q[HoldNum].dx2),
    .dy2_i  (hold_q[HoldNum].dy2),
    .r_i    (recip_r),
    .e_i    (recip_e),
    .plane_o(persp)
  );

  // EDGES
  mdr_edge_t [2:0] edges;

  mdr_tri_edges u_edges (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .run_i  (run),
    .tok_i  (tok_q),
    .x_i    (hold_q[HoldEdge].x),
    .y_i    (hold_q[HoldEdge].y),
    .edges_o(edges)
  );

  // RECORD
  function automatic logic [RecLenW-1:0] record_len(input logic shade_ext, input logic flat,
                                                     input logic [3:0] attr_count);
    if (!shade_ext) begin
      return flat ? RecLenW'(3) : RecLenW'(5);
    end
    // 3 + ceil(3 * (attr_count + 1) / 4)
    return RecLenW'(3) + RecLenW'((3 * (32'(attr_count) + 1) + 3) >> 2);
  endfunction

  // The differences in the copy are read only by the plane units
  // verilator lint_off UNUSEDSIGNAL
  tri_hold_t hold;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    mdr_rec_hdr_t                           hdr;
    mdr_tri_geom_t                          geom;
    mdr_z_plane_t                           zplane;
    mdr_color_planes_t                      cplanes;
    logic [MaxRecBeats*DataW-1:0]           beats;
    logic [(MaxAttrs+1)*96-1:0]             persp_bits;
    logic                                   present;

    hold    = hold_q[HoldOut];
    present = !hold.drop && !hold.eop && !abort_i;

    hdr            = '0;
    hdr.kind       = RecTri;
    hdr.front      = hold.front;
    hdr.color_flat = !hold.shade_ext && hold.flat;
    hdr.nplanes    = hold.shade_ext ? hold.attr_count + 4'd1 : 4'd0;
    hdr.len        = record_len(hold.shade_ext, hold.flat, hold.attr_count);
    hdr.draw_idx   = hold.draw_idx;
    hdr.seq        = '0;
    hdr.xmin       = hold.xmin;
    hdr.xmax       = hold.xmax;
    hdr.ymin       = hold.ymin;
    hdr.ymax       = hold.ymax;
    hdr.aux        = hdr.color_flat ? 40'(hold.color[0]) : 40'd0;

    geom    = '0;
    geom.x0 = hold.x[0];
    geom.y0 = hold.y[0];
    geom.x1 = hold.x[1];
    geom.y1 = hold.y[1];
    geom.x2 = hold.x[2];
    geom.y2 = hold.y[2];

    zplane    = '0;
    zplane.z0 = hold.z0;
    zplane.gx = zgx;
    zplane.gy = zgy;

    for (int chan = 0; chan < 4; chan++) begin
      cplanes[chan].c0 = hold.color[0][chan];
      cplanes[chan].gx = cgx[chan];
      cplanes[chan].gy = cgy[chan];
    end

    for (int plane = 0; plane <= MaxAttrs; plane++) begin
      persp_bits[plane*96+:96] = (plane <= 32'(hold.attr_count)) ? persp[plane] : 96'd0;
    end

    beats          = '0;
    beats[0+:128]  = hdr;
    beats[128+:128] = geom;
    beats[256+:128] = zplane;
    if (hold.shade_ext) begin
      beats[384+:(MaxAttrs+1)*96] = persp_bits;
    end else if (!hold.flat) begin
      beats[384+:256] = cplanes;
    end

    rec_d              = '0;
    rec_d.prim_last    = 1'b1;
    rec_d.eop          = hold.eop;
    rec_d.present      = present;
    if (present) begin
      rec_d.beat         = beats;
      rec_d.edges[2:0]   = edges;
      rec_d.edge_en      = 4'b0111;
      rec_d.conservative = hold.conservative;
    end
  end

  // OUTPUT FIFO
  mdr_fifo #(
    .data_t(mdr_setup_rec_t),
    .Depth (FifoDepth)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (run && tok_q[TOut]),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (rec_d),
    .out_valid_o(rec_valid_o),
    .out_ready_i(rec_ready_i),
    .out_data_o (rec_o),
    .count_o    (fifo_count)
  );

  assign idle_o = (tok_q == '0) && (fifo_count == '0) && started_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  a_prim_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_i && !prim_ready_o |=> prim_valid_i && $stable(prim_i));
  a_rec_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o));
  a_tri_only : assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> prim_i.eop || (prim_i.kind == PrimTri));
  a_interval : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_q[0] |-> tok_q[Interval-1:1] == '0);
  a_fifo_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && tok_q[TOut] |-> fifo_in_ready);
  a_recip_on_time : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recip_valid |-> tok_q[TRecipOut]);
  a_one_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(reject_o && cull_o));
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !prim_ready_o && !rec_valid_o && !reject_o && !cull_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
