// Line stipple: pattern bits of the 32 major-axis pixel positions of a tile.
module mdr_raster_stipple
  import mdr_pkg::*;
#(
  localparam int unsigned TilePix = 32,
  localparam int unsigned PosW    = 5
) (
  input  logic                   clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                   rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                   valid_i,     // a token enters the front end
  input  logic                   enable_i,    // stippled line
  input  logic [15:0]            pattern_i,
  input  logic [7:0]             factor_i,    // repeat count - 1
  input  logic [15:0]            start_i,     // s0
  input  logic                   x_major_i,
  input  logic signed [SubW-1:0] x0_i,
  input  logic signed [SubW-1:0] y0_i,
  input  logic signed [SubW-1:0] x1_i,
  input  logic signed [SubW-1:0] y1_i,
  input  logic [TileCoordW-1:0]  tx_i,
  input  logic [TileCoordW-1:0]  ty_i,
  output logic                   valid_o,     // the token taken three cycles before
  output logic [TilePix-1:0]     bits_o,      // position m counted from the base
  output logic [PosW-1:0]        base_o,      // tile-local position of m = 0
  output logic                   reverse_o,   // the line runs toward lower positions
  output logic                   columns_o,   // positions are columns, else rows
  output logic                   enable_o
);

  localparam int unsigned IndexW  = 17;   // s0 plus the distance to the tile, always >= 0
  localparam int unsigned RecipK  = 26;
  localparam int unsigned RecipW  = RecipK + 1;
  localparam int unsigned FactorW = 9;
  localparam int unsigned PixW    = SubW - 4 + 2;
  localparam int unsigned Stages  = 3;

  // CONSTANT TABLES
  // Quotients use a reciprocal of the factor that is exact for every index below 2^17.
  typedef logic [RecipW-1:0]  recip_table_t [256];
  typedef logic [TilePix-1:0] period_table_t [256];

  function automatic recip_table_t make_recip();
    recip_table_t table_out;
    for (int i = 0; i < 256; i++) begin
      table_out[i] = RecipW'(((64'd1 << RecipK) + 64'(i)) / 64'(i + 1));
    end
    return table_out;
  endfunction

  function automatic period_table_t make_period();
    period_table_t table_out;
    for (int i = 0; i < 256; i++) begin
      logic [TilePix-1:0] row;
      row = '0;
      for (int m = 0; m < TilePix; m += i + 1) begin
        row[m] = 1'b1;
      end
      table_out[i] = row;
    end
    return table_out;
  endfunction

  localparam recip_table_t  Recip  = make_recip();
  localparam period_table_t Period = make_period();

  // VALID PIPELINE
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  // STAGE 1: BASE POSITION AND INDEX
  logic signed [PixW-1:0] start_pix;
  logic signed [PixW-1:0] tile_pix;
  logic signed [PixW-1:0] offset;
  logic                   reverse;

  assign start_pix = x_major_i ? PixW'(x0_i >>> 4) : PixW'(y0_i >>> 4);
  assign tile_pix  = x_major_i ? PixW'({tx_i, 5'd0}) : PixW'({ty_i, 5'd0});
  assign offset    = start_pix - tile_pix;
  assign reverse   = x_major_i ? (x1_i < x0_i) : (y1_i < y0_i);

  logic [IndexW-1:0]  s1_index;
  logic [PosW-1:0]    s1_base;
  logic               s1_reverse;
  logic               s1_columns;
  logic               s1_enable;
  logic [FactorW-1:0] s1_factor;
  logic [RecipW-1:0]  s1_recip;
  logic [15:0]        s1_pattern;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      if (offset < 0) begin
        s1_base <= '0;
      end else if (offset > PixW'(TilePix - 1)) begin
        s1_base <= PosW'(TilePix - 1);
      end else begin
        s1_base <= PosW'(offset);
      end
      if (!reverse && (offset < 0)) begin
        s1_index <= IndexW'(start_i) - IndexW'(offset);
      end else if (reverse && (offset > PixW'(TilePix - 1))) begin
        s1_index <= IndexW'(start_i) + IndexW'(offset) - IndexW'(TilePix - 1);
      end else begin
        s1_index <= IndexW'(start_i);
      end
      s1_reverse <= reverse;
      s1_columns <= x_major_i;
      s1_enable  <= enable_i;
      s1_factor  <= FactorW'(factor_i) + 1'b1;
      s1_recip   <= Recip[factor_i];
      s1_pattern <= pattern_i;
    end
  end

  // STAGE 2: QUOTIENT
  logic [IndexW+RecipW-1:0] product;
  logic [IndexW-1:0]        s2_quotient;
  logic [IndexW-1:0]        s2_index;
  logic [PosW-1:0]          s2_base;
  logic                     s2_reverse;
  logic                     s2_columns;
  logic                     s2_enable;
  logic [FactorW-1:0]       s2_factor;
  logic [15:0]              s2_pattern;

  assign product = s1_index * s1_recip;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_quotient <= IndexW'(product >> RecipK);
      s2_index    <= s1_index;
      s2_base     <= s1_base;
      s2_reverse  <= s1_reverse;
      s2_columns  <= s1_columns;
      s2_enable   <= s1_enable;
      s2_factor   <= s1_factor;
      s2_pattern  <= s1_pattern;
    end
  end

  // STAGE 3: REMAINDER AND FIRST WRAP
  // Position m counts the pattern on when (r + m) is a multiple of the factor, the
  // first time at m = f - r.
  logic [FactorW-1:0] remainder;
  logic [FactorW-1:0] s3_first;
  logic [3:0]         s3_phase;
  logic [PosW-1:0]    s3_base;
  logic               s3_reverse;
  logic               s3_columns;
  logic               s3_enable;
  logic [7:0]         s3_factor_idx;
  logic [15:0]        s3_pattern;

  assign remainder = FactorW'(s2_index - IndexW'(s2_quotient * IndexW'(s2_factor)));

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_first      <= s2_factor - remainder;
      s3_phase      <= s2_quotient[3:0];
      s3_base       <= s2_base;
      s3_reverse    <= s2_reverse;
      s3_columns    <= s2_columns;
      s3_enable     <= s2_enable;
      s3_factor_idx <= 8'(s2_factor - 1'b1);
      s3_pattern    <= s2_pattern;
    end
  end

  // PATTERN BITS BY COUNTING WRAPS
  // This step is written into the primitive queue, so it has no register of its own.
  localparam int unsigned Groups    = 4;
  localparam int unsigned GroupSize = TilePix / Groups;

  logic [TilePix-1:0]      wraps;
  logic [TilePix-1:0][3:0] count;
  logic [Groups-1:0][3:0]  group_base;

  assign wraps = (s3_first < FactorW'(TilePix)) ? (Period[s3_factor_idx] << s3_first) : '0;

  // Prefix count of wraps in groups of eight, then across the groups
  always_comb begin
    logic [Groups-1:0][3:0] group_total;
    logic [3:0]             base;
    for (int g = 0; g < Groups; g++) begin
      logic [3:0] running;
      running = '0;
      for (int i = 0; i < GroupSize; i++) begin
        if (g * GroupSize + i != 0) begin
          running = running + 4'(wraps[g*GroupSize+i]);
        end
        count[g*GroupSize+i] = running;
      end
      group_total[g] = running;
    end
    base = s3_phase;
    for (int g = 0; g < Groups; g++) begin
      group_base[g] = base;
      base          = base + group_total[g];
    end
    for (int m = 0; m < TilePix; m++) begin
      bits_o[m] = s3_pattern[4'(group_base[m/GroupSize] + count[m])];
    end
  end

  assign base_o    = s3_base;
  assign reverse_o = s3_reverse;
  assign columns_o = s3_columns;
  assign enable_o  = s3_enable;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown({bits_o, base_o, reverse_o, columns_o, enable_o}));
  a_quotient_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[1] |-> (remainder < s2_factor) &&
                   ((IndexW + FactorW)'(s2_quotient) * (IndexW + FactorW)'(s2_factor) <=
                    (IndexW + FactorW)'(s2_index)));
  a_first_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (s3_first != '0) && (s3_first <= FactorW'(s3_factor_idx) + 1'b1));
  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_q[1] |=> $stable({bits_o, base_o, reverse_o, columns_o, enable_o}));
`endif

endmodule
