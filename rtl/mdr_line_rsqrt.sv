// Inverse length 1/sqrt(L) of an anti-aliased line as a 16-bit mantissa and a shift.
module mdr_line_rsqrt #(
  parameter int unsigned InW = 43,
  localparam int unsigned ShiftW = 8
) (
  input  logic              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic              enable_i,
  // verilator lint_off UNUSEDSIGNAL
  // Marks the lengths of anti-aliased lines for the assertions
  input  logic              valid_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [InW-1:0]    l_i,       // at least 1 where valid_i is set
  output logic [15:0]       mant_o,    // 2^15 <= mant_o < 2^16
  output logic [ShiftW-1:0] shift_o    // 1/sqrt(l_i) ~ mant_o * 2^-shift_o
);

  localparam int unsigned NormW  = 24;   // normalized value in 2.22 fixed point
  localparam int unsigned SeedW  = 17;   // 1/sqrt of the interval centre, 16 fraction bits
  localparam int unsigned IdxW   = 9;    // top bits of the normalized value
  localparam int unsigned Seeds  = 2 ** IdxW;
  localparam int unsigned First  = 128;  // N >= 1 puts a one in the top two bits
  localparam int unsigned PosW   = $clog2(InW);

  // SEED TABLE
  // Entry i covers N in [i / 128, (i + 1) / 128) of the normalized value. The
  // table spans every value of its index so that no read leaves it. Entries
  // below First serve only the length 0, whose result is not used, and repeat
  // the first real entry.
  typedef logic [Seeds-1:0][SeedW-1:0] seed_table_t;

  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int index = 0; index < Seeds; index++) begin
      real centre;
      centre             = (2.0 * real'((index < First) ? First : index) + 1.0) / 256.0;
      table_value[index] = SeedW'($rtoi(65536.0 / $sqrt(centre) + 0.5));
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = seed_table();

  function automatic logic [PosW-1:0] floor_log2(input logic [InW-1:0] value);
    logic [PosW-1:0] position;
    position = '0;
    for (int bit_idx = 0; bit_idx < InW; bit_idx++) begin
      if (value[bit_idx]) begin
        position = PosW'(bit_idx);
      end
    end
    return position;
  endfunction

  // NORMALIZE
  // L = N * 4^k with N in [1, 4)
  logic [PosW-1:0]  pos;
  logic [PosW-2:0]  half_pos;
  logic [NormW-1:0] norm1_q;
  logic [PosW-2:0]  k1_q;

  assign pos      = floor_log2(l_i);
  assign half_pos = (PosW - 1)'(pos >> 1);

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      norm1_q <= NormW'((l_i << (7'd40 - {1'b0, half_pos, 1'b0})) >> 18);
      k1_q    <= half_pos;
    end
  end

  // SEED AND SQUARE
  logic [SeedW-1:0]     seed;
  logic [SeedW-1:0]     seed2_q;
  logic [23:0]          seed_sq2_q;   // y0^2 in 2.22 fixed point
  logic [23:0]          norm2_q;
  logic [PosW-2:0]      k2_q;

  assign seed = SeedTable[norm1_q[NormW-1-:IdxW]];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      seed2_q    <= seed;
      seed_sq2_q <= 24'((2 * SeedW)'(seed * seed) >> 10);
      norm2_q    <= norm1_q;
      k2_q       <= k1_q;
    end
  end

  // N * y0^2, both in 2.22 fixed point
  logic [SeedW-1:0] seed3_q;
  logic [47:0]      prod3_q;
  logic [PosW-2:0]  k3_q;

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      seed3_q <= seed2_q;
      prod3_q <= norm2_q * seed_sq2_q;
      k3_q    <= k2_q;
    end
  end

  // NEWTON STEP AND ROUNDING
  // y1 = y0 * (3 - N * y0^2) / 2, here in 2.39 fixed point
  logic [23:0] three_minus;
  logic [40:0] y1;
  logic [16:0] mant_round;

  assign three_minus = 24'(26'd3 << 22) - 24'(prod3_q >> 22);
  assign y1          = 41'(seed3_q * three_minus);

  always_comb begin
    // y1 / 2 has 39 fraction bits: take 16 and round
    mant_round = 17'((y1 + (41'd1 << 22)) >> 23);
    if (mant_round[16]) begin
      mant_o  = 16'(mant_round >> 1);
      shift_o = ShiftW'(15) + ShiftW'(k3_q);
    end else begin
      mant_o  = mant_round[15:0];
      shift_o = ShiftW'(16) + ShiftW'(k3_q);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic valid1_q;
  logic valid2_q;
  logic valid3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
    end else if (enable_i) begin
      valid1_q <= valid_i;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  a_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && valid_i |-> l_i != '0);
  // The seed table relies on N >= 1 after normalizing
  a_seed_index : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid1_q |-> norm1_q[NormW-1-:IdxW] >= IdxW'(First));
  a_mantissa : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid3_q |-> mant_o[15] && (shift_o <= ShiftW'(16 + InW / 2)));
  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable_i |=> $stable(mant_o) && $stable(shift_o));
`endif

endmodule
