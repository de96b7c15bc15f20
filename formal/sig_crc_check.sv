// The CRC matrices of the signature proof against a bit-serial CRC-32 of the masked beat.
module sig_crc_check
  import sig_crc_pkg::*;
`ifdef FORMAL
(
  input logic         clk_i,
  input logic [31:0]  state,
  input logic [127:0] data,
  input logic [3:0]   mask
)
`endif
;

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 20000;

  logic              clk_i = 1'b0;
  logic              rst_ni = 1'b0;
  logic [CrcW-1:0]   state;
  logic [BeatW-1:0]  data;
  logic [Pixels-1:0] mask;
  int unsigned       cycle = 0;

  always #5 clk_i = ~clk_i;

  // RANDOM STIMULUS
  always @(negedge clk_i) begin
    state = $urandom;
    data  = {$urandom, $urandom, $urandom, $urandom};
    mask  = 4'($urandom);
    cycle = cycle + 1;
    if (cycle == 2) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("sig_crc_check: %0d cycles, no assertion failed", Cycles);
      $finish;
    end
  end
`endif

  // MATRIX FORM
  // The state matrix applied to the old state, XOR the terms of the selected
  // pixels
  logic [CrcW-1:0] whole;
  logic [CrcW-1:0] split;

  always_comb begin
    whole = crc_beat(state, data, mask);
    split = apply(StateMatrix, state);
    for (int unsigned k = 0; k < Pixels; k++) begin
      if (mask[k]) begin
        split = split ^ apply(PixelMatrix[k], data[CrcW*k+:CrcW]);
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // One assertion a bit, so that a wrong bit leaves a small BDD and a trace
  for (genvar i = 0; i < CrcW; i++) begin : g_bit
    always_comb begin
      if (rst_ni) begin
        a_split : assert (split[i] == whole[i]);
      end
    end
  end
`else
  a_split : assert property (@(posedge clk_i) disable iff (!rst_ni)
    split == whole);
`endif

endmodule
