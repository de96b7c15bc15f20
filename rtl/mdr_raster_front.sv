// Rasterizer front end: edge functions of a record rebased to the tile and samples.
module mdr_raster_front
  import mdr_pkg::*;
#(
  parameter int unsigned EdgeW = 36,  // tile-local edge value, saturated
  parameter int unsigned CoefW = 22,  // edge coefficients A and B
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned NumRects   = 8,
  localparam int unsigned TilePix    = 32
) (
  input  logic                                              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                              rst_ni,
  // verilator lint_on SYNCASYNCNET
  // verilator lint_off UNUSEDSIGNAL
  // Only the clip rectangles of the pass layout are used here
  input  mdr_pass_t                                         pass_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                              in_valid_i,
  output logic                                              in_ready_o,
  input  mdr_sched_tok_t                                    in_i,
  output logic                                              out_valid_o,
  input  logic                                              out_ready_i,
  output mdr_raster_tok_t                                   out_tok_o,
  output logic                                              out_prim_o,
  output logic [NumEdges-1:0]                               out_edge_en_o,
  output logic [NumEdges-1:0][CoefW-1:0]                    out_a_o,
  output logic [NumEdges-1:0][CoefW-1:0]                    out_b_o,
  output logic [NumEdges-1:0][EdgeW-1:0]                    out_e0_o,
  output logic [NumEdges-1:0][NumSamples-1:0][EdgeW-1:0]    out_es_o,
  output logic [TilePix-1:0]                                out_box_col_o,
  output logic [TilePix-1:0]                                out_box_row_o,
  output logic [NumRects-1:0][TilePix-1:0]                  out_clip_col_o,
  output logic [NumRects-1:0][TilePix-1:0]                  out_clip_row_o,
  output logic [NumRects-1:0]                               out_incl_o,
  output logic [NumRects-1:0]                               out_excl_o,
  output logic [TilePix-1:0]                                out_stip_bits_o,
  output logic [4:0]                                        out_stip_base_o,
  output logic                                              out_stip_reverse_o,
  output logic                                              out_stip_columns_o,
  output logic                                              out_stip_en_o,
  output logic                                              idle_o
);

  localparam int unsigned ProdW  = 2 * CoefW;
  localparam int unsigned HalfW  = 16;   // line width of a smooth line, else half width
  localparam int unsigned OffW   = CoefW + 7;
  localparam int unsigned SumW   = ProdW + 2;
  localparam int unsigned SatW   = EdgeW - 2;   // saturation range of the tile-origin value
  localparam int unsigned LocW   = 14;          // tile-local pixel coordinate, signed
  localparam int unsigned SampW  = 5;           // sample offset 0..16

  typedef logic [NumEdges-1:0][CoefW-1:0] coef_vec_t;
  typedef logic [NumEdges-1:0][NumSamples-1:0][SampW-1:0] samp_vec_t;

  // PIPELINE CONTROL
  // Stage 0 holds the accepted token, stage 4 drives the outputs.
  localparam int unsigned Stages = 5;

  logic [Stages-1:0] valid_q;
  logic [Stages:0]   advance;
  logic              alive_q;

  assign advance[Stages] = out_ready_i;
  for (genvar k = 0; k < Stages; k++) begin : g_advance
    assign advance[k] = !valid_q[k] || advance[k+1];
  end

  assign in_ready_o  = alive_q && advance[0];
  assign out_valid_o = valid_q[Stages-1];
  assign idle_o      = (valid_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      valid_q <= '0;
    end else begin
      alive_q <= 1'b1;
      if (advance[0]) begin
        valid_q[0] <= in_valid_i && alive_q;
      end
      for (int k = 1; k < Stages; k++) begin
        if (advance[k]) begin
          valid_q[k] <= valid_q[k-1];
        end
      end
    end
  end

  // TILE AND DRAW STATE
  mdr_tile_info_t  tile_q;
  mdr_draw_state_t draw_q;
  logic            take;

  assign take = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
      draw_q <= '0;
    end else if (take) begin
      if (in_i.kind == TokTileBegin) begin
        tile_q <= in_i.tile;
      end
      if (in_i.kind == TokDraw) begin
        draw_q <= in_i.draw;
      end
    end
  end

  // STAGE 0: ACCEPTED TOKEN
  mdr_raster_tok_t s0_tok;
  logic            s0_prim;

  always_ff @(posedge clk_i) begin
    if (take) begin
      s0_tok.kind <= in_i.kind;
      s0_tok.tile <= (in_i.kind == TokTileBegin) ? in_i.tile : tile_q;
      s0_tok.draw <= (in_i.kind == TokDraw) ? in_i.draw : draw_q;
      s0_tok.hdr  <= in_i.hdr;
      s0_tok.geom <= in_i.geom;
      s0_tok.quad <= '0;
      s0_prim     <= (in_i.kind == TokPrim);
    end
  end

  // EDGE DERIVATION
  // Every edge is E = A*(X - Xr) + B*(Y - Yr) + K, covered when E - bias >= 0.
  // verilator lint_off UNUSEDSIGNAL
  // Records are decoded whole, the rasterizer needs only the box and geometry
  mdr_rec_hdr_t   hdr;
  mdr_tri_geom_t  tri_geom;
  mdr_line_geom_t line_geom;
  // verilator lint_on UNUSEDSIGNAL
  logic           is_tri;
  logic           conservative;
  logic           smooth;
  logic           pixel_mode;   // one corner test per pixel and edge
  logic           line_neg;
  logic [CoefW-1:0] line_dx;
  logic [CoefW-1:0] line_dy;
  logic [CoefW-1:0] major_mag;
  logic [CoefW-1:0] minor_signed;
  logic [CoefW-1:0] major_sign;
  logic [CoefW-1:0] origin_x;
  logic [CoefW-1:0] origin_y;

  coef_vec_t                          d_a;
  coef_vec_t                          d_b;
  logic [NumEdges-1:0][CoefW-1:0]     d_ref_x;
  logic [NumEdges-1:0][CoefW-1:0]     d_ref_y;
  logic [NumEdges-1:0][HalfW-1:0]     d_k_half;
  logic [NumEdges-1:0][CoefW-1:0]     d_k_mag;
  logic [NumEdges-1:0]                d_bias;
  logic [NumEdges-1:0]                d_en;
  samp_vec_t                          d_sx;
  samp_vec_t                          d_sy;

  assign hdr          = mdr_rec_hdr_t'(s0_tok.hdr);
  assign tri_geom          = mdr_tri_geom_t'(s0_tok.geom);
  assign line_geom         = mdr_line_geom_t'(s0_tok.geom);
  assign is_tri       = (hdr.kind == RecTri);
  assign conservative = is_tri && (s0_tok.draw.fill == FillConservative);
  assign smooth       = (hdr.kind == RecSmooth) && !line_geom.point;
  assign pixel_mode   = conservative || smooth;
  assign origin_x     = CoefW'({s0_tok.tile.tx, 9'd0});
  assign origin_y     = CoefW'({s0_tok.tile.ty, 9'd0});
  assign line_dx      = CoefW'(line_geom.x1) - CoefW'(line_geom.x0);
  assign line_dy      = CoefW'(line_geom.y1) - CoefW'(line_geom.y0);

  function automatic logic [CoefW-1:0] negate(input logic [CoefW-1:0] value, input logic neg);
    return neg ? (~value + 1'b1) : value;
  endfunction

  always_comb begin
    // Major-axis sign and magnitude of a line_geom
    line_neg     = line_geom.x_major ? line_dx[CoefW-1] : line_dy[CoefW-1];
    major_mag    = negate(line_geom.x_major ? line_dx : line_dy, line_neg);
    minor_signed = negate(line_geom.x_major ? line_dy : line_dx, line_neg);
    major_sign   = line_neg ? '1 : CoefW'(1);

    d_a      = '0;
    d_b      = '0;
    d_ref_x  = '0;
    d_ref_y  = '0;
    d_k_half = '0;
    d_k_mag  = '0;
    d_bias   = '0;
    d_en     = '0;

    if (is_tri) begin
      // Triangle edges (v0, v1), (v1, v2), (v2, v0)
      d_a[0]     = CoefW'(tri_geom.y0) - CoefW'(tri_geom.y1);
      d_b[0]     = CoefW'(tri_geom.x1) - CoefW'(tri_geom.x0);
      d_ref_x[0] = CoefW'(tri_geom.x0);
      d_ref_y[0] = CoefW'(tri_geom.y0);
      d_a[1]     = CoefW'(tri_geom.y1) - CoefW'(tri_geom.y2);
      d_b[1]     = CoefW'(tri_geom.x2) - CoefW'(tri_geom.x1);
      d_ref_x[1] = CoefW'(tri_geom.x1);
      d_ref_y[1] = CoefW'(tri_geom.y1);
      d_a[2]     = CoefW'(tri_geom.y2) - CoefW'(tri_geom.y0);
      d_b[2]     = CoefW'(tri_geom.x0) - CoefW'(tri_geom.x2);
      d_ref_x[2] = CoefW'(tri_geom.x2);
      d_ref_y[2] = CoefW'(tri_geom.y2);
      d_en       = 4'b0111;
      for (int e = 0; e < 3; e++) begin
        // Top-left rule, dropped in conservative mode
        d_bias[e] = !conservative &&
                    !(!d_a[e][CoefW-1] && (d_a[e] != '0) ||
                      (d_a[e] == '0) && !d_b[e][CoefW-1] && (d_b[e] != '0));
      end
    end else if (line_geom.point) begin
      // Point square: left, right, top, bottom
      d_a[0] = CoefW'(1);
      d_a[1] = '1;
      d_b[2] = CoefW'(1);
      d_b[3] = '1;
      for (int e = 0; e < 4; e++) begin
        d_ref_x[e]  = CoefW'(line_geom.x0);
        d_ref_y[e]  = CoefW'(line_geom.y0);
        d_k_half[e] = HalfW'(line_geom.half_width);
        d_k_mag[e]  = CoefW'(1);
      end
      d_bias = 4'b1010;
      d_en   = 4'b1111;
    end else begin
      // Line sides and caps, written for the x-major case and swapped for y-major
      for (int e = 0; e < 4; e++) begin
        d_ref_x[e] = CoefW'(line_geom.x0);
        d_ref_y[e] = CoefW'(line_geom.y0);
      end
      d_ref_x[3] = CoefW'(line_geom.x1);
      d_ref_y[3] = CoefW'(line_geom.y1);
      d_k_half[0] = HalfW'(line_geom.half_width);
      d_k_half[1] = HalfW'(line_geom.half_width);
      d_k_mag[0]  = major_mag;
      d_k_mag[1]  = major_mag;
      if (line_geom.x_major) begin
        d_a[0] = ~minor_signed + 1'b1;
        d_b[0] = major_mag;
        d_a[1] = minor_signed;
        d_b[1] = ~major_mag + 1'b1;
        d_a[2] = major_sign;
        d_a[3] = ~major_sign + 1'b1;
      end else begin
        d_a[0] = major_mag;
        d_b[0] = ~minor_signed + 1'b1;
        d_a[1] = ~major_mag + 1'b1;
        d_b[1] = minor_signed;
        d_b[2] = major_sign;
        d_b[3] = ~major_sign + 1'b1;
      end
      d_bias = 4'b1010;
      d_en   = 4'b1111;
      // A smooth line takes the pixels whose open square meets the open band of width
      // line_width, so its edges are doubled to keep the half width integral.
      if (smooth) begin
        for (int e = 0; e < 4; e++) begin
          d_a[e] = d_a[e] << 1;
          d_b[e] = d_b[e] << 1;
        end
        d_k_half[0] = s0_tok.draw.line_width;
        d_k_half[1] = s0_tok.draw.line_width;
        d_bias      = 4'b1111;
      end
    end
  end

  // Sample offsets: four positions, sample 0 alone in 1x, pixel corner in conservative mode
  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      for (int s = 0; s < NumSamples; s++) begin
        if (pixel_mode) begin
          d_sx[e][s] = (!d_a[e][CoefW-1] && (d_a[e] != '0)) ? SampW'(16) : '0;
          d_sy[e][s] = (!d_b[e][CoefW-1] && (d_b[e] != '0)) ? SampW'(16) : '0;
        end else if (s0_tok.draw.msaa4) begin
          d_sx[e][s] = SampW'(s0_tok.draw.sample_pos[s][3:0]);
          d_sy[e][s] = SampW'(s0_tok.draw.sample_pos[s][7:4]);
        end else begin
          d_sx[e][s] = SampW'(s0_tok.draw.sample_pos[0][3:0]);
          d_sy[e][s] = SampW'(s0_tok.draw.sample_pos[0][7:4]);
        end
      end
    end
  end

  // Tile-local box and clip ranges, in pixels
  logic [LocW-1:0] tile_px;
  logic [LocW-1:0] tile_py;

  // Pixel rows (x-major) or columns of a smooth line that meet the band's minor extent
  localparam int unsigned ExtW = SubW + 4;

  logic signed [ExtW-1:0] minor_lo;
  logic signed [ExtW-1:0] minor_hi;
  logic signed [ExtW-1:0] ext_lo;
  logic signed [ExtW-1:0] ext_hi;
  logic [LocW-1:0]        box_x0;
  logic [LocW-1:0]        box_x1;
  logic [LocW-1:0]        box_y0;
  logic [LocW-1:0]        box_y1;

  function automatic logic [LocW-1:0] to_pixel(input logic signed [ExtW-1:0] value);
    if (value < -ExtW'(1)) begin
      return '1;
    end
    if (value > ExtW'(1 << CoordW)) begin
      return LocW'(1 << CoordW);
    end
    return LocW'(value);
  endfunction

  always_comb begin
    logic signed [ExtW-1:0] v0;
    logic signed [ExtW-1:0] v1;
    v0 = line_geom.x_major ? ExtW'(line_geom.y0) : ExtW'(line_geom.x0);
    v1 = line_geom.x_major ? ExtW'(line_geom.y1) : ExtW'(line_geom.x1);
    minor_lo = (v0 < v1) ? v0 : v1;
    minor_hi = (v0 < v1) ? v1 : v0;
    ext_lo = (((minor_lo <<< 1) - ExtW'(s0_tok.draw.line_width) - ExtW'(32)) >>> 5) + 1'b1;
    ext_hi = ((minor_hi <<< 1) + ExtW'(s0_tok.draw.line_width) + ExtW'(31)) >>> 5;
    box_x0 = LocW'(hdr.xmin);
    box_x1 = LocW'(hdr.xmax) + 1'b1;
    box_y0 = LocW'(hdr.ymin);
    box_y1 = LocW'(hdr.ymax) + 1'b1;
    if (smooth && line_geom.x_major) begin
      if ($signed(to_pixel(ext_lo)) > $signed(box_y0)) begin
        box_y0 = to_pixel(ext_lo);
      end
      if ($signed(to_pixel(ext_hi)) < $signed(box_y1)) begin
        box_y1 = to_pixel(ext_hi);
      end
    end else if (smooth) begin
      if ($signed(to_pixel(ext_lo)) > $signed(box_x0)) begin
        box_x0 = to_pixel(ext_lo);
      end
      if ($signed(to_pixel(ext_hi)) < $signed(box_x1)) begin
        box_x1 = to_pixel(ext_hi);
      end
    end
  end

  assign tile_px = LocW'({s0_tok.tile.tx, 5'd0});
  assign tile_py = LocW'({s0_tok.tile.ty, 5'd0});

  // STIPPLE
  logic [3:0] stage_load;

  for (genvar k = 1; k < Stages; k++) begin : g_stage_load
    assign stage_load[k-1] = advance[k] && valid_q[k-1];
  end

  mdr_raster_stipple u_stipple (
    .clk_i    (clk_i),
    .step_i   (stage_load),
    .enable_i (s0_prim && !is_tri && !line_geom.point && s0_tok.draw.stipple_en),
    .pattern_i(s0_tok.draw.stipple_pattern),
    .factor_i (s0_tok.draw.stipple_factor),
    .start_i  (hdr.aux[15:0]),
    .x_major_i(line_geom.x_major),
    .x0_i     (line_geom.x0),
    .y0_i     (line_geom.y0),
    .x1_i     (line_geom.x1),
    .y1_i     (line_geom.y1),
    .tx_i     (s0_tok.tile.tx),
    .ty_i     (s0_tok.tile.ty),
    .bits_o   (out_stip_bits_o),
    .base_o   (out_stip_base_o),
    .reverse_o(out_stip_reverse_o),
    .columns_o(out_stip_columns_o),
    .enable_o (out_stip_en_o)
  );

  // STAGE 1: COEFFICIENTS
  coef_vec_t                       s1_a;
  coef_vec_t                       s1_b;
  coef_vec_t                       s1_dx;
  coef_vec_t                       s1_dy;
  logic [NumEdges-1:0][HalfW-1:0]  s1_k_half;
  coef_vec_t                       s1_k_mag;
  logic [NumEdges-1:0]             s1_bias;
  logic [NumEdges-1:0]             s1_en;
  samp_vec_t                       s1_sx;
  samp_vec_t                       s1_sy;
  logic [LocW-1:0]                 s1_box_x0;
  logic [LocW-1:0]                 s1_box_x1;
  logic [LocW-1:0]                 s1_box_y0;
  logic [LocW-1:0]                 s1_box_y1;
  logic [NumRects-1:0][LocW-1:0]   s1_clip_x0;
  logic [NumRects-1:0][LocW-1:0]   s1_clip_x1;
  logic [NumRects-1:0][LocW-1:0]   s1_clip_y0;
  logic [NumRects-1:0][LocW-1:0]   s1_clip_y1;
  logic [NumRects-1:0]             s1_incl;
  logic [NumRects-1:0]             s1_excl;
  mdr_raster_tok_t                 s1_tok;
  logic                            s1_prim;

  always_ff @(posedge clk_i) begin
    if (advance[1] && valid_q[0]) begin
      s1_tok  <= s0_tok;
      s1_prim <= s0_prim;
      s1_a    <= d_a;
      s1_b    <= d_b;
      for (int e = 0; e < NumEdges; e++) begin
        s1_dx[e] <= origin_x - d_ref_x[e];
        s1_dy[e] <= origin_y - d_ref_y[e];
      end
      s1_k_half <= d_k_half;
      s1_k_mag  <= d_k_mag;
      s1_bias   <= d_bias;
      s1_en     <= s0_prim ? d_en : '0;
      s1_sx     <= d_sx;
      s1_sy     <= d_sy;
      s1_box_x0 <= box_x0 - tile_px;
      s1_box_x1 <= box_x1 - tile_px;
      s1_box_y0 <= box_y0 - tile_py;
      s1_box_y1 <= box_y1 - tile_py;
      for (int r = 0; r < NumRects; r++) begin
        s1_clip_x0[r] <= LocW'(pass_i.clip[r].x0) - tile_px;
        s1_clip_x1[r] <= LocW'(pass_i.clip[r].x1) - tile_px;
        s1_clip_y0[r] <= LocW'(pass_i.clip[r].y0) - tile_py;
        s1_clip_y1[r] <= LocW'(pass_i.clip[r].y1) - tile_py;
      end
      s1_incl <= s0_tok.draw.clip_en & ~s0_tok.draw.clip_excl;
      s1_excl <= s0_tok.draw.clip_en & s0_tok.draw.clip_excl;
    end
  end

  // Pixels lo <= p < hi of the tile as a bit mask
  function automatic logic [TilePix-1:0] range_mask(input logic [LocW-1:0] lo,
                                                    input logic [LocW-1:0] hi);
    logic [TilePix-1:0] mask;
    for (int p = 0; p < TilePix; p++) begin
      mask[p] = ($signed(lo) <= $signed(LocW'(p))) && ($signed(LocW'(p)) < $signed(hi));
    end
    return mask;
  endfunction

  // STAGE 2: PRODUCTS
  logic [NumEdges-1:0][ProdW-1:0]                    s2_pa;
  logic [NumEdges-1:0][ProdW-1:0]                    s2_pb;
  logic [NumEdges-1:0][ProdW-1:0]                    s2_pk;
  logic [NumEdges-1:0][NumSamples-1:0][OffW-1:0]     s2_off;
  coef_vec_t                                         s2_a;
  coef_vec_t                                         s2_b;
  logic [NumEdges-1:0]                               s2_bias;
  logic [NumEdges-1:0]                               s2_en;
  logic [TilePix-1:0]                                s2_box_col;
  logic [TilePix-1:0]                                s2_box_row;
  logic [NumRects-1:0][TilePix-1:0]                  s2_clip_col;
  logic [NumRects-1:0][TilePix-1:0]                  s2_clip_row;
  logic [NumRects-1:0]                               s2_incl;
  logic [NumRects-1:0]                               s2_excl;
  mdr_raster_tok_t                                   s2_tok;
  logic                                              s2_prim;

  always_ff @(posedge clk_i) begin
    if (advance[2] && valid_q[1]) begin
      s2_tok  <= s1_tok;
      s2_prim <= s1_prim;
      s2_a    <= s1_a;
      s2_b    <= s1_b;
      s2_bias <= s1_bias;
      s2_en   <= s1_en;
      for (int e = 0; e < NumEdges; e++) begin
        s2_pa[e] <= ProdW'($signed(s1_a[e]) * $signed(s1_dx[e]));
        s2_pb[e] <= ProdW'($signed(s1_b[e]) * $signed(s1_dy[e]));
        s2_pk[e] <= ProdW'($signed({1'b0, s1_k_half[e]}) * $signed(s1_k_mag[e]));
        for (int s = 0; s < NumSamples; s++) begin
          s2_off[e][s] <= OffW'($signed(s1_a[e]) * $signed({1'b0, s1_sx[e][s]})) +
                          OffW'($signed(s1_b[e]) * $signed({1'b0, s1_sy[e][s]}));
        end
      end
      s2_box_col <= range_mask(s1_box_x0, s1_box_x1);
      s2_box_row <= range_mask(s1_box_y0, s1_box_y1);
      for (int r = 0; r < NumRects; r++) begin
        s2_clip_col[r] <= range_mask(s1_clip_x0[r], s1_clip_x1[r]);
        s2_clip_row[r] <= range_mask(s1_clip_y0[r], s1_clip_y1[r]);
      end
      s2_incl <= s1_incl;
      s2_excl <= s1_excl;
    end
  end

  // STAGE 3: TILE-ORIGIN VALUE, SATURATED
  // The value moves by less than 2^30 across a tile, so clamping it to SatW bits
  // keeps every sign inside the tile and lets the later adders stay narrow.
  logic [NumEdges-1:0][SumW-1:0] e_full;

  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      e_full[e] = SumW'($signed(s2_pa[e])) + SumW'($signed(s2_pb[e])) +
                  SumW'($signed(s2_pk[e])) - SumW'(s2_bias[e]);
    end
  end

  function automatic logic [EdgeW-1:0] saturate(input logic [SumW-1:0] value);
    logic signed [SumW-1:0] hi;
    logic signed [SumW-1:0] lo;
    hi = SumW'((64'sd1 <<< SatW) - 1);
    lo = -SumW'(64'sd1 <<< SatW);
    if ($signed(value) > hi) begin
      return EdgeW'(hi);
    end
    if ($signed(value) < lo) begin
      return EdgeW'(lo);
    end
    return EdgeW'(value);
  endfunction

  logic [NumEdges-1:0][EdgeW-1:0]                    s3_e0;
  logic [NumEdges-1:0][NumSamples-1:0][OffW-1:0]     s3_off;
  coef_vec_t                                         s3_a;
  coef_vec_t                                         s3_b;
  logic [NumEdges-1:0]                               s3_en;
  logic [TilePix-1:0]                                s3_box_col;
  logic [TilePix-1:0]                                s3_box_row;
  logic [NumRects-1:0][TilePix-1:0]                  s3_clip_col;
  logic [NumRects-1:0][TilePix-1:0]                  s3_clip_row;
  logic [NumRects-1:0]                               s3_incl;
  logic [NumRects-1:0]                               s3_excl;
  mdr_raster_tok_t                                   s3_tok;
  logic                                              s3_prim;

  always_ff @(posedge clk_i) begin
    if (advance[3] && valid_q[2]) begin
      s3_tok      <= s2_tok;
      s3_prim     <= s2_prim;
      s3_a        <= s2_a;
      s3_b        <= s2_b;
      s3_en       <= s2_en;
      s3_off      <= s2_off;
      s3_box_col  <= s2_box_col;
      s3_box_row  <= s2_box_row;
      s3_clip_col <= s2_clip_col;
      s3_clip_row <= s2_clip_row;
      s3_incl     <= s2_incl;
      s3_excl     <= s2_excl;
      for (int e = 0; e < NumEdges; e++) begin
        s3_e0[e] <= saturate(e_full[e]);
      end
    end
  end

  // STAGE 4: PER-SAMPLE VALUES
  always_ff @(posedge clk_i) begin
    if (advance[4] && valid_q[3]) begin
      out_tok_o      <= s3_tok;
      out_prim_o     <= s3_prim;
      out_edge_en_o  <= s3_en;
      out_a_o        <= s3_a;
      out_b_o        <= s3_b;
      out_e0_o       <= s3_e0;
      out_box_col_o  <= s3_box_col;
      out_box_row_o  <= s3_box_row;
      out_clip_col_o <= s3_clip_col;
      out_clip_row_o <= s3_clip_row;
      out_incl_o     <= s3_incl;
      out_excl_o     <= s3_excl;
      for (int e = 0; e < NumEdges; e++) begin
        for (int s = 0; s < NumSamples; s++) begin
          out_es_o[e][s] <= s3_e0[e] + EdgeW'($signed(s3_off[e][s]));
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_ready_o && !out_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_tok_o) && $stable(out_es_o));
  a_prim_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_prim_o |-> out_tok_o.kind == TokPrim);
`endif

endmodule
