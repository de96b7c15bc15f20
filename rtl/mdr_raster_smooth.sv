// Anti-aliased line coverage: area of each pixel of a quad inside the line's band.
module mdr_raster_smooth
  import mdr_pkg::*;
(
  input  logic            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic            rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic            abort_i,
  input  logic            in_valid_i,
  output logic            in_ready_o,
  input  mdr_raster_tok_t in_i,
  output logic            out_valid_o,
  input  logic            out_ready_i,
  output mdr_raster_tok_t out_o,
  output logic            idle_o
);

  localparam int unsigned CoefW   = 22;
  localparam int unsigned WideW   = 48;
  localparam int unsigned ClampW  = 26;   // 32*|D| fits here
  localparam int unsigned AreaW   = 31;
  localparam int unsigned RelW    = 8;
  localparam int unsigned OffW    = CoefW + 7;
  localparam int unsigned Strips  = 4;
  localparam int unsigned Pixels  = 4;
  localparam int unsigned LeadW   = 5;
  localparam int unsigned RcpW    = 8;
  localparam int unsigned Stages  = 6;
  localparam logic [7:0]  FullCoverage = 8'd255;

  // The band is |t| <= w/2 with t the minor-axis distance from the line centre times
  // |D|, the major-axis length. Areas stay scaled by 2*|D| until the last stage.
  typedef struct packed {
    logic                    smooth;
    logic                    x_major;
    logic [CoefW-1:0]        x0;
    logic [CoefW-1:0]        y0;
    logic [CoefW-1:0]        coef_a;     // cs = coef_a*(X - X0) + coef_b*(Y - Y0)
    logic [CoefW-1:0]        coef_b;
    logic [CoefW-1:0]        major_lo;   // caps on the major axis
    logic [CoefW-1:0]        major_hi;
    logic [WideW-1:0]        band;       // line_width * |D|
    logic [ClampW-1:0]       pixel;      // 32 * |D|
    logic [LeadW-1:0]        lead;       // leading one of |D|
    logic [RcpW-1:0]         rcp;
  } params_t;

  typedef logic [Pixels-1:0][Strips-1:0][2:0] width_t;

  // RECIPROCAL TABLE
  // 2^15 / (2*m + 1) for the seven leading bits m of |D|, good to 1 %.
  typedef logic [RcpW-1:0] rcp_table_t [64];

  function automatic rcp_table_t make_rcp();
    rcp_table_t table_out;
    for (int i = 0; i < 64; i++) begin
      table_out[i] = RcpW'((32768 + (2 * (64 + i) + 1) / 2) / (2 * (64 + i) + 1));
    end
    return table_out;
  endfunction

  localparam rcp_table_t Rcp = make_rcp();

  // PIPELINE CONTROL
  mdr_raster_tok_t   s5_tok;   // checked for quads under abort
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
      for (int k = 1; k < Stages - 1; k++) begin
        if (advance[k]) begin
          valid_q[k] <= valid_q[k-1];
        end
      end
      // Quads still in flight are dropped at the last stage once abort is seen
      if (advance[Stages-1]) begin
        valid_q[Stages-1] <= valid_q[Stages-2] && !(abort_i && (s5_tok.kind == TokQuad));
      end
    end
  end

  // STAGE 1: ACCEPTED TOKEN
  mdr_raster_tok_t s1_tok;

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      s1_tok <= in_i;
    end
  end

  // Primitive parameters, taken when its token moves on
  // verilator lint_off UNUSEDSIGNAL
  // Only the kind of the header and the line fields of the geometry are used here
  mdr_rec_hdr_t   hdr;
  mdr_line_geom_t line_geom;
  // verilator lint_on UNUSEDSIGNAL
  params_t        next_params;
  params_t        params_q;

  assign hdr       = mdr_rec_hdr_t'(s1_tok.hdr);
  assign line_geom = mdr_line_geom_t'(s1_tok.geom);

  always_comb begin
    logic [CoefW-1:0] delta_x;
    logic [CoefW-1:0] delta_y;
    logic [CoefW-1:0] major;
    logic [CoefW-1:0] minor;
    logic             negative;
    logic [CoefW-1:0] magnitude;
    logic [CoefW-1:0] minor_signed;
    logic [CoefW-1:0] u0;
    logic [CoefW-1:0] u1;
    // verilator lint_off UNUSEDSIGNAL
    // The table takes the six bits under the leading one
    logic [CoefW-1:0] normalized;
    // verilator lint_on UNUSEDSIGNAL
    delta_x   = CoefW'(line_geom.x1) - CoefW'(line_geom.x0);
    delta_y   = CoefW'(line_geom.y1) - CoefW'(line_geom.y0);
    major     = line_geom.x_major ? delta_x : delta_y;
    minor     = line_geom.x_major ? delta_y : delta_x;
    negative  = major[CoefW-1];
    magnitude = negative ? (~major + 1'b1) : major;
    minor_signed = negative ? (~minor + 1'b1) : minor;
    u0 = line_geom.x_major ? CoefW'(line_geom.x0) : CoefW'(line_geom.y0);
    u1 = line_geom.x_major ? CoefW'(line_geom.x1) : CoefW'(line_geom.y1);

    next_params.smooth   = (hdr.kind == RecSmooth) && !line_geom.point;
    next_params.x_major  = line_geom.x_major;
    next_params.x0       = CoefW'(line_geom.x0);
    next_params.y0       = CoefW'(line_geom.y0);
    next_params.coef_a   = line_geom.x_major ? minor_signed : (~magnitude + 1'b1);
    next_params.coef_b   = line_geom.x_major ? (~magnitude + 1'b1) : minor_signed;
    next_params.major_lo = ($signed(u0) < $signed(u1)) ? u0 : u1;
    next_params.major_hi = ($signed(u0) < $signed(u1)) ? u1 : u0;
    next_params.band     = WideW'(s1_tok.draw.line_width) * WideW'(magnitude);
    next_params.pixel    = ClampW'(magnitude) << 5;

    next_params.lead = '0;
    for (int b = 0; b < CoefW; b++) begin
      if (magnitude[b]) begin
        next_params.lead = LeadW'(b);
      end
    end
    normalized      = magnitude << (LeadW'(CoefW - 1) - next_params.lead);
    next_params.rcp = Rcp[normalized[CoefW-2-:6]];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      params_q <= '0;
    end else if (advance[1] && valid_q[0] && (s1_tok.kind == TokPrim)) begin
      params_q <= next_params;
    end
  end

  // Quad origin against the line start and the caps
  logic [CoefW-1:0]         quad_x;
  logic [CoefW-1:0]         quad_y;
  logic [CoefW-1:0]         rel_lo;
  logic [CoefW-1:0]         rel_hi;

  assign quad_x = CoefW'({s1_tok.tile.tx, 9'd0}) + CoefW'({s1_tok.quad.qx, 5'd0});
  assign quad_y = CoefW'({s1_tok.tile.ty, 9'd0}) + CoefW'({s1_tok.quad.qy, 5'd0});
  assign rel_lo = params_q.major_lo - (params_q.x_major ? quad_x : quad_y);
  assign rel_hi = params_q.major_hi - (params_q.x_major ? quad_x : quad_y);

  function automatic logic [RelW-1:0] limit(input logic [CoefW-1:0] value);
    if ($signed(value) < -CoefW'(1)) begin
      return '1;
    end
    if ($signed(value) > CoefW'(33)) begin
      return RelW'(33);
    end
    return RelW'(value);
  endfunction

  // STAGE 2: QUAD OFFSETS
  mdr_raster_tok_t  s2_tok;
  // verilator lint_off UNUSEDSIGNAL
  // The line start and caps have been used by stage 1
  params_t          s2_params;
  // verilator lint_on UNUSEDSIGNAL
  logic [CoefW-1:0] s2_dx;
  logic [CoefW-1:0] s2_dy;
  logic [RelW-1:0]  s2_lo;
  logic [RelW-1:0]  s2_hi;

  always_ff @(posedge clk_i) begin
    if (advance[1] && valid_q[0]) begin
      s2_tok    <= s1_tok;
      s2_params <= params_q;
      s2_dx     <= quad_x - params_q.x0;
      s2_dy     <= quad_y - params_q.y0;
      s2_lo     <= limit(rel_lo);
      s2_hi     <= limit(rel_hi);
    end
  end

  // STAGE 3: BAND EDGES AT THE QUAD ORIGIN AND STRIP WIDTHS
  logic [WideW-1:0] quad_value;
  width_t           widths;

  assign quad_value = WideW'($signed(s2_params.coef_a) * $signed(s2_dx)) +
                      WideW'($signed(s2_params.coef_b) * $signed(s2_dy));

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      for (int k = 0; k < Strips; k++) begin
        logic signed [RelW-1:0] start;
        logic signed [RelW-1:0] stop;
        logic signed [RelW-1:0] lo;
        logic signed [RelW-1:0] hi;
        start = RelW'(16 * (s2_params.x_major ? (p % 2) : (p / 2)) + 4 * k);
        stop  = start + RelW'(4);
        lo    = ($signed(s2_lo) > start) ? $signed(s2_lo) : start;
        hi    = ($signed(s2_hi) < stop) ? $signed(s2_hi) : stop;
        widths[p][k] = (hi > lo) ? 3'(hi - lo) : '0;
      end
    end
  end

  // Band offsets of the strip centres from the quad origin
  logic [Pixels-1:0][Strips-1:0][OffW-1:0] offsets;

  function automatic logic [OffW-1:0] scale(input logic [CoefW-1:0] coef,
                                            input logic [5:0]       factor);
    return OffW'($signed(coef)) * OffW'(factor);
  endfunction

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      for (int k = 0; k < Strips; k++) begin
        if (s2_params.x_major) begin
          offsets[p][k] = scale(s2_params.coef_a, 6'(16 * (p % 2) + 4 * k + 2)) +
                          scale(s2_params.coef_b, 6'(16 * (p / 2)));
        end else begin
          offsets[p][k] = scale(s2_params.coef_a, 6'(16 * (p % 2))) +
                          scale(s2_params.coef_b, 6'(16 * (p / 2) + 4 * k + 2));
        end
      end
    end
  end

  mdr_raster_tok_t                         s3_tok;
  logic                                    s3_smooth;
  logic [LeadW-1:0]                        s3_lead;
  logic [RcpW-1:0]                         s3_rcp;
  logic [ClampW-1:0]                       s3_pixel;
  logic [Pixels-1:0][Strips-1:0][OffW-1:0] s3_offsets;
  logic [WideW-1:0] s3_upper;   // 2*cs + band
  logic [WideW-1:0] s3_lower;   // 2*cs - band
  width_t           s3_widths;

  always_ff @(posedge clk_i) begin
    if (advance[2] && valid_q[1]) begin
      s3_tok    <= s2_tok;
      s3_smooth <= s2_params.smooth;
      s3_lead   <= s2_params.lead;
      s3_rcp    <= s2_params.rcp;
      s3_pixel  <= s2_params.pixel;
      s3_upper  <= (quad_value <<< 1) + s2_params.band;
      s3_lower  <= (quad_value <<< 1) - s2_params.band;
      s3_widths <= widths;
      s3_offsets <= offsets;
    end
  end

  // STAGE 4: CLAMPED BAND EDGES PER STRIP
  function automatic logic [ClampW-1:0] clamp_pixel(input logic [WideW-1:0] value,
                                                    input logic [ClampW-1:0] top);
    if ($signed(value) < 0) begin
      return '0;
    end
    if ($signed(value) > $signed(WideW'(top))) begin
      return top;
    end
    return ClampW'(value);
  endfunction

  logic [Pixels-1:0][Strips-1:0][ClampW-1:0] upper_clamp;
  logic [Pixels-1:0][Strips-1:0][ClampW-1:0] lower_clamp;

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      for (int k = 0; k < Strips; k++) begin
        logic [WideW-1:0] offset;
        offset = WideW'($signed(s3_offsets[p][k])) <<< 1;
        upper_clamp[p][k] = clamp_pixel(s3_upper + offset, s3_pixel);
        lower_clamp[p][k] = clamp_pixel(s3_lower + offset, s3_pixel);
      end
    end
  end

  mdr_raster_tok_t                           s4_tok;
  logic                                      s4_smooth;
  logic [LeadW-1:0]                          s4_lead;
  logic [RcpW-1:0]                           s4_rcp;
  logic [Pixels-1:0][Strips-1:0][ClampW-1:0] s4_upper;
  logic [Pixels-1:0][Strips-1:0][ClampW-1:0] s4_lower;
  width_t                                    s4_widths;

  always_ff @(posedge clk_i) begin
    if (advance[3] && valid_q[2]) begin
      s4_tok    <= s3_tok;
      s4_smooth <= s3_smooth;
      s4_lead   <= s3_lead;
      s4_rcp    <= s3_rcp;
      s4_upper  <= upper_clamp;
      s4_lower  <= lower_clamp;
      s4_widths <= s3_widths;
    end
  end

  // STAGE 5: SCALED AREA PER PIXEL
  logic [Pixels-1:0][AreaW-1:0] area;

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      area[p] = '0;
      for (int k = 0; k < Strips; k++) begin
        area[p] = area[p] + AreaW'(s4_widths[p][k]) * AreaW'(s4_upper[p][k] - s4_lower[p][k]);
      end
    end
  end

  logic                         s5_smooth;
  logic [LeadW-1:0]             s5_lead;
  logic [RcpW-1:0]              s5_rcp;
  logic [Pixels-1:0][AreaW-1:0] s5_area;

  always_ff @(posedge clk_i) begin
    if (advance[4] && valid_q[3]) begin
      s5_tok    <= s4_tok;
      s5_smooth <= s4_smooth;
      s5_lead   <= s4_lead;
      s5_rcp    <= s4_rcp;
      s5_area   <= area;
    end
  end

  // STAGE 6: COVERAGE VALUE
  // area * 2|D| * rcp * 255 / 2^(lead + 17) is the area in 1/255 of the pixel.
  localparam int unsigned ScaledW = AreaW + RcpW + 8;

  logic [Pixels-1:0][7:0] coverage;

  always_comb begin
    for (int p = 0; p < Pixels; p++) begin
      logic [ScaledW-1:0] scaled;
      logic [ScaledW-1:0] value;
      logic [5:0]         shift;
      scaled = ScaledW'(s5_area[p]) * ScaledW'(s5_rcp);
      scaled = (scaled << 8) - scaled;
      shift  = 6'(s5_lead) + 6'd17;
      value  = (scaled + (ScaledW'(1) << (shift - 1'b1))) >> shift;
      if (s5_tok.quad.cov[4*p+:4] == '0) begin
        coverage[p] = '0;
      end else if (value > ScaledW'(FullCoverage)) begin
        coverage[p] = FullCoverage;
      end else if (value == '0) begin
        coverage[p] = 8'd1;
      end else begin
        coverage[p] = 8'(value);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance[5] && valid_q[4]) begin
      out_o <= s5_tok;
      if ((s5_tok.kind == TokQuad) && s5_smooth) begin
        out_o.quad.smooth <= coverage;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_ready_o && !out_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
  a_width_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[3] |-> (s4_widths[0][0] <= 3'd4) && (s4_widths[3][3] <= 3'd4));
`endif

endmodule
