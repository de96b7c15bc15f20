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
  // The kind, strip flag, edge flags and most of the draw state play no part here
  // verilator lint_off UNUSEDSIGNAL
  input  mdr_prim_t      prim_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic           rec_valid_o,
  input  logic           rec_ready_i,
  output mdr_setup_rec_t rec_o,
  output logic           reject_o,
  output logic           cull_o,
  output logic           idle_o
);

  // SCHEDULE
  // A triangle is taken at most every four cycles, and every stage handles it
  // at a fixed offset t after it enters. The input is read over offsets 0 to
  // 3 and taken at offset 3, so the primitive needs no register of its own.
  // The results go straight into a record slot, which is taken when the
  // triangle enters, so the pipeline never waits for the output. Each offset
  // carries the slot and the perspective ring entry of its triangle.
  localparam int unsigned TLast     = 23;
  localparam int unsigned Slots     = 8;
  localparam int unsigned SlotW     = $clog2(Slots);
  localparam int unsigned RingSize  = 3;
  localparam int unsigned TDiff     = 1;
  localparam int unsigned TArea     = 2;
  localparam int unsigned TDecide   = 3;
  localparam int unsigned TSwap     = 4;
  localparam int unsigned TNumIn    = 5;
  localparam int unsigned TNumOut   = 8;
  localparam int unsigned TRecipOut = 14;
  localparam int unsigned TFetch    = 15;
  localparam int unsigned TNumer    = 16;

  localparam int unsigned DiffW  = SubW + 1;
  localparam int unsigned AreaW  = 2 * DiffW + 1;
  localparam int unsigned DzW    = ZW + 1;
  localparam int unsigned CDiffW = 9;
  localparam int unsigned BoxW   = CoordW - 1;
  localparam int unsigned PixW   = SubW - 3;   // signed pixel coordinate

  typedef logic signed [SubW-1:0]  sub_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [DzW-1:0]   dz_t;
  typedef logic signed [PixW-1:0]  pix_t;
  typedef logic [3:0][7:0]         rgba_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [1:0]       ring;   // entry of the perspective difference ring
  } tag_t;

  // FLOW CONTROL
  logic                    live_q;
  logic [TLast:1]          tok_q;
  tag_t [TLast:1]          tag_q;
  logic [1:0]              ring_q;
  logic                    start;
  logic                    accept;
  logic                    reading;
  logic                    room;
  logic                    rec_empty;
  logic [SlotW-1:0]        alloc_slot;
  logic [TLast:0]          tok;
  tag_t [TLast:0]          tag;
  logic [TLast:0][SlotW-1:0] slot_at;

  // The input is busy while a triangle is at offsets 1 to 3
  assign reading      = tok_q[1] || tok_q[2] || tok_q[3];
  assign start        = live_q && prim_valid_i && room && !reading;
  assign prim_ready_o = tok_q[3];
  assign accept       = prim_valid_i && prim_ready_o;

  assign tok = {tok_q, start};
  assign tag = {tag_q, alloc_slot, ring_q};

  always_comb begin
    for (int offset = 0; offset <= TLast; offset++) begin
      slot_at[offset] = tag[offset].slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      tok_q  <= '0;
      tag_q  <= '0;
      ring_q <= '0;
    end else begin
      live_q <= 1'b1;
      tok_q  <= tok[TLast-1:0];
      tag_q  <= tag[TLast-1:0];
      if (start) begin
        ring_q <= (ring_q == 2'(RingSize - 1)) ? '0 : ring_q + 1'b1;
      end
    end
  end

  // Tag of the triangle inside offsets base to base + span - 1, of which there is at most one
  function automatic tag_t tag_within(input logic [TLast:0] tok_v, input tag_t [TLast:0] tag_v,
                                      input int unsigned base, input int unsigned span);
    tag_t found;
    found = '0;
    for (int offset = 0; offset < span; offset++) begin
      if (tok_v[base+offset]) begin
        found = tag_v[base+offset];
      end
    end
    return found;
  endfunction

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

  // Biased exponents of the largest and smallest rhw, and the largest less the
  // second smallest. The exponents of positive normal values order as the values.
  typedef struct packed {
    logic [7:0] high;
    logic [7:0] low;
    logic [7:0] spread;
  } rhw_exps_t;

  function automatic rhw_exps_t rhw_exps(input mdr_vertex_t [2:0] verts);
    rhw_exps_t  result;
    logic [9:0] exp0;
    logic [9:0] exp1;
    logic [9:0] exp2;
    logic [9:0] high;
    logic [9:0] low;
    logic [9:0] middle;
    exp0   = 10'(verts[0].rhw[30:23]);
    exp1   = 10'(verts[1].rhw[30:23]);
    exp2   = 10'(verts[2].rhw[30:23]);
    high   = (exp0 > exp1) ? exp0 : exp1;
    high   = (exp2 > high) ? exp2 : high;
    low    = (exp0 < exp1) ? exp0 : exp1;
    low    = (exp2 < low) ? exp2 : low;
    middle = exp0 + exp1 + exp2 - high - low;
    result.high   = 8'(high);
    result.low    = 8'(low);
    result.spread = 8'(high - middle);
    return result;
  endfunction

  rhw_exps_t rhw_in;

  assign rhw_in = rhw_exps(prim_i.v);

  // Positions, guard band and draw state at offset 0
  sub_t [2:0]          x_q;
  sub_t [2:0]          y_q;
  logic                guard_fail_q;
  logic                eop_q;
  logic                shade_ext_q;
  logic                conservative_q;
  logic                front_cw_q;
  logic [1:0]          cull_q;
  logic [3:0]          attr_count_q;
  logic [7:0]          spread_q;          // largest rhw exponent less the second smallest
  logic signed [8:0]   persp_shift_q;     // the perspective planes take every rhw times 2^persp_shift_q
  logic [DrawIdxW-1:0] draw_idx_q;

  // Loaded in every cycle in which no triangle still reads them, so also at
  // the start of the next one
  always_ff @(posedge clk_i) begin
    if (!reading) begin
      logic guard_fail;
      guard_fail = 1'b0;
      for (int vtx = 0; vtx < 3; vtx++) begin
        x_q[vtx] <= snap(prim_i.v[vtx].x);
        y_q[vtx] <= snap(prim_i.v[vtx].y);
        if (!in_guard(prim_i.v[vtx].x) || !in_guard(prim_i.v[vtx].y)) begin
          guard_fail = 1'b1;
        end
      end
      guard_fail_q   <= guard_fail;
      eop_q          <= prim_i.eop;
      shade_ext_q    <= prim_i.state.shade_ext;
      conservative_q <= prim_i.state.fill == FillConservative;
      front_cw_q     <= prim_i.state.front_cw;
      cull_q         <= prim_i.state.cull;
      attr_count_q   <= (prim_i.state.attr_count > 4'(MaxAttrs)) ? 4'(MaxAttrs) :
                        prim_i.state.attr_count;
      spread_q       <= rhw_in.spread;
      persp_shift_q  <= mdr_fp_pkg::fp_persp_shift(rhw_in.high, rhw_in.low);
      draw_idx_q     <= prim_i.draw_idx;
    end
  end

  // Depth and color of vertex k at offset k, through one set of converters
  logic [2:0][ZW-1:0] z_q;
  rgba_t [2:0]        color_q;
  logic [3:0][31:0]   color_attr;
  rgba_t              color_new;

  always_comb begin
    if (tok_q[1]) begin
      color_attr = prim_i.v[1].attr[3:0];
    end else if (tok_q[2]) begin
      color_attr = prim_i.v[2].attr[3:0];
    end else begin
      color_attr = prim_i.v[0].attr[3:0];
    end
    for (int chan = 0; chan < 4; chan++) begin
      color_new[chan] = to_unorm8(color_attr[chan]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!reading) begin
      z_q[0]     <= prim_i.v[0].z;
      color_q[0] <= color_new;
    end
    for (int vtx = 1; vtx < 3; vtx++) begin
      if (tok_q[vtx]) begin
        z_q[vtx]     <= prim_i.v[vtx].z;
        color_q[vtx] <= color_new;
      end
    end
  end

  // DIFFERENCES AND BOUNDING BOX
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

  diff_t           dx1_q;
  diff_t           dy1_q;
  diff_t           dx2_q;
  diff_t           dy2_q;
  logic [BoxW-1:0] xmin_q;
  logic [BoxW-1:0] xmax_q;
  logic [BoxW-1:0] ymin_q;
  logic [BoxW-1:0] ymax_q;
  logic            box_empty_q;
  logic [SubW-1:0] extent_x_q;   // of the snapped vertices
  logic [SubW-1:0] extent_y_q;

  always_ff @(posedge clk_i) begin
    if (tok[TDiff]) begin
      pix_t x_low;
      pix_t x_high;
      pix_t y_low;
      pix_t y_high;
      extent_x_q <= SubW'(DiffW'(max3(x_q[0], x_q[1], x_q[2])) - DiffW'(min3(x_q[0], x_q[1], x_q[2])));
      extent_y_q <= SubW'(DiffW'(max3(y_q[0], y_q[1], y_q[2])) - DiffW'(min3(y_q[0], y_q[1], y_q[2])));
      dx1_q <= DiffW'(x_q[1]) - DiffW'(x_q[0]);
      dy1_q <= DiffW'(y_q[1]) - DiffW'(y_q[0]);
      dx2_q <= DiffW'(x_q[2]) - DiffW'(x_q[0]);
      dy2_q <= DiffW'(y_q[2]) - DiffW'(y_q[0]);
      x_low  = box_low(min3(x_q[0], x_q[1], x_q[2]), conservative_q);
      y_low  = box_low(min3(y_q[0], y_q[1], y_q[2]), conservative_q);
      x_high = PixW'(max3(x_q[0], x_q[1], x_q[2]) >>> 4);
      y_high = PixW'(max3(y_q[0], y_q[1], y_q[2]) >>> 4);
      xmin_q <= clip_box(x_low, pass_i.target_w);
      xmax_q <= clip_box(x_high, pass_i.target_w);
      ymin_q <= clip_box(y_low, pass_i.target_h);
      ymax_q <= clip_box(y_high, pass_i.target_h);
      box_empty_q <= (x_high < 0) || (y_high < 0) ||
                     (x_low > pix_t'(signed'(PixW'(pass_i.target_w)) - PixW'(1))) ||
                     (y_low > pix_t'(signed'(PixW'(pass_i.target_h)) - PixW'(1)));
    end
  end

  // AREA
  logic signed [AreaW-1:0] area2_q;

  always_ff @(posedge clk_i) begin
    if (tok[TArea]) begin
      area2_q <= AreaW'(dx1_q) * AreaW'(dy2_q) - AreaW'(dx2_q) * AreaW'(dy1_q);
    end
  end

  // DECISION
  logic        swap_q;
  logic        drop_q;
  logic        front_q;
  logic        flat_q;
  logic [47:0] area_abs_q;
  logic        zero_area;
  logic        front;
  logic        culled;

  assign zero_area = area2_q == '0;
  assign front     = front_cw_q ? (area2_q < 0) : (area2_q > 0);
  assign culled    = ((cull_q == CullBack) && !front) || ((cull_q == CullFront) && front);

  always_ff @(posedge clk_i) begin
    if (tok[TDecide]) begin
      swap_q     <= area2_q < 0;
      front_q    <= front;
      drop_q     <= eop_q || guard_fail_q || zero_area || culled || box_empty_q;
      area_abs_q <= (area2_q < 0) ? 48'(-area2_q) : 48'(area2_q);
      flat_q     <= (color_q[0] == color_q[1]) && (color_q[0] == color_q[2]);
    end
  end

  // ATTRIBUTE RANGES
  // The record carries the vertex range wherever the interpolator, reading
  // the vertex values back from the planes, could miss them by a quarter of
  // the tolerance. That error grows with extent_x * extent_y / area2 and with
  // the largest rhw over the second smallest.
  localparam int unsigned SumW       = 10;
  localparam int unsigned RangeLimit = 6;

  function automatic logic [5:0] bit_length(input logic [47:0] value);
    logic [5:0] length;
    length = '0;
    for (int bit_idx = 0; bit_idx < 48; bit_idx++) begin
      if (value[bit_idx]) begin
        length = 6'(bit_idx + 1);
      end
    end
    return length;
  endfunction

  logic [SumW-1:0] extent_sum_q;   // bit lengths of both extents and the rhw spread
  logic            ranges;

  always_ff @(posedge clk_i) begin
    if (tok[TArea]) begin
      extent_sum_q <= SumW'(bit_length(48'(extent_x_q))) + SumW'(bit_length(48'(extent_y_q))) +
                      SumW'(spread_q);
    end
  end

  assign ranges = shade_ext_q &&
                  (extent_sum_q >= SumW'(bit_length(area_abs_q)) + SumW'(RangeLimit));

  // Counter pulses
  logic reject_q;
  logic cull_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_q     <= 1'b0;
      cull_count_q <= 1'b0;
    end else begin
      reject_q     <= tok[TDecide] && !eop_q && !abort_i && guard_fail_q;
      cull_count_q <= tok[TDecide] && !eop_q && !abort_i && !guard_fail_q &&
                      (zero_area || culled || box_empty_q);
    end
  end

  assign reject_o = reject_q;
  assign cull_o   = cull_count_q;

  // SWAP
  // v1 and v2 trade places with all their data when area2 < 0. Vertex v0
  // stays, so only the second and third vertex are chosen here.
  logic [5:0][SubW-1:0] geom;   // x0, y0, x1, y1, x2, y2 from bit 0

  assign geom[0] = x_q[0];
  assign geom[1] = y_q[0];
  assign geom[2] = swap_q ? x_q[2] : x_q[1];
  assign geom[3] = swap_q ? y_q[2] : y_q[1];
  assign geom[4] = swap_q ? x_q[1] : x_q[2];
  assign geom[5] = swap_q ? y_q[1] : y_q[2];

  // PLANE INPUTS
  // What the perspective numerators read at offsets 5 to 7 and the gradient
  // stages from offset 16 to 19, held in one entry per triangle from offset 5.
  // A triangle enters at most every four cycles, so four entries cover the
  // fifteen cycles.
  typedef struct packed {
    diff_t                  dx1;
    diff_t                  dy1;
    diff_t                  dx2;
    diff_t                  dy2;
    dz_t                    dz1;
    dz_t                    dz2;
    logic [3:0][CDiffW-1:0] dc1;
    logic [3:0][CDiffW-1:0] dc2;
    logic [3:0][DiffW:0]    factor_mag;   // |dyb|, |dya|, |dxa|, |dxb|
    logic [3:0]             factor_neg;   // dyb < 0, dya > 0, dxa < 0, dxb > 0
  } plane_in_t;

  localparam int unsigned PlaneInEntries = 4;

  logic [1:0] persp_ref;   // perspective reference after the swap, offsets 3 to 5

  plane_in_t plane_in_q [PlaneInEntries];
  plane_in_t plane_in_new;
  // The depth and color gradients read the differences from v0 only
  // verilator lint_off UNUSEDSIGNAL
  plane_in_t grad_in;
  // verilator lint_on UNUSEDSIGNAL
  // The perspective numerators read their factors only
  // verilator lint_off UNUSEDSIGNAL
  plane_in_t num_in;
  // verilator lint_on UNUSEDSIGNAL

  // The numerator factors are kept as magnitude and sign, so that the
  // multipliers behind the entry select see no negation.
  function automatic logic [DiffW:0] magnitude(input logic signed [DiffW:0] value);
    return value[DiffW] ? unsigned'(-value) : unsigned'(value);
  endfunction

  logic signed [DiffW:0] dxa;   // the vertices after the perspective reference, from it
  logic signed [DiffW:0] dya;
  logic signed [DiffW:0] dxb;
  logic signed [DiffW:0] dyb;

  always_comb begin
    plane_in_new.dx1 = swap_q ? dx2_q : dx1_q;
    plane_in_new.dy1 = swap_q ? dy2_q : dy1_q;
    plane_in_new.dx2 = swap_q ? dx1_q : dx2_q;
    plane_in_new.dy2 = swap_q ? dy1_q : dy2_q;
    unique case (persp_ref)
      2'd1: begin
        dxa = (DiffW+1)'(plane_in_new.dx2) - (DiffW+1)'(plane_in_new.dx1);
        dya = (DiffW+1)'(plane_in_new.dy2) - (DiffW+1)'(plane_in_new.dy1);
        dxb = -(DiffW+1)'(plane_in_new.dx1);
        dyb = -(DiffW+1)'(plane_in_new.dy1);
      end
      2'd2: begin
        dxa = -(DiffW+1)'(plane_in_new.dx2);
        dya = -(DiffW+1)'(plane_in_new.dy2);
        dxb = (DiffW+1)'(plane_in_new.dx1) - (DiffW+1)'(plane_in_new.dx2);
        dyb = (DiffW+1)'(plane_in_new.dy1) - (DiffW+1)'(plane_in_new.dy2);
      end
      default: begin
        dxa = (DiffW+1)'(plane_in_new.dx1);
        dya = (DiffW+1)'(plane_in_new.dy1);
        dxb = (DiffW+1)'(plane_in_new.dx2);
        dyb = (DiffW+1)'(plane_in_new.dy2);
      end
    endcase
    plane_in_new.factor_mag[0] = magnitude(dyb);
    plane_in_new.factor_mag[1] = magnitude(dya);
    plane_in_new.factor_mag[2] = magnitude(dxa);
    plane_in_new.factor_mag[3] = magnitude(dxb);
    plane_in_new.factor_neg[0] = dyb < 0;
    plane_in_new.factor_neg[1] = dya > 0;
    plane_in_new.factor_neg[2] = dxa < 0;
    plane_in_new.factor_neg[3] = dxb > 0;
    plane_in_new.dz1 = DzW'({1'b0, swap_q ? z_q[2] : z_q[1]}) - DzW'({1'b0, z_q[0]});
    plane_in_new.dz2 = DzW'({1'b0, swap_q ? z_q[1] : z_q[2]}) - DzW'({1'b0, z_q[0]});
    for (int chan = 0; chan < 4; chan++) begin
      plane_in_new.dc1[chan] = CDiffW'({1'b0, swap_q ? color_q[2][chan] : color_q[1][chan]}) -
                               CDiffW'({1'b0, color_q[0][chan]});
      plane_in_new.dc2[chan] = CDiffW'({1'b0, swap_q ? color_q[1][chan] : color_q[2][chan]}) -
                               CDiffW'({1'b0, color_q[0][chan]});
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok[TSwap]) begin
      plane_in_q[tag[TSwap].slot[1:0]] <= plane_in_new;
    end
  end

  // The entries of the numerator stages are chosen a cycle ahead, from the
  // offsets before them, so that only a register selects the multiplier inputs.
  logic [1:0] num_entry_q;
  logic [1:0] grad_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_entry_q  <= '0;
      grad_entry_q <= '0;
    end else begin
      num_entry_q  <= tag_within(tok, tag, TNumIn - 1, 3).slot[1:0];
      grad_entry_q <= tag_within(tok, tag, TNumer - 1, 4).slot[1:0];
    end
  end

  assign num_in   = plane_in_q[num_entry_q];
  assign grad_in  = plane_in_q[grad_entry_q];

  // RECIPROCAL OF AREA2
  logic        recip_valid;
  logic [31:0] recip_r;
  logic [5:0]  recip_e;

  mdr_recip u_recip (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .stall_i(1'b0),
    .valid_i(tok[TSwap] && !drop_q),
    .a_i    (drop_q ? 48'd1 : area_abs_q),
    .valid_o(recip_valid),
    .r_o    (recip_r),
    .e_o    (recip_e)
  );

  // EDGES
  mdr_edge_t edge_first;
  mdr_edge_t edge_next;

  mdr_tri_edges u_edges (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .tok_i  (tok),
    .x_i    (x_q),
    .y_i    (y_q),
    .first_o(edge_first),
    .next_o (edge_next)
  );

  // DEPTH AND COLOR PLANES
  logic signed [ZGradW-1:0] zgrad;
  logic [1:0][CGradW-1:0]   cgrad;
  logic [1:0][CGradW-1:0]   cfirst;

  mdr_tri_planes u_planes (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tok_i   (tok),
    .dx1_i   (grad_in.dx1),
    .dy1_i   (grad_in.dy1),
    .dx2_i   (grad_in.dx2),
    .dy2_i   (grad_in.dy2),
    .dz1_i   (grad_in.dz1),
    .dz2_i   (grad_in.dz2),
    .dc1_i   (grad_in.dc1),
    .dc2_i   (grad_in.dc2),
    .r_i     (recip_r),
    .e_i     (recip_e),
    .zgrad_o (zgrad),
    .cgrad_o (cgrad),
    .cfirst_o(cfirst)
  );

  // PERSPECTIVE PLANES
  logic [2:0][31:0] persp_v0;
  logic             swap_now;
  logic [2:0][63:0] persp_range;
  logic [2:0][63:0] persp_grad;

  // The swap is decided in the cycle of offset 3 and registered for offset 4 on
  assign swap_now = tok[TDecide] ? (area2_q < 0) : swap_q;

  mdr_tri_persp u_persp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tok_i       (tok),
    .ring_write_i(tag_within(tok, tag, TNumOut, 3).ring),
    .ring_read_i (tag_within(tok, tag, TFetch, 3).ring),
    .vtx_i       (prim_i.v),
    .shift_i     (persp_shift_q),
    .swap_now_i  (swap_now),
    .factor_mag_i(num_in.factor_mag),
    .factor_neg_i(num_in.factor_neg),
    .r_i         (recip_r),
    .e_i         (recip_e),
    .v0_o        (persp_v0),
    .ref_o       (persp_ref),
    .range_o     (persp_range),
    .grad_o      (persp_grad)
  );

  // RECORD SLOTS
  mdr_tri_record #(
    .Slots(Slots)
  ) u_record (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (abort_i),
    .tok_i         (tok),
    .slot_i        (slot_at),
    .alloc_i       (start),
    .alloc_slot_o  (alloc_slot),
    .room_o        (room),
    .xmin_i        (xmin_q),
    .xmax_i        (xmax_q),
    .ymin_i        (ymin_q),
    .ymax_i        (ymax_q),
    .z0_i          (z_q[0]),
    .color0_i      (color_q[0]),
    .geom_i        (geom),
    .swap_i        (swap_q),
    .edge_first_i  (edge_first),
    .edge_next_i   (edge_next),
    .v0_i          (persp_v0),
    .persp_ref_i   (persp_ref),
    .range_i       (persp_range),
    .present_i     (!drop_q),
    .draw_idx_i    (draw_idx_q),
    .front_i       (front_q),
    .conservative_i(conservative_q),
    .eop_i         (eop_q),
    .shade_ext_i   (shade_ext_q),
    .flat_i        (flat_q),
    .attr_count_i  (attr_count_q),
    .ranges_i      (ranges),
    .persp_grad_i  (persp_grad),
    .zgrad_i       (zgrad),
    .cgrad_i       (cgrad),
    .cfirst_i      (cfirst),
    .rec_valid_o   (rec_valid_o),
    .rec_ready_i   (rec_ready_i),
    .rec_o         (rec_o),
    .empty_o       (rec_empty)
  );

  assign idle_o = live_q && (tok_q == '0) && rec_empty;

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
  // The input is read over offsets 0 to 3, so it must stay offered
  a_input_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reading |-> prim_valid_i);
  a_interval : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_q[1] |-> tok_q[3:2] == '0 && !start);
  a_recip_on_time : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recip_valid |-> tok[TRecipOut]);
  a_num_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    num_entry_q == tag_within(tok, tag, TNumIn, 3).slot[1:0]);
  a_grad_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grad_entry_q == tag_within(tok, tag, TNumer, 4).slot[1:0]);
  // The record keeps 21 bits of A and B and 40 of C
  function automatic logic edge_fits(input logic signed [21:0] a, input logic signed [21:0] b,
                                     input logic signed [47:0] c);
    return (a >= -22'sd1048576) && (a < 22'sd1048576) && (b >= -22'sd1048576) &&
           (b < 22'sd1048576) && (c >= -(48'sd1 <<< 39)) && (c < (48'sd1 <<< 39));
  endfunction

  a_edge_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tok[TSwap] || tok[TSwap+1]) && !drop_q |->
    edge_fits(edge_first.a, edge_first.b, edge_first.c) &&
    edge_fits(edge_next.a, edge_next.b, edge_next.c));
  a_one_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(reject_o && cull_o));
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !prim_ready_o && !rec_valid_o && !reject_o && !cull_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
