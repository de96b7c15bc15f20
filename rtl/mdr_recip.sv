// Pipelined reciprocal of a 48-bit integer by table seed and two Newton-Raphson steps.
module mdr_recip #(
  localparam int unsigned InW      = 48,
  // Bit of the leading one when every input has it there, InW when it is searched
  parameter int unsigned  FixedMsb = InW,
  localparam int unsigned RecW     = 32,
  localparam int unsigned ExpW     = 6,
  localparam int unsigned SeedW    = 15
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            stall_i,
  input  logic            valid_i,
  input  logic [InW-1:0]  a_i,
  output logic            valid_o,
  output logic [RecW-1:0] r_o,
  output logic [ExpW-1:0] e_o
);

  // A fixed leading one leaves out the three stages that find it and normalize
  localparam bit          Search = FixedMsb >= InW;
  localparam int unsigned Stages = Search ? 10 : 7;
  localparam int unsigned ProdW  = 2 * RecW;

  // SEED TABLE
  typedef logic [127:0][SeedW-1:0] seed_table_t;

  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int index = 0; index < 128; index++) begin
      table_value[index] = SeedW'(((2 ** 24) / (257 + 2 * index) + 1) >>> 1);
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = seed_table();

  function automatic logic [ExpW-1:0] floor_log2(input logic [InW-1:0] value);
    logic [ExpW-1:0] position;
    position = '0;
    for (int bit_idx = 0; bit_idx < InW; bit_idx++) begin
      if (value[bit_idx]) begin
        position = ExpW'(bit_idx);
      end
    end
    return position;
  endfunction

  // Newton-Raphson factor (2^63 - p) >> 31. Because 2^61 <= p < 2^63 for
  // every seed, the difference is taken modulo 2^63.
  function automatic logic [RecW-1:0] nr_factor(input logic [ProdW-2:0] product);
    logic [ProdW-2:0] diff;
    diff = -product;
    return RecW'(diff >> 31);
  endfunction

  // VALID PIPELINE
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (!stall_i) begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // LEADING ONE AND NORMALIZE
  // Stage n registers carry the suffix n
  logic [RecW-1:0] seed_m;
  logic [ExpW-1:0] seed_e;

  if (Search) begin : g_search
    logic [InW-1:0]  a1_q;
    logic [InW-1:0]  a2_q;
    logic [ExpW-1:0] e2_q;
    logic [RecW-1:0] m3_q;
    logic [ExpW-1:0] e3_q;
    logic [RecW-1:0] m_norm;

    always_comb begin
      if (e2_q <= ExpW'(31)) begin
        m_norm = RecW'(a2_q << (ExpW'(31) - e2_q));
      end else begin
        m_norm = RecW'(a2_q >> (e2_q - ExpW'(31)));
      end
    end

    always_ff @(posedge clk_i) begin
      if (!stall_i) begin
        a1_q <= a_i;
        a2_q <= a1_q;
        e2_q <= floor_log2(a1_q);
        m3_q <= m_norm;
        e3_q <= e2_q;
      end
    end

    assign seed_m = m3_q;
    assign seed_e = e3_q;
  end else begin : g_fixed
    // The seed lookup reads the input directly, so the input must come from a
    // register. Bits above the leading one are zero.
    logic unused_high;

    assign unused_high = ^a_i[InW-1:FixedMsb+1];
    assign seed_m      = RecW'(a_i << (RecW - 1 - FixedMsb));
    assign seed_e      = ExpW'(FixedMsb);
  end

  // SEED AND NEWTON-RAPHSON STEPS
  // Stages 4 to 10 of the searching variant, the only ones of the fixed one
  logic [RecW-1:0]  m4_q;
  logic [RecW-1:0]  m5_q;
  logic [RecW-1:0]  m6_q;
  logic [RecW-1:0]  m7_q;
  logic [RecW-1:0]  r4_q;
  logic [RecW-1:0]  r5_q;
  logic [RecW-1:0]  r6_q;
  logic [RecW-1:0]  r7_q;
  logic [RecW-1:0]  r8_q;
  logic [RecW-1:0]  r9_q;
  logic [RecW-1:0]  r10_q;
  logic [ProdW-2:0] p5_q;
  logic [ProdW-2:0] p8_q;
  logic [RecW-1:0]  d6_q;
  logic [RecW-1:0]  d9_q;
  logic [ExpW-1:0]  e_q [4:10];
  logic [ProdW-1:0] r_prod1;
  logic [ProdW-1:0] r_prod2;

  assign r_prod1 = ProdW'(r6_q) * ProdW'(d6_q);
  assign r_prod2 = ProdW'(r9_q) * ProdW'(d9_q);

  always_ff @(posedge clk_i) begin
    if (!stall_i) begin
      // Seed
      m4_q   <= seed_m;
      r4_q   <= {1'b0, SeedTable[seed_m[30:24]], 16'd0};
      e_q[4] <= seed_e;

      // First step
      m5_q <= m4_q;
      r5_q <= r4_q;
      p5_q <= (ProdW-1)'(ProdW'(m4_q) * ProdW'(r4_q));
      m6_q <= m5_q;
      r6_q <= r5_q;
      d6_q <= nr_factor(p5_q);
      m7_q <= m6_q;
      r7_q <= RecW'(r_prod1 >> 31);

      // Second step
      r8_q  <= r7_q;
      p8_q  <= (ProdW-1)'(ProdW'(m7_q) * ProdW'(r7_q));
      r9_q  <= r8_q;
      d9_q  <= nr_factor(p8_q);
      r10_q <= RecW'(r_prod2 >> 31);

      for (int stage = 5; stage <= 10; stage++) begin
        e_q[stage] <= e_q[stage-1];
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign r_o     = r10_q;
  assign e_o     = e_q[10];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  a_input_nonzero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !stall_i |-> a_i != '0);
  a_input_fixed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !stall_i && !Search |-> ({1'b0, a_i} >> FixedMsb) == (InW + 1)'(1));
  a_output_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown({r_o, e_o}));
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !valid_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
