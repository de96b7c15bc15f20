// Reference CRC-32 of a masked store beat and the matrices built from it, for the signature proofs.
package sig_crc_pkg;

  localparam int unsigned CrcW      = 32;
  localparam int unsigned BeatW     = 128;
  localparam int unsigned Pixels    = BeatW / CrcW;
  localparam logic [CrcW-1:0] Poly  = 32'hEDB88320;

  typedef logic [CrcW-1:0][CrcW-1:0] matrix_t;   // row i: the inputs of bit i

  // Bit-serial CRC-32 of the 16 bytes in address order, pixels outside the
  // mask as zero bytes
  function automatic logic [CrcW-1:0] crc_beat(input logic [CrcW-1:0]   crc,
                                               input logic [BeatW-1:0]  data,
                                               input logic [Pixels-1:0] mask);
    logic [7:0] byte_value;
    for (int unsigned n = 0; n < BeatW / 8; n++) begin
      byte_value = mask[n>>2] ? data[8*n+:8] : 8'h00;
      for (int unsigned i = 0; i < 8; i++) begin
        crc = (crc >> 1) ^ ((crc[0] ^ byte_value[i]) ? Poly : '0);
      end
    end
    return crc;
  endfunction

  // CRC MATRICES
  // Column j is crc_beat of unit vector j: of the old state for the state
  // matrix, of bit j of pixel k alone from a zero state for pixel matrix k.
  // sig_crc proves that the matrices give crc_beat for every input.
  function automatic matrix_t column_matrix(input int pixel);
    matrix_t          matrix;
    logic [CrcW-1:0]  column;
    for (int unsigned j = 0; j < CrcW; j++) begin
      if (pixel < 0) begin
        column = crc_beat(CrcW'(1) << j, '0, '1);
      end else begin
        column = crc_beat('0, BeatW'(1) << (CrcW * pixel + j), Pixels'(1) << pixel);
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

endpackage
