// Region signatures: chained CRC-32 of the stored beats that hold pixels of each region.
module mdr_sig
  import mdr_pkg::*;
(
  input  logic            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic            rst_ni,
  // verilator lint_on SYNCASYNCNET
  // verilator lint_off UNUSEDSIGNAL
  // Only the target size of the pass is used
  input  mdr_pass_t       pass_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic            pass_start_i,
  input  mdr_sig_pass_t   sig_pass_i,
  input  logic            beat_valid_i,
  input  mdr_sig_beat_t   beat_i,
  output mdr_sig_values_t sig_o,
  output logic            busy_o
);

  localparam int unsigned CrcW          = 32;
  localparam int unsigned PixelW        = 32;
  localparam int unsigned PixelsPerBeat = DataW / PixelW;
  localparam logic [CrcW-1:0] CrcPoly   = 32'hEDB88320;  // reflected IEEE 802.3

  typedef logic [CrcW-1:0][CrcW-1:0] crc_matrix_t;          // row i: the bits that feed bit i
  typedef crc_matrix_t [PixelsPerBeat-1:0] term_matrices_t;
  typedef logic [SigRegions-1:0][PixelsPerBeat-1:0] pixel_mask_t;

  // CRC MATRICES
  // The register after n zero bits, as a matrix of the register before them
  function automatic crc_matrix_t shift_matrix(input int unsigned shifts);
    crc_matrix_t matrix;
    for (int unsigned j = 0; j < CrcW; j++) begin
      logic [CrcW-1:0] image;
      image    = '0;
      image[j] = 1'b1;
      for (int unsigned n = 0; n < shifts; n++) begin
        image = (image >> 1) ^ (image[0] ? CrcPoly : '0);
      end
      for (int unsigned i = 0; i < CrcW; i++) begin
        matrix[i][j] = image[i];
      end
    end
    return matrix;
  endfunction

  // Pixel k enters the register at byte 4k of the beat and is followed by the
  // pixels above it, so its term is the register after 32 * (4 - k) bits.
  function automatic term_matrices_t term_matrices();
    term_matrices_t matrices;
    for (int unsigned k = 0; k < PixelsPerBeat; k++) begin
      matrices[k] = shift_matrix(PixelW * (PixelsPerBeat - k));
    end
    return matrices;
  endfunction

  localparam crc_matrix_t    StateMatrix = shift_matrix(DataW);
  localparam term_matrices_t TermMatrix  = term_matrices();

  function automatic logic [CrcW-1:0] apply(input crc_matrix_t matrix,
                                            input logic [CrcW-1:0] value);
    logic [CrcW-1:0] result;
    for (int unsigned i = 0; i < CrcW; i++) begin
      result[i] = ^(matrix[i] & value);
    end
    return result;
  endfunction

  // STAGE 1: PIXEL MASKS
  logic [CoordW-1:0]                     beat_y;
  logic [PixelsPerBeat-1:0][CoordW-1:0]  beat_x;
  logic [PixelsPerBeat-1:0]              in_target;
  pixel_mask_t                           pixel_mask;

  assign beat_y = CoordW'({beat_i.ty, beat_i.row});

  always_comb begin
    for (int unsigned k = 0; k < PixelsPerBeat; k++) begin
      beat_x[k]    = CoordW'({beat_i.tx, beat_i.beat, 2'(k)});
      in_target[k] = (beat_x[k] < pass_i.target_w) && (beat_y < pass_i.target_h);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < SigRegions; r++) begin
      logic row_in;
      row_in = sig_pass_i.enable[r] && (beat_y >= sig_pass_i.rect[r].y0) &&
               (beat_y < sig_pass_i.rect[r].y1);
      for (int unsigned k = 0; k < PixelsPerBeat; k++) begin
        pixel_mask[r][k] = row_in && in_target[k] && (beat_x[k] >= sig_pass_i.rect[r].x0) &&
                           (beat_x[k] < sig_pass_i.rect[r].x1);
      end
    end
  end

  logic              s1_valid_q;
  pixel_mask_t       s1_mask_q;
  logic [DataW-1:0]  s1_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_mask_q <= pixel_mask;
    s1_data_q <= beat_i.data;
  end

  // STAGE 2: PIXEL TERMS
  logic                                s2_valid_q;
  pixel_mask_t                         s2_mask_q;
  logic [PixelsPerBeat-1:0][CrcW-1:0]  s2_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_mask_q <= s1_mask_q;
    for (int unsigned k = 0; k < PixelsPerBeat; k++) begin
      s2_term_q[k] <= apply(TermMatrix[k], s1_data_q[PixelW*k+:PixelW]);
    end
  end

  // STAGE 3: REGION STATES
  logic [SigRegions-1:0][CrcW-1:0] state_q;
  logic [SigRegions-1:0][CrcW-1:0] state_next;
  logic [SigRegions-1:0]           state_step;

  always_comb begin
    for (int unsigned r = 0; r < SigRegions; r++) begin
      state_step[r] = s2_valid_q && (s2_mask_q[r] != '0);
      state_next[r] = apply(StateMatrix, state_q[r]);
      for (int unsigned k = 0; k < PixelsPerBeat; k++) begin
        if (s2_mask_q[r][k]) begin
          state_next[r] = state_next[r] ^ s2_term_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
    end else begin
      for (int unsigned r = 0; r < SigRegions; r++) begin
        if (pass_start_i) begin
          state_q[r] <= '1;
        end else if (state_step[r]) begin
          state_q[r] <= state_next[r];
        end
      end
    end
  end

  assign sig_o  = ~state_q;
  assign busy_o = s1_valid_q || s2_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  typedef struct packed {
    logic [TileCoordW-1:0] tx;
    logic [TileCoordW-1:0] ty;
  } tile_t;

  logic                             order_valid_q;
  tile_t                            order_tile_q;
  logic [7:0]                       order_pos_q;     // row and beat of the last beat
  logic [SigRegions-1:0]            region_seen_q;
  tile_t [SigRegions-1:0]           region_tile_q;
  tile_t                            beat_tile;
  logic [7:0]                       beat_pos;
  logic                             same_tile;
  logic [SigRegions-1:0]            region_moved;

  assign beat_tile = {beat_i.tx, beat_i.ty};
  assign beat_pos  = {beat_i.row, beat_i.beat};
  assign same_tile = order_valid_q && (beat_tile == order_tile_q);

  always_comb begin
    for (int unsigned r = 0; r < SigRegions; r++) begin
      region_moved[r] = (pixel_mask[r] != '0) && region_seen_q[r] &&
                        (region_tile_q[r] != beat_tile);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
      region_seen_q <= '0;
    end else if (pass_start_i) begin
      order_valid_q <= 1'b0;
      region_seen_q <= '0;
    end else if (beat_valid_i) begin
      order_valid_q <= 1'b1;
      for (int unsigned r = 0; r < SigRegions; r++) begin
        if (pixel_mask[r] != '0) begin
          region_seen_q[r] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      order_tile_q <= beat_tile;
      order_pos_q  <= beat_pos;
      for (int unsigned r = 0; r < SigRegions; r++) begin
        if (pixel_mask[r] != '0) begin
          region_tile_q[r] <= beat_tile;
        end
      end
    end
  end

  a_beat_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (beat_valid_i && same_tile) |-> (beat_pos > order_pos_q));
  a_tile_first_beat : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (beat_valid_i && !same_tile) |-> (beat_pos == '0));
  a_idle_at_pass_start : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_start_i |-> !busy_o && !beat_valid_i);
  a_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({sig_o, busy_o}));

  // COVER POINTS
  c_sig_tile_edge : cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !pass_start_i && (region_moved != '0));
  c_sig_edge_beat : cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && (pixel_mask != '0) && (in_target != '1));
`endif

endmodule
