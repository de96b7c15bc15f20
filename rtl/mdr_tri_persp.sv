// Binary32 planes of rhw and of each attribute times rhw for a triangle.
module mdr_tri_persp
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  localparam int unsigned TLast  = 23,
  localparam int unsigned DiffW  = SubW + 1,
  localparam int unsigned Groups = 3
) (
  input  logic                         clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                         rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [TLast:0]               tok_i,
  input  logic [1:0]                   ring_write_i,  // ring tag of the triangle at offsets 8 to 10
  input  logic [1:0]                   ring_read_i,   // ring tag of the triangle at offsets 15 to 17
  // Read at offsets 1 to 3 only: the edge flags, positions and depth are not used here
  // verilator lint_off UNUSEDSIGNAL
  input  mdr_vertex_t [2:0]            vtx_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic signed [8:0]            shift_i,       // perspective scale of the triangle at offset 1
  input  logic                         swap_now_i,    // swap of the triangle at offsets 3 to 5
  // Offsets 5 to 7: positions a and b of the two vertices after the reference, in winding
  // order, from it, as the magnitude and sign of each numerator factor
  input  logic [3:0][DiffW:0]          factor_mag_i,  // |dyb|, |dya|, |dxa|, |dxb|
  input  logic [3:0]                   factor_neg_i,  // dyb < 0, dya > 0, dxa < 0, dxb > 0
  input  logic [31:0]                  r_i,           // offset 14
  input  logic [5:0]                   e_i,
  output logic [Groups-1:0][31:0]      v0_o,          // value at the reference of plane g + 3j at offset 3 + g
  output logic [1:0]                   ref_o,         // reference vertex after the swap, offsets 3 to 5
  output logic [Groups-1:0][63:0]      range_o,       // {largest, smallest} vertex attribute of plane g + 3j at offset 3 + g
  output logic [Groups-1:0][63:0]      grad_o         // {gy, gx} of plane g + 3j at offset 19 + g
);

  // Group g holds planes g, g + 3 and g + 6, so that position j of a group is
  // the plane of engine j. Plane 0 is rhw itself, plane p > 0 attribute p - 1
  // times rhw. A group moves through the vertex products, differences and
  // numerators a cycle apart from the next, and through the engines seven
  // cycles after its numerators reach the ring.
  localparam int unsigned TLoad     = 1;   // group g of the attributes at 1 + g
  localparam int unsigned TProd     = 2;
  localparam int unsigned TDiff     = 3;
  localparam int unsigned TStore    = 4;
  localparam int unsigned TNumOut   = 8;
  localparam int unsigned TRecipOut = 14;
  localparam int unsigned TFetch    = 15;
  localparam int unsigned RingSize  = 3;

  typedef logic [Groups-1:0][31:0] group_word_t;

  typedef struct packed {
    logic [31:0] dq2;
    logic [31:0] dq1;
  } diff_pair_t;

  function automatic logic [1:0] group_at(input logic [TLast:0] tok, input int unsigned base);
    logic [1:0] group;
    group = 2'd0;
    for (int idx = 1; idx < Groups; idx++) begin
      if (tok[base+idx]) begin
        group = 2'(idx);
      end
    end
    return group;
  endfunction

  // Attribute of position pos in a group. Position 0 of group 0 is the rhw
  // plane, which reads no attribute.
  function automatic logic [2:0] attr_index(input logic [1:0] group, input int unsigned pos);
    unique case (group)
      2'd1:    return 3'(3 * pos);
      2'd2:    return 3'(3 * pos + 1);
      default: return (pos == 0) ? 3'd0 : 3'(3 * pos - 1);
    endcase
  endfunction

  // ATTRIBUTE INPUT
  // The planes take every rhw times the power of two of shift_i, so that no
  // product, difference or gradient leaves the binary32 range for want of
  // scale. The scaled exponents are formed at the load, out of the
  // multiplier's path.
  logic [1:0]           load_group;
  logic [2:0][31:0]     rhw_q;
  logic [2:0][7:0]      rhw_exp_q;     // biased exponent of the scaled rhw
  group_word_t [2:0]    attr_q;
  logic [1:0]           attr_group_q;

  assign load_group = group_at(tok_i, TLoad);

  always_ff @(posedge clk_i) begin
    if (tok_i[TLoad]) begin
      for (int vtx = 0; vtx < 3; vtx++) begin
        // Only the exponent is kept, since the sign and fraction come from rhw_q
        // verilator lint_off UNUSEDSIGNAL
        logic [31:0] scaled;
        // verilator lint_on UNUSEDSIGNAL
        scaled         = fp_scale(vtx_i[vtx].rhw, shift_i);
        rhw_q[vtx]     <= vtx_i[vtx].rhw;
        rhw_exp_q[vtx] <= scaled[30:23];
      end
    end
    if (tok_i[TLoad] || tok_i[TLoad+1] || tok_i[TLoad+2]) begin
      attr_group_q <= load_group;
      for (int vtx = 0; vtx < 3; vtx++) begin
        for (int pos = 0; pos < Groups; pos++) begin
          attr_q[vtx][pos] <= vtx_i[vtx].attr[attr_index(load_group, pos)];
        end
      end
    end
  end

  // VERTEX PRODUCTS
  // q = a * rhw for each vertex from the scaled rhw, which is the rhw plane's
  // own value. The scale keeps the sign and fraction of a word unless it
  // flushes it to zero.
  logic [2:0][31:0]  rhw_scaled;
  group_word_t [2:0] q_q;

  always_comb begin
    for (int vtx = 0; vtx < 3; vtx++) begin
      rhw_scaled[vtx] = {rhw_q[vtx][31], rhw_exp_q[vtx],
                         (rhw_exp_q[vtx] == 8'd0) ? 23'd0 : rhw_q[vtx][22:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int vtx = 0; vtx < 3; vtx++) begin
      for (int pos = 0; pos < Groups; pos++) begin
        if ((pos == 0) && (attr_group_q == 2'd0)) begin
          q_q[vtx][pos] <= rhw_scaled[vtx];
        end else begin
          q_q[vtx][pos] <= fp_round_product(fp_mul_raw(attr_q[vtx][pos], rhw_scaled[vtx]));
        end
      end
    end
  end

  // PERSPECTIVE REFERENCE
  // The vertex of the smallest rhw, the lowest-numbered after the swap of
  // equal ones. Both orders are found with the products, and the swap, known
  // from offset 3, picks one.
  function automatic logic [1:0] smallest(input logic [2:0][31:0] rhw, input logic [1:0] second,
                                          input logic [1:0] third);
    logic [1:0] pick;
    pick = 2'd0;
    if (fp_less(rhw[second], rhw[pick])) begin
      pick = second;
    end
    if (fp_less(rhw[third], rhw[pick])) begin
      pick = third;
    end
    return pick;
  endfunction

  // A vertex index after the swap, in the vertex order before it, and back
  function automatic logic [1:0] before_swap(input logic [1:0] vertex, input logic swap);
    return (swap && (vertex != 2'd0)) ? 2'd3 - vertex : vertex;
  endfunction

  logic [1:0] ref_plain;     // vertex order 0, 1, 2
  logic [1:0] ref_swap;      // vertex order 0, 2, 1, before the swap
  logic [1:0] ref_plain_q;
  logic [1:0] ref_swap_q;

  assign ref_plain = smallest(rhw_q, 2'd1, 2'd2);
  assign ref_swap  = smallest(rhw_q, 2'd2, 2'd1);

  always_ff @(posedge clk_i) begin
    if (tok_i[TProd]) begin
      ref_plain_q <= ref_plain;
      ref_swap_q  <= ref_swap;
    end
  end

  assign ref_o = swap_now_i ? before_swap(ref_swap_q, 1'b1) : ref_plain_q;

  // ATTRIBUTE RANGES
  // Smallest and largest vertex value of each attribute beside its products.
  // Ties between zeros of either sign may give either word.
  function automatic logic [63:0] vertex_range(input logic [31:0] a0, input logic [31:0] a1,
                                               input logic [31:0] a2);
    logic        less10;
    logic        less20;
    logic        less21;
    logic [31:0] low;
    logic [31:0] high;
    less10 = fp_less(a1, a0);
    less20 = fp_less(a2, a0);
    less21 = fp_less(a2, a1);
    low    = less10 ? (less21 ? a2 : a1) : (less20 ? a2 : a0);
    high   = less10 ? (less20 ? a0 : a2) : (less21 ? a1 : a2);
    return {high, low};
  endfunction

  logic [Groups-1:0][63:0] range_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned pos = 0; pos < Groups; pos++) begin
      range_q[pos] <= vertex_range(attr_q[0][pos], attr_q[1][pos], attr_q[2][pos]);
    end
  end

  assign range_o = range_q;

  // DIFFERENCES
  // qa - qr and qb - qr, where a and b follow the reference r in the winding
  // after the swap. Differences from v0 lost the small values at the other
  // small vertex when v0 held a large rhw.
  // The vertex indices are 0 to 2, so the select names each product
  function automatic logic [2:0] vertex_one_hot(input logic [1:0] vertex);
    unique case (vertex)
      2'd1:    return 3'b010;
      2'd2:    return 3'b100;
      default: return 3'b001;
    endcase
  endfunction

  // One-hot selects of the reference and of a and b, in the vertex order
  // before the swap. Both outcomes of the swap are prepared with the
  // reference, so that the swap decided at offset 3 only picks one.
  typedef struct packed {
    logic [2:0] vertex_ref;
    logic [2:0] vertex_a;
    logic [2:0] vertex_b;
  } vertex_sel_t;

  function automatic vertex_sel_t vertex_selects(input logic [1:0] ref_pre_swap, input logic swap);
    vertex_sel_t sel;
    logic [1:0]  post;
    post           = before_swap(ref_pre_swap, swap);
    sel.vertex_ref = vertex_one_hot(ref_pre_swap);
    sel.vertex_a   = vertex_one_hot(before_swap((post == 2'd2) ? 2'd0 : post + 2'd1, swap));
    sel.vertex_b   = vertex_one_hot(before_swap((post == 2'd0) ? 2'd2 : post - 2'd1, swap));
    return sel;
  endfunction

  function automatic group_word_t vertex_word(input group_word_t [2:0] words, input logic [2:0] select);
    group_word_t word;
    word = '0;
    for (int vtx = 0; vtx < 3; vtx++) begin
      if (select[vtx]) begin
        word = word | words[vtx];
      end
    end
    return word;
  endfunction

  vertex_sel_t sel_plain_q;
  vertex_sel_t sel_swap_q;
  vertex_sel_t sel_now;

  always_ff @(posedge clk_i) begin
    if (tok_i[TProd]) begin
      sel_plain_q <= vertex_selects(ref_plain, 1'b0);
      sel_swap_q  <= vertex_selects(ref_swap, 1'b1);
    end
  end

  assign sel_now = swap_now_i ? sel_swap_q : sel_plain_q;

  group_word_t               q_a;
  group_word_t               q_b;
  group_word_t               q_ref;
  fp_raw_t [Groups-1:0][1:0] diff_raw_q;

  assign q_a   = vertex_word(q_q, sel_now.vertex_a);
  assign q_b   = vertex_word(q_q, sel_now.vertex_b);
  assign q_ref = vertex_word(q_q, sel_now.vertex_ref);
  assign v0_o  = q_ref;

  always_ff @(posedge clk_i) begin
    for (int pos = 0; pos < Groups; pos++) begin
      diff_raw_q[pos][0] <= fp_sub_raw(q_a[pos], q_ref[pos]);
      diff_raw_q[pos][1] <= fp_sub_raw(q_b[pos], q_ref[pos]);
    end
  end

  // Rounded differences
  diff_pair_t [Groups-1:0] diff_q;
  logic                    store;

  assign store = tok_i[TStore] || tok_i[TStore+1] || tok_i[TStore+2];

  always_ff @(posedge clk_i) begin
    if (store) begin
      for (int pos = 0; pos < Groups; pos++) begin
        diff_q[pos].dq1 <= fp_round(diff_raw_q[pos][0]);
        diff_q[pos].dq2 <= fp_round(diff_raw_q[pos][1]);
      end
    end
  end

  // NUMERATORS
  // nx = dqa*dyb - dqb*dya and ny = dqb*dxa - dqa*dxb are formed exactly and
  // kept to 40 bits, before the reciprocal is known, so that a gradient is
  // rounded only once, after its product with 1/area2. Rounding each product
  // on its own lost the plane to the cancellation of the two terms where the
  // vertices' rhw spread widely, and the two gradients of a plane are rounded
  // apart, so every rounding of one of them shows far from the reference.
  localparam int unsigned WideW    = 2 * FpRawW;
  localparam int unsigned NumMantW = 40;

  typedef struct packed {
    logic                     nan;
    logic                     infinite;
    logic                     sign;
    logic signed [FpExpW-1:0] exp;    // of the top half, as in fp_raw_t
    logic [WideW-1:0]         mant;
  } wide_raw_t;

  // mant * 2^(exp - NumMantW + 1), with its leading one at the top or zero
  typedef struct packed {
    logic                     nan;
    logic                     infinite;
    logic                     sign;
    logic signed [FpExpW-1:0] exp;
    logic [NumMantW-1:0]      mant;
  } num_t;

  typedef struct packed {
    num_t ny;
    num_t nx;
  } num_pair_t;

  // Sum of two products of a binary32 and an integer, each under 2^45 in
  // its mantissa. The operand of the smaller exponent loses bits only when it
  // lies 48 places down, so far below the rounding point of the sum. The
  // alignment and the addition take a cycle each.
  typedef struct packed {
    logic                     nan;
    logic                     infinite;
    logic                     inf_sign;
    logic                     big_sign;
    logic                     little_sign;
    logic signed [FpExpW-1:0] exp;
    logic [FpRawW-1:0]        big_mant;      // upper half of the window, the lower half is zero
    logic [WideW-1:0]         little_mant;   // shifted, with the sticky bit at the bottom
  } wide_align_t;

  function automatic wide_align_t wide_align(input fp_raw_t a, input fp_raw_t b);
    wide_align_t              result;
    // The flags of both operands are read from the arguments
    // verilator lint_off UNUSEDSIGNAL
    fp_raw_t                  big;
    fp_raw_t                  little;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [FpExpW-1:0] diff;
    logic [7:0]               shift;
    logic [WideW-1:0]         lost_mask;
    logic                     sticky;
    logic [WideW-1:0]         little_mant;

    if ((a.mant == '0) || ((b.mant != '0) && (b.exp > a.exp))) begin
      big    = b;
      little = a;
    end else begin
      big    = a;
      little = b;
    end
    diff  = big.exp - little.exp;
    shift = (little.mant == '0) ? 8'd0 : (diff > FpExpW'(WideW)) ? 8'(WideW) : 8'(diff);

    lost_mask   = ~({WideW{1'b1}} << shift);
    sticky      = (shift == 8'(WideW)) ? (little.mant != '0) :
                  (({little.mant, {FpRawW{1'b0}}} & lost_mask) != '0);
    little_mant = (shift == 8'(WideW)) ? '0 : ({little.mant, {FpRawW{1'b0}}} >> shift);

    result.little_mant = little_mant | WideW'(sticky);
    result.big_mant    = big.mant;
    result.big_sign    = big.sign;
    result.little_sign = little.sign;
    result.exp         = big.exp;
    result.nan         = a.nan || b.nan || (a.infinite && b.infinite && (a.sign != b.sign));
    result.infinite    = a.infinite || b.infinite;
    result.inf_sign    = a.infinite ? a.sign : b.sign;
    return result;
  endfunction

  // The lower half of the larger operand is zero, so each case needs one
  // add or subtract of the upper halves, and the lower half of the sum is
  // the smaller operand's or its negation with a borrow.
  function automatic wide_raw_t wide_sum(input wide_align_t align);
    wide_raw_t         result;
    logic [FpRawW-1:0] little_high;
    logic [FpRawW-1:0] little_low;
    logic              borrow;
    logic [FpRawW:0]   high_sum;
    logic [FpRawW:0]   high_diff;     // upper half of big - little, negative when little is larger
    logic [FpRawW-1:0] high_rev;      // upper half of little - big
    logic [WideW:0]    total;
    logic              zero;

    little_high = align.little_mant[WideW-1:FpRawW];
    little_low  = align.little_mant[FpRawW-1:0];
    borrow      = little_low != '0;
    high_sum    = {1'b0, align.big_mant} + {1'b0, little_high};
    high_diff   = {1'b0, align.big_mant} - {1'b0, little_high} - (FpRawW+1)'(borrow);
    high_rev    = little_high - align.big_mant;

    result.sign = align.big_sign;
    if (align.big_sign == align.little_sign) begin
      total = {high_sum, little_low};
      zero  = (align.big_mant == '0) && (little_high == '0) && !borrow;
    end else if (!high_diff[FpRawW]) begin
      total = {1'b0, high_diff[FpRawW-1:0], -little_low};
      zero  = (align.big_mant == little_high) && !borrow;
    end else begin
      total       = {1'b0, high_rev, little_low};
      zero        = 1'b0;
      result.sign = align.little_sign;
    end

    // A carry out of the window halves the mantissa, keeping its lowest bit as sticky
    if (total[WideW]) begin
      result.mant = total[WideW:1] | WideW'(total[0]);
      result.exp  = align.exp + FpExpW'(1);
    end else begin
      result.mant = total[WideW-1:0];
      result.exp  = align.exp;
    end
    result.nan      = align.nan;
    result.infinite = align.infinite;
    if (align.infinite) begin
      result.sign = align.inf_sign;
    end else if (zero) begin
      result.sign = 1'b0;
    end
    return result;
  endfunction

  function automatic logic [6:0] lzc_wide(input logic [WideW-1:0] value);
    logic [6:0] count;
    logic       found;
    count = 7'(WideW);
    found = 1'b0;
    for (int bit_idx = WideW - 1; bit_idx >= 0; bit_idx--) begin
      if (!found && value[bit_idx]) begin
        count = 7'(WideW - 1 - bit_idx);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // Normalizes to a leading one at the top and keeps the bits below as sticky
  function automatic num_t wide_norm(input wide_raw_t wide);
    num_t             result;
    logic [6:0]       lz;
    logic [WideW-1:0] norm;
    lz              = lzc_wide(wide.mant);
    norm            = wide.mant << lz;
    result.nan      = wide.nan;
    result.infinite = wide.infinite;
    result.sign     = wide.sign;
    result.exp      = wide.exp - FpExpW'(signed'({1'b0, lz})) + FpExpW'(1);
    result.mant     = {norm[WideW-1-:NumMantW-1], norm[WideW-NumMantW:0] != '0};
    return result;
  endfunction

  // A numerator times the reciprocal r * 2^(-31-e), unrounded. r lies in
  // (2^30, 2^31], so the leading one of the product moves over three places.
  // The product is formed from the two halves of r over two cycles, and the
  // low half of the lower product is kept only as its sticky bit.
  localparam int unsigned HalfW = 16;
  localparam int unsigned PartW = NumMantW + HalfW;
  localparam int unsigned SumW  = NumMantW + 32 - HalfW;

  typedef struct packed {
    logic                     nan;
    logic                     infinite;
    logic                     zero;
    logic                     sign;
    logic signed [FpExpW-1:0] exp;
    logic [PartW-1:0]         high;     // mant * r[31:16]
    logic [NumMantW-1:0]      low;      // (mant * r[15:0]) >> 16
    logic                     sticky;   // the 16 bits below low
  } num_part_t;

  function automatic num_part_t num_part(input num_t num, input logic [31:0] recip_r,
                                         input logic [5:0] recip_e);
    num_part_t        part;
    logic [PartW-1:0] low_prod;
    low_prod      = PartW'(num.mant) * PartW'(recip_r[HalfW-1:0]);
    part.high     = PartW'(num.mant) * PartW'(recip_r[31:HalfW]);
    part.low      = low_prod[PartW-1:HalfW];
    part.sticky   = low_prod[HalfW-1:0] != '0;
    part.nan      = num.nan;
    part.infinite = num.infinite;
    part.zero     = num.mant == '0;
    part.sign     = num.sign;
    part.exp      = num.exp - FpExpW'(signed'({1'b0, recip_e}));
    return part;
  endfunction

  // The full product is sum * 2^16 plus the bits under the sticky, below 2^72
  function automatic fp_raw_t num_mul(input num_part_t part);
    fp_raw_t         raw;
    logic [SumW-1:0] sum;
    sum          = part.high + SumW'(part.low);
    raw.nan      = part.nan;
    raw.infinite = part.infinite;
    raw.zero     = part.zero;
    raw.sign     = part.sign;
    raw.exp      = part.exp;
    raw.mant     = {sum[SumW-1-:FpRawW-1], (sum[SumW-FpRawW:0] != '0) || part.sticky};
    return raw;
  endfunction

  // dq * (neg ? -mag : mag), unrounded
  function automatic fp_raw_t factor_product(input logic [31:0] dq, input logic [DiffW:0] mag,
                                             input logic neg);
    fp_raw_t raw;
    raw      = fp_mul_int_raw(dq, signed'(24'(mag)));
    raw.sign = raw.sign ^ neg;
    return raw;
  endfunction

  fp_raw_t [Groups-1:0][3:0]     num_prod_q;
  wide_align_t [Groups-1:0][1:0] num_align_q;
  wide_raw_t [Groups-1:0][1:0]   num_sum_q;

  always_ff @(posedge clk_i) begin
    for (int pos = 0; pos < Groups; pos++) begin
      num_prod_q[pos][0] <= factor_product(diff_q[pos].dq1, factor_mag_i[0], factor_neg_i[0]);
      num_prod_q[pos][1] <= factor_product(diff_q[pos].dq2, factor_mag_i[1], factor_neg_i[1]);
      num_prod_q[pos][2] <= factor_product(diff_q[pos].dq2, factor_mag_i[2], factor_neg_i[2]);
      num_prod_q[pos][3] <= factor_product(diff_q[pos].dq1, factor_mag_i[3], factor_neg_i[3]);
      num_align_q[pos][0] <= wide_align(num_prod_q[pos][0], num_prod_q[pos][1]);
      num_align_q[pos][1] <= wide_align(num_prod_q[pos][2], num_prod_q[pos][3]);
      num_sum_q[pos][0]   <= wide_sum(num_align_q[pos][0]);
      num_sum_q[pos][1]   <= wide_sum(num_align_q[pos][1]);
    end
  end

  // NUMERATOR RING
  // Held from offset 9 + g to 15 + g. A triangle enters at most every four
  // cycles, so three entries cover the seven cycles.
  num_pair_t [Groups-1:0] num_ring_q [RingSize][Groups];
  logic [1:0]             num_group;
  logic                   num_store;

  assign num_group = group_at(tok_i, TNumOut);
  assign num_store = tok_i[TNumOut] || tok_i[TNumOut+1] || tok_i[TNumOut+2];

  always_ff @(posedge clk_i) begin
    if (num_store) begin
      for (int pos = 0; pos < Groups; pos++) begin
        num_ring_q[ring_write_i][num_group][pos].nx <= wide_norm(num_sum_q[pos][0]);
        num_ring_q[ring_write_i][num_group][pos].ny <= wide_norm(num_sum_q[pos][1]);
      end
    end
  end

  // RECIPROCAL
  // 1/area2 = r * 2^(-31-e) with r of 32 bits, held from offset 15 to 18 for
  // the engines. The gradients take r unrounded, so that each is rounded once.
  logic [31:0] recip_r_q;
  logic [5:0]  recip_e_q;

  always_ff @(posedge clk_i) begin
    if (tok_i[TRecipOut]) begin
      recip_r_q <= r_i;
      recip_e_q <= e_i;
    end
  end

  // ENGINES
  // Engine j takes plane g + 3j of group g: its numerators from the ring at
  // offset 15 + g, two products with the reciprocal over two cycles and
  // their rounding.
  logic [1:0]             fetch_group;
  num_pair_t [Groups-1:0] fetch_q;

  assign fetch_group = group_at(tok_i, TFetch);

  // The ring tags are 0 to 2, so the read names each entry
  num_pair_t [Groups-1:0] fetch_entry [Groups];

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      unique case (ring_read_i)
        2'd1:    fetch_entry[group] = num_ring_q[1][group];
        2'd2:    fetch_entry[group] = num_ring_q[2][group];
        default: fetch_entry[group] = num_ring_q[0][group];
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (fetch_group)
      2'd1:    fetch_q <= fetch_entry[1];
      2'd2:    fetch_q <= fetch_entry[2];
      default: fetch_q <= fetch_entry[0];
    endcase
  end

  for (genvar eng = 0; eng < Groups; eng++) begin : g_engine
    num_part_t [1:0]  part_q;
    fp_raw_t [1:0]    prod_raw_q;
    logic [1:0][31:0] grad_q;

    always_ff @(posedge clk_i) begin
      part_q[0]     <= num_part(fetch_q[eng].nx, recip_r_q, recip_e_q);
      part_q[1]     <= num_part(fetch_q[eng].ny, recip_r_q, recip_e_q);
      prod_raw_q[0] <= num_mul(part_q[0]);
      prod_raw_q[1] <= num_mul(part_q[1]);
      grad_q[0]     <= fp_round(prod_raw_q[0]);
      grad_q[1]     <= fp_round(prod_raw_q[1]);
    end

    assign grad_o[eng] = {grad_q[1], grad_q[0]};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_load : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TLoad+:Groups]) && $onehot0(tok_i[TStore+:Groups]) &&
    $onehot0(tok_i[TFetch+:Groups]));
  a_ref_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_i[TDiff] |-> (ref_plain_q != 2'd3) && (ref_swap_q != 2'd3));
  a_ring_tags : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ring_write_i < 2'(RingSize)) && (ring_read_i < 2'(RingSize)));
  // The groups keep their order from the input to the ring
  a_group_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_i[TProd] |-> attr_group_q == 2'd0);
  // The rhw plane of a triangle with equal rhw at its vertices has zero differences
  logic flat_rhw_q;

  always_ff @(posedge clk_i) begin
    flat_rhw_q <= tok_i[TDiff] && (q_q[1][0] == q_q[0][0]) && (q_q[2][0] == q_q[0][0]) &&
                  !fp_is_nan(q_q[0][0]) && !fp_is_inf(q_q[0][0]);
  end

  a_flat_plane : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flat_rhw_q |-> ((fp_round(diff_raw_q[0][0]) & 32'h7fff_ffff) == '0) &&
                   ((fp_round(diff_raw_q[0][1]) & 32'h7fff_ffff) == '0));
`endif

endmodule
