// Anti-aliased line coverage: area of each pixel of a quad inside the line's band.
module mdr_raster_smooth
  import mdr_pkg::*;
#(
  parameter int unsigned TokDepth = 8,   // token payload table entries
  parameter int unsigned Depth    = 8,   // output queue entries
  localparam int unsigned TokPtrW = $clog2(TokDepth)
) (
  input  logic                      clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                      abort_i,
  input  logic                      in_valid_i,
  input  logic [2:0]                in_kind_i,
  input  logic [QuadCoordW-1:0]     in_qx_i,
  input  logic [QuadCoordW-1:0]     in_qy_i,
  input  logic [SamplesPerQuad-1:0] in_cov_i,
  output logic [TokPtrW-1:0]        tok_addr_o,   // payload of the token in the first stage
  input  logic [RastPayloadW-1:0]   tok_data_i,
  output logic                      credit_o,
  input  logic                      bypass_i,     // an empty tile's begin and end skip the stages
  output logic                      bypass_room_o,
  output logic                      tok_push_o,   // a token written to the output queue by the last stage
  output logic                      out_valid_o,
  output logic                      out_more_o,   // an item behind the head
  input  logic                      out_pop_i,
  output logic [2:0]                out_kind_o,
  output mdr_quad_t                 out_quad_o,
  output logic                      idle_o
);

  localparam int unsigned CoefW   = 22;
  localparam int unsigned WideW   = 48;
  localparam int unsigned EdgeW   = 30;   // band edge, saturated beyond the reach of every strip
  localparam int unsigned ClampW  = 26;   // 32*|D| fits here
  localparam int unsigned AreaW   = 31;
  localparam int unsigned RelW    = 8;
  localparam int unsigned OffW    = CoefW + 7;
  localparam int unsigned ProdW   = CoefW + 16;
  localparam int unsigned Strips  = 4;
  localparam int unsigned Pixels  = 4;
  localparam int unsigned SecW    = 11;   // secant in 1.10 fixed point
  localparam int unsigned KW      = 11;
  localparam int unsigned FactorW = 16 + SecW;
  localparam int unsigned ShiftW  = 8;
  localparam int unsigned CosMin  = 180;  // 256 * cos(45 degrees), rounded down
  localparam int unsigned SecSize = 256 - CosMin + 1;
  localparam int unsigned SecIdxW = $clog2(SecSize);
  localparam int unsigned PtrW    = $clog2(Depth);
  localparam int unsigned CountW  = $clog2(Depth + 1);
  localparam int unsigned DeadW   = 4;    // tokens of bypassed tiles still ahead of stage 1
  localparam logic [7:0]  FullCoverage = 8'd255;

  // The band is |t| <= w/2 with t the minor-axis distance from the line centre times
  // |D|, the major-axis length. Areas stay scaled by 2*|D| until the last stage, which
  // divides by |D| as the header's inverse length times the secant of the line's angle.
  typedef logic [Pixels-1:0][Strips-1:0][2:0] width_t;

  typedef struct packed {
    logic [2:0]                kind;
    logic [QuadCoordW-1:0]     qx;
    logic [QuadCoordW-1:0]     qy;
    logic [SamplesPerQuad-1:0] cov;
  } quad_t;

  typedef struct packed {
    logic [2:0] kind;
    mdr_quad_t  quad;
  } entry_t;

  // SECANT TABLE
  // 1024 / c for c = (i + CosMin + 1/2) / 256, the cosine of a line within 45 degrees of its
  // major axis. Entries from the last cosine on hold 1024, so every index reads a value.
  localparam int unsigned SecEntries = 1 << SecIdxW;

  typedef logic [SecW-1:0] sec_table_t [SecEntries];

  function automatic sec_table_t make_sec();
    sec_table_t table_out;
    for (int i = 0; i < SecEntries; i++) begin
      int unsigned twice;
      twice = 2 * (CosMin + i) + 1;
      table_out[i] = (i >= SecSize - 1) ? SecW'(1024) : SecW'(((1 << 19) + twice / 2) / twice);
    end
    return table_out;
  endfunction

  localparam sec_table_t SecTable = make_sec();

  // STAGE VALIDS
  logic [5:2] valid_q;
  logic       dead_drop;
  quad_t      s1;
  quad_t      s2;
  quad_t      s3;
  quad_t      s4;
  quad_t      s5;

  assign s1.kind = in_kind_i;
  assign s1.qx   = in_qx_i;
  assign s1.qy   = in_qy_i;
  assign s1.cov  = in_cov_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:2], in_valid_i && !dead_drop};
    end
  end

  // BYPASSED TILES
  // A bypassed tile's begin and end tokens have already been written to the output
  // queue. Their copies in the stages ahead are the oldest tokens there, so the next
  // dead_q tokens to reach stage 1 are dropped.
  logic [DeadW-1:0] dead_q;

  assign dead_drop = in_valid_i && (in_kind_i != TokQuad) && (dead_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= dead_q + (bypass_i ? DeadW'(2) : '0) - DeadW'(dead_drop);
    end
  end

  // TOKEN STATE
  // Every token in the first stage takes the next payload of the table in order.
  logic [TokPtrW-1:0]    tok_ptr_q;
  logic                  s1_token;
  logic [TileCoordW-1:0] tile_tx_q;
  logic [TileCoordW-1:0] tile_ty_q;
  logic [15:0]           line_width_q;
  // verilator lint_off UNUSEDSIGNAL
  // A token payload is decoded whole, this stage keeps the tile position and the line width
  mdr_tile_info_t        tok_tile;
  mdr_draw_state_t       tok_draw;
  // verilator lint_on UNUSEDSIGNAL
  mdr_prim_data_t        tok_prim;

  assign s1_token   = in_valid_i && (in_kind_i != TokQuad);
  assign tok_addr_o = tok_ptr_q;
  assign tok_tile   = mdr_tile_info_t'(tok_data_i[$bits(mdr_tile_info_t)-1:0]);
  assign tok_draw   = mdr_draw_state_t'(tok_data_i[$bits(mdr_draw_state_t)-1:0]);
  assign tok_prim   = mdr_prim_data_t'(tok_data_i[$bits(mdr_prim_data_t)-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_ptr_q    <= '0;
      tile_tx_q    <= '0;
      tile_ty_q    <= '0;
      line_width_q <= '0;
    end else if (s1_token) begin
      tok_ptr_q <= (tok_ptr_q == TokPtrW'(TokDepth - 1)) ? '0 : tok_ptr_q + 1'b1;
      if ((in_kind_i == TokTileBegin) && !dead_drop) begin
        tile_tx_q <= tok_tile.tx;
        tile_ty_q <= tok_tile.ty;
      end
      if (in_kind_i == TokDraw) begin
        line_width_q <= tok_draw.line_width;
      end
    end
  end

  // PRIMITIVE PARAMETERS OF STAGE 1
  // Each stage keeps the parameters its quads use, taken from the stage before when
  // the primitive token passes, so a primitive's quads never see the next one's.
  // verilator lint_off UNUSEDSIGNAL
  // Only the kind and the inverse length of the header and the line fields of the geometry are used
  mdr_rec_hdr_t   hdr;
  mdr_line_geom_t line_geom;
  // verilator lint_on UNUSEDSIGNAL
  logic           p1_smooth;
  logic           p1_x_major;
  logic [CoefW-1:0] p1_x0;
  logic [CoefW-1:0] p1_y0;
  logic [CoefW-1:0] p1_coef_a;   // cs = coef_a*(X - X0) + coef_b*(Y - Y0)
  logic [CoefW-1:0] p1_coef_b;
  logic [CoefW-1:0] p1_major_lo; // caps on the major axis
  logic [CoefW-1:0] p1_major_hi;
  logic [CoefW-1:0] p1_magnitude;
  logic [15:0]      p1_mant;     // inverse length m * 2^-s
  logic [ShiftW-1:0] p1_shift;
  logic [15:0]      p1_width;

  assign hdr       = mdr_rec_hdr_t'(tok_prim.hdr);
  assign line_geom = mdr_line_geom_t'(tok_prim.geom);

  logic [CoefW-1:0] delta_x;
  logic [CoefW-1:0] delta_y;
  logic [CoefW-1:0] major;
  logic [CoefW-1:0] minor;
  logic             negative;
  logic [CoefW-1:0] magnitude;
  logic [CoefW-1:0] minor_signed;
  logic [CoefW-1:0] u0;
  logic [CoefW-1:0] u1;

  assign delta_x      = CoefW'(line_geom.x1) - CoefW'(line_geom.x0);
  assign delta_y      = CoefW'(line_geom.y1) - CoefW'(line_geom.y0);
  assign major        = line_geom.x_major ? delta_x : delta_y;
  assign minor        = line_geom.x_major ? delta_y : delta_x;
  assign negative     = major[CoefW-1];
  assign magnitude    = negative ? (~major + 1'b1) : major;
  assign minor_signed = negative ? (~minor + 1'b1) : minor;
  assign u0           = line_geom.x_major ? CoefW'(line_geom.x0) : CoefW'(line_geom.y0);
  assign u1           = line_geom.x_major ? CoefW'(line_geom.x1) : CoefW'(line_geom.y1);

  always_ff @(posedge clk_i) begin
    if (s1_token && (in_kind_i == TokPrim)) begin
      p1_smooth    <= (hdr.kind == RecSmooth) && !line_geom.point;
      p1_x_major   <= line_geom.x_major;
      p1_x0        <= CoefW'(line_geom.x0);
      p1_y0        <= CoefW'(line_geom.y0);
      p1_coef_a    <= line_geom.x_major ? minor_signed : (~magnitude + 1'b1);
      p1_coef_b    <= line_geom.x_major ? (~magnitude + 1'b1) : minor_signed;
      p1_major_lo  <= ($signed(u0) < $signed(u1)) ? u0 : u1;
      p1_major_hi  <= ($signed(u0) < $signed(u1)) ? u1 : u0;
      p1_magnitude <= magnitude;
      p1_mant      <= hdr.aux[31:16];
      p1_shift     <= hdr.aux[39:32];
      p1_width     <= line_width_q;
    end
  end

  // STAGE 2: QUAD OFFSETS
  logic [CoefW-1:0] quad_x;
  logic [CoefW-1:0] quad_y;
  logic [CoefW-1:0] rel_lo;
  logic [CoefW-1:0] rel_hi;

  assign quad_x = CoefW'({tile_tx_q, 9'd0}) + CoefW'({s1.qx, 5'd0});
  assign quad_y = CoefW'({tile_ty_q, 9'd0}) + CoefW'({s1.qy, 5'd0});
  assign rel_lo = p1_major_lo - (p1_x_major ? quad_x : quad_y);
  assign rel_hi = p1_major_hi - (p1_x_major ? quad_x : quad_y);

  function automatic logic [RelW-1:0] limit(input logic [CoefW-1:0] value);
    if ($signed(value) < -CoefW'(1)) begin
      return '1;
    end
    if ($signed(value) > CoefW'(33)) begin
      return RelW'(33);
    end
    return RelW'(value);
  endfunction

  logic [CoefW-1:0] s2_dx;
  logic [CoefW-1:0] s2_dy;
  logic [RelW-1:0]  s2_lo;
  logic [RelW-1:0]  s2_hi;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s2    <= s1;
      s2_dx <= quad_x - p1_x0;
      s2_dy <= quad_y - p1_y0;
      s2_lo <= limit(rel_lo);
      s2_hi <= limit(rel_hi);
    end
  end

  // Parameters of stage 2: band and pixel scaled by |D|, and |D| times the inverse length
  logic              p2_smooth;
  logic              p2_x_major;
  logic [CoefW-1:0]  p2_coef_a;
  logic [CoefW-1:0]  p2_coef_b;
  logic [WideW-1:0]  p2_band;    // line_width * |D|
  logic [ClampW-1:0] p2_pixel;   // 32 * |D|
  logic [ProdW-1:0]  p2_cosine;  // |D| * m, the cosine scaled by 2^s
  logic [15:0]       p2_mant;
  logic [ShiftW-1:0] p2_shift;

  always_ff @(posedge clk_i) begin
    if (valid_q[2] && (s2.kind == TokPrim)) begin
      p2_smooth  <= p1_smooth;
      p2_x_major <= p1_x_major;
      p2_coef_a  <= p1_coef_a;
      p2_coef_b  <= p1_coef_b;
      p2_band    <= WideW'(p1_width) * WideW'(p1_magnitude);
      p2_pixel   <= ClampW'(p1_magnitude) << 5;
      p2_cosine  <= ProdW'(p1_magnitude) * ProdW'(p1_mant);
      p2_mant    <= p1_mant;
      p2_shift   <= p1_shift;
    end
  end

  // STAGE 3: BAND EDGES AT THE QUAD ORIGIN AND STRIP WIDTHS
  logic [WideW-1:0] quad_value;
  width_t           widths;

  assign quad_value = WideW'($signed(p2_coef_a) * $signed(s2_dx)) +
                      WideW'($signed(p2_coef_b) * $signed(s2_dy));

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      for (int k = 0; k < Strips; k++) begin
        logic signed [RelW-1:0] start;
        logic signed [RelW-1:0] stop;
        logic signed [RelW-1:0] lo;
        logic signed [RelW-1:0] hi;
        start = RelW'(16 * (p2_x_major ? (p % 2) : (p / 2)) + 4 * k);
        stop  = start + RelW'(4);
        lo    = ($signed(s2_lo) > start) ? $signed(s2_lo) : start;
        hi    = ($signed(s2_hi) < stop) ? $signed(s2_hi) : stop;
        widths[p][k] = (hi > lo) ? 3'(hi - lo) : '0;
      end
    end
  end

  // A strip centre lies less than 2^27 from the quad origin in these units and a pixel
  // spans at most 2^25, so edges past 2^28 clamp alike and are saturated there.
  function automatic logic [EdgeW-1:0] saturate(input logic [WideW-1:0] value);
    logic signed [WideW-1:0] hi;
    logic signed [WideW-1:0] lo;
    hi = WideW'((64'sd1 <<< (EdgeW - 2)) - 1);
    lo = -WideW'(64'sd1 <<< (EdgeW - 2));
    if ($signed(value) > hi) begin
      return EdgeW'(hi);
    end
    if ($signed(value) < lo) begin
      return EdgeW'(lo);
    end
    return EdgeW'(value);
  endfunction

  logic [EdgeW-1:0] s3_upper;   // 2*cs + band
  logic [EdgeW-1:0] s3_lower;   // 2*cs - band
  width_t           s3_widths;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      s3        <= s2;
      s3_upper  <= saturate((quad_value <<< 1) + p2_band);
      s3_lower  <= saturate((quad_value <<< 1) - p2_band);
      s3_widths <= widths;
    end
  end

  // Parameters of stage 3: band offsets of the strip centres from the quad origin, and
  // the secant of the line's angle from the cosine |D| * m * 2^-s
  function automatic logic [OffW-1:0] scale(input logic [CoefW-1:0] coef,
                                            input logic [5:0]       factor);
    return OffW'($signed(coef)) * OffW'(factor);
  endfunction

  logic [Pixels-1:0][Strips-1:0][OffW-1:0] offsets;
  logic [ShiftW-1:0]                       cos_shift;
  logic [ProdW-1:0]                        cos_scaled;
  logic [SecIdxW-1:0]                      cos_index;

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      for (int k = 0; k < Strips; k++) begin
        if (p2_x_major) begin
          offsets[p][k] = scale(p2_coef_a, 6'(16 * (p % 2) + 4 * k + 2)) +
                          scale(p2_coef_b, 6'(16 * (p / 2)));
        end else begin
          offsets[p][k] = scale(p2_coef_a, 6'(16 * (p % 2))) +
                          scale(p2_coef_b, 6'(16 * (p / 2) + 4 * k + 2));
        end
      end
    end
    // The shift is below 8 only for a header that is not a smooth line's
    cos_shift  = (p2_shift < ShiftW'(8)) ? '0 : p2_shift - ShiftW'(8);
    cos_scaled = p2_cosine >> cos_shift;
    if (cos_scaled >= ProdW'(256)) begin
      cos_index = SecIdxW'(SecSize - 1);
    end else if (cos_scaled < ProdW'(CosMin)) begin
      cos_index = '0;
    end else begin
      cos_index = SecIdxW'(cos_scaled - ProdW'(CosMin));
    end
  end

  logic                                    p3_smooth;
  logic [ClampW-1:0]                       p3_pixel;
  logic [Pixels-1:0][Strips-1:0][OffW-1:0] p3_offsets;
  logic [SecW-1:0]                         p3_secant;
  logic [15:0]                             p3_mant;
  logic [ShiftW-1:0]                       p3_shift;

  always_ff @(posedge clk_i) begin
    if (valid_q[3] && (s3.kind == TokPrim)) begin
      p3_smooth  <= p2_smooth;
      p3_pixel   <= p2_pixel;
      p3_offsets <= offsets;
      p3_secant  <= SecTable[cos_index];
      p3_mant    <= p2_mant;
      p3_shift   <= p2_shift;
    end
  end

  // STAGE 4: CLAMPED BAND EDGES PER STRIP
  // The extent is the upper edge clamped to the pixel less the lower one. The upper edge
  // is never below the lower, so the result is 0, the pixel, the band or one edge against
  // its bound, and the compares select it without waiting for a clamped edge. The terms
  // are formed in ClampW bits, the compares in full width.
  function automatic logic below_zero(input logic [EdgeW-1:0] edge_value,
                                      input logic [EdgeW-1:0] offset);
    logic [EdgeW:0] sum;
    sum = {edge_value[EdgeW-1], edge_value} + {offset[EdgeW-1], offset};
    return sum[EdgeW];
  endfunction

  // edge + offset > top, as the sign of edge + offset - top - 1
  function automatic logic above_top(input logic [EdgeW-1:0]  edge_value,
                                     input logic [EdgeW-1:0]  offset,
                                     input logic [ClampW-1:0] top);
    logic [EdgeW:0] sum;
    sum = {edge_value[EdgeW-1], edge_value} + {offset[EdgeW-1], offset} + ~(EdgeW + 1)'(top);
    return !sum[EdgeW];
  endfunction

  logic [ClampW-1:0]                         band_extent;
  logic [Pixels-1:0][Strips-1:0][ClampW-1:0] extent;

  assign band_extent = ClampW'(s3_upper) - ClampW'(s3_lower);

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      for (int k = 0; k < Strips; k++) begin
        logic [EdgeW-1:0]  offset;
        logic [ClampW-1:0] upper_part;
        logic [ClampW-1:0] lower_part;
        logic              upper_below;
        logic              upper_above;
        logic              lower_below;
        logic              lower_above;
        offset      = EdgeW'($signed(p3_offsets[p][k])) <<< 1;
        upper_part  = ClampW'(s3_upper) + ClampW'(offset);
        lower_part  = p3_pixel - ClampW'(s3_lower) - ClampW'(offset);
        upper_below = below_zero(s3_upper, offset);
        upper_above = above_top(s3_upper, offset, p3_pixel);
        lower_below = below_zero(s3_lower, offset);
        lower_above = above_top(s3_lower, offset, p3_pixel);
        if (upper_below || lower_above) begin
          extent[p][k] = '0;
        end else if (upper_above) begin
          extent[p][k] = lower_below ? p3_pixel : lower_part;
        end else begin
          extent[p][k] = lower_below ? upper_part : band_extent;
        end
      end
    end
  end

  logic [Pixels-1:0][Strips-1:0][ClampW-1:0] s4_extent;
  width_t                                    s4_widths;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s4        <= s3;
      s4_extent <= extent;
      s4_widths <= s3_widths;
    end
  end

  // Parameters of the last stage: 1/|D| as K * 2^(6 - s), K = m * secant / 2^16
  logic              p4_smooth;
  logic [KW-1:0]     p4_factor;
  logic [ShiftW-1:0] p4_shift;

  always_ff @(posedge clk_i) begin
    if (valid_q[4] && (s4.kind == TokPrim)) begin
      p4_smooth <= p3_smooth;
      p4_factor <= KW'((FactorW'(p3_mant) * FactorW'(p3_secant) + FactorW'(1 << 15)) >> 16);
      p4_shift  <= p3_shift + ShiftW'(3);
    end
  end

  // STAGE 5: SCALED AREA PER PIXEL
  logic [Pixels-1:0][AreaW-1:0] area;

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      area[p] = '0;
      for (int k = 0; k < Strips; k++) begin
        area[p] = area[p] + AreaW'(s4_widths[p][k]) * AreaW'(s4_extent[p][k]);
      end
    end
  end

  // The last stage takes K * 255, the rounding half and the masks of the shifted value's
  // range from the primitive, so that the quad path holds one product and no shift count.
  localparam int unsigned ScaledW = AreaW + KW + 8;
  localparam int unsigned GainW   = KW + 8;

  logic [Pixels-1:0][AreaW-1:0] s5_area;
  logic                         p5_smooth;
  logic [GainW-1:0]             p5_gain;    // K * 255
  logic [ScaledW-1:0]           p5_half;
  logic [ScaledW-1:0]           p5_some;    // bits of a shifted value of 1 or more
  logic [ScaledW-1:0]           p5_over;    // bits of a shifted value over 255
  logic [ShiftW-1:0]            p5_shift;

  logic [ScaledW-1:0] some_mask;
  logic [ScaledW-1:0] over_mask;

  always_comb begin
    for (int unsigned b = 0; b < ScaledW; b++) begin
      some_mask[b] = b >= 32'(p4_shift);
      over_mask[b] = b >= 32'(p4_shift) + 32'd8;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      s5      <= s4;
      s5_area <= area;
    end
    if (valid_q[5] && (s5.kind == TokPrim)) begin
      p5_smooth <= p4_smooth;
      p5_gain   <= (GainW'(p4_factor) << 8) - GainW'(p4_factor);
      p5_half   <= (p4_shift == '0) ? '0 : (ScaledW'(1) << (p4_shift - 1'b1));
      p5_some   <= some_mask;
      p5_over   <= over_mask;
      p5_shift  <= p4_shift;
    end
  end

  // COVERAGE VALUE
  // area * 255 * K / 2^(s + 3) is the area in 1/255 of the pixel.
  logic [Pixels-1:0][7:0] coverage;

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      logic [ScaledW-1:0] scaled;
      scaled = ScaledW'(s5_area[p]) * ScaledW'(p5_gain) + p5_half;
      if (!p5_smooth) begin
        coverage[p] = FullCoverage;
      end else if (s5.cov[4*p+:4] == '0) begin
        coverage[p] = '0;
      end else if ((scaled & p5_over) != '0) begin
        coverage[p] = FullCoverage;
      end else if ((scaled & p5_some) == '0) begin
        coverage[p] = 8'd1;
      end else begin
        coverage[p] = 8'(scaled >> p5_shift);
      end
    end
  end

  // OUTPUT QUEUE
  // The last stage writes its item at the write pointer every cycle it holds one. A
  // quad during abort is not counted. A bypassed tile writes its begin in the cycle of
  // bypass_i and its end in the next, when the last stage is empty.
  entry_t            entry_q [Depth];
  entry_t            entry_next;
  entry_t            bypass_entry;
  logic              bypass_end_q;
  logic              bypass_push;
  logic [PtrW-1:0]   wr_ptr;
  logic [PtrW-1:0]   rd_ptr;
  logic [CountW-1:0] count;
  // verilator lint_off UNUSEDSIGNAL
  // The credits keep the queue from filling, so full is not read
  logic              full;
  // verilator lint_on UNUSEDSIGNAL
  logic              empty;
  logic              push;
  logic              pop;
  logic [CountW:0]   reserved;

  always_comb begin
    entry_next.kind = s5.kind;
    entry_next.quad = '0;
    if (s5.kind == TokQuad) begin
      entry_next.quad.smooth = coverage;
      entry_next.quad.cov    = s5.cov;
      entry_next.quad.qx     = s5.qx;
      entry_next.quad.qy     = s5.qy;
    end
  end

  assign bypass_push       = bypass_i || bypass_end_q;
  assign bypass_entry.kind = bypass_i ? 3'(TokTileBegin) : 3'(TokTileEnd);
  assign bypass_entry.quad = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_end_q <= 1'b0;
    end else begin
      bypass_end_q <= bypass_i;
    end
  end

  // The bypass room leaves a slot for an item the quad walk issues in the same cycle
  assign push          = (valid_q[5] && !(abort_i && (s5.kind == TokQuad))) || bypass_push;
  assign pop           = out_pop_i && out_valid_o;
  assign reserved      = (CountW + 1)'(count) + (CountW + 1)'(in_valid_i) +
                         (CountW + 1)'(valid_q[2]) + (CountW + 1)'(valid_q[3]) +
                         (CountW + 1)'(valid_q[4]) + (CountW + 1)'(valid_q[5]) +
                         (CountW + 1)'(bypass_end_q);
  assign credit_o      = reserved < (CountW + 1)'(Depth);
  assign bypass_room_o = (reserved + (CountW + 1)'(3)) <= (CountW + 1)'(Depth);
  assign tok_push_o    = valid_q[5] && (s5.kind != TokQuad);
  assign out_valid_o   = !empty;
  assign out_more_o    = (count > CountW'(1));
  assign out_kind_o    = entry_q[rd_ptr].kind;
  assign out_quad_o    = entry_q[rd_ptr].quad;
  assign idle_o        = (valid_q == '0) && empty && !bypass_end_q;

  mdr_ring_ptr #(
    .Depth(Depth)
  ) u_ptr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush_i (1'b0),
    .push_i  (push),
    .pop_i   (pop),
    .wr_idx_o(wr_ptr),
    .rd_idx_o(rd_ptr),
    .count_o (count),
    .full_o  (full),
    .empty_o (empty)
  );

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      entry_q[wr_ptr] <= entry_next;
    end else if (bypass_push) begin
      entry_q[wr_ptr] <= bypass_entry;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reserved_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved <= (CountW + 1)'(Depth));
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_pop_i |-> out_valid_o);
  a_bypass_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bypass_push |-> !valid_q[5]);
  a_bypass_pair : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bypass_i |-> !bypass_end_q);
  a_bypass_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bypass_i |-> bypass_room_o);
  a_dead_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bypass_i |-> dead_q <= DeadW'(12));
  // Dead tokens come in pairs, so an even count has a begin next and an odd one its end
  a_dead_token : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dead_drop |-> (in_kind_i == (dead_q[0] ? 3'(TokTileEnd) : 3'(TokTileBegin))));
  a_width_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[3] && (s3.kind == TokQuad) |-> (s3_widths[0][0] <= 3'd4) && (s3_widths[3][3] <= 3'd4));
  a_band_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[3] && (s3.kind == TokQuad) |-> $signed(s3_upper) >= $signed(s3_lower));
  a_quad_covered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (out_kind_o == TokQuad) |-> (out_quad_o.cov != '0));
  a_head_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown({out_kind_o, out_quad_o}));
`endif

endmodule
