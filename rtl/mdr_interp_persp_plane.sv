// One perspective plane evaluated at the four lanes of a quad in a fixed-point window aligned once per quad.
module mdr_interp_persp_plane
  import mdr_pkg::*;
#(
  localparam int unsigned Lanes     = 4,
  localparam int unsigned MagW      = 21,         // normalized reference offset
  localparam int unsigned LenW      = 5,          // bit length of a reference offset
  localparam int unsigned Frac      = 34,         // window bits below its top
  localparam int unsigned WinW      = Frac + 3,   // signed sum of four window terms
  localparam int unsigned ProdW     = Frac,       // product bits kept for the window
  localparam int unsigned LaneGuard = 6,          // lane grid bits below the larger gradient
  localparam int unsigned GridW     = 24 + LaneGuard,  // gradient magnitude on the lane grid
  localparam int unsigned LaneW     = 31 + LaneGuard,
  localparam int unsigned LaneFrac  = 30 + LaneGuard,  // lane grid bits below the lane offset bound
  localparam int unsigned ShiftW    = 6,          // aligns a term out of the window entirely
  localparam int unsigned TopW      = 11,         // biased exponent with headroom, signed
  localparam int unsigned MantW     = 20          // lane mantissa with its leading one
) (
  input  logic                             clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                             rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Primitive slot in stages 1 to 4
  input  logic                             prim_s1_i,
  input  mdr_persp_plane_t                 plane_i,        // with prim_s1_i
  input  logic                             prim_s2_i,
  input  logic                             prim_s3_i,
  input  logic                             prim_s4_i,
  input  logic [3:0][7:0]                  sample_pos_i,   // with prim_s3_i and prim_s4_i

  // Stage 2: offset of the evaluation point from the reference vertex, per axis (x, y)
  input  logic [1:0][MagW-1:0]             ref_mag_i,      // leading one at the top
  input  logic [1:0][LenW-1:0]             ref_len_i,      // zero for a zero offset
  input  logic [1:0]                       ref_neg_i,

  // Stage 3: evaluation point per lane (0 centre, 1 + s sample s), vertex probes
  input  logic [Lanes-1:0][2:0]            point_s3_i,
  input  logic                             probe_s3_i,
  // Stage 4: first probe, whose lane 1 takes the reference vertex, and the
  // lanes of a quad in the reference vertex's column (x) and row (y)
  input  logic                             first_probe_s4_i,
  input  logic [1:0][Lanes-1:0]            on_ref_s4_i,

  // Stage 5: lane values
  output logic                             nan_o,
  output logic [Lanes-1:0]                 zero_o,
  output logic [Lanes-1:0]                 neg_o,
  output logic [Lanes-1:0][TopW-1:0]       exp_o,
  output logic [Lanes-1:0][MantW-1:0]      mant_o
);

  typedef logic signed [TopW-1:0] top_t;

  // HELPERS
  function automatic logic [ShiftW-1:0] shift_sat(input top_t top, input top_t term_top);
    top_t diff;
    diff = top - term_top;
    return (diff > top_t'((1 << ShiftW) - 1)) ? '1 : ShiftW'(diff);
  endfunction

  function automatic top_t top_max(input top_t a, input top_t b);
    return (a > b) ? a : b;
  endfunction

  // PRIMITIVE PLANE
  // Loaded with the primitive slot in stage 1, read by stage 2. A zero keeps
  // exponent and mantissa zero.
  logic [2:0][23:0]  mant_q;     // v0, gx, gy
  logic [2:0][7:0]   exp_q;
  logic [2:0]        neg_q;
  logic              bad_q;      // an infinite or NaN term
  top_t              top_lane_q; // bound of every lane offset, zero without gradients

  always_ff @(posedge clk_i) begin
    if (prim_s1_i) begin
      logic [2:0][31:0] word;
      logic [7:0]       grid_exp;
      word = {plane_i.gy, plane_i.gx, plane_i.v0};
      bad_q <= 1'b0;
      for (int term = 0; term < 3; term++) begin
        logic is_zero;
        is_zero        = word[term][30:23] == 8'h00;
        mant_q[term]  <= is_zero ? 24'd0 : {1'b1, word[term][22:0]};
        exp_q[term]   <= word[term][30:23];
        neg_q[term]   <= word[term][31];
        if (word[term][30:23] == 8'hff) begin
          bad_q <= 1'b1;
        end
      end
      grid_exp   = (word[1][30:23] > word[2][30:23]) ? word[1][30:23] : word[2][30:23];
      top_lane_q <= (grid_exp == 8'h00) ? '0 : top_t'({1'b0, grid_exp}) + top_t'(7);
    end
  end

  // Value at the reference vertex for stage 3
  logic [23:0] mant_v_q;
  logic [7:0]  exp_v_q;
  logic        neg_v_q;

  always_ff @(posedge clk_i) begin
    if (prim_s2_i) begin
      mant_v_q <= mant_q[0];
      exp_v_q  <= exp_q[0];
      neg_v_q  <= neg_q[0];
    end
  end

  // LANE GRID
  // The gradients go onto the grid of the larger one with two guard bits, so
  // that every pixel and sample offset is an exact sum of them. The grid
  // magnitudes are built with the primitive in stage 2, and the signed
  // offsets in stages 3 and 4, two samples at a time, all before its first
  // quad reaches stage 3.
  typedef logic signed [LaneW-1:0] lane_t;

  logic [1:0][GridW-1:0] grid_mag_q;     // x, y
  logic [1:0]            grid_neg_q;
  lane_t                 pixel_xy_q;
  lane_t [3:0]           sample_off_q;   // per sample, from the pixel centre

  always_ff @(posedge clk_i) begin
    if (prim_s2_i) begin
      logic [7:0] grid_exp;
      grid_exp = (exp_q[1] > exp_q[2]) ? exp_q[1] : exp_q[2];
      for (int axis = 0; axis < 2; axis++) begin
        logic [7:0] shift;
        shift = grid_exp - exp_q[axis+1];
        grid_mag_q[axis] <= (shift >= 8'(GridW)) ? '0 :
                            ({mant_q[axis+1], (GridW - 24)'(0)} >> shift);
      end
      grid_neg_q <= neg_q[2:1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (prim_s3_i) begin
      lane_t pixel_x;
      lane_t pixel_y;
      pixel_x    = lane_t'({grid_mag_q[0], 4'd0});
      pixel_y    = lane_t'({grid_mag_q[1], 4'd0});
      pixel_xy_q <= (grid_neg_q[0] ? -pixel_x : pixel_x) + (grid_neg_q[1] ? -pixel_y : pixel_y);
    end
    if (prim_s3_i || prim_s4_i) begin
      for (int half = 0; half < 2; half++) begin
        logic [7:0]        pos;
        logic signed [5:0] off_x;
        logic signed [5:0] off_y;
        pos   = sample_pos_i[{prim_s4_i, 1'(half)}];
        off_x = $signed({2'b00, pos[3:0]}) - 6'sd8;
        off_y = $signed({2'b00, pos[7:4]}) - 6'sd8;
        off_x = grid_neg_q[0] ? -off_x : off_x;
        off_y = grid_neg_q[1] ? -off_y : off_y;
        sample_off_q[{prim_s4_i, 1'(half)}] <=
          lane_t'($signed({1'b0, grid_mag_q[0]})) * lane_t'(off_x) +
          lane_t'($signed({1'b0, grid_mag_q[1]})) * lane_t'(off_y);
      end
    end
  end

  // STAGE 2: PRODUCTS AND WINDOW TOP
  // The window top bounds every term of the quad's sum, so each term is
  // aligned by a right shift alone.
  logic [1:0][ProdW-1:0]   prod_q;
  logic [1:0]              prod_neg_q;
  logic [3:0][ShiftW-1:0]  shift_q;     // v0, x product, y product, lane offsets
  top_t                    top_s3_q;
  logic                    nan_s3_q;
  logic [1:0]              flat_s3_q;   // zero gradient, x and y

  always_ff @(posedge clk_i) begin
    top_t [3:0] term_top;
    top_t       top;
    for (int axis = 0; axis < 2; axis++) begin
      // verilator lint_off UNUSEDSIGNAL
      // Bits below the window are dropped
      logic [23+MagW:0] product;
      // verilator lint_on UNUSEDSIGNAL
      product            = mant_q[axis+1] * ref_mag_i[axis];
      prod_q[axis]      <= product[23+MagW -: ProdW];
      prod_neg_q[axis]  <= neg_q[axis+1] ^ ref_neg_i[axis];
      term_top[axis+1]   = ((exp_q[axis+1] == 8'h00) || (ref_len_i[axis] == '0)) ? '0 :
                           top_t'({1'b0, exp_q[axis+1]}) + top_t'(ref_len_i[axis]) + top_t'(1);
    end
    term_top[0] = (exp_q[0] == 8'h00) ? '0 : top_t'({1'b0, exp_q[0]}) + top_t'(1);
    term_top[3] = top_lane_q;
    top = top_max(top_max(term_top[0], term_top[1]), top_max(term_top[2], term_top[3]));
    for (int term = 0; term < 4; term++) begin
      shift_q[term] <= shift_sat(top, term_top[term]);
    end
    top_s3_q  <= top;
    nan_s3_q  <= bad_q;
    flat_s3_q <= {exp_q[2] == 8'h00, exp_q[1] == 8'h00};
  end

  // STAGE 3: REFERENCE VALUE AND LANE OFFSETS
  logic signed [WinW-1:0]        ref_value_q;
  logic signed [WinW-1:0]        term_v_q;     // the reference value's own term
  lane_t [Lanes-1:0]             lane_off_q;   // on the window
  top_t                          top_s4_q;
  logic                          nan_s4_q;
  logic [MantW-1:0]              mant_v_s4_q;  // reference value for the lanes that take it
  logic [7:0]                    exp_v_s4_q;
  logic                          neg_v_s4_q;
  logic                          v0_cut_q;     // the window dropped bits of the reference value
  logic [1:0]                    flat_s4_q;

  always_ff @(posedge clk_i) begin
    logic [Frac-1:0]        term_v;
    logic [Frac-1:0]        term_x;
    logic [Frac-1:0]        term_y;
    logic signed [WinW-1:0] value;
    logic signed [WinW-1:0] sum;
    term_v = {mant_v_q, (Frac - 24)'(0)} >> shift_q[0];
    term_x = prod_q[0] >> shift_q[1];
    term_y = prod_q[1] >> shift_q[2];
    value  = neg_v_q ? -WinW'(term_v) : WinW'(term_v);
    sum    = prod_neg_q[0] ? value - WinW'(term_x) : value + WinW'(term_x);
    sum    = prod_neg_q[1] ? sum - WinW'(term_y) : sum + WinW'(term_y);
    ref_value_q <= sum;
    term_v_q    <= value;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_t sample;
      lane_t offset;
      sample = (point_s3_i[lane] == 3'd0) ? lane_t'(0) :
               sample_off_q[2'(point_s3_i[lane] - 3'd1)];
      case (lane)
        0:       offset = sample;
        1:       offset = grid_neg_q[0] ? sample - lane_t'({grid_mag_q[0], 4'd0}) :
                                          sample + lane_t'({grid_mag_q[0], 4'd0});
        2:       offset = grid_neg_q[1] ? sample - lane_t'({grid_mag_q[1], 4'd0}) :
                                          sample + lane_t'({grid_mag_q[1], 4'd0});
        default: offset = sample + pixel_xy_q;
      endcase
      offset = offset >>> (32'(shift_q[3]) + LaneFrac - Frac);
      lane_off_q[lane] <= probe_s3_i ? lane_t'(0) : offset;
    end
    top_s4_q <= top_s3_q;
    nan_s4_q <= nan_s3_q;

    // The next primitive can load the reference value while this slot is in
    // stage 4, so the slot carries its own copy.
    mant_v_s4_q <= mant_v_q[23 -: MantW];
    exp_v_s4_q  <= exp_v_q;
    neg_v_s4_q  <= neg_v_q;
    v0_cut_q    <= shift_q[0] > ShiftW'(Frac - 24);
    flat_s4_q   <= flat_s3_q;
  end

  // STAGE 4: LANE SUMS, ONE NORMALIZATION EACH
  // The one's complement stands in for the magnitude of a negative sum, one
  // unit of the window off.
  //
  // Once the window has cut the value at the reference vertex, a lane whose
  // gradient terms are zero takes that value instead of its truncated part.
  // The terms are zero where the window's own sum of them is zero, or where
  // on each axis the offset or the gradient is zero. The second case covers
  // a lane at the vertex whose smaller gradient lies below the window: its
  // quad and lane parts are truncated apart and need not cancel.
  function automatic logic [5:0] lzc(input logic [WinW-2:0] value);
    logic [5:0] count;
    logic       found;
    count = 6'(WinW - 1);
    found = 1'b0;
    for (int bit_idx = WinW - 2; bit_idx >= 0; bit_idx--) begin
      if (!found && value[bit_idx]) begin
        count = 6'(WinW - 2 - bit_idx);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [WinW-1:0] sum;
      logic [WinW-2:0]        mag;
      logic [5:0]             lead;
      // verilator lint_off UNUSEDSIGNAL
      // Bits below the lane mantissa are dropped
      logic [WinW-2:0]        norm;
      // verilator lint_on UNUSEDSIGNAL
      logic                   grad_zero;
      logic                   take_v0;
      sum  = ref_value_q + WinW'(lane_off_q[lane]);
      mag  = sum[WinW-2:0] ^ {(WinW-1){sum[WinW-1]}};
      lead = lzc(mag);
      norm = mag << lead;

      // The gradient terms cancel where the sum is the reference term alone
      grad_zero = sum == term_v_q;
      take_v0   = v0_cut_q && (grad_zero || ((on_ref_s4_i[0][lane] || flat_s4_q[0]) &&
                                             (on_ref_s4_i[1][lane] || flat_s4_q[1])));
      if (take_v0 || (first_probe_s4_i && (lane == 1))) begin
        zero_o[lane] <= exp_v_s4_q == 8'h00;
        neg_o[lane]  <= neg_v_s4_q;
        exp_o[lane]  <= top_t'({1'b0, exp_v_s4_q});
        mant_o[lane] <= mant_v_s4_q;
      end else begin
        zero_o[lane] <= mag == '0;
        neg_o[lane]  <= sum[WinW-1];
        exp_o[lane]  <= top_s4_q + top_t'(1) - top_t'(lead);
        mant_o[lane] <= norm[WinW-2 -: MantW];
      end
    end
    nan_o <= nan_s4_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Plane registers change only between primitives three slots apart
  a_load_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_s1_i |-> !prim_s2_i && !prim_s3_i);
  a_grid_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_s2_i |-> !prim_s3_i && !prim_s4_i);
  a_point_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !probe_s3_i |-> (point_s3_i[0] <= 3'd4) && (point_s3_i[1] <= 3'd4) &&
                    (point_s3_i[2] <= 3'd4) && (point_s3_i[3] <= 3'd4));
  a_ref_normalized : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ref_len_i[0] != '0) |-> ref_mag_i[0][MagW-1]);
`endif

endmodule
