// Line setup back end: plane gradients, edges, bounding box and record assembly.
module mdr_line_back
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  // Kept for a uniform parameter list, nothing here depends on it
  /* verilator lint_off UNUSEDPARAM */
  parameter mdr_cfg_t Cfg = MdrDefaultCfg,
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned LW     = 43,
  localparam int unsigned Planes = 3
) (
  input  logic                     clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                     abort_i,
  input  logic [CoordW-1:0]        target_w_i,
  input  logic [CoordW-1:0]        target_h_i,

  // Slot with its reciprocal
  input  logic                     in_valid_i,
  output logic                     in_pop_o,
  input  logic                     in_first_i,
  input  logic                     in_last_i,
  input  logic [1:0]               in_group_i,
  input  logic                     in_prim_last_i,
  input  logic                     in_emit_i,
  input  logic                     in_point_i,
  input  logic                     in_smooth_i,
  input  logic                     in_shade_ext_i,
  input  logic [3:0]               in_attr_count_i,
  input  logic [DrawIdxW-1:0]      in_draw_idx_i,
  input  logic signed [SubW-1:0]   in_x0_i,
  input  logic signed [SubW-1:0]   in_y0_i,
  input  logic signed [SubW-1:0]   in_x1_i,
  input  logic signed [SubW-1:0]   in_y1_i,
  input  logic signed [SubW:0]     in_dx_i,
  input  logic signed [SubW:0]     in_dy_i,
  input  logic                     in_x_major_i,
  input  logic [11:0]              in_half_i,
  input  logic [15:0]              in_s0_i,
  input  logic [ZW-1:0]            in_z0_i,
  input  logic signed [ZW:0]       in_dz_i,
  input  logic                     in_flat_i,
  input  logic [3:0][7:0]          in_c0_i,
  input  logic [3:0][8:0]          in_dc_i,
  input  logic [LW-1:0]            in_len2_i,
  input  logic [Planes-1:0][31:0]  in_q0_i,
  input  logic [Planes-1:0][31:0]  in_dq_i,
  input  logic [31:0]              in_r_i,
  input  logic [5:0]               in_e_i,

  output logic                     stall_o,
  output logic                     cull_o,
  output logic                     rec_valid_o,
  input  logic                     rec_ready_i,
  output mdr_setup_rec_t           rec_o,
  output logic                     idle_o
);

  localparam int unsigned TW       = 53;   // DX * r
  localparam int unsigned TLowW    = 27;
  localparam int unsigned SumW     = 80;
  localparam int unsigned CSumW    = 64;
  localparam int unsigned BoxW     = SubW + 2;
  localparam int unsigned PixW     = BoxW - 4;
  localparam int unsigned KW       = 2 * SubW + 2;
  localparam int unsigned PlaneW   = 96;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [1:0]            group;
    logic                  prim_last;
    logic                  emit;
    logic                  point;
    logic                  smooth;
    logic                  shade_ext;
    logic [3:0]            attr_count;
    logic [DrawIdxW-1:0]   draw_idx;
    logic signed [SubW-1:0] x0;
    logic signed [SubW-1:0] y0;
    logic signed [SubW-1:0] x1;
    logic signed [SubW-1:0] y1;
    logic                  neg;       // major-axis difference is negative
    logic                  x_major;
    logic [11:0]           half;
    logic [15:0]           s0;
    logic [ZW-1:0]         z0;
    logic                  flat;
    logic [3:0][7:0]       c0;
    logic [5:0]            e;
    logic [Planes-1:0][31:0] q0;
    logic [Planes-1:0][31:0] dq;
  } carry_t;

  logic advance;

  assign stall_o  = rec_valid_o && !rec_ready_i;
  assign advance  = !stall_o;
  assign in_pop_o = in_valid_i && advance;

  // STAGE 1: products with the reciprocal, edge products, box corners
  carry_t                  b1_q;
  logic                    b1_valid_q;
  logic signed [TW-1:0]    b1_tx_q;
  logic signed [TW-1:0]    b1_ty_q;
  logic signed [KW-1:0]    b1_px_q;
  logic signed [KW-1:0]    b1_py_q;
  logic [SubW+13:0]        b1_ha_q;
  logic signed [SubW:0]    b1_dx_q;
  logic signed [SubW:0]    b1_dy_q;
  logic signed [ZW:0]      b1_dz_q;
  logic [3:0][8:0]         b1_dc_q;
  logic signed [BoxW-1:0]  b1_box_q [4];   // xlo, xhi, ylo, yhi in subpixels

  carry_t                  in_carry;
  logic [12:0]             in_band;        // half width of the band, widened for smooth lines
  logic [3:0]              in_cap;
  logic [SubW:0]           in_major_abs;
  logic signed [SubW-1:0]  in_xmin;
  logic signed [SubW-1:0]  in_xmax;
  logic signed [SubW-1:0]  in_ymin;
  logic signed [SubW-1:0]  in_ymax;

  always_comb begin
    in_carry.first      = in_first_i;
    in_carry.last       = in_last_i;
    in_carry.group      = in_group_i;
    in_carry.prim_last  = in_prim_last_i;
    in_carry.emit       = in_emit_i;
    in_carry.point      = in_point_i;
    in_carry.smooth     = in_smooth_i;
    in_carry.shade_ext  = in_shade_ext_i;
    in_carry.attr_count = in_attr_count_i;
    in_carry.draw_idx   = in_draw_idx_i;
    in_carry.x0         = in_x0_i;
    in_carry.y0         = in_y0_i;
    in_carry.x1         = in_x1_i;
    in_carry.y1         = in_y1_i;
    in_carry.neg        = in_x_major_i ? in_dx_i[SubW] : in_dy_i[SubW];
    in_carry.x_major    = in_x_major_i;
    in_carry.half       = in_half_i;
    in_carry.s0         = in_s0_i;
    in_carry.z0         = in_z0_i;
    in_carry.flat       = in_flat_i;
    in_carry.c0         = in_c0_i;
    in_carry.e          = in_e_i;
    in_carry.q0         = in_q0_i;
    in_carry.dq         = in_dq_i;
  end

  assign in_band      = {1'b0, in_half_i} + (in_smooth_i ? 13'd16 : 13'd0);
  assign in_cap       = in_smooth_i ? 4'd8 : 4'd0;
  assign in_major_abs = in_x_major_i ? (in_dx_i[SubW] ? -in_dx_i : in_dx_i)
                                     : (in_dy_i[SubW] ? -in_dy_i : in_dy_i);
  assign in_xmin      = (in_x0_i < in_x1_i) ? in_x0_i : in_x1_i;
  assign in_xmax      = (in_x0_i < in_x1_i) ? in_x1_i : in_x0_i;
  assign in_ymin      = (in_y0_i < in_y1_i) ? in_y0_i : in_y1_i;
  assign in_ymax      = (in_y0_i < in_y1_i) ? in_y1_i : in_y0_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
    end else if (advance) begin
      b1_valid_q <= in_valid_i;
    end
  end

  // Reach of the corners beyond the end points
  logic signed [BoxW-1:0] x_reach;
  logic signed [BoxW-1:0] y_reach;

  always_comb begin
    if (in_point_i) begin
      x_reach = BoxW'(in_half_i);
      y_reach = BoxW'(in_half_i);
    end else if (in_x_major_i) begin
      x_reach = BoxW'(in_cap);
      y_reach = BoxW'(in_band);
    end else begin
      x_reach = BoxW'(in_band);
      y_reach = BoxW'(in_cap);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_pop_o) begin
      b1_q    <= in_carry;
      b1_tx_q <= TW'(in_dx_i) * TW'($signed({1'b0, in_r_i}));
      b1_ty_q <= TW'(in_dy_i) * TW'($signed({1'b0, in_r_i}));
      b1_px_q <= KW'(in_dy_i) * KW'(in_x0_i);
      b1_py_q <= KW'(in_dx_i) * KW'(in_y0_i);
      b1_ha_q <= in_band * in_major_abs;
      b1_dx_q <= in_dx_i;
      b1_dy_q <= in_dy_i;
      b1_dz_q <= in_dz_i;
      b1_dc_q <= in_dc_i;
      b1_box_q[0] <= BoxW'(in_xmin) - x_reach;
      b1_box_q[1] <= BoxW'(in_xmax) + x_reach;
      b1_box_q[2] <= BoxW'(in_ymin) - y_reach;
      b1_box_q[3] <= BoxW'(in_ymax) + y_reach;
    end
  end

  // Inverse length of smooth lines, in step with the stages here
  logic [15:0] inv_mant;
  logic [7:0]  inv_shift;

  mdr_line_rsqrt #(
    .InW(LW)
  ) u_rsqrt (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(advance),
    .valid_i (in_valid_i && in_smooth_i && !in_point_i),
    .l_i     (in_len2_i),
    .mant_o  (inv_mant),
    .shift_o (inv_shift)
  );

  // STAGE 2: plane products, edge constant, clipped box
  carry_t                    b2_q;
  logic                      b2_valid_q;
  logic signed [ZW+TLowW+1:0] b2_zx_lo_q;
  logic signed [ZW+TLowW+1:0] b2_zy_lo_q;
  logic signed [ZW+TW-TLowW:0] b2_zx_hi_q;
  logic signed [ZW+TW-TLowW:0] b2_zy_hi_q;
  logic [3:0][CSumW-1:0]     b2_cx_q;
  logic [3:0][CSumW-1:0]     b2_cy_q;
  logic [31:0]               b2_dxl_q;
  logic [31:0]               b2_dyl_q;
  logic signed [KW:0]        b2_k_q;
  logic [SubW+13:0]          b2_ha_q;
  logic signed [SubW:0]      b2_dx_q;
  logic signed [SubW:0]      b2_dy_q;
  logic [3:0][CoordW-2:0]    b2_box_q;
  logic                      b2_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
    end else if (advance) begin
      b2_valid_q <= b1_valid_q;
    end
  end

  // Box in pixels against the target
  logic signed [PixW-1:0] pix [4];
  logic signed [PixW-1:0] limit_x;
  logic signed [PixW-1:0] limit_y;

  always_comb begin
    limit_x = PixW'(target_w_i) - PixW'(1);
    limit_y = PixW'(target_h_i) - PixW'(1);
    for (int unsigned k = 0; k < 4; k++) begin
      pix[k] = PixW'(b1_box_q[k] >>> 4);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && b1_valid_q) begin
      b2_q       <= b1_q;
      b2_zx_lo_q <= b1_dz_q * $signed({1'b0, b1_tx_q[TLowW-1:0]});
      b2_zy_lo_q <= b1_dz_q * $signed({1'b0, b1_ty_q[TLowW-1:0]});
      b2_zx_hi_q <= b1_dz_q * $signed(b1_tx_q[TW-1:TLowW]);
      b2_zy_hi_q <= b1_dz_q * $signed(b1_ty_q[TW-1:TLowW]);
      for (int unsigned c = 0; c < 4; c++) begin
        b2_cx_q[c] <= CSumW'($signed(b1_dc_q[c])) * CSumW'(b1_tx_q);
        b2_cy_q[c] <= CSumW'($signed(b1_dc_q[c])) * CSumW'(b1_ty_q);
      end
      b2_dxl_q <= fp_from_int(64'(b1_tx_q), 31 + int'(b1_q.e));
      b2_dyl_q <= fp_from_int(64'(b1_ty_q), 31 + int'(b1_q.e));
      b2_k_q   <= (KW+1)'(b1_px_q) - (KW+1)'(b1_py_q);
      b2_ha_q  <= b1_ha_q;
      b2_dx_q  <= b1_dx_q;
      b2_dy_q  <= b1_dy_q;
      b2_empty_q  <= (pix[1] < 0) || (pix[0] > limit_x) || (pix[3] < 0) || (pix[2] > limit_y);
      b2_box_q[0] <= (CoordW-1)'((pix[0] < 0) ? '0 : pix[0]);
      b2_box_q[1] <= (CoordW-1)'((pix[1] > limit_x) ? limit_x : pix[1]);
      b2_box_q[2] <= (CoordW-1)'((pix[2] < 0) ? '0 : pix[2]);
      b2_box_q[3] <= (CoordW-1)'((pix[3] > limit_y) ? limit_y : pix[3]);
    end
  end

  // STAGE 3: rounded sums, binary32 gradients, edges
  /* verilator lint_off UNUSEDSIGNAL */
  // The plane deltas and the sign are used up in stage 2
  carry_t                  b3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    b3_valid_q;
  logic signed [SumW-1:0]  b3_zx_q;
  logic signed [SumW-1:0]  b3_zy_q;
  logic [3:0][CSumW-1:0]   b3_cx_q;
  logic [3:0][CSumW-1:0]   b3_cy_q;
  logic [Planes-1:0][31:0] b3_gx_q;
  logic [Planes-1:0][31:0] b3_gy_q;
  mdr_edge_t [3:0]         b3_edges_q;
  logic [3:0][CoordW-2:0]  b3_box_q;
  logic                    b3_empty_q;
  logic signed [SumW-1:0]  b2_round;

  assign b2_round = SumW'(1) <<< (14 + b2_q.e);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b3_valid_q <= 1'b0;
    end else if (advance) begin
      b3_valid_q <= b2_valid_q;
    end
  end

  // Edges: two sides and two caps, or the four sides of a point
  mdr_edge_t [3:0] b2_edges;

  always_comb begin
    logic signed [47:0] k_pos;
    logic signed [47:0] ha;
    logic signed [21:0] sg;
    logic signed [47:0] cap;
    k_pos = b2_q.neg ? -48'(b2_k_q) : 48'(b2_k_q);
    ha    = 48'(b2_ha_q);
    sg    = b2_q.neg ? -22'sd1 : 22'sd1;
    cap   = b2_q.smooth ? 48'sd8 : 48'sd0;
    for (int unsigned k = 0; k < 4; k++) begin
      b2_edges[k].incl_zero = (k == 0) || (k == 2);
    end
    if (b2_q.point) begin
      b2_edges[0].a = 22'sd1;
      b2_edges[0].b = '0;
      b2_edges[0].c = 48'(b2_q.half) - 48'(b2_q.x0);
      b2_edges[1].a = -22'sd1;
      b2_edges[1].b = '0;
      b2_edges[1].c = 48'(b2_q.x0) + 48'(b2_q.half);
      b2_edges[2].a = '0;
      b2_edges[2].b = 22'sd1;
      b2_edges[2].c = 48'(b2_q.half) - 48'(b2_q.y0);
      b2_edges[3].a = '0;
      b2_edges[3].b = -22'sd1;
      b2_edges[3].c = 48'(b2_q.y0) + 48'(b2_q.half);
    end else if (b2_q.x_major) begin
      b2_edges[0].a = b2_q.neg ? 22'(b2_dy_q) : -22'(b2_dy_q);
      b2_edges[0].b = b2_q.neg ? -22'(b2_dx_q) : 22'(b2_dx_q);
      b2_edges[0].c = k_pos + ha;
      b2_edges[1].a = -b2_edges[0].a;
      b2_edges[1].b = -b2_edges[0].b;
      b2_edges[1].c = ha - k_pos;
      b2_edges[2].a = sg;
      b2_edges[2].b = '0;
      b2_edges[2].c = cap - 48'(sg) * 48'(b2_q.x0);
      b2_edges[3].a = -sg;
      b2_edges[3].b = '0;
      b2_edges[3].c = cap + 48'(sg) * 48'(b2_q.x1);
    end else begin
      b2_edges[0].a = b2_q.neg ? -22'(b2_dy_q) : 22'(b2_dy_q);
      b2_edges[0].b = b2_q.neg ? 22'(b2_dx_q) : -22'(b2_dx_q);
      b2_edges[0].c = ha - k_pos;
      b2_edges[1].a = -b2_edges[0].a;
      b2_edges[1].b = -b2_edges[0].b;
      b2_edges[1].c = k_pos + ha;
      b2_edges[2].a = '0;
      b2_edges[2].b = sg;
      b2_edges[2].c = cap - 48'(sg) * 48'(b2_q.y0);
      b2_edges[3].a = '0;
      b2_edges[3].b = -sg;
      b2_edges[3].c = cap + 48'(sg) * 48'(b2_q.y1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && b2_valid_q) begin
      b3_q       <= b2_q;
      b3_zx_q    <= (SumW'(b2_zx_hi_q) <<< TLowW) + SumW'(b2_zx_lo_q) + b2_round;
      b3_zy_q    <= (SumW'(b2_zy_hi_q) <<< TLowW) + SumW'(b2_zy_lo_q) + b2_round;
      for (int unsigned c = 0; c < 4; c++) begin
        b3_cx_q[c] <= b2_cx_q[c] + CSumW'(b2_round);
        b3_cy_q[c] <= b2_cy_q[c] + CSumW'(b2_round);
      end
      for (int unsigned j = 0; j < Planes; j++) begin
        b3_gx_q[j] <= b2_q.point ? '0 : fp_mul(b2_q.dq[j], b2_dxl_q);
        b3_gy_q[j] <= b2_q.point ? '0 : fp_mul(b2_q.dq[j], b2_dyl_q);
      end
      b3_edges_q <= b2_edges;
      b3_box_q   <= b2_box_q;
      b3_empty_q <= b2_empty_q;
    end
  end

  // ASSEMBLY
  localparam logic signed [SumW-1:0]  ZMax = (SumW'(1) << (ZGradW - 1)) - 1;
  localparam logic signed [CSumW-1:0] CMax = (CSumW'(1) << (CGradW - 1)) - 1;

  function automatic logic signed [ZGradW-1:0] clamp_z(input logic signed [SumW-1:0] value);
    if (value > ZMax) begin
      return {1'b0, {(ZGradW - 1){1'b1}}};
    end
    if (value < -ZMax - 1) begin
      return {1'b1, {(ZGradW - 1){1'b0}}};
    end
    return ZGradW'(value);
  endfunction

  function automatic logic signed [CGradW-1:0] clamp_c(input logic signed [CSumW-1:0] value);
    if (value > CMax) begin
      return {1'b0, {(CGradW - 1){1'b1}}};
    end
    if (value < -CMax - 1) begin
      return {1'b1, {(CGradW - 1){1'b0}}};
    end
    return CGradW'(value);
  endfunction

  logic [3:0] len_ext;

  always_comb begin
    unique case (b3_q.attr_count)
      4'd0:    len_ext = 4'd4;
      4'd1:    len_ext = 4'd5;
      4'd2:    len_ext = 4'd6;
      4'd3:    len_ext = 4'd6;
      4'd4:    len_ext = 4'd7;
      4'd5:    len_ext = 4'd8;
      4'd6:    len_ext = 4'd9;
      4'd7:    len_ext = 4'd9;
      default: len_ext = 4'd10;
    endcase
  end

  mdr_setup_rec_t  out_q;
  logic [(MaxRecBeats-3)*DataW-1:0] persp_q;   // perspective planes from beat 3
  logic            persp_en_q;
  logic            out_valid_q;
  logic            write;
  mdr_rec_hdr_t    hdr;
  mdr_line_geom_t  geom;
  mdr_z_plane_t    zplane;
  mdr_color_planes_t cplanes;
  logic [3:0]      nplanes;

  assign write   = advance && b3_valid_q;
  assign nplanes = b3_q.shade_ext ? 4'd1 + b3_q.attr_count : 4'd0;

  always_comb begin
    hdr            = '0;
    hdr.kind       = (b3_q.smooth && !b3_q.point) ? RecSmooth : RecQuad;
    hdr.front      = 1'b1;
    hdr.color_flat = !b3_q.shade_ext && b3_q.flat;
    hdr.nplanes    = nplanes;
    hdr.len        = b3_q.shade_ext ? len_ext : (b3_q.flat ? 4'd3 : 4'd5);
    hdr.draw_idx   = b3_q.draw_idx;
    hdr.xmin       = b3_box_q[0];
    hdr.xmax       = b3_box_q[1];
    hdr.ymin       = b3_box_q[2];
    hdr.ymax       = b3_box_q[3];
    hdr.aux[15:0]  = b3_q.s0;
    if (hdr.kind == RecSmooth) begin
      hdr.aux[31:16] = inv_mant;
      hdr.aux[39:32] = inv_shift;
    end

    geom            = '0;
    geom.x0         = b3_q.x0;
    geom.y0         = b3_q.y0;
    geom.x1         = b3_q.x1;
    geom.y1         = b3_q.y1;
    geom.half_width = b3_q.half;
    geom.point      = b3_q.point;
    geom.x_major    = b3_q.x_major;
    geom.color      = hdr.color_flat ? b3_q.c0 : '0;

    zplane    = '0;
    zplane.z0 = b3_q.z0;
    zplane.gx = clamp_z(b3_zx_q >>> (15 + b3_q.e));
    zplane.gy = clamp_z(b3_zy_q >>> (15 + b3_q.e));

    for (int unsigned c = 0; c < 4; c++) begin
      cplanes[c].c0 = b3_q.c0[c];
      cplanes[c].gx = clamp_c($signed(b3_cx_q[c]) >>> (15 + b3_q.e));
      cplanes[c].gy = clamp_c($signed(b3_cy_q[c]) >>> (15 + b3_q.e));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      cull_o      <= 1'b0;
    end else begin
      if (write && b3_q.last) begin
        out_valid_q <= 1'b1;
      end else if (rec_ready_i) begin
        out_valid_q <= 1'b0;
      end
      cull_o <= write && b3_q.first && b3_q.emit && b3_empty_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      if (b3_q.first) begin
        out_q              <= '0;
        out_q.beat[0]      <= hdr;
        out_q.beat[1]      <= geom;
        out_q.beat[2]      <= zplane;
        if (!b3_q.shade_ext && !b3_q.flat) begin
          out_q.beat[4:3]  <= cplanes;
        end
        out_q.edges        <= b3_edges_q;
        out_q.edge_en      <= b3_q.point ? 4'b0000 : 4'b1111;
        out_q.present      <= b3_q.emit && !b3_empty_q;
        out_q.prim_last    <= b3_q.prim_last;
        persp_en_q         <= b3_q.shade_ext;
      end
      if (b3_q.first) begin
        persp_q <= '0;
      end
      for (int unsigned j = 0; j < Planes; j++) begin
        if (4'(3 * b3_q.group + 2'(j)) < nplanes) begin
          persp_q[PlaneW * (3 * b3_q.group + j) +: PlaneW] <= {b3_gy_q[j], b3_gx_q[j], b3_q.q0[j]};
        end
      end
    end
  end

  always_comb begin
    rec_o = out_q;
    if (persp_en_q) begin
      rec_o.beat[MaxRecBeats-1:3] = persp_q;
    end
    if (abort_i) begin
      rec_o.present = 1'b0;
    end
  end

  assign rec_valid_o = out_valid_q;
  assign idle_o      = !b1_valid_q && !b2_valid_q && !b3_valid_q && !out_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the length is checked
  mdr_rec_hdr_t out_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_hdr = mdr_rec_hdr_t'(out_q.beat[0]);

  a_rec_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(out_q));
  a_rec_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_o.present |-> !rec_o.eop);
  a_len_fits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o |-> out_hdr.len <= 4'(MaxRecBeats));
`endif

endmodule
