// One perspective plane evaluated at the reference point of a quad and reached at each pixel by pre-scaled offsets.
module mdr_interp_persp_plane
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  localparam int unsigned Lanes = 4,
  localparam int unsigned Guard = 6,           // bits kept below a gradient's mantissa
  localparam int unsigned FixW  = 25 + Guard,  // gradient on the plane's fixed-point grid, signed
  localparam int unsigned OffW  = FixW + 6,    // pixel offset, up to 48 gradients, signed
  localparam int unsigned WinW  = 40,          // alignment window of the lane sum
  localparam int unsigned TopW  = 10           // biased exponent of the window top, with headroom
) (
  input  logic                   clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                   rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Primitive slot entering stage 1
  input  logic                   load_i,
  input  mdr_persp_plane_t       plane_i,

  // Slot entering stage 1: offset of its reference point from v0 in 1/16 pixel
  input  logic [31:0]            ref_x_i,
  input  logic [31:0]            ref_y_i,

  // Primitive slot in stages 2 and 3
  input  logic                   prim_s2_i,
  input  logic                   prim_s3_i,
  input  logic [3:0][7:0]        sample_pos_i,   // of the primitive's draw, for stage 3

  // Stage 3: evaluation point per lane (0 centre, 1 + s sample s), vertex probes
  input  logic [Lanes-1:0][2:0]  point_s3_i,
  input  logic                   probe_s3_i,
  // Stage 5: first probe, whose lane 1 takes v0
  input  logic                   first_probe_s5_i,

  output logic [Lanes-1:0][31:0] value_o
);

  typedef logic signed [FixW-1:0] fix_t;
  typedef logic signed [OffW-1:0] off_t;

  // PRIMITIVE PLANE
  logic [31:0] v0_q;
  logic [31:0] gx_q;
  logic [31:0] gy_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      v0_q <= plane_i.v0;
      gx_q <= plane_i.gx;
      gy_q <= plane_i.gy;
    end
  end

  // STAGE 1: GRADIENT PRODUCTS
  // Each plane keeps its own copy of the reference point, to keep the
  // multipliers of nine planes off one wide net. The offsets are integers of
  // 22 bits, so their two lowest mantissa bits are zero.
  // verilator lint_off UNUSEDSIGNAL
  // The two lowest mantissa bits of an integer offset are zero
  logic [31:0] ref_x_q;
  logic [31:0] ref_y_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] prod_x_q;
  logic [31:0] prod_y_q;

  always_ff @(posedge clk_i) begin
    ref_x_q  <= ref_x_i;
    ref_y_q  <= ref_y_i;
    prod_x_q <= fp_mul(gx_q, {ref_x_q[31:2], 2'b00});
    prod_y_q <= fp_mul(gy_q, {ref_y_q[31:2], 2'b00});
  end

  // STAGE 2: SUM OF THE PRODUCTS
  logic [31:0] sum_q;
  logic [31:0] v0_base_q;  // v0 of the primitive in stage 3

  always_ff @(posedge clk_i) begin
    sum_q <= fp_add(prod_x_q, prod_y_q);
    if (prim_s2_i) begin
      v0_base_q <= v0_q;
    end
  end

  // STAGES 2 AND 3: OFFSET TABLE
  // The gradients go onto one fixed-point grid with the larger exponent, so
  // that every pixel and sample offset is an exact integer sum of them. The
  // grid is built in stage 2 and the sample offsets in stage 3.
  function automatic fix_t to_grid(input logic [31:0] value, input logic [7:0] grid_exp);
    logic [7:0]        shift;
    logic [FixW-2:0]   mag;
    if (fp_is_zero(value)) begin
      return '0;
    end
    shift = grid_exp - value[30:23];
    mag   = (FixW-1)'({1'b1, value[22:0]}) << Guard;
    mag   = (shift >= 8'(FixW - 1)) ? '0 : (mag >> shift);
    return value[31] ? -fix_t'({1'b0, mag}) : fix_t'({1'b0, mag});
  endfunction

  logic [7:0] exp_x;
  logic [7:0] exp_y;
  logic [7:0] grid_exp;

  assign exp_x    = fp_is_zero(gx_q) ? 8'd0 : gx_q[30:23];
  assign exp_y    = fp_is_zero(gy_q) ? 8'd0 : gy_q[30:23];
  assign grid_exp = (exp_x > exp_y) ? exp_x : exp_y;

  fix_t       grid_x_q;      // stage 3 copies, for the sample offsets
  fix_t       grid_y_q;
  logic [7:0] grid_exp_s3_q;
  logic       grid_bad_s3_q;

  always_ff @(posedge clk_i) begin
    if (prim_s2_i) begin
      grid_x_q      <= to_grid(gx_q, grid_exp);
      grid_y_q      <= to_grid(gy_q, grid_exp);
      grid_exp_s3_q <= grid_exp;
      grid_bad_s3_q <= fp_is_nan(gx_q) || fp_is_inf(gx_q) || fp_is_nan(gy_q) || fp_is_inf(gy_q);
    end
  end

  off_t [3:0] sample_off;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      logic signed [4:0] off_x;
      logic signed [4:0] off_y;
      off_x = $signed({1'b0, sample_pos_i[s][3:0]}) - 5'sd8;
      off_y = $signed({1'b0, sample_pos_i[s][7:4]}) - 5'sd8;
      sample_off[s] = OffW'(grid_x_q) * OffW'(off_x) + OffW'(grid_y_q) * OffW'(off_y);
    end
  end

  // STAGE 3: REFERENCE VALUE AND LANE OFFSETS
  // Each lane offset is normalized here, so that stage 4 aligns it with the
  // reference value by its own magnitude. A steep plane then costs the
  // reference value no precision in a lane whose offset is small.
  logic [31:0]          base_q;
  fix_t                 grad_x_fix_q;
  fix_t                 grad_y_fix_q;
  off_t [3:0]           sample_off_q;  // per sample, from the pixel centre
  logic [7:0]           grid_exp_q;    // larger gradient exponent, biased
  logic                 grid_bad_q;    // a gradient is infinite or NaN

  always_ff @(posedge clk_i) begin
    base_q <= fp_add(v0_base_q, sum_q);
    if (prim_s3_i) begin
      grad_x_fix_q <= grid_x_q;
      grad_y_fix_q <= grid_y_q;
      sample_off_q <= sample_off;
      grid_exp_q   <= grid_exp_s3_q;
      grid_bad_q   <= grid_bad_s3_q;
    end
  end

  function automatic logic [5:0] sign_bits(input off_t value);
    logic [5:0] count;
    logic       found;
    count = 6'(OffW - 1);
    found = 1'b0;
    for (int bit_idx = OffW - 2; bit_idx >= 0; bit_idx--) begin
      if (!found && (value[bit_idx] != value[OffW-1])) begin
        count = 6'(OffW - 2 - bit_idx);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  off_t [3:0]             pixel_off;
  off_t [Lanes-1:0]       lane_off_q;    // normalized, first magnitude bit at OffW - 2
  logic [Lanes-1:0][TopW-1:0] lane_top_q;
  logic [Lanes-1:0]       lane_zero_q;
  logic                   lane_bad_q;

  always_comb begin
    pixel_off[0] = '0;
    pixel_off[1] = OffW'(grad_x_fix_q) <<< 4;
    pixel_off[2] = OffW'(grad_y_fix_q) <<< 4;
    pixel_off[3] = (OffW'(grad_x_fix_q) + OffW'(grad_y_fix_q)) <<< 4;
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      off_t       offset;
      logic [5:0] shift;
      offset = pixel_off[lane];
      if (point_s3_i[lane] != 3'd0) begin
        offset = pixel_off[lane] + sample_off_q[2'(point_s3_i[lane] - 3'd1)];
      end
      shift = sign_bits(offset);
      lane_off_q[lane]  <= offset <<< shift;
      lane_top_q[lane]  <= TopW'(grid_exp_q) + TopW'(Guard) - TopW'(shift);
      lane_zero_q[lane] <= probe_s3_i || (offset == '0);
    end
    lane_bad_q <= grid_bad_q && !probe_s3_i;
  end

  // STAGE 4: LANE SUMS
  // The reference value and a lane offset are aligned in a window whose top
  // is the larger of their top exponents. Bits below the window are dropped,
  // 14 bits under the result's precision.
  logic signed [Lanes-1:0][WinW:0] lane_sum_q;
  logic [Lanes-1:0][TopW-1:0]      top_q;
  logic                            inf_q;        // reference value infinite
  logic                            inf_sign_q;
  logic                            nan_q;

  logic signed [Lanes-1:0][WinW:0] lane_sum;
  logic [Lanes-1:0][TopW-1:0]      top;

  always_comb begin
    logic [TopW-1:0] top_base;
    logic [WinW-1:0] base_mag;

    top_base = TopW'(fp_is_zero(base_q) ? 8'd0 : base_q[30:23]);
    base_mag = fp_is_zero(base_q) ? '0 : WinW'({1'b1, base_q[22:0], 15'd0});
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [TopW-1:0]        top_off;
      logic [TopW-1:0]        base_shift;
      logic [TopW-1:0]        off_shift;
      logic [WinW-1:0]        base_lane;
      logic signed [WinW:0]   base_aligned;
      logic signed [WinW-1:0] off_aligned;
      top_off    = lane_zero_q[lane] ? '0 : lane_top_q[lane];
      top[lane]  = (top_base > top_off) ? top_base : top_off;
      base_shift = top[lane] - top_base;
      off_shift  = top[lane] - top_off;
      base_lane  = (base_shift >= TopW'(WinW)) ? '0 : (base_mag >> base_shift);
      base_aligned = base_q[31] ? -$signed({1'b0, base_lane}) : $signed({1'b0, base_lane});
      off_aligned = lane_zero_q[lane] ? '0 : $signed({lane_off_q[lane], 3'd0});
      off_aligned = (off_shift >= TopW'(WinW)) ? (off_aligned >>> (WinW - 1)) :
                                                 (off_aligned >>> off_shift);
      lane_sum[lane] = base_aligned + (WinW+1)'(off_aligned);
    end
  end

  always_ff @(posedge clk_i) begin
    lane_sum_q <= lane_sum;
    top_q      <= top;
    inf_q      <= fp_is_inf(base_q);
    inf_sign_q <= base_q[31];
    nan_q      <= fp_is_nan(base_q) || lane_bad_q;
  end

  // STAGE 5: NORMALIZE AND ROUND
  function automatic logic [5:0] lzc_window(input logic [WinW-1:0] value);
    logic [5:0] count;
    logic       found;
    count = 6'(WinW);
    found = 1'b0;
    for (int bit_idx = WinW - 1; bit_idx >= 0; bit_idx--) begin
      if (!found && value[bit_idx]) begin
        count = 6'(WinW - 1 - bit_idx);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  function automatic logic [31:0] lane_round(input logic signed [WinW:0] sum,
                                             input logic [TopW-1:0] top_exp);
    logic                     sign;
    logic [WinW-1:0]          mag;
    logic [5:0]               lz;
    logic [WinW-2:0]          norm;   // below the leading one
    logic signed [TopW+1:0]   exp_r;
    logic                     round_up;
    logic [23:0]              frac_inc;
    sign = sum[WinW];
    mag  = sign ? WinW'(-sum) : WinW'(sum);
    if (mag == '0) begin
      return 32'd0;
    end
    lz       = lzc_window(mag);
    norm     = (WinW-1)'(mag << lz);
    round_up = norm[15] && ((norm[14:0] != '0) || norm[16]);
    frac_inc = {1'b0, norm[38:16]} + 24'(round_up);
    exp_r    = $signed({2'b00, top_exp}) + (TopW+2)'(1) - (TopW+2)'(lz) +
               (TopW+2)'(frac_inc[23]);
    if (exp_r >= (TopW+2)'(255)) begin
      return {sign, 8'hff, 23'd0};
    end
    if (exp_r <= (TopW+2)'(0)) begin
      return {sign, 31'd0};
    end
    return {sign, exp_r[7:0], frac_inc[22:0]};
  endfunction

  logic [Lanes-1:0][31:0] value_q;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (nan_q) begin
        value_q[lane] <= FpQNaN;
      end else if (inf_q) begin
        value_q[lane] <= {inf_sign_q, 8'hff, 23'd0};
      end else begin
        value_q[lane] <= lane_round(lane_sum_q[lane], top_q[lane]);
      end
    end
    if (first_probe_s5_i) begin
      value_q[1] <= v0_base_q;
    end
  end

  assign value_o = value_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The table and v0 of a primitive are read until its third stage, so
  // primitives enter at least three cycles apart.
  a_load_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> !prim_s2_i);
  a_stages_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_s2_i |-> !prim_s3_i);
  a_point_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !probe_s3_i |-> (point_s3_i[0] <= 3'd4) && (point_s3_i[1] <= 3'd4) &&
                    (point_s3_i[2] <= 3'd4) && (point_s3_i[3] <= 3'd4));
`endif

endmodule
