// Line setup gradients: reciprocal of the squared length, then depth, color and perspective gradients.
module mdr_line_back
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  parameter int unsigned  Tags    = 8,    // a power of two
  parameter int unsigned  DqSlots = 12,
  localparam int unsigned TagW    = $clog2(Tags),
  localparam int unsigned DqW     = $clog2(DqSlots),
  localparam int unsigned LW      = 43,
  localparam int unsigned Lanes   = 3,    // perspective planes of one slot
  localparam int unsigned Planes  = 9,
  localparam int unsigned PairW   = 64,   // gy and gx of one plane
  localparam int unsigned DcW     = 9,    // signed difference of two color channels
  localparam int unsigned InvW    = 24    // shift and mantissa of the inverse length
) (
  input  logic                     clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Slot leaving stage 2
  input  logic                     in_valid_i,
  input  logic                     in_first_i,
  input  logic                     in_last_i,
  input  logic [1:0]               in_group_i,
  input  logic [TagW-1:0]          in_tag_i,
  input  logic [DqW-1:0]           in_dq_idx_i,
  input  logic [LW-1:0]            in_len2_i,      // at least 1
  input  logic signed [SubW:0]     in_dx_i,
  input  logic signed [SubW:0]     in_dy_i,
  input  logic signed [ZW:0]       in_dz_i,
  input  logic [3:0][DcW-1:0]      in_dc_i,
  input  fp_raw_t [Lanes-1:0]      in_dq_i,        // unrounded, rounded here a cycle later
  input  logic                     in_shade_ext_i,
  input  logic                     in_smooth_i,
  input  logic [3:0]               in_nplanes_i,

  // Writes of the late half of a record
  output logic                     out_valid_o,
  output logic                     out_full_o,     // the whole entry, else the enabled planes
  output logic                     out_last_o,
  output logic [TagW-1:0]          out_tag_o,
  output logic signed [ZGradW-1:0] out_zgx_o,
  output logic signed [ZGradW-1:0] out_zgy_o,
  output logic [Planes-1:0][PairW-1:0] out_grad_o,     // gy, gx of each plane, or of the colors from bit 0
  output logic [Planes-1:0]        out_grad_en_o,
  output logic [InvW-1:0]          out_inv_o,
  output logic                     idle_o
);

  localparam int unsigned TW         = 53;   // DX * r
  localparam int unsigned SumW       = 80;
  localparam int unsigned CSumW      = 64;
  localparam int unsigned RecipDelay = 10;   // reciprocal latency
  localparam int unsigned InvStage   = 2;    // control stage that meets the inverse length

  typedef struct packed {
    logic            valid;
    logic            first;
    logic            last;
    logic [1:0]      group;
    logic [TagW-1:0] tag;
    logic [DqW-1:0]  dq_idx;
  } ctrl_t;

  // PER-LINE STATE
  // Held by record tag from stage 2 until the gradients are formed. A tag
  // returns only once its record has left, so an entry is never overwritten early.
  logic signed [SubW:0] line_dx_q      [Tags];
  logic signed [SubW:0] line_dy_q      [Tags];
  logic signed [ZW:0]   line_dz_q      [Tags];
  logic [3:0][DcW-1:0]  line_dc_q      [Tags];
  logic                 line_shade_q   [Tags];
  logic                 line_smooth_q  [Tags];
  logic [3:0]           line_nplanes_q [Tags];
  logic [InvW-1:0]      line_inv_q     [Tags];

  // PER-SLOT PLANE DELTAS
  // At most DqSlots slots lie between stage 2 and their read behind the reciprocal.
  // They are rounded and written from the first control stage, long before the read.
  logic [Lanes-1:0][31:0] slot_dq_q [DqSlots];
  fp_raw_t [Lanes-1:0]    dq_raw_q;
  logic [Lanes-1:0][31:0] dq_round;

  ctrl_t ctrl_q [RecipDelay];
  logic  [15:0] inv_mant;
  logic  [7:0]  inv_shift;

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_first_i) begin
      line_dx_q[in_tag_i]      <= in_dx_i;
      line_dy_q[in_tag_i]      <= in_dy_i;
      line_dz_q[in_tag_i]      <= in_dz_i;
      line_dc_q[in_tag_i]      <= in_dc_i;
      line_shade_q[in_tag_i]   <= in_shade_ext_i;
      line_smooth_q[in_tag_i]  <= in_smooth_i;
      line_nplanes_q[in_tag_i] <= in_nplanes_i;
    end
    if (ctrl_q[InvStage].valid && ctrl_q[InvStage].first) begin
      line_inv_q[ctrl_q[InvStage].tag] <= {inv_shift, inv_mant};
    end
    dq_raw_q <= in_dq_i;
    for (int unsigned s = 0; s < DqSlots; s++) begin
      if (ctrl_q[0].valid && (ctrl_q[0].dq_idx == DqW'(s))) begin
        slot_dq_q[s] <= dq_round;
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      dq_round[j] = fp_round(dq_raw_q[j]);
    end
  end

  // RECIPROCAL AND INVERSE LENGTH
  logic        recip_valid;
  logic [31:0] recip_r;
  logic [5:0]  recip_e;

  mdr_recip u_recip (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .stall_i(1'b0),
    .valid_i(in_valid_i && in_first_i),
    .a_i    (48'(in_len2_i)),
    .valid_o(recip_valid),
    .r_o    (recip_r),
    .e_o    (recip_e)
  );

  mdr_line_rsqrt #(
    .InW(LW)
  ) u_rsqrt (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(1'b1),
    .valid_i (in_valid_i && in_first_i && in_smooth_i),
    .l_i     (in_len2_i),
    .mant_o  (inv_mant),
    .shift_o (inv_shift)
  );

  // CONTROL
  // The slots pass the reciprocal in a line of their control bits only.
  ctrl_t in_ctrl;
  ctrl_t r_ctrl;
  ctrl_t b1_ctrl_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The slot's plane deltas are read in stage 1
  ctrl_t b2_ctrl_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    in_ctrl.valid  = in_valid_i;
    in_ctrl.first  = in_first_i;
    in_ctrl.last   = in_last_i;
    in_ctrl.group  = in_group_i;
    in_ctrl.tag    = in_tag_i;
    in_ctrl.dq_idx = in_dq_idx_i;
  end

  assign r_ctrl = ctrl_q[RecipDelay-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < RecipDelay; k++) begin
        ctrl_q[k] <= '0;
      end
      b1_ctrl_q <= '0;
      b2_ctrl_q <= '0;
    end else begin
      ctrl_q[0] <= in_ctrl;
      for (int unsigned k = 1; k < RecipDelay; k++) begin
        ctrl_q[k] <= ctrl_q[k-1];
      end
      b1_ctrl_q <= r_ctrl;
      b2_ctrl_q <= b1_ctrl_q;
    end
  end

  // STAGE 1: products with the reciprocal
  // The axis register holds DX * r for the first slot and DY * r for the second.
  logic signed [TW-1:0] b1_t_q;
  logic signed [TW-1:0] b1_ty_q;
  logic [5:0]           b1_e_q;
  logic signed [SumW-1:0] b1_round_q;   // half of the last kept bit, ahead of the sums
  logic signed [ZW:0]   b1_dz_q;
  logic [3:0][DcW-1:0] b1_dc_q;

  always_ff @(posedge clk_i) begin
    if (r_ctrl.valid && r_ctrl.first) begin
      b1_t_q  <= TW'(line_dx_q[r_ctrl.tag]) * TW'($signed({1'b0, recip_r}));
      b1_ty_q <= TW'(line_dy_q[r_ctrl.tag]) * TW'($signed({1'b0, recip_r}));
      b1_e_q  <= recip_e;
      b1_round_q <= SumW'(1) <<< (14 + recip_e);
      b1_dz_q <= line_dz_q[r_ctrl.tag];
      b1_dc_q <= line_dc_q[r_ctrl.tag];
    end else if (r_ctrl.valid && (r_ctrl.group == 2'd1)) begin
      b1_t_q <= b1_ty_q;
    end
  end

  // STAGE 2: rounded sums, binary32 factors, the slot's plane deltas
  // The first slot of a line forms the x gradients of depth and color and the
  // second the y gradients, so one set of multipliers serves both axes. Color
  // sums and plane deltas share one register, since a line has only one kind.
  logic signed [SumW-1:0]     b2_z_q;
  logic [3:0][CSumW-1:0]      b2_sum_q;    // color sums, or plane deltas
  logic [31:0]                b2_dxl_q;
  logic [31:0]                b2_dyl_q;
  logic [5:0]                 b2_e_q;
  logic                       b2_shade_q;
  logic                       b2_smooth_q;
  logic [3:0]                 b2_nplanes_q;
  logic [InvW-1:0]            b2_inv_q;
  logic signed [SumW-1:0]     b1_round;
  logic signed [DcW+TW-1:0]   b1_cprod [4];
  logic [3:0][CSumW-1:0]      b1_sum;
  logic [Lanes-1:0][31:0]     b1_dq;
  logic                       b1_shade;

  assign b1_round = b1_round_q;
  assign b1_shade = line_shade_q[b1_ctrl_q.tag];

  always_comb begin
    b1_dq = '0;
    for (int unsigned s = 0; s < DqSlots; s++) begin
      if (b1_ctrl_q.dq_idx == DqW'(s)) begin
        b1_dq = slot_dq_q[s];
      end
    end
    for (int unsigned c = 0; c < 4; c++) begin
      b1_cprod[c] = $signed(b1_dc_q[c]) * b1_t_q;
    end
    if (b1_shade) begin
      b1_sum = (4*CSumW)'(b1_dq);
    end else begin
      for (int unsigned c = 0; c < 4; c++) begin
        b1_sum[c] = CSumW'(b1_cprod[c]) + CSumW'(b1_round);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b1_ctrl_q.valid) begin
      b2_z_q       <= SumW'(b1_dz_q) * SumW'(b1_t_q) + b1_round;
      b2_sum_q     <= b1_sum;
      b2_shade_q   <= b1_shade;
      b2_smooth_q  <= line_smooth_q[b1_ctrl_q.tag];
      b2_nplanes_q <= line_nplanes_q[b1_ctrl_q.tag];
      b2_inv_q     <= line_inv_q[b1_ctrl_q.tag];
    end
    if (b1_ctrl_q.valid && b1_ctrl_q.first) begin
      b2_dxl_q <= fp_from_int(64'(b1_t_q), 31 + int'(b1_e_q));
      b2_dyl_q <= fp_from_int(64'(b1_ty_q), 31 + int'(b1_e_q));
      b2_e_q   <= b1_e_q;
    end
  end

  // OUTPUT: clamped gradients toward the record store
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

  // The x gradients and the first planes of a line wait a cycle for its
  // second slot, so that the late half is written once for most lines. The
  // planes are held before the plane count clears the unused ones, to keep the
  // count off the path through the multipliers.
  logic signed [ZGradW-1:0]    b2_zg;
  logic [3:0][CGradW-1:0]      b2_color;
  logic [Lanes-1:0][PairW-1:0] b2_product;     // gy, gx of the slot's planes
  logic [Lanes-1:0][PairW-1:0] b2_lanes;       // the same, zero past the last plane
  logic [Lanes-1:0]            b2_lane_en;
  logic [Lanes-1:0][31:0]      b2_dq;
  logic                        b2_hold;
  logic signed [ZGradW-1:0]    hold_zg_q;
  logic [Lanes-1:0][PairW-1:0] hold_lanes_q;   // planes 0 to 2, or the x color gradients from bit 0
  logic [3:0][CGradW-1:0]      hold_color;
  logic [8*CGradW-1:0]         color_bits;     // gy, gx of each color channel

  assign b2_dq      = (Lanes*32)'(b2_sum_q);
  assign b2_hold    = b2_ctrl_q.valid && b2_ctrl_q.first && !b2_ctrl_q.last;
  assign hold_color = (4*CGradW)'(hold_lanes_q);

  always_comb begin
    b2_zg = clamp_z(b2_z_q >>> (15 + b2_e_q));
    for (int unsigned c = 0; c < 4; c++) begin
      b2_color[c] = clamp_c($signed(b2_sum_q[c]) >>> (15 + b2_e_q));
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      b2_product[j] = {fp_mul_fast(b2_dq[j], b2_dyl_q), fp_mul_fast(b2_dq[j], b2_dxl_q)};
      b2_lane_en[j] = 4'(3 * b2_ctrl_q.group + 2'(j)) < b2_nplanes_q;
      b2_lanes[j]   = b2_lane_en[j] ? b2_product[j] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b2_hold) begin
      hold_zg_q    <= b2_zg;
      hold_lanes_q <= b2_shade_q ? b2_product : (Lanes*PairW)'(b2_color);
    end
  end

  // A write of the whole entry comes from the second slot, or from the only
  // slot of a point or an empty token. A third slot writes its own planes.
  always_comb begin
    out_zgx_o     = b2_ctrl_q.first ? b2_zg : hold_zg_q;
    out_zgy_o     = b2_ctrl_q.first ? '0 : b2_zg;
    out_grad_o    = '0;
    out_grad_en_o = '0;
    color_bits    = '0;
    if (b2_shade_q) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        out_grad_o[j] = b2_ctrl_q.first ? b2_lanes[j] :
                        (4'(j) < b2_nplanes_q) ? hold_lanes_q[j] : '0;
        for (int unsigned g = 1; g < 3; g++) begin
          if (b2_ctrl_q.group == 2'(g)) begin
            out_grad_o[3*g+j]    = b2_lanes[j];
            out_grad_en_o[3*g+j] = 1'b1;
          end
        end
      end
    end else begin
      for (int unsigned c = 0; c < 4; c++) begin
        color_bits[2*CGradW*c+:CGradW]        = b2_ctrl_q.first ? b2_color[c] : hold_color[c];
        color_bits[2*CGradW*c+CGradW+:CGradW] = b2_ctrl_q.first ? '0 : b2_color[c];
      end
      out_grad_o = (Planes*PairW)'(color_bits);
    end
  end

  assign out_valid_o = b2_ctrl_q.valid && (!b2_ctrl_q.first || b2_ctrl_q.last);
  assign out_full_o  = b2_ctrl_q.first || (b2_ctrl_q.group == 2'd1);
  assign out_last_o  = b2_ctrl_q.last;
  assign out_tag_o   = b2_ctrl_q.tag;
  assign out_inv_o   = b2_smooth_q ? b2_inv_q : '0;

  always_comb begin
    idle_o = !b1_ctrl_q.valid && !b2_ctrl_q.valid;
    for (int unsigned k = 0; k < RecipDelay; k++) begin
      idle_o = idle_o && !ctrl_q[k].valid;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_recip_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recip_valid == (r_ctrl.valid && r_ctrl.first));
  a_dq_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> 32'(in_dq_idx_i) < DqSlots);
  a_group_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> in_group_i != 2'd3);
  a_first_group : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_first_i |-> in_group_i == '0);
`endif

endmodule
