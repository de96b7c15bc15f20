// Line setup: lines, points and outline triangles into setup records with edges for binning.
module mdr_line_setup
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  // Kept for a uniform parameter list, nothing here depends on it
  /* verilator lint_off UNUSEDPARAM */
  parameter mdr_cfg_t    Cfg  = MdrDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  parameter int unsigned Tags = 8   // records in flight or waiting, a power of two
) (
  input  logic           clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic           abort_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the target size is used here
  input  mdr_pass_t      pass_i,
  /* verilator lint_on UNUSEDSIGNAL */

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

  localparam int unsigned TagW     = $clog2(Tags);
  localparam int unsigned Lanes    = 3;    // perspective planes of one slot
  localparam int unsigned Planes   = 9;
  localparam int unsigned PairW    = 64;   // gy and gx of one plane
  localparam int unsigned DcW      = 9;    // signed difference of two color channels
  localparam int unsigned InvW     = 24;   // shift and mantissa of the inverse length
  localparam int unsigned DqSlots  = 12;   // slots between their plane deltas and gradients
  localparam int unsigned DqW      = $clog2(DqSlots);
  localparam int unsigned LW       = 43;   // DX*DX + DY*DY
  localparam int unsigned CountW   = 16;
  localparam int unsigned BoxW     = SubW + 2;
  localparam int unsigned PixW     = BoxW - 4;
  localparam int unsigned KW       = 2 * SubW + 2;
  localparam int unsigned HaW      = SubW + 14;

  // SLOTS
  // A line is issued as two or three slots and a point as one to three, each
  // with three perspective planes. Stage 1 holds what was read from the primitive.
  typedef struct packed {
    logic                   first;      // first slot: header, geometry, depth, color
    logic                   last;
    logic                   reject;     // a line outside the guard band, counted here
    logic                   zero;       // a line of zero length, counted here
    logic [1:0]             group;      // planes 3*group to 3*group+2
    logic                   prim_last;
    logic                   emit;       // a record, else an empty token
    logic                   cont;       // stipple continues from the line before
    logic                   point;
    logic                   smooth;
    logic                   shade_ext;
    logic [3:0]             nplanes;
    logic [DrawIdxW-1:0]    draw_idx;
    logic [TagW-1:0]        tag;
    logic [DqW-1:0]         dq_idx;
    logic signed [SubW-1:0] x0;
    logic signed [SubW-1:0] y0;
    logic signed [SubW-1:0] x1;
    logic signed [SubW-1:0] y1;
    logic [11:0]            half;       // half width or half size
    logic [ZW-1:0]          z0;
    logic [ZW-1:0]          z1;
    logic [3:0][31:0]       value0;     // four colors, or three plane values and rhw
    logic [3:0][31:0]       value1;
    logic signed [8:0]      persp_shift; // rhw of the slot times 2^persp_shift
  } slot_t;

  // Stage 2: differences, products and plane values
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [1:0]             group;
    logic                   prim_last;
    logic                   emit;
    logic                   cont;
    logic                   point;
    logic                   smooth;
    logic                   shade_ext;
    logic [3:0]             nplanes;
    logic [DrawIdxW-1:0]    draw_idx;
    logic [TagW-1:0]        tag;
    logic [DqW-1:0]         dq_idx;
    logic signed [SubW-1:0] x0;
    logic signed [SubW-1:0] y0;
    logic signed [SubW-1:0] x1;
    logic signed [SubW-1:0] y1;
    logic signed [SubW:0]   dx;
    logic signed [SubW:0]   dy;
    logic signed [2*SubW+1:0] dx2;      // or the area products of a triangle in its cull cycle
    logic signed [2*SubW+1:0] dy2;
    logic                   x_major;
    logic [CountW-1:0]      count;
    logic [11:0]            half;
    logic [ZW-1:0]          z0;
    logic signed [ZW:0]     dz;
    logic signed [KW-1:0]   px;         // DY * X0
    logic signed [KW-1:0]   py;         // DX * Y0
    logic [HaW-1:0]         ha;         // band times the major-axis length
    logic [Lanes-1:0][31:0] q0;         // plane values at the ends; colors in lane 0 in bypass
    logic [Lanes-1:0][31:0] q1;
    logic                   ref1;       // the second end has the smaller rhw
  } stage2_t;

  // Gouraud channel from binary32: floor(f * 255 + 1/2), clamped to 0..255
  function automatic logic [7:0] unorm8(input logic [31:0] f);
    logic [7:0]  expo;
    logic [31:0] scaled;
    logic [7:0]  shift;
    expo   = f[30:23];
    scaled = ({8'd0, 1'b1, f[22:0]} << 8) - {8'd0, 1'b1, f[22:0]};
    shift  = 8'd150 - expo;
    if ((expo == 8'hff && f[22:0] != '0) || f[31] || expo == 8'd0) begin
      return 8'd0;
    end
    if (expo >= 8'd127) begin
      return 8'd255;
    end
    if (shift > 8'd32) begin
      return 8'd0;
    end
    return 8'(({1'b0, scaled} + (33'd1 << (shift - 8'd1))) >> shift);
  endfunction

  // Stage registers, declared ahead of the front end, which takes its area products from stage 2
  logic    s1_valid_q;
  slot_t   s1_q;
  logic    s2_valid_q;
  stage2_t s2_q;

  // FRONT END
  logic                   credit;
  logic                   admit;
  logic                   issue;
  logic                   area_cycle;
  logic signed [SubW:0]   d1x;
  logic signed [SubW:0]   d1y;
  logic signed [SubW:0]   d2x;
  logic signed [SubW:0]   d2y;
  logic                   tri_reject;
  logic                   tri_cull;
  logic                   front_idle;
  logic                   back_cull;
  slot_t                  slot_new;

  mdr_line_front #(
    .Tags   (Tags),
    .DqSlots(DqSlots)
  ) u_front (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .prim_valid_i(prim_valid_i),
    .prim_ready_o(prim_ready_o),
    .prim_i      (prim_i),
    .credit_i    (credit),
    .admit_o     (admit),
    .area_cycle_o(area_cycle),
    .d1x_o       (d1x),
    .d1y_o       (d1y),
    .d2x_o       (d2x),
    .d2y_o       (d2y),
    .area_p1_i   (s2_q.dx2),
    .area_p2_i   (s2_q.dy2),
    .issue_o     (issue),
    .first_o     (slot_new.first),
    .last_o      (slot_new.last),
    .reject_o    (slot_new.reject),
    .zero_o      (slot_new.zero),
    .group_o     (slot_new.group),
    .prim_last_o (slot_new.prim_last),
    .emit_o      (slot_new.emit),
    .cont_o      (slot_new.cont),
    .point_o     (slot_new.point),
    .smooth_o    (slot_new.smooth),
    .shade_ext_o (slot_new.shade_ext),
    .nplanes_o   (slot_new.nplanes),
    .draw_idx_o  (slot_new.draw_idx),
    .tag_o       (slot_new.tag),
    .dq_idx_o    (slot_new.dq_idx),
    .x0_o        (slot_new.x0),
    .y0_o        (slot_new.y0),
    .x1_o        (slot_new.x1),
    .y1_o        (slot_new.y1),
    .half_o      (slot_new.half),
    .z0_o        (slot_new.z0),
    .z1_o        (slot_new.z1),
    .value0_o    (slot_new.value0),
    .value1_o    (slot_new.value1),
    .persp_shift_o(slot_new.persp_shift),
    .tri_reject_o(tri_reject),
    .tri_cull_o  (tri_cull),
    .idle_o      (front_idle)
  );

  // DROP COUNTS
  // Drops of the front end and of an empty box can fall in one cycle, so they
  // are counted here and sent out one pulse a cycle. Lines are counted from
  // stage 1; a triangle in its cull cycle never meets a first slot there.
  logic [2:0] cull_pending_q;
  logic       line_reject;
  logic       front_cull;
  logic [2:0] cull_total;

  assign line_reject = s1_valid_q && s1_q.first && s1_q.reject;
  assign front_cull  = tri_cull || (s1_valid_q && s1_q.first && s1_q.zero);
  assign cull_total  = cull_pending_q + {2'b00, front_cull} + {2'b00, back_cull};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_o       <= 1'b0;
      cull_o         <= 1'b0;
      cull_pending_q <= '0;
    end else begin
      reject_o       <= tri_reject || line_reject;
      cull_o         <= (cull_total != '0);
      cull_pending_q <= (cull_total != '0) ? cull_total - 1'b1 : '0;
    end
  end

  // STAGE 1
  // No stage stalls, so the stage registers load every cycle without an enable
  // and the valid bits mark the slots.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= slot_new;
  end

  // Differences, pixel count, edge products, colors and plane values
  logic signed [SubW:0]    s1_dx;
  logic signed [SubW:0]    s1_dy;
  logic [SubW:0]           s1_adx;
  logic [SubW:0]           s1_ady;
  logic                    s1_x_major;
  logic [CountW-1:0]       s1_count;
  logic signed [SubW-4:0]  s1_pix0;
  logic signed [SubW-4:0]  s1_pix1;
  logic [12:0]             s1_band;
  logic [Lanes-1:0][31:0]  s1_q0;
  logic [Lanes-1:0][31:0]  s1_q1;
  logic signed [SubW:0]    s1_mul_a [2];
  logic signed [SubW:0]    s1_mul_b [2];

  assign s1_dx       = (SubW+1)'(s1_q.x1) - (SubW+1)'(s1_q.x0);
  assign s1_dy       = (SubW+1)'(s1_q.y1) - (SubW+1)'(s1_q.y0);
  assign s1_adx      = s1_dx[SubW] ? -s1_dx : s1_dx;
  assign s1_ady      = s1_dy[SubW] ? -s1_dy : s1_dy;
  assign s1_x_major  = (s1_adx >= s1_ady);
  assign s1_pix0     = s1_x_major ? (SubW-3)'(s1_q.x0 >>> 4) : (SubW-3)'(s1_q.y0 >>> 4);
  assign s1_pix1     = s1_x_major ? (SubW-3)'(s1_q.x1 >>> 4) : (SubW-3)'(s1_q.y1 >>> 4);
  assign s1_band     = {1'b0, s1_q.half} + (s1_q.smooth ? 13'd16 : 13'd0);
  assign s1_mul_a[0] = area_cycle ? d1x : s1_dx;
  assign s1_mul_b[0] = area_cycle ? d2y : s1_dx;
  assign s1_mul_a[1] = area_cycle ? d2x : s1_dy;
  assign s1_mul_b[1] = area_cycle ? d1y : s1_dy;

  always_comb begin
    logic signed [SubW-3:0] diff;
    diff     = (SubW-2)'(s1_pix1) - (SubW-2)'(s1_pix0);
    s1_count = CountW'(diff[SubW-3] ? -diff : diff);
  end

  // The perspective planes start from the end with the smaller rhw, the first of equal ones
  logic s1_ref1;

  assign s1_ref1 = s1_q.shade_ext && !s1_q.point && fp_less(s1_q.value1[3], s1_q.value0[3]);

  // Scaled rhw of both ends. The scale moves only the exponent, beside the
  // multiplier's exponent add. The fraction bits enter the multiplier as read,
  // which keeps the flush test off its inputs, because a flushed rhw is zero by
  // its exponent alone.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sign and exponent of the scaled words are used
  logic [31:0] s1_scaled0;
  logic [31:0] s1_scaled1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] s1_rhw0;
  logic [31:0] s1_rhw1;

  assign s1_scaled0 = fp_scale(s1_q.value0[3], s1_q.persp_shift);
  assign s1_scaled1 = fp_scale(s1_q.value1[3], s1_q.persp_shift);
  assign s1_rhw0    = {s1_scaled0[31:23], s1_q.value0[3][22:0]};
  assign s1_rhw1    = {s1_scaled1[31:23], s1_q.value1[3][22:0]};

  always_comb begin
    s1_q0 = '0;
    s1_q1 = '0;
    if (s1_q.shade_ext) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        s1_q0[j] = fp_mul_fast(s1_q.value0[j], s1_rhw0);
        s1_q1[j] = fp_mul_fast(s1_q.value1[j], s1_rhw1);
      end
    end else begin
      for (int unsigned c = 0; c < 4; c++) begin
        s1_q0[0][8*c+:8] = unorm8(s1_q.value0[c]);
        s1_q1[0][8*c+:8] = unorm8(s1_q.value1[c]);
      end
    end
  end

  // STAGE 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_q.first     <= s1_q.first;
    s2_q.last      <= s1_q.last;
    s2_q.group     <= s1_q.group;
    s2_q.prim_last <= s1_q.prim_last;
    s2_q.emit      <= s1_q.emit;
    s2_q.cont      <= s1_q.cont;
    s2_q.point     <= s1_q.point;
    s2_q.smooth    <= s1_q.smooth;
    s2_q.shade_ext <= s1_q.shade_ext;
    s2_q.nplanes   <= s1_q.nplanes;
    s2_q.draw_idx  <= s1_q.draw_idx;
    s2_q.tag       <= s1_q.tag;
    s2_q.dq_idx    <= s1_q.dq_idx;
    s2_q.x0        <= s1_q.x0;
    s2_q.y0        <= s1_q.y0;
    s2_q.x1        <= s1_q.x1;
    s2_q.y1        <= s1_q.y1;
    s2_q.dx        <= s1_dx;
    s2_q.dy        <= s1_dy;
    s2_q.dx2       <= (2*SubW+2)'(s1_mul_a[0]) * (2*SubW+2)'(s1_mul_b[0]);
    s2_q.dy2       <= (2*SubW+2)'(s1_mul_a[1]) * (2*SubW+2)'(s1_mul_b[1]);
    s2_q.x_major   <= s1_x_major;
    s2_q.count     <= (s1_q.emit || s1_q.point) ? s1_count : '0;
    s2_q.half      <= s1_q.half;
    s2_q.z0        <= s1_q.z0;
    s2_q.dz        <= (ZW+1)'(s1_q.z1) - (ZW+1)'(s1_q.z0);
    s2_q.px        <= KW'(s1_dy) * KW'(s1_q.x0);
    s2_q.py        <= KW'(s1_dx) * KW'(s1_q.y0);
    s2_q.ha        <= HaW'(s1_band) * HaW'(s1_x_major ? s1_adx : s1_ady);
    s2_q.q0        <= s1_q0;
    s2_q.q1        <= s1_q1;
    s2_q.ref1      <= s1_ref1;
  end

  // Stipple start, carried along strips and outline edges
  logic [CountW-1:0] stipple_next_q;
  logic [CountW-1:0] s2_s0;

  assign s2_s0 = s2_q.cont ? stipple_next_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stipple_next_q <= '0;
    end else if (s2_valid_q && s2_q.first) begin
      stipple_next_q <= s2_s0 + s2_q.count;
    end
  end

  // Squared length, at least 1 for points and dropped lines
  logic [LW-1:0] s2_len2;
  logic [LW-1:0] s2_len2_sum;

  assign s2_len2_sum = LW'(s2_q.dx2) + LW'(s2_q.dy2);
  assign s2_len2     = (s2_q.point || s2_len2_sum == '0) ? LW'(1) : s2_len2_sum;

  // Colors, plane deltas
  logic [3:0][7:0]        s2_c0;
  logic [3:0][7:0]        s2_c1;
  logic [3:0][DcW-1:0]    s2_dc;
  logic                   s2_flat;
  fp_raw_t [Lanes-1:0]    s2_dq;           // rounded in the gradient stage
  logic [Lanes-1:0]       s2_lane_en;

  assign s2_c0   = s2_q.q0[0];
  assign s2_c1   = s2_q.q1[0];
  assign s2_flat = s2_q.point || (s2_c0 == s2_c1);

  always_comb begin
    for (int unsigned c = 0; c < 4; c++) begin
      s2_dc[c] = s2_q.point ? '0 : DcW'(s2_c1[c]) - DcW'(s2_c0[c]);
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      s2_dq[j]      = s2_q.point ? '0 : fp_sub_raw(s2_q.q1[j], s2_q.q0[j]);
      s2_lane_en[j] = s2_q.shade_ext ? (4'(3 * s2_q.group + 2'(j)) < s2_q.nplanes) :
                                       ((j == 0) && (s2_q.group == '0));
    end
  end

  // Bounding box: corners reach past the end points, then pixels against the target
  logic signed [BoxW-1:0] x_reach;
  logic signed [BoxW-1:0] y_reach;
  logic signed [BoxW-1:0] box [4];   // xlo, xhi, ylo, yhi in subpixels
  logic signed [PixW-1:0] pix [4];
  logic signed [PixW-1:0] limit_x;
  logic signed [PixW-1:0] limit_y;
  logic [12:0]            s2_band;         // minor reach of the box
  logic [3:0]             s2_cap;
  logic                   s2_empty;
  logic [3:0][CoordW-2:0] s2_box;

  // The box takes the widened band 8 subpixels further along the minor axis, because at
  // a moved cap the band shifts by up to 8 with the slope.
  assign s2_band = {1'b0, s2_q.half} + (s2_q.smooth ? 13'd24 : 13'd0);
  assign s2_cap  = s2_q.smooth ? 4'd8 : 4'd0;
  assign limit_x = PixW'(pass_i.target_w) - PixW'(1);
  assign limit_y = PixW'(pass_i.target_h) - PixW'(1);

  always_comb begin
    if (s2_q.point) begin
      x_reach = BoxW'(s2_q.half);
      y_reach = BoxW'(s2_q.half);
    end else if (s2_q.x_major) begin
      x_reach = BoxW'(s2_cap);
      y_reach = BoxW'(s2_band);
    end else begin
      x_reach = BoxW'(s2_band);
      y_reach = BoxW'(s2_cap);
    end
    box[0] = BoxW'((s2_q.x0 < s2_q.x1) ? s2_q.x0 : s2_q.x1) - x_reach;
    box[1] = BoxW'((s2_q.x0 < s2_q.x1) ? s2_q.x1 : s2_q.x0) + x_reach;
    box[2] = BoxW'((s2_q.y0 < s2_q.y1) ? s2_q.y0 : s2_q.y1) - y_reach;
    box[3] = BoxW'((s2_q.y0 < s2_q.y1) ? s2_q.y1 : s2_q.y0) + y_reach;
    for (int unsigned k = 0; k < 4; k++) begin
      pix[k] = PixW'(box[k] >>> 4);
    end
    s2_empty  = (pix[1] < 0) || (pix[0] > limit_x) || (pix[3] < 0) || (pix[2] > limit_y);
    s2_box[0] = (CoordW-1)'((pix[0] < 0) ? '0 : pix[0]);
    s2_box[1] = (CoordW-1)'((pix[1] > limit_x) ? limit_x : pix[1]);
    s2_box[2] = (CoordW-1)'((pix[2] < 0) ? '0 : pix[2]);
    s2_box[3] = (CoordW-1)'((pix[3] > limit_y) ? limit_y : pix[3]);
  end

  // Edges: two sides and two caps, or the four sides of a point
  mdr_edge_t [3:0] s2_edges;
  logic            neg;             // the major-axis difference is negative

  assign neg = s2_q.x_major ? s2_q.dx[SubW] : s2_q.dy[SubW];

  always_comb begin
    logic signed [47:0] k_pos;
    logic signed [47:0] ha;
    logic signed [21:0] sg;
    logic signed [47:0] cap;
    k_pos = neg ? -(48'(s2_q.px) - 48'(s2_q.py)) : (48'(s2_q.px) - 48'(s2_q.py));
    ha    = 48'(s2_q.ha);
    sg    = neg ? -22'sd1 : 22'sd1;
    cap   = 48'(s2_cap);
    for (int unsigned k = 0; k < 4; k++) begin
      s2_edges[k].incl_zero = (k == 0) || (k == 2);
    end
    if (s2_q.point) begin
      s2_edges[0].a = 22'sd1;
      s2_edges[0].b = '0;
      s2_edges[0].c = 48'(s2_q.half) - 48'(s2_q.x0);
      s2_edges[1].a = -22'sd1;
      s2_edges[1].b = '0;
      s2_edges[1].c = 48'(s2_q.x0) + 48'(s2_q.half);
      s2_edges[2].a = '0;
      s2_edges[2].b = 22'sd1;
      s2_edges[2].c = 48'(s2_q.half) - 48'(s2_q.y0);
      s2_edges[3].a = '0;
      s2_edges[3].b = -22'sd1;
      s2_edges[3].c = 48'(s2_q.y0) + 48'(s2_q.half);
    end else if (s2_q.x_major) begin
      s2_edges[0].a = neg ? 22'(s2_q.dy) : -22'(s2_q.dy);
      s2_edges[0].b = neg ? -22'(s2_q.dx) : 22'(s2_q.dx);
      s2_edges[0].c = k_pos + ha;
      s2_edges[1].a = -s2_edges[0].a;
      s2_edges[1].b = -s2_edges[0].b;
      s2_edges[1].c = ha - k_pos;
      s2_edges[2].a = sg;
      s2_edges[2].b = '0;
      s2_edges[2].c = cap - 48'(sg) * 48'(s2_q.x0);
      s2_edges[3].a = -sg;
      s2_edges[3].b = '0;
      s2_edges[3].c = cap + 48'(sg) * 48'(s2_q.x1);
    end else begin
      s2_edges[0].a = neg ? -22'(s2_q.dy) : 22'(s2_q.dy);
      s2_edges[0].b = neg ? 22'(s2_q.dx) : -22'(s2_q.dx);
      s2_edges[0].c = ha - k_pos;
      s2_edges[1].a = -s2_edges[0].a;
      s2_edges[1].b = -s2_edges[0].b;
      s2_edges[1].c = k_pos + ha;
      s2_edges[2].a = '0;
      s2_edges[2].b = sg;
      s2_edges[2].c = cap - 48'(sg) * 48'(s2_q.y0);
      s2_edges[3].a = '0;
      s2_edges[3].b = -sg;
      s2_edges[3].c = cap + 48'(sg) * 48'(s2_q.y1);
    end
  end

  // Header, geometry and the values of this slot
  logic [3:0]             len_ext;
  mdr_rec_hdr_t           s2_hdr;
  mdr_line_geom_t         s2_geom;
  logic [Lanes-1:0][31:0] s2_value;

  always_comb begin
    unique case (s2_q.nplanes)
      4'd1:    len_ext = 4'd4;
      4'd2:    len_ext = 4'd5;
      4'd3:    len_ext = 4'd6;
      4'd4:    len_ext = 4'd6;
      4'd5:    len_ext = 4'd7;
      4'd6:    len_ext = 4'd8;
      4'd7:    len_ext = 4'd9;
      4'd8:    len_ext = 4'd9;
      default: len_ext = 4'd10;
    endcase

    s2_hdr            = '0;
    s2_hdr.kind       = s2_q.smooth ? RecSmooth : RecQuad;
    s2_hdr.front      = 1'b1;
    s2_hdr.color_flat = !s2_q.shade_ext && s2_flat;
    s2_hdr.persp_ref  = {1'b0, s2_q.ref1};
    s2_hdr.nplanes    = s2_q.nplanes;
    s2_hdr.len        = s2_q.shade_ext ? len_ext : (s2_flat ? 4'd3 : 4'd5);
    s2_hdr.draw_idx   = s2_q.draw_idx;
    s2_hdr.xmin       = s2_box[0];
    s2_hdr.xmax       = s2_box[1];
    s2_hdr.ymin       = s2_box[2];
    s2_hdr.ymax       = s2_box[3];
    s2_hdr.aux[15:0]  = s2_s0;

    s2_geom            = '0;
    s2_geom.x0         = s2_q.x0;
    s2_geom.y0         = s2_q.y0;
    s2_geom.x1         = s2_q.x1;
    s2_geom.y1         = s2_q.y1;
    s2_geom.half_width = s2_q.half;
    s2_geom.point      = s2_q.point;
    s2_geom.x_major    = s2_q.x_major;
    s2_geom.color      = s2_hdr.color_flat ? s2_c0 : '0;

    // The colors of Gouraud bypass are kept in lane 0
    for (int unsigned j = 0; j < Lanes; j++) begin
      s2_value[j] = !s2_lane_en[j] ? '0 : s2_q.ref1 ? s2_q.q1[j] : s2_q.q0[j];
    end
  end

  assign back_cull = s2_valid_q && s2_q.first && s2_q.emit && s2_empty && !abort_i;

  // GRADIENTS
  logic                     late_valid;
  logic                     late_full;
  logic                     late_last;
  logic [TagW-1:0]          late_tag;
  logic signed [ZGradW-1:0] late_zgx;
  logic signed [ZGradW-1:0] late_zgy;
  logic [Planes-1:0][PairW-1:0] late_grad;
  logic [Planes-1:0]        late_grad_en;
  logic [InvW-1:0]          late_inv;
  logic                     back_idle;

  mdr_line_back #(
    .Tags   (Tags),
    .DqSlots(DqSlots)
  ) u_back (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (s2_valid_q),
    .in_first_i     (s2_q.first),
    .in_last_i      (s2_q.last),
    .in_group_i     (s2_q.group),
    .in_tag_i       (s2_q.tag),
    .in_dq_idx_i    (s2_q.dq_idx),
    .in_len2_i      (s2_len2),
    .in_dx_i        (s2_q.dx),
    .in_dy_i        (s2_q.dy),
    .in_dz_i        (s2_q.point ? '0 : s2_q.dz),
    .in_dc_i        (s2_dc),
    .in_dq_i        (s2_dq),
    .in_shade_ext_i (s2_q.shade_ext),
    .in_smooth_i    (s2_q.smooth),
    .in_nplanes_i   (s2_q.nplanes),
    .out_valid_o    (late_valid),
    .out_full_o     (late_full),
    .out_last_o     (late_last),
    .out_tag_o      (late_tag),
    .out_zgx_o      (late_zgx),
    .out_zgy_o      (late_zgy),
    .out_grad_o     (late_grad),
    .out_grad_en_o  (late_grad_en),
    .out_inv_o      (late_inv),
    .idle_o         (back_idle)
  );

  // RECORD STORE
  logic store_idle;

  mdr_line_store #(
    .Tags(Tags)
  ) u_store (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .admit_i          (admit),
    .credit_o         (credit),
    .early_valid_i    (s2_valid_q && (s2_q.first || (s2_lane_en != '0))),
    .early_first_i    (s2_q.first),
    .early_group_i    (s2_q.group),
    .early_tag_i      (s2_q.tag),
    .early_lane_en_i  (s2_lane_en),
    .early_hdr_i      (s2_hdr),
    .early_geom_i     (s2_geom),
    .early_z0_i       (s2_q.z0),
    .early_value_i    (s2_value),
    .early_edges_i    (s2_edges),
    .early_neg_i      (neg),
    .early_present_i  (s2_q.emit && !s2_empty),
    .early_prim_last_i(s2_q.prim_last),
    .early_shade_ext_i(s2_q.shade_ext),
    .late_valid_i     (late_valid),
    .late_full_i      (late_full),
    .late_last_i      (late_last),
    .late_tag_i       (late_tag),
    .late_zgx_i       (late_zgx),
    .late_zgy_i       (late_zgy),
    .late_grad_i      (late_grad),
    .late_grad_en_i   (late_grad_en),
    .late_inv_i       (late_inv),
    .rec_valid_o      (rec_valid_o),
    .rec_ready_i      (rec_ready_i),
    .rec_o            (rec_o),
    .idle_o           (store_idle)
  );

  assign idle_o = front_idle && !s1_valid_q && !s2_valid_q && back_idle && store_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cull_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cull_pending_q != 3'd7);
  a_area_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    area_cycle |-> !s1_valid_q);
  a_one_reject : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tri_reject && line_reject));
  a_slots_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && !s2_q.first |-> $past(s2_valid_q) && ($past(s2_q.tag) == s2_q.tag));
`endif

endmodule
