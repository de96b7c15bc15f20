// Binary32 arithmetic helpers with round to nearest even and flush to zero.
package mdr_fp_pkg;

  // The helpers take whole binary32 words and wide intermediates, and each
  // caller uses only some of the constants and bits.
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNUSEDPARAM

  localparam int unsigned FpRawW  = 48;  // unrounded mantissa
  localparam int unsigned FpExpW  = 12;  // unrounded exponent, signed
  localparam int unsigned FpFracW = 23;
  localparam int unsigned FpBias  = 127;

  localparam logic [31:0] FpQNaN = 32'h7fc0_0000;
  localparam logic [31:0] FpOne  = 32'h3f80_0000;

  // Unrounded result. The value is mant * 2^(exp - 46), so a normalized
  // mantissa has its leading one at bit 46 and bit 47 takes a carry. Bit 0
  // may hold the sticky OR of bits shifted out.
  typedef struct packed {
    logic                     nan;
    logic                     infinite;
    logic                     zero;
    logic                     sign;
    logic signed [FpExpW-1:0] exp;
    logic [FpRawW-1:0]        mant;
  } fp_raw_t;

  // CLASSIFICATION
  function automatic logic fp_is_nan(input logic [31:0] a);
    return (a[30:23] == 8'hff) && (a[22:0] != '0);
  endfunction

  function automatic logic fp_is_inf(input logic [31:0] a);
    return (a[30:23] == 8'hff) && (a[22:0] == '0);
  endfunction

  // Denormals count as zero
  function automatic logic fp_is_zero(input logic [31:0] a);
    return a[30:23] == 8'h00;
  endfunction

  function automatic logic [23:0] fp_mant(input logic [31:0] a);
    return fp_is_zero(a) ? 24'd0 : {1'b1, a[22:0]};
  endfunction

  function automatic logic [31:0] fp_neg(input logic [31:0] a);
    return {~a[31], a[30:0]};
  endfunction

  // Ordering on non-NaN values, zeros of both signs equal
  function automatic logic fp_less(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] ka;
    logic [31:0] kb;
    ka = fp_is_zero(a) ? 32'h8000_0000 : (a[31] ? ~a : {1'b1, a[30:0]});
    kb = fp_is_zero(b) ? 32'h8000_0000 : (b[31] ? ~b : {1'b1, b[30:0]});
    return ka < kb;
  endfunction

  // LEADING ZEROS
  function automatic logic [5:0] fp_lzc48(input logic [FpRawW-1:0] value);
    logic [5:0] count;
    logic       found;
    count = 6'd48;
    found = 1'b0;
    for (int bit_idx = FpRawW - 1; bit_idx >= 0; bit_idx--) begin
      if (!found && value[bit_idx]) begin
        count = 6'(FpRawW - 1 - bit_idx);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  function automatic logic [6:0] fp_lzc64(input logic [63:0] value);
    logic [6:0] count;
    logic       found;
    count = 7'd64;
    found = 1'b0;
    for (int bit_idx = 63; bit_idx >= 0; bit_idx--) begin
      if (!found && value[bit_idx]) begin
        count = 7'(63 - bit_idx);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // ROUNDING
  // Rounds a mantissa whose leading one lies lz places under bit 47, to
  // nearest even, and flushes results below 2^-126 to zero after rounding.
  function automatic logic [31:0] fp_round_shifted(input fp_raw_t raw, input logic [5:0] lz);
    logic [FpRawW-1:0]        norm;
    logic signed [FpExpW-1:0] exp_unb;
    logic [23:0]              frac_inc;
    logic                     round_up;
    logic signed [FpExpW-1:0] biased;

    if (raw.nan) begin
      return FpQNaN;
    end
    if (raw.infinite) begin
      return {raw.sign, 8'hff, 23'd0};
    end
    if (raw.zero || (raw.mant == '0)) begin
      return {raw.sign, 31'd0};
    end

    norm    = raw.mant << lz;
    exp_unb = raw.exp + FpExpW'(1) - FpExpW'(signed'({1'b0, lz}));

    round_up = norm[23] && ((norm[22:0] != '0) || norm[24]);
    frac_inc = {1'b0, norm[46:24]} + 24'(round_up);
    biased   = exp_unb + FpExpW'(FpBias) + FpExpW'(signed'({1'b0, frac_inc[23]}));

    if (biased >= FpExpW'(255)) begin
      return {raw.sign, 8'hff, 23'd0};
    end
    if (biased <= FpExpW'(0)) begin
      return {raw.sign, 31'd0};
    end
    return {raw.sign, biased[7:0], frac_inc[22:0]};
  endfunction

  // About one pipeline stage
  function automatic logic [31:0] fp_round(input fp_raw_t raw);
    return fp_round_shifted(raw, fp_lzc48(raw.mant));
  endfunction

  // Rounding of an fp_mul_raw result. The product of two normal mantissas has
  // its leading one at bit 47 or 46, so a one-place shift replaces the count.
  function automatic logic [31:0] fp_round_product(input fp_raw_t raw);
    return fp_round_shifted(raw, raw.mant[FpRawW-1] ? 6'd0 : 6'd1);
  endfunction

  // MULTIPLY
  // One 24x24 multiplier
  function automatic fp_raw_t fp_mul_raw(input logic [31:0] a, input logic [31:0] b);
    fp_raw_t raw;
    logic    a_nan;
    logic    b_nan;
    logic    a_inf;
    logic    b_inf;
    logic    a_zero;
    logic    b_zero;

    a_nan  = fp_is_nan(a);
    b_nan  = fp_is_nan(b);
    a_inf  = fp_is_inf(a);
    b_inf  = fp_is_inf(b);
    a_zero = fp_is_zero(a);
    b_zero = fp_is_zero(b);

    raw.sign = a[31] ^ b[31];
    raw.nan  = a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
    raw.infinite = a_inf || b_inf;
    raw.zero = a_zero || b_zero;
    raw.exp  = FpExpW'(signed'({4'd0, a[30:23]})) + FpExpW'(signed'({4'd0, b[30:23]})) -
               FpExpW'(2 * FpBias);
    raw.mant = fp_mant(a) * fp_mant(b);
    return raw;
  endfunction

  // Binary32 times a signed integer of up to 24 bits, one 24x24 multiplier
  function automatic fp_raw_t fp_mul_int_raw(input logic [31:0] a, input logic signed [23:0] b);
    fp_raw_t     raw;
    logic [23:0] b_mag;

    b_mag    = b[23] ? 24'(-b) : 24'(b);
    raw.sign = a[31] ^ b[23];
    raw.nan  = fp_is_nan(a) || (fp_is_inf(a) && (b == '0));
    raw.infinite = fp_is_inf(a);
    raw.zero = fp_is_zero(a) || (b == '0);
    raw.exp  = FpExpW'(signed'({4'd0, a[30:23]})) - FpExpW'(FpBias) + FpExpW'(FpFracW);
    raw.mant = fp_mant(a) * b_mag;
    return raw;
  endfunction

  // ADD
  // Magnitude compare, alignment shift and one 48-bit add
  function automatic fp_raw_t fp_add_raw(input logic [31:0] a, input logic [31:0] b);
    fp_raw_t           raw;
    logic [31:0]       big;
    logic [31:0]       little;
    logic [7:0]        exp_big;
    logic [7:0]        exp_small;
    logic [7:0]        shift;
    logic [FpRawW-1:0] mant_big;
    logic [FpRawW-1:0] mant_small;
    logic [FpRawW-1:0] aligned;
    logic [FpRawW-1:0] lost_mask;
    logic              sticky;
    logic              a_zero;
    logic              b_zero;

    a_zero = fp_is_zero(a);
    b_zero = fp_is_zero(b);

    // Order by magnitude, zeros first
    if (b_zero || (!a_zero && (a[30:0] >= b[30:0]))) begin
      big   = a;
      little = b;
    end else begin
      big   = b;
      little = a;
    end
    exp_big   = fp_is_zero(big) ? 8'd0 : big[30:23];
    exp_small = fp_is_zero(little) ? 8'd0 : little[30:23];
    shift     = exp_big - exp_small;

    mant_big   = {1'b0, fp_mant(big), 23'd0};
    mant_small = {1'b0, fp_mant(little), 23'd0};
    if (shift >= 8'(FpRawW)) begin
      aligned = FpRawW'(mant_small != '0);
    end else begin
      lost_mask = ~({FpRawW{1'b1}} << shift);
      sticky    = (mant_small & lost_mask) != '0;
      aligned   = (mant_small >> shift) | FpRawW'(sticky);
    end

    raw.nan  = fp_is_nan(a) || fp_is_nan(b) || (fp_is_inf(a) && fp_is_inf(b) && (a[31] != b[31]));
    raw.infinite = fp_is_inf(a) || fp_is_inf(b);
    raw.exp  = FpExpW'(signed'({4'd0, exp_big})) - FpExpW'(FpBias);
    if (big[31] != little[31]) begin
      raw.mant = mant_big - aligned;
    end else begin
      raw.mant = mant_big + aligned;
    end
    raw.sign = fp_is_inf(a) ? a[31] : fp_is_inf(b) ? b[31] : big[31];

    // Exact cancellation gives +0, except -0 + -0
    raw.zero = raw.mant == '0;
    if (raw.zero) begin
      raw.sign = a[31] && b[31];
    end
    return raw;
  endfunction

  function automatic fp_raw_t fp_sub_raw(input logic [31:0] a, input logic [31:0] b);
    return fp_add_raw(a, fp_neg(b));
  endfunction

  // CONVERSION
  // value * 2^-frac_bits; a 64-bit leading-zero count and shift
  function automatic fp_raw_t fp_from_int_raw(input logic signed [63:0] value, input int frac_bits);
    fp_raw_t     raw;
    logic [63:0] mag;
    logic [63:0] norm;
    logic [6:0]  lz;

    mag  = value[63] ? 64'(-value) : 64'(value);
    lz   = fp_lzc64(mag);
    norm = mag << lz;

    raw.nan  = 1'b0;
    raw.infinite = 1'b0;
    raw.zero = value == '0;
    raw.sign = value[63];
    raw.exp  = FpExpW'(63) - FpExpW'(signed'({1'b0, lz})) - FpExpW'(frac_bits);
    raw.mant = {1'b0, norm[63:17]} | FpRawW'(norm[16:0] != '0);
    return raw;
  endfunction

  // PERSPECTIVE SCALE
  // Setup multiplies every rhw of a primitive, and so every attribute times
  // rhw, by one power of two, which leaves the quotients as they are. It
  // brings the largest rhw into the binade of 2^(PerspTop - 127), where no
  // plane value, difference or gradient of a finite attribute can overflow.
  // Where the rhw spread more than 90 binades, the smallest goes to the binade
  // of 2^(PerspLow - 127) instead, so that its products stay normal.
  localparam int unsigned PerspTop = 103;
  localparam int unsigned PerspLow = 13;

  function automatic logic signed [8:0] fp_persp_shift(input logic [7:0] exp_max,
                                                       input logic [7:0] exp_min);
    logic signed [9:0] from_max;
    logic signed [9:0] from_min;
    logic signed [9:0] limit;
    logic signed [9:0] shift;
    from_max = 10'(PerspTop) - 10'(exp_max);
    from_min = 10'(PerspLow) - 10'(exp_min);
    limit    = 10'sd254 - 10'(exp_max);
    shift    = (from_min > from_max) ? from_min : from_max;
    shift    = (limit < shift) ? limit : shift;
    return 9'(shift);
  endfunction

  // a * 2^shift, flushed to zero below 2^-126 and saturated to infinity
  function automatic logic [31:0] fp_scale(input logic [31:0] a, input logic signed [8:0] shift);
    logic signed [9:0] biased;
    if (fp_is_nan(a) || fp_is_inf(a)) begin
      return a;
    end
    if (fp_is_zero(a)) begin
      return {a[31], 31'd0};
    end
    biased = 10'(a[30:23]) + 10'(shift);
    if (biased >= 10'sd255) begin
      return {a[31], 8'hff, 23'd0};
    end
    if (biased <= 10'sd0) begin
      return {a[31], 31'd0};
    end
    return {a[31], biased[7:0], a[22:0]};
  endfunction

  // COMBINATIONAL FORMS
  function automatic logic [31:0] fp_mul(input logic [31:0] a, input logic [31:0] b);
    return fp_round(fp_mul_raw(a, b));
  endfunction

  // The same result as fp_mul in less time. The mantissas enter the multiplier
  // without the zero test, whose flag alone decides a zero result.
  function automatic logic [31:0] fp_mul_fast(input logic [31:0] a, input logic [31:0] b);
    fp_raw_t raw;
    raw      = fp_mul_raw(a, b);
    raw.mant = {1'b1, a[22:0]} * {1'b1, b[22:0]};
    return fp_round_product(raw);
  endfunction

  function automatic logic [31:0] fp_add(input logic [31:0] a, input logic [31:0] b);
    return fp_round(fp_add_raw(a, b));
  endfunction

  function automatic logic [31:0] fp_sub(input logic [31:0] a, input logic [31:0] b);
    return fp_round(fp_sub_raw(a, b));
  endfunction

  function automatic logic [31:0] fp_mul_int(input logic [31:0] a, input logic signed [23:0] b);
    return fp_round(fp_mul_int_raw(a, b));
  endfunction

  function automatic logic [31:0] fp_from_int(input logic signed [63:0] value, input int frac_bits);
    return fp_round(fp_from_int_raw(value, frac_bits));
  endfunction

  // verilator lint_on UNUSEDPARAM
  // verilator lint_on UNUSEDSIGNAL

endpackage
