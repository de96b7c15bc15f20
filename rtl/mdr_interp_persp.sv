// Perspective-correct attributes of one quad a clock, clamped to the primitive's vertex range.
module mdr_interp_persp
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  localparam int unsigned Lanes   = 4,
  localparam int unsigned Stages  = 9,   // slot in, attributes out of the last stage
  localparam int unsigned RcpFrac   = 16,  // fraction bits of the reciprocal
  localparam int unsigned ValueFrac = 17   // fraction bits of a value into the product
) (
  input  logic                            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic                            rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Slot entering stage 1: a quad, or a primitive's vertex probes
  input  logic                            quad_i,
  input  logic                            first_probe_i,   // primitive: loads its planes, probes v1 and v0
  input  logic                            second_probe_i,  // probes v2 of the primitive before
  input  logic [31:0]                     ref_x_i,         // binary32 offset from v0, 1/16 pixel
  input  logic [31:0]                     ref_y_i,
  input  logic [Lanes-1:0][2:0]           point_i,         // 0 centre, 1 + s sample s
  input  logic [3:0]                      nplanes_i,       // with the first probe
  input  mdr_persp_plane_t                rhw_plane_i,     // with the first probe
  input  logic [3:0][7:0]                 sample_pos_i,    // with the first probe

  // Attribute planes of the primitive whose first probe entered two cycles before
  input  mdr_persp_plane_t [MaxAttrs-1:0] attr_planes_i,

  output logic                            attr_valid_o,
  output mdr_attr_quad_t                  attr_o,
  output logic                            idle_o
);

  typedef struct packed {
    logic                  quad;
    logic                  first;
    logic                  second;
    logic [Lanes-1:0][2:0] point;
    logic [3:0]            nplanes;
  } ctl_t;

  // CONTROL PIPELINE
  // The plane of 1/w runs two stages ahead of the attribute planes, which
  // meet its reciprocal in stage 8.
  ctl_t ctl_q [1:Stages];
  ctl_t ctl_in;

  assign ctl_in = '{
    quad:    quad_i,
    first:   first_probe_i,
    second:  second_probe_i,
    point:   point_i,
    nplanes: nplanes_i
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

  // REFERENCE POINTS AND SAMPLE POSITIONS
  logic [31:0]     ref_x_q [1:2];
  logic [31:0]     ref_y_q [1:2];
  logic [3:0][7:0] sample_rhw_q;
  logic [3:0][7:0] sample_attr_q;

  always_ff @(posedge clk_i) begin
    ref_x_q[1] <= ref_x_i;
    ref_y_q[1] <= ref_y_i;
    ref_x_q[2] <= ref_x_q[1];
    ref_y_q[2] <= ref_y_q[1];
    if (first_probe_i) begin
      sample_rhw_q <= sample_pos_i;
    end
    if (ctl_q[2].first) begin
      sample_attr_q <= sample_rhw_q;
    end
  end

  // PLANE OF 1/W, STAGES 1 TO 5
  logic [Lanes-1:0][31:0] rhw;

  mdr_interp_persp_plane u_rhw (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .load_i          (first_probe_i),
    .plane_i         (rhw_plane_i),
    .ref_x_i         (ref_x_i),
    .ref_y_i         (ref_y_i),
    .prim_s2_i       (ctl_q[2].first),
    .prim_s3_i       (ctl_q[3].first),
    .sample_pos_i    (sample_rhw_q),
    .point_s3_i      (ctl_q[3].point),
    .probe_s3_i      (ctl_q[3].first || ctl_q[3].second),
    .first_probe_s5_i(ctl_q[5].first),
    .value_o         (rhw)
  );

  // ATTRIBUTE PLANES, STAGES 3 TO 7
  logic [MaxAttrs-1:0][Lanes-1:0][31:0] value;

  for (genvar attr = 0; attr < MaxAttrs; attr++) begin : g_attr
    mdr_interp_persp_plane u_plane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_i          (ctl_q[2].first),
      .plane_i         (attr_planes_i[attr]),
      .ref_x_i         (ref_x_q[2]),
      .ref_y_i         (ref_y_q[2]),
      .prim_s2_i       (ctl_q[4].first),
      .prim_s3_i       (ctl_q[5].first),
      .sample_pos_i    (sample_attr_q),
      .point_s3_i      (ctl_q[5].point),
      .probe_s3_i      (ctl_q[5].first || ctl_q[5].second),
      .first_probe_s5_i(ctl_q[7].first),
      .value_o         (value[attr])
    );
  end

  // RECIPROCAL OF 1/W, STAGES 6 AND 7
  // A table seed and one Newton-Raphson step give 1/m within 2^-16 for the
  // mantissa m of 1/w, well inside the attribute error bound. A mantissa of
  // exactly one is taken as exact, so that w = 1 passes values unchanged.
  typedef logic [127:0][14:0] seed_table_t;

  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int index = 0; index < 128; index++) begin
      table_value[index] = 15'(((2 ** 24) / (257 + 2 * index) + 1) >> 1);
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = seed_table();

  logic [Lanes-1:0][38:0] rcp_prod_q;   // m * seed, 2^38 is one
  logic [Lanes-1:0][14:0] rcp_seed_q;   // 2^15 is one
  logic [Lanes-1:0][7:0]  rcp_exp_q;
  logic [Lanes-1:0]       rcp_sign_q;
  logic [Lanes-1:0]       rcp_one_q;    // mantissa exactly one
  logic [Lanes-1:0]       rcp_zero_q;   // 1/w zero or denormal
  logic [Lanes-1:0]       rcp_inf_q;
  logic [Lanes-1:0]       rcp_nan_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [14:0] seed;
      seed = SeedTable[rhw[lane][22:16]];
      rcp_prod_q[lane] <= 39'({1'b1, rhw[lane][22:0]}) * 39'(seed);
      rcp_seed_q[lane] <= seed;
      rcp_exp_q[lane]  <= rhw[lane][30:23];
      rcp_sign_q[lane] <= rhw[lane][31];
      rcp_one_q[lane]  <= rhw[lane][22:0] == '0;
      rcp_zero_q[lane] <= fp_is_zero(rhw[lane]);
      rcp_inf_q[lane]  <= fp_is_inf(rhw[lane]);
      rcp_nan_q[lane]  <= fp_is_nan(rhw[lane]);
    end
  end

  logic [Lanes-1:0][31:0] rcp_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [39:0]    error;
      logic signed [54:0]    correction;
      // verilator lint_off UNUSEDSIGNAL
      // Only the bits under the leading one are kept
      logic [39:0]           estimate;     // about 2^38 / m, below it
      // verilator lint_on UNUSEDSIGNAL
      logic [RcpFrac-1:0]    frac;
      logic signed [9:0]     exp_r;
      error      = 40'sd1 <<< 38;
      error      = error - $signed({1'b0, rcp_prod_q[lane]});
      correction = 55'($signed({1'b0, rcp_seed_q[lane]})) * 55'(error);
      estimate   = 40'({rcp_seed_q[lane], 23'd0}) + 40'(correction >>> 15);
      if (rcp_one_q[lane]) begin
        frac  = '0;
        exp_r = 10'sd254 - $signed({2'b00, rcp_exp_q[lane]});
      end else if (estimate[37]) begin
        frac  = estimate[36:37-RcpFrac];
        exp_r = 10'sd253 - $signed({2'b00, rcp_exp_q[lane]});
      end else begin
        // Newton-Raphson stays below 1/m, so a mantissa just under two
        // gives an estimate under one half and its leading one at bit 36.
        frac  = estimate[35:36-RcpFrac];
        exp_r = 10'sd252 - $signed({2'b00, rcp_exp_q[lane]});
      end
      if (rcp_nan_q[lane]) begin
        rcp_q[lane] <= FpQNaN;
      end else if (rcp_zero_q[lane]) begin
        rcp_q[lane] <= {rcp_sign_q[lane], 8'hff, 23'd0};
      end else if (rcp_inf_q[lane] || (exp_r <= 10'sd0)) begin
        rcp_q[lane] <= {rcp_sign_q[lane], 31'd0};
      end else begin
        rcp_q[lane] <= {rcp_sign_q[lane], exp_r[7:0], frac, (23 - RcpFrac)'(0)};
      end
    end
  end

  // STAGE 8: ATTRIBUTE TIMES RECIPROCAL
  // The value keeps 17 fraction bits, since the reciprocal carries 16 and the
  // product needs no more than the error bound allows.
  logic [Lanes-1:0][MaxAttrs-1:0][31:0] prod_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int attr = 0; attr < MaxAttrs; attr++) begin
        prod_q[lane][attr] <= fp_mul({value[attr][lane][31:23-ValueFrac], (23 - ValueFrac)'(0)},
                                     rcp_q[lane]);
      end
    end
  end

  // STAGE 9: CLAMP TO THE VERTEX RANGE
  // The first probe leaves the range of v0 and v1 (lanes 1 and 0) and the
  // second widens it by v2, two stages before the primitive's first quad.
  logic [MaxAttrs-1:0][31:0] range_lo_q;
  logic [MaxAttrs-1:0][31:0] range_hi_q;
  logic [3:0]                nplanes_q;

  function automatic logic [31:0] fp_min(input logic [31:0] a, input logic [31:0] b);
    return fp_less(b, a) ? b : a;
  endfunction

  function automatic logic [31:0] fp_max(input logic [31:0] a, input logic [31:0] b);
    return fp_less(a, b) ? b : a;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int attr = 0; attr < MaxAttrs; attr++) begin
      if (ctl_q[Stages].first) begin
        range_lo_q[attr] <= fp_min(prod_q[0][attr], prod_q[1][attr]);
        range_hi_q[attr] <= fp_max(prod_q[0][attr], prod_q[1][attr]);
      end else if (ctl_q[Stages].second) begin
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
  // Plane tables are read until the third stage of their primitive
  a_probes_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_probe_i |-> !ctl_q[1].first && !ctl_q[2].first);
  a_second_follows : assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_probe_i |-> ctl_q[1].first);
  a_nplanes_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_probe_i |-> nplanes_i <= 4'(MaxAttrs + 1));
  a_out_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_valid_o |-> !$isunknown(attr_o));
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !attr_valid_o);
`endif

endmodule
