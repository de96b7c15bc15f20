// Tile load: reads the target's pixels of one tile into the color plane of a half.
module mdr_tile_load
  import mdr_pkg::*;
#(
  parameter type rd_req_t = mdr_rd_req_t,
  parameter type rd_rsp_t = mdr_rd_rsp_t,
  localparam int unsigned NumBanks = 4,
  localparam int unsigned WordW = 6,
  localparam int unsigned ByteW = QuadBits / 8
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              abort_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the target fields of the pass and the tile position are used
  input  mdr_pass_t                         pass_i,
  input  logic                              start_i,
  input  mdr_tile_info_t                    tile_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [4:0]                        rows_free_i,   // quad rows that may be written
  output logic                              busy_o,
  output logic                              done_o,
  output logic                              half_o,

  output rd_req_t                           rd_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // Bursts complete by count, and a bus error is handled by the abort
  input  rd_rsp_t                           rd_rsp_i,
  // verilator lint_on UNUSEDSIGNAL

  output logic [NumBanks-1:0]               ld_en_o,
  output logic [NumBanks-1:0][WordW-1:0]    ld_word_o,
  output logic [NumBanks-1:0][QuadBits-1:0] ld_wdata_o,
  output logic [NumBanks-1:0][ByteW-1:0]    ld_be_o
);

  localparam int unsigned RowW     = 6;   // 0..32
  localparam int unsigned BeatW    = 3;
  localparam int unsigned PixelW   = 6;   // 0..32

  typedef enum logic [1:0] {
    LoadIdle,
    LoadSetup,
    LoadRun
  } load_state_e;

  load_state_e       state_q;
  logic              half_q;
  logic [TileCoordW-1:0] tx_q;
  logic [22:0]       row_offset_q;       // ty * stride
  logic [AddrW-1:0]  row_addr_q;
  logic [PixelW-1:0] width_q;            // pixels inside the target, per row
  logic [RowW-1:0]   rows_q;
  logic [BeatW-1:0]  last_beat_q;
  logic [RowW-1:0]   issued_q;
  logic [RowW-1:0]   received_q;
  logic [BeatW-1:0]  beat_q;
  logic              ar_valid_q;
  logic [AddrW-1:0]  ar_addr_q;
  logic [3:0]        ar_len_q;
  logic              second_q;           // second burst of a split row is next
  logic              ar_row_end_q;       // the burst in the AR register ends its row
  logic              stopped_q;
  logic [8:0]        beats_out_q;        // beats requested and not yet returned

  // TILE EXTENT
  logic [CoordW-1:0] x_left;
  logic [CoordW-1:0] y_left;
  logic [PixelW-1:0] width;
  logic [RowW-1:0]   rows;

  assign x_left = pass_i.target_w - {tile_i.tx, 5'd0};
  assign y_left = pass_i.target_h - {tile_i.ty, 5'd0};
  assign width  = (x_left >= CoordW'(32)) ? PixelW'(32) : PixelW'(x_left);
  assign rows   = (y_left >= CoordW'(32)) ? RowW'(32) : RowW'(y_left);

  logic ar_fire;
  logic row_issue;
  logic row_split;
  logic last_row_in;
  logic all_issued;
  logic next_ar;

  // A row starts on a 64-byte boundary and can cross a 4 KB page only after
  // its fourth beat. Such a row is read as two bursts.
  assign row_split   = (row_addr_q[11:6] == '1) && (last_beat_q > BeatW'(3));
  assign ar_fire     = ar_valid_q && rd_rsp_i.ar_ready;
  assign row_issue   = ar_fire && ar_row_end_q;
  assign all_issued  = (issued_q == rows_q) || stopped_q;
  assign last_row_in = rd_rsp_i.r_valid && (beat_q == last_beat_q);

  // In a color-load pass the half may still be under its resolve. A row is
  // only requested once the resolve has read its quads, and the reads return
  // 40 cycles later at the earliest. The AR register loads only while empty,
  // so the read ready reaches no address enable.
  assign next_ar     = (state_q == LoadRun) && !ar_valid_q && !abort_i && !stopped_q &&
                       (second_q || ((issued_q < rows_q) &&
                                     ({1'b0, issued_q[4:1]} < rows_free_i)));

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= LoadIdle;
      ar_valid_q <= 1'b0;
      issued_q   <= '0;
      received_q <= '0;
      beat_q     <= '0;
      stopped_q  <= 1'b0;
      second_q   <= 1'b0;
      beats_out_q <= '0;
    end else begin
      beats_out_q <= beats_out_q + (ar_fire ? 9'(ar_len_q) + 9'd1 : 9'd0) -
                     9'(rd_rsp_i.r_valid);
      case (state_q)
        LoadIdle: begin
          if (start_i) begin
            state_q    <= LoadSetup;
            issued_q   <= '0;
            received_q <= '0;
            beat_q     <= '0;
            stopped_q  <= 1'b0;
            second_q   <= 1'b0;
          end
        end
        LoadSetup: begin
          state_q <= LoadRun;
        end
        LoadRun: begin
          if (abort_i) begin
            stopped_q <= 1'b1;
          end
          if (row_issue) begin
            issued_q <= issued_q + 1'b1;
          end
          if (next_ar) begin
            ar_valid_q <= 1'b1;
            second_q   <= !second_q && row_split;
          end else if (ar_fire) begin
            ar_valid_q <= 1'b0;
          end
          if (rd_rsp_i.r_valid) begin
            beat_q <= last_row_in ? '0 : beat_q + 1'b1;
          end
          if (last_row_in) begin
            received_q <= received_q + 1'b1;
          end
          if (done_o) begin
            state_q <= LoadIdle;
          end
        end
        default: state_q <= LoadIdle;
      endcase
    end
  end

  // ROW ADDRESS
  always_ff @(posedge clk_i) begin
    if ((state_q == LoadIdle) && start_i) begin
      half_q       <= tile_i.half;
      tx_q         <= tile_i.tx;
      row_offset_q <= 23'(tile_i.ty * pass_i.target_stride);
      width_q      <= width;
      rows_q       <= rows;
      last_beat_q  <= BeatW'((width - 1'b1) >> 2);
    end
    if (state_q == LoadSetup) begin
      row_addr_q <= pass_i.target_base + AddrW'({row_offset_q, 5'd0}) + AddrW'({tx_q, 7'd0});
    end
    if (next_ar) begin
      ar_row_end_q <= second_q || !row_split;
      if (second_q) begin
        ar_addr_q  <= row_addr_q + 32'd64;
        ar_len_q   <= 4'(last_beat_q - BeatW'(4));
        row_addr_q <= row_addr_q + AddrW'(pass_i.target_stride);
      end else begin
        ar_addr_q <= row_addr_q;
        ar_len_q  <= row_split ? 4'd3 : 4'(last_beat_q);
        if (!row_split) begin
          row_addr_q <= row_addr_q + AddrW'(pass_i.target_stride);
        end
      end
    end
  end

  assign rd_req_o.ar_valid = ar_valid_q;
  assign rd_req_o.ar_addr  = ar_addr_q;
  assign rd_req_o.ar_len   = ar_len_q;

  assign busy_o = (state_q != LoadIdle);
  // After an abort the second burst of a split row is not requested, so the
  // end is taken from the beats in flight.
  assign done_o = (state_q == LoadRun) && all_issued && !ar_valid_q && (beats_out_q == '0);
  assign half_o = half_q;

  // BEAT TO QUADS
  // A beat is four pixels of one row, the halves of two quads side by side.
  logic             wr_valid_q;
  logic [DataW-1:0] wr_data_q;
  logic [4:0]       wr_row_q;
  logic [BeatW-1:0] wr_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= rd_rsp_i.r_valid && (state_q == LoadRun);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_i.r_valid) begin
      wr_data_q <= rd_rsp_i.r_data;
      wr_row_q  <= received_q[4:0];
      wr_beat_q <= beat_q;
    end
  end

  always_comb begin
    logic [3:0][31:0]      pixel;
    logic [QuadCoordW-1:0] qy;
    logic                  dy;
    ld_en_o    = '0;
    ld_word_o  = '0;
    ld_wdata_o = '0;
    ld_be_o    = '0;
    qy         = wr_row_q[4:1];
    dy         = wr_row_q[0];
    for (int i = 0; i < 4; i++) begin
      if ({wr_beat_q, i[1:0]} < width_q[4:0] || (width_q == PixelW'(32))) begin
        pixel[i] = wr_data_q[32*i+:32];
      end else begin
        pixel[i] = pass_i.clear_color;
      end
    end
    for (int q = 0; q < 2; q++) begin
      logic [QuadCoordW-1:0] qx;
      logic [1:0]            bank;
      qx   = {wr_beat_q, q[0]};
      bank = quad_bank(qx[1:0], qy[0]);
      ld_en_o[bank]   = wr_valid_q;
      ld_word_o[bank] = {qy, qx[3:2]};
      for (int dx = 0; dx < 2; dx++) begin
        for (int s = 0; s < 4; s++) begin
          ld_wdata_o[bank][32*(4*(2*dy+dx)+s)+:32] = pixel[2*q+dx];
          ld_be_o[bank][4*(4*(2*dy+dx)+s)+:4]      = 4'hf;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_valid_q && !rd_rsp_i.ar_ready) |=> ar_valid_q && $stable(ar_addr_q));
  a_r_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_i.r_valid |-> (state_q == LoadRun) && (beats_out_q != '0));
  a_burst_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q |-> ({1'b0, ar_addr_q[11:4]} + 9'(ar_len_q) < 9'h100));
  // A quad row is written only after the resolve has read it
  a_rows_behind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_q |-> ({1'b0, wr_row_q[4:1]} < rows_free_i));
  a_writes_in_target : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_q |-> ({1'b0, wr_row_q} < rows_q));
`endif

endmodule
