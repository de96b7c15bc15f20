// Perspective-correct attributes of one quad a clock, clamped to the primitive's vertex range.
module mdr_interp_persp
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  localparam int unsigned Lanes  = 4,
  localparam int unsigned Stages = 8,    // slot in stage 1, attributes out of stage 8
  localparam int unsigned RefW   = 22,   // offset from the reference vertex, 1/16 pixel, signed
  localparam int unsigned MagW   = 21,
  localparam int unsigned LenW   = 5,
  localparam int unsigned TopW   = 11,
  localparam int unsigned MantW  = 20,   // lane mantissa of a plane
  localparam int unsigned RcpW   = 18    // mantissa of the reciprocal
) (
  input  logic                            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic                            rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Slot entering stage 1: a quad, or a primitive's vertex probes
  input  logic                            quad_i,
  input  logic                            first_probe_i,   // primitive: the next vertex and the reference
  input  logic                            second_probe_i,  // the third vertex of the primitive before
  input  logic signed [RefW-1:0]          ref_x_i,         // offset from the reference vertex, 1/16 pixel
  input  logic signed [RefW-1:0]          ref_y_i,
  input  logic [Lanes-1:0][2:0]           point_i,         // 0 centre, 1 + s sample s
  input  logic [3:0]                      nplanes_i,       // with the first probe
  input  logic                            ranges_i,        // with the first probe
  input  logic [3:0][7:0]                 sample_pos_i,    // with the first probe

  // Planes of the primitive whose first probe is in stage 1 (1/w) and in stage 3 (attributes)
  input  mdr_persp_plane_t                rhw_plane_i,
  input  mdr_persp_plane_t [MaxAttrs-1:0] attr_planes_i,
  // Range of the record whose first probe is in stage 8, smallest first
  input  logic [MaxAttrs-1:0][1:0][31:0]  range_i,

  output logic                            attr_valid_o,
  output mdr_attr_quad_t                  attr_o,
  output logic                            idle_o
);

  typedef logic signed [TopW-1:0] top_t;

  typedef struct packed {
    logic                  quad;
    logic                  first;
    logic                  second;
    logic [Lanes-1:0][2:0] point;
    logic [3:0]            nplanes;
    logic                  ranges;
  } ctl_t;

  // CONTROL PIPELINE
  // The plane of 1/w runs two stages ahead of the attribute planes, which
  // meet its reciprocal in stage 7.
  ctl_t ctl_q [1:Stages];
  ctl_t ctl_in;

  assign ctl_in = '{
    quad:    quad_i,
    first:   first_probe_i,
    second:  second_probe_i,
    point:   point_i,
    nplanes: nplanes_i,
    ranges:  ranges_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= Stages; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else begin
      ctl_q[1] <= ctl_in;
      for (int stage = 2; stage <= Stages; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  // REFERENCE OFFSETS
  // Normalized once per slot for all planes, so that each product keeps the
  // top of its bits in place.
  logic signed [1:0][RefW-1:0] ref_q;
  logic [1:0][MagW-1:0]        ref_mag_q [2:4];
  logic [1:0][LenW-1:0]        ref_len_q [2:4];
  logic [1:0]                  ref_neg_q [2:4];
  logic [3:0][7:0]             sample_in_q;
  logic [3:0][7:0]             sample_rhw_q;
  logic [3:0][7:0]             sample_attr_q;

  function automatic logic [LenW-1:0] bit_length(input logic [MagW-1:0] value);
    logic [LenW-1:0] length;
    logic            found;
    length = '0;
    found  = 1'b0;
    for (int bit_idx = MagW - 1; bit_idx >= 0; bit_idx--) begin
      if (!found && value[bit_idx]) begin
        length = LenW'(bit_idx + 1);
        found  = 1'b1;
      end
    end
    return length;
  endfunction

  // Lanes of a quad whose point lies in the reference vertex's column (x)
  // or row (y), for each plane's stage 4
  logic [1:0][Lanes-1:0] on_ref_q [2:6];

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [7:0]        pos;
      logic signed [5:0] off_x;
      logic signed [5:0] off_y;
      pos   = sample_in_q[2'(ctl_q[1].point[lane] - 3'd1)];
      off_x = (ctl_q[1].point[lane] == 3'd0) ? 6'sd0 : $signed({2'b00, pos[3:0]}) - 6'sd8;
      off_y = (ctl_q[1].point[lane] == 3'd0) ? 6'sd0 : $signed({2'b00, pos[7:4]}) - 6'sd8;
      off_x = off_x + (lane[0] ? 6'sd16 : 6'sd0);
      off_y = off_y + (lane[1] ? 6'sd16 : 6'sd0);
      on_ref_q[2][0][lane] <= ctl_q[1].quad && ($signed(ref_q[0]) == -RefW'(off_x));
      on_ref_q[2][1][lane] <= ctl_q[1].quad && ($signed(ref_q[1]) == -RefW'(off_y));
    end
  end

  always_ff @(posedge clk_i) begin
    ref_q <= {ref_y_i, ref_x_i};
    for (int axis = 0; axis < 2; axis++) begin
      logic [MagW-1:0] mag;
      logic [LenW-1:0] length;
      mag    = ref_q[axis][RefW-1] ? MagW'(-ref_q[axis]) : MagW'(ref_q[axis]);
      length = bit_length(mag);
      ref_mag_q[2][axis] <= mag << (LenW'(MagW) - length);
      ref_len_q[2][axis] <= length;
      ref_neg_q[2][axis] <= ref_q[axis][RefW-1];
    end
    ref_mag_q[3] <= ref_mag_q[2];
    ref_len_q[3] <= ref_len_q[2];
    ref_neg_q[3] <= ref_neg_q[2];
    ref_mag_q[4] <= ref_mag_q[3];
    ref_len_q[4] <= ref_len_q[3];
    ref_neg_q[4] <= ref_neg_q[3];
    for (int stage = 3; stage <= 6; stage++) begin
      on_ref_q[stage] <= on_ref_q[stage-1];
    end
    // Each plane reads them with its primitive in its stages 3 and 4
    if (first_probe_i) begin
      sample_in_q <= sample_pos_i;
    end
    if (ctl_q[1].first) begin
      sample_rhw_q <= sample_in_q;
    end
    if (ctl_q[3].first) begin
      sample_attr_q <= sample_rhw_q;
    end
  end

  // PLANE OF 1/W, STAGES 1 TO 5
  logic                              rhw_nan;
  logic [Lanes-1:0]                  rhw_zero;
  logic [Lanes-1:0]                  rhw_neg;
  logic [Lanes-1:0][TopW-1:0]        rhw_exp;
  logic [Lanes-1:0][MantW-1:0]       rhw_mant;

  mdr_interp_persp_plane u_rhw (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .prim_s1_i       (ctl_q[1].first),
    .plane_i         (rhw_plane_i),
    .prim_s2_i       (ctl_q[2].first),
    .prim_s3_i       (ctl_q[3].first),
    .prim_s4_i       (ctl_q[4].first),
    .sample_pos_i    (sample_rhw_q),
    .ref_mag_i       (ref_mag_q[2]),
    .ref_len_i       (ref_len_q[2]),
    .ref_neg_i       (ref_neg_q[2]),
    .point_s3_i      (ctl_q[3].point),
    .probe_s3_i      (ctl_q[3].first || ctl_q[3].second),
    .first_probe_s4_i(ctl_q[4].first),
    .on_ref_s4_i     (on_ref_q[4]),
    .nan_o           (rhw_nan),
    .zero_o          (rhw_zero),
    .neg_o           (rhw_neg),
    .exp_o           (rhw_exp),
    .mant_o          (rhw_mant)
  );

  // ATTRIBUTE PLANES, STAGES 3 TO 7
  logic [MaxAttrs-1:0]                         attr_nan;
  logic [MaxAttrs-1:0][Lanes-1:0]              attr_zero;
  logic [MaxAttrs-1:0][Lanes-1:0]              attr_neg;
  logic [MaxAttrs-1:0][Lanes-1:0][TopW-1:0]    attr_exp;
  logic [MaxAttrs-1:0][Lanes-1:0][MantW-1:0]   attr_mant;

  for (genvar attr = 0; attr < MaxAttrs; attr++) begin : g_attr
    mdr_interp_persp_plane u_plane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .prim_s1_i       (ctl_q[3].first),
      .plane_i         (attr_planes_i[attr]),
      .prim_s2_i       (ctl_q[4].first),
      .prim_s3_i       (ctl_q[5].first),
      .prim_s4_i       (ctl_q[6].first),
      .sample_pos_i    (sample_attr_q),
      .ref_mag_i       (ref_mag_q[4]),
      .ref_len_i       (ref_len_q[4]),
      .ref_neg_i       (ref_neg_q[4]),
      .point_s3_i      (ctl_q[5].point),
      .probe_s3_i      (ctl_q[5].first || ctl_q[5].second),
      .first_probe_s4_i(ctl_q[6].first),
      .on_ref_s4_i     (on_ref_q[6]),
      .nan_o           (attr_nan[attr]),
      .zero_o          (attr_zero[attr]),
      .neg_o           (attr_neg[attr]),
      .exp_o           (attr_exp[attr]),
      .mant_o          (attr_mant[attr])
    );
  end

  // RECIPROCAL OF 1/W, STAGES 6 AND 7
  // A seed from a 128-entry table and one Newton-Raphson step. The step
  // never overshoots, so half its largest shortfall (2^-17) is added back.
  // A mantissa of exactly one gives exactly one.
  typedef logic [127:0][14:0] seed_table_t;

  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int index = 0; index < 128; index++) begin
      table_value[index] = 15'(((2 ** 24) / (257 + 2 * index) + 1) >>> 1);
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = seed_table();

  logic [Lanes-1:0][MantW+14:0] rcp_prod_q;   // mantissa times seed, 2^34 is one
  logic [Lanes-1:0][14:0]       rcp_seed_q;   // 2^15 is one
  logic [Lanes-1:0][TopW-1:0]   rcp_exp_q;
  logic [Lanes-1:0]             rcp_neg_q;
  logic [Lanes-1:0]             rcp_one_q;    // mantissa exactly one
  logic [Lanes-1:0]             rcp_inf_q;    // 1/w zero
  logic                         rcp_nan_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [14:0] seed;
      seed = SeedTable[rhw_mant[lane][MantW-2 -: 7]];
      rcp_prod_q[lane] <= rhw_mant[lane] * seed;
      rcp_seed_q[lane] <= seed;
      rcp_exp_q[lane]  <= rhw_exp[lane];
      rcp_neg_q[lane]  <= rhw_neg[lane];
      rcp_one_q[lane]  <= rhw_mant[lane][MantW-2:0] == '0;
      rcp_inf_q[lane]  <= rhw_zero[lane];
    end
    rcp_nan_q <= rhw_nan;
  end

  logic [Lanes-1:0][RcpW-1:0] rcp_mant_q;   // leading one at the top
  logic [Lanes-1:0][TopW-1:0] rcp_exp_out_q;
  logic [Lanes-1:0]           rcp_neg_out_q;
  logic [Lanes-1:0]           rcp_inf_out_q;
  logic                       rcp_nan_out_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [13:0] shortfall;    // 2^34 - product, from bit 14
      logic signed [28:0] correction;
      // verilator lint_off UNUSEDSIGNAL
      // Only the bits under the leading one are kept
      logic [33:0]        estimate;     // about 2^33 / m
      // verilator lint_on UNUSEDSIGNAL
      // The product is within 2^26 of 2^34, so its inverted low bits are the
      // shortfall less one.
      shortfall  = $signed(~rcp_prod_q[lane][27:14]);
      correction = $signed({1'b0, rcp_seed_q[lane]}) * 29'(shortfall);
      estimate   = 34'({rcp_seed_q[lane], 18'd0}) + 34'(correction >>> 2) +
                   34'({rcp_seed_q[lane], 1'b0});
      if (rcp_one_q[lane]) begin
        rcp_mant_q[lane]    <= {1'b1, (RcpW - 1)'(0)};
        rcp_exp_out_q[lane] <= top_t'(254) - $signed(rcp_exp_q[lane]);
      end else if (estimate[32]) begin
        rcp_mant_q[lane]    <= estimate[32 -: RcpW];
        rcp_exp_out_q[lane] <= top_t'(253) - $signed(rcp_exp_q[lane]);
      end else begin
        // A mantissa just under two gives an estimate under one half
        rcp_mant_q[lane]    <= estimate[31 -: RcpW];
        rcp_exp_out_q[lane] <= top_t'(252) - $signed(rcp_exp_q[lane]);
      end
      rcp_neg_out_q[lane] <= rcp_neg_q[lane];
      rcp_inf_out_q[lane] <= rcp_inf_q[lane];
    end
    rcp_nan_out_q <= rcp_nan_q;
  end

  // STAGE 7: ATTRIBUTE TIMES RECIPROCAL
  // Exponents outside binary32 flush to zero or saturate to the largest
  // finite value. A vertex value near the top of binary32 can come out of
  // its probe a little larger, and the clamp range must stay finite.
  logic [Lanes-1:0][MaxAttrs-1:0][31:0] prod_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int attr = 0; attr < MaxAttrs; attr++) begin
        logic [MantW+RcpW-1:0] product;
        logic [22:0]           frac;
        top_t                  exp_low;
        top_t                  exp_high;
        logic [7:0]            exp_field;
        logic                  over;
        logic                  under;
        logic                  neg;
        product  = attr_mant[attr][lane] * rcp_mant_q[lane];
        neg      = attr_neg[attr][lane] ^ rcp_neg_out_q[lane];

        // Both exponents and their range checks are formed beside the product,
        // which then only selects one
        exp_low  = $signed(attr_exp[attr][lane]) + $signed(rcp_exp_out_q[lane]) - top_t'(127);
        exp_high = exp_low + top_t'(1);
        if (product[MantW+RcpW-1]) begin
          frac      = product[MantW+RcpW-2 -: 23];
          exp_field = exp_high[7:0];
          over      = exp_high >= top_t'(255);
          under     = exp_high <= top_t'(0);
        end else begin
          frac      = product[MantW+RcpW-3 -: 23];
          exp_field = exp_low[7:0];
          over      = exp_low >= top_t'(255);
          under     = exp_low <= top_t'(0);
        end

        if (attr_nan[attr] || rcp_nan_out_q || (attr_zero[attr][lane] && rcp_inf_out_q[lane])) begin
          prod_q[lane][attr] <= FpQNaN;
        end else if (attr_zero[attr][lane]) begin
          prod_q[lane][attr] <= {neg, 31'd0};
        end else if (rcp_inf_out_q[lane]) begin
          prod_q[lane][attr] <= {neg, 8'hff, 23'd0};
        end else if (over) begin
          prod_q[lane][attr] <= {neg, 8'hfe, 23'h7f_ffff};
        end else if (under) begin
          prod_q[lane][attr] <= {neg, 31'd0};
        end else begin
          prod_q[lane][attr] <= {neg, exp_field, frac};
        end
      end
    end
  end

  // STAGE 8: CLAMP TO THE VERTEX RANGE
  // The first probe leaves the range of the reference and the next vertex
  // (lanes 1 and 0) and the second widens it by the third, before the
  // primitive's first quad. A record with
  // ranges loads its own instead and the probe values are dropped, because
  // the planes cancel at a vertex whose 1/w lies far below the others.
  logic [MaxAttrs-1:0][31:0] range_lo_q;
  logic [MaxAttrs-1:0][31:0] range_hi_q;
  logic [3:0]                nplanes_q;
  logic                      range_given_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_given_q <= 1'b0;
    end else if (ctl_q[Stages].first) begin
      range_given_q <= ctl_q[Stages].ranges;
    end
  end

  function automatic logic [31:0] fp_min(input logic [31:0] a, input logic [31:0] b);
    return fp_less(b, a) ? b : a;
  endfunction

  function automatic logic [31:0] fp_max(input logic [31:0] a, input logic [31:0] b);
    return fp_less(a, b) ? b : a;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int attr = 0; attr < MaxAttrs; attr++) begin
      if (ctl_q[Stages].first && ctl_q[Stages].ranges) begin
        range_lo_q[attr] <= range_i[attr][0];
        range_hi_q[attr] <= range_i[attr][1];
      end else if (ctl_q[Stages].first) begin
        range_lo_q[attr] <= fp_min(prod_q[0][attr], prod_q[1][attr]);
        range_hi_q[attr] <= fp_max(prod_q[0][attr], prod_q[1][attr]);
      end else if (ctl_q[Stages].second && !range_given_q) begin
        range_lo_q[attr] <= fp_min(range_lo_q[attr], prod_q[0][attr]);
        range_hi_q[attr] <= fp_max(range_hi_q[attr], prod_q[0][attr]);
      end
    end
    if (ctl_q[Stages].first) begin
      nplanes_q <= ctl_q[Stages].nplanes;
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int attr = 0; attr < MaxAttrs; attr++) begin
        logic [31:0] result;
        result = prod_q[lane][attr];
        if (fp_less(result, range_lo_q[attr])) begin
          result = range_lo_q[attr];
        end
        if (fp_less(range_hi_q[attr], result)) begin
          result = range_hi_q[attr];
        end
        if (4'(attr + 1) >= nplanes_q) begin
          result = '0;
        end
        attr_o[lane][attr] = result;
      end
    end
  end

  assign attr_valid_o = ctl_q[Stages].quad;

  always_comb begin
    idle_o = 1'b1;
    for (int stage = 1; stage <= Stages; stage++) begin
      if (ctl_q[stage].quad || ctl_q[stage].first || ctl_q[stage].second) begin
        idle_o = 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({quad_i, first_probe_i, second_probe_i}));
  // Plane registers are read until the third stage of their primitive
  a_probes_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_probe_i |-> !ctl_q[1].first && !ctl_q[2].first);
  a_second_follows : assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_probe_i |-> ctl_q[1].first);
  a_nplanes_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_probe_i |-> nplanes_i <= 4'(MaxAttrs + 1));
  a_ref_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_i || first_probe_i || second_probe_i |->
    (ref_x_i != {1'b1, (RefW - 1)'(0)}) && (ref_y_i != {1'b1, (RefW - 1)'(0)}));
  a_out_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_valid_o |-> !$isunknown(attr_o));
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !attr_valid_o);
`endif

endmodule
