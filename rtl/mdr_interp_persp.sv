// Perspective-correct attribute evaluation for one quad per cycle.
module mdr_interp_persp
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  localparam int unsigned Lanes  = 4,
  localparam int unsigned Planes = MaxAttrs + 1,
  localparam int unsigned PosW   = 21
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   stall_i,
  input  logic                                   prim_load_i,
  input  mdr_persp_plane_t [Planes-1:0]          planes_i,
  input  logic [3:0]                             nplanes_i,
  input  logic [DataW-1:0]                       geom_i,
  input  logic [1:0]                             kind_i,
  input  logic                                   in_valid_i,
  input  logic [Lanes-1:0][2*PosW-1:0]           pos_i,
  output logic                                   out_valid_o,
  output logic [Lanes-1:0][MaxAttrs-1:0][31:0]   attr_o
);

  // Result of in_valid_i in cycle t appears in cycle t + Latency
  localparam int unsigned Latency    = PerspLatency;
  localparam int unsigned RecipDelay = 7;
  localparam int unsigned QDelay     = RecipDelay + 1;
  localparam int unsigned ClampStage = Latency - 2;

  typedef logic [Planes-1:0][31:0]  plane_word_t;
  typedef fp_raw_t [Planes-1:0]     plane_raw_t;
  typedef logic signed [PosW-1:0]   pos_t;

  logic enable;

  assign enable = !stall_i;

  // CONTROL PIPELINE
  // A prim load injects a probe that evaluates the planes at the vertices,
  // in the cycle that the load leaves free, to find the clamp range.
  logic [Latency-1:0] valid_q;
  logic [ClampStage:0] probe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      probe_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
      probe_q <= {probe_q[ClampStage-1:0], prim_load_i};
    end
  end

  logic [3:0] nplanes_q [Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Latency; stage++) begin
        nplanes_q[stage] <= '0;
      end
    end else if (enable) begin
      if (prim_load_i) begin
        nplanes_q[0] <= nplanes_i;
      end
      for (int stage = 1; stage < Latency; stage++) begin
        nplanes_q[stage] <= nplanes_q[stage-1];
      end
    end
  end

  // PROBE POSITIONS
  // Only the vertex fields and the point flag of the geometry are used
  // verilator lint_off UNUSEDSIGNAL
  mdr_tri_geom_t  tri_geom;
  mdr_line_geom_t line_geom;
  // verilator lint_on UNUSEDSIGNAL
  pos_t [Lanes-1:0] probe_dx;
  pos_t [Lanes-1:0] probe_dy;

  assign tri_geom  = mdr_tri_geom_t'(geom_i);
  assign line_geom = mdr_line_geom_t'(geom_i);

  always_comb begin
    probe_dx = '0;
    probe_dy = '0;
    if (kind_i == RecTri) begin
      probe_dx[1] = PosW'(tri_geom.x1) - PosW'(tri_geom.x0);
      probe_dy[1] = PosW'(tri_geom.y1) - PosW'(tri_geom.y0);
      probe_dx[2] = PosW'(tri_geom.x2) - PosW'(tri_geom.x0);
      probe_dy[2] = PosW'(tri_geom.y2) - PosW'(tri_geom.y0);
    end else if (!line_geom.point) begin
      probe_dx[1] = PosW'(line_geom.x1) - PosW'(line_geom.x0);
      probe_dy[1] = PosW'(line_geom.y1) - PosW'(line_geom.y0);
    end
  end

  // STAGE 0: INPUT
  mdr_persp_plane_t [Planes-1:0] plane_q;
  pos_t [Lanes-1:0]              dx0_q;
  pos_t [Lanes-1:0]              dy0_q;

  always_ff @(posedge clk_i) begin
    if (enable) begin
      if (prim_load_i) begin
        plane_q <= planes_i;
        dx0_q   <= probe_dx;
        dy0_q   <= probe_dy;
      end else begin
        for (int lane = 0; lane < Lanes; lane++) begin
          dx0_q[lane] <= pos_i[lane][PosW-1:0];
          dy0_q[lane] <= pos_i[lane][2*PosW-1:PosW];
        end
      end
    end
  end

  // STAGES 1 TO 6: PLANE EVALUATION
  // v0 + gx*dX + gy*dY, each product and sum rounded to binary32
  plane_raw_t  [Lanes-1:0] prod_x1_q;
  plane_raw_t  [Lanes-1:0] prod_y1_q;
  plane_word_t [Lanes-1:0] term_x2_q;
  plane_word_t [Lanes-1:0] term_y2_q;
  plane_raw_t  [Lanes-1:0] sum_xy3_q;
  plane_word_t [Lanes-1:0] sum_xy4_q;
  plane_raw_t  [Lanes-1:0] sum5_q;
  plane_word_t [Lanes-1:0] value6_q;
  plane_word_t             v0_q [1:4];

  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int plane = 0; plane < Planes; plane++) begin
        v0_q[1][plane] <= plane_q[plane].v0;
      end
      for (int stage = 2; stage <= 4; stage++) begin
        v0_q[stage] <= v0_q[stage-1];
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int plane = 0; plane < Planes; plane++) begin
          prod_x1_q[lane][plane] <= fp_mul_int_raw(plane_q[plane].gx, 24'(signed'(dx0_q[lane])));
          prod_y1_q[lane][plane] <= fp_mul_int_raw(plane_q[plane].gy, 24'(signed'(dy0_q[lane])));
          term_x2_q[lane][plane] <= fp_round(prod_x1_q[lane][plane]);
          term_y2_q[lane][plane] <= fp_round(prod_y1_q[lane][plane]);
          sum_xy3_q[lane][plane] <= fp_add_raw(term_x2_q[lane][plane], term_y2_q[lane][plane]);
          sum_xy4_q[lane][plane] <= fp_round(sum_xy3_q[lane][plane]);
          sum5_q[lane][plane]    <= fp_add_raw(v0_q[4][plane], sum_xy4_q[lane][plane]);
          value6_q[lane][plane]  <= fp_round(sum5_q[lane][plane]);
        end
      end
    end
  end

  // STAGES 7 TO 13: RECIPROCAL OF RHW
  // The reciprocal input always has its leading one at bit 23, so the
  // reciprocal skips its search for it and its exponent output is left open.
  logic [Lanes-1:0]            recip_valid;
  logic [Lanes-1:0][31:0]      recip_r;
  // verilator lint_off UNUSEDSIGNAL
  logic [Lanes-1:0][5:0]       recip_e;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_recip
    logic [47:0] mant;

    // Zero and denormal rhw still get a non-zero input; their result is
    // replaced by infinity below.
    assign mant = {24'd0, 1'b1, value6_q[lane][0][22:0]};

    mdr_recip #(
      .FixedMsb(23)
    ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .stall_i(stall_i),
      .valid_i(valid_q[6]),
      .a_i    (mant),
      .valid_o(recip_valid[lane]),
      .r_o    (recip_r[lane]),
      .e_o    (recip_e[lane])
    );
  end

  // Values and the sign and exponent of rhw wait for the reciprocal
  plane_word_t [Lanes-1:0] value_q [7:6+QDelay];

  always_ff @(posedge clk_i) begin
    if (enable) begin
      value_q[7] <= value6_q;
      for (int stage = 8; stage <= 6 + QDelay; stage++) begin
        value_q[stage] <= value_q[stage-1];
      end
    end
  end

  // STAGE 14: RECIPROCAL TO BINARY32
  // r approximates 2^31 / m for rhw = m * 2^E, so 1/rhw = r * 2^(-31 - E)
  logic [Lanes-1:0][31:0] rcp14_q;

  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        fp_raw_t    raw;
        logic [31:0] rhw;
        rhw      = value_q[6+RecipDelay][lane][0];
        raw.nan  = fp_is_nan(rhw);
        raw.infinite = fp_is_zero(rhw);
        raw.zero = fp_is_inf(rhw);
        raw.sign = rhw[31];
        raw.exp  = FpExpW'(15 + 127) - FpExpW'(signed'({4'd0, rhw[30:23]}));
        raw.mant = FpRawW'(recip_r[lane]);
        rcp14_q[lane] <= fp_round(raw);
      end
    end
  end

  // STAGES 15 AND 16: DIVISION
  plane_raw_t  [Lanes-1:0] quot15_q;
  plane_word_t [Lanes-1:0] attr16_q;

  always_ff @(posedge clk_i) begin
    if (enable) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int plane = 1; plane < Planes; plane++) begin
          quot15_q[lane][plane] <= fp_mul_raw(value_q[6+QDelay][lane][plane], rcp14_q[lane]);
          attr16_q[lane][plane] <= fp_round(quot15_q[lane][plane]);
        end
        quot15_q[lane][0] <= '0;
        attr16_q[lane][0] <= '0;
      end
    end
  end

  // STAGE 17: CLAMP
  // The probe carries the vertex values in lanes 0 to 2 (lane 3 repeats v0)
  // and leaves the range for the quads of its primitive behind it.
  plane_word_t range_lo_q;
  plane_word_t range_hi_q;
  logic [Lanes-1:0][MaxAttrs-1:0][31:0] attr_q;

  function automatic logic [31:0] fp_min(input logic [31:0] a, input logic [31:0] b);
    return fp_less(b, a) ? b : a;
  endfunction

  function automatic logic [31:0] fp_max(input logic [31:0] a, input logic [31:0] b);
    return fp_less(a, b) ? b : a;
  endfunction

  always_ff @(posedge clk_i) begin
    if (enable) begin
      if (probe_q[ClampStage]) begin
        for (int plane = 1; plane < Planes; plane++) begin
          range_lo_q[plane] <= fp_min(fp_min(attr16_q[0][plane], attr16_q[1][plane]),
                                      attr16_q[2][plane]);
          range_hi_q[plane] <= fp_max(fp_max(attr16_q[0][plane], attr16_q[1][plane]),
                                      attr16_q[2][plane]);
        end
        range_lo_q[0] <= '0;
        range_hi_q[0] <= '0;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int attr = 0; attr < MaxAttrs; attr++) begin
          logic [31:0] value;
          value = attr16_q[lane][attr+1];
          if (fp_less(value, range_lo_q[attr+1])) begin
            value = range_lo_q[attr+1];
          end
          if (fp_less(range_hi_q[attr+1], value)) begin
            value = range_hi_q[attr+1];
          end
          if (4'(attr + 1) >= nplanes_q[ClampStage]) begin
            value = '0;
          end
          attr_q[lane][attr] <= value;
        end
      end
    end
  end

  assign out_valid_o = valid_q[Latency-1];
  assign attr_o      = attr_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  a_load_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(prim_load_i && in_valid_i && !stall_i));
  a_nplanes_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_load_i && !stall_i |-> nplanes_i <= 4'(Planes));
  a_recip_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recip_valid == {Lanes{valid_q[6+RecipDelay]}});
  a_out_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown(attr_o));
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !out_valid_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
