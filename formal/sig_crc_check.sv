// The CRC matrices of the signature proof against a bit-serial CRC-32 of the masked beat.
module sig_crc_check
`ifdef FORMAL
(
  input logic         clk_i,
  input logic [31:0]  state,
  input logic [127:0] data,
  input logic [3:0]   mask
)
`endif
;

  localparam int unsigned CrcW = 32;
  localparam int unsigned DataW = 128;
  localparam int unsigned Pixels = 4;
  localparam logic [CrcW-1:0] Poly = 32'hEDB88320;

  typedef logic [CrcW-1:0][CrcW-1:0] matrix_t;   // row i: the inputs of bit i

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
  logic [DataW-1:0]  data;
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

  // Bit-serial CRC-32 of the 16 bytes in address order, pixels outside the
  // mask as zero bytes. The same function is in sig_check.
  function automatic logic [CrcW-1:0] crc_beat(input logic [CrcW-1:0] crc,
                                               input logic [DataW-1:0] value,
                                               input logic [Pixels-1:0] pixels);
    logic [7:0] byte_value;
    for (int unsigned n = 0; n < DataW / 8; n++) begin
      byte_value = pixels[n>>2] ? value[8*n+:8] : 8'h00;
      for (int unsigned i = 0; i < 8; i++) begin
        crc = (crc >> 1) ^ ((crc[0] ^ byte_value[i]) ? Poly : '0);
      end
    end
    return crc;
  endfunction

  // CRC MATRICES
  // As in sig_check: column j is crc_beat of unit vector j
  function automatic matrix_t column_matrix(input int pixel);
    matrix_t          matrix;
    logic [CrcW-1:0]  column;
    for (int unsigned j = 0; j < CrcW; j++) begin
      if (pixel < 0) begin
        column = crc_beat(CrcW'(1) << j, '0, '1);
      end else begin
        column = crc_beat('0, DataW'(1) << (CrcW * pixel + j), Pixels'(1) << pixel);
      end
      for (int unsigned i = 0; i < CrcW; i++) begin
        matrix[i][j] = column[i];
      end
    end
    return matrix;
  endfunction

  function automatic logic [CrcW-1:0] apply(input matrix_t matrix, input logic [CrcW-1:0] value);
    logic [CrcW-1:0] result;
    for (int unsigned i = 0; i < CrcW; i++) begin
      result[i] = ^(matrix[i] & value);
    end
    return result;
  endfunction

  localparam matrix_t StateMatrix = column_matrix(-1);
  localparam matrix_t [Pixels-1:0] PixelMatrix = {column_matrix(3), column_matrix(2),
                                                  column_matrix(1), column_matrix(0)};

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
