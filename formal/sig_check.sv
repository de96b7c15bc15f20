// Intake and CRC update of the signature unit against a reference step of its own state.
module sig_check
  import mdr_pkg::*;
  import sig_crc_pkg::*;
`ifdef FORMAL
(
  input logic              clk_i,
  input logic              start,        // pass start, taken when nothing is in flight
  input logic              offer,        // beat at the tap
  input mdr_sig_beat_t     beat,
  input logic [CoordW-1:0] width,        // target size and regions, taken at a pass start
  input logic [CoordW-1:0] height,
  input mdr_sig_pass_t     regions
)
`endif
;

  typedef logic [SigRegions-1:0][Pixels-1:0] mask_t;

  logic [1:0] flight_q;   // beats at the tap in the last two cycles

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 100000;

  logic              clk_i = 1'b0;
  logic              rst_ni;
  logic              start;
  logic              offer;
  mdr_sig_beat_t     beat;
  logic [CoordW-1:0] width;
  logic [CoordW-1:0] height;
  mdr_sig_pass_t     regions;
  int unsigned       cycle = 0;
  int unsigned       passes = 0;
  int unsigned       checked = 0;

  always #5 clk_i = ~clk_i;

  initial begin
    width   = '0;
    height  = '0;
    regions = '0;
    rst_ni  = 1'b1;
    #1 rst_ni = 1'b0;
  end

  // RANDOM STIMULUS
  // Beats follow the store order: the tiles of a small target row by row, in
  // each tile rows top to bottom and beats left to right, with gaps. A pass
  // ends after a few tiles. Regions lie over and past the target.
  logic [TileCoordW-1:0] tiles_x;
  logic [TileCoordW-1:0] tiles_y;
  logic [TileCoordW-1:0] next_tx;
  logic [TileCoordW-1:0] next_ty;
  logic [7:0]            next_pos;
  int unsigned           tiles_left;
  logic                  pass_open = 1'b0;

  always @(negedge clk_i) begin
    start = 1'b0;
    offer = 1'b0;
    beat  = '0;
    if (!pass_open) begin
      start = rst_ni && (flight_q == '0) && ($urandom_range(7) == 0);
      if (start) begin
        pass_open = 1'b1;
        passes    = passes + 1;
        width   = CoordW'($urandom_range(1, 100));
        height  = CoordW'($urandom_range(1, 100));
        tiles_x = TileCoordW'((width + 31) >> 5);
        tiles_y = TileCoordW'((height + 31) >> 5);
        for (int r = 0; r < SigRegions; r++) begin
          regions.enable[r]  = ($urandom_range(3) != 0);
          regions.rect[r].x0 = CoordW'($urandom_range(110));
          regions.rect[r].y0 = CoordW'($urandom_range(110));
          regions.rect[r].x1 = regions.rect[r].x0 + CoordW'($urandom_range(60));
          regions.rect[r].y1 = regions.rect[r].y0 + CoordW'($urandom_range(60));
          if ($urandom_range(15) == 0) begin
            regions.rect[r].x1 = CoordW'($urandom_range(110));
          end
        end
        next_tx    = '0;
        next_ty    = '0;
        next_pos   = '0;
        tiles_left = $urandom_range(1, 3);
        if (tiles_left > tiles_x * tiles_y) begin
          tiles_left = tiles_x * tiles_y;
        end
      end
    end else if ($urandom_range(3) != 0) begin
      offer     = 1'b1;
      beat.tx   = next_tx;
      beat.ty   = next_ty;
      beat.row  = next_pos[7:3];
      beat.beat = next_pos[2:0];
      beat.data = {$urandom, $urandom, $urandom, $urandom};
      next_pos  = next_pos + 1'b1;
      if (next_pos == '0) begin
        tiles_left = tiles_left - 1;
        pass_open  = (tiles_left != 0);
        if (next_tx + 1'b1 == tiles_x) begin
          next_tx = '0;
          next_ty = (next_ty + 1'b1 == tiles_y) ? '0 : next_ty + 1'b1;
        end else begin
          next_tx = next_tx + 1'b1;
        end
      end
    end
    cycle = cycle + 1;
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("sig_check: %0d cycles, %0d passes, %0d beats checked, no assertion failed", Cycles,
               passes, checked);
      $finish;
    end
  end
`endif

  // PASS AND TAP
  logic              pass_start;
  logic              tap_valid;
  mdr_pass_t         pass_q;
  mdr_sig_pass_t     regions_q;

  assign pass_start = start && (flight_q == '0) && rst_ni;
  assign tap_valid  = offer && !pass_start && rst_ni;

  // Taken in reset too, so that the first pass has any regions
  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start) begin
      pass_q          <= '0;
      pass_q.target_w <= width;
      pass_q.target_h <= height;
      regions_q       <= regions;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[0], tap_valid};
    end
  end

  // UNIT
  mdr_sig_values_t sig;
  logic            busy;

  mdr_sig u_sig (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pass_i      (pass_q),
    .pass_start_i(pass_start),
    .sig_pass_i  (regions_q),
    .beat_valid_i(tap_valid),
    .beat_i      (beat),
    .sig_o       (sig),
    .busy_o      (busy)
  );

  // REFERENCE
  // Pixels of each region in a beat, from the definition
  function automatic mask_t pixel_mask(input mdr_sig_beat_t value, input mdr_pass_t layout,
                                       input mdr_sig_pass_t areas);
    mask_t mask;
    logic [CoordW-1:0] x;
    logic [CoordW-1:0] y;
    y = CoordW'(32 * value.ty + value.row);
    for (int unsigned k = 0; k < Pixels; k++) begin
      x = CoordW'(32 * value.tx + 4 * value.beat + k);
      for (int unsigned r = 0; r < SigRegions; r++) begin
        mask[r][k] = areas.enable[r] && (x < layout.target_w) && (y < layout.target_h) &&
                     (x >= areas.rect[r].x0) && (x < areas.rect[r].x1) &&
                     (y >= areas.rect[r].y0) && (y < areas.rect[r].y1);
      end
    end
    return mask;
  endfunction

  // REFERENCE PIPELINE
  // The beat's masks at the tap and the CRC of each pixel a cycle later, as
  // the unit forms its own. A step is then the state matrix applied to the
  // old state, XOR the terms of the selected pixels. A SAT solver cannot
  // match two different XOR trees of more than a few inputs, so the unit is
  // compared with these matrices, register for register, and sig_crc takes
  // the matrices to crc_beat with BDDs.
  mask_t                       ref1_mask_q;
  logic [DataW-1:0]            ref1_data_q;
  mask_t                       ref2_mask_q;
  logic [Pixels-1:0][CrcW-1:0] ref2_term_q;

  always_ff @(posedge clk_i) begin
    ref1_mask_q <= pixel_mask(beat, pass_q, regions_q);
    ref1_data_q <= beat.data;
    ref2_mask_q <= ref1_mask_q;
    for (int unsigned k = 0; k < Pixels; k++) begin
      ref2_term_q[k] <= apply(PixelMatrix[k], ref1_data_q[CrcW*k+:CrcW]);
    end
  end

  // NEXT STATE
  // The signatures expected in the next cycle, from the unit's own
  logic            due;           // a beat reaches the states in this cycle
  mdr_sig_values_t expect_next;
  mdr_sig_values_t expect_q;

  assign due = flight_q[1];

  always_comb begin
    for (int unsigned r = 0; r < SigRegions; r++) begin
      logic [CrcW-1:0] state;
      state = apply(StateMatrix, ~sig[r]);
      for (int unsigned k = 0; k < Pixels; k++) begin
        if (ref2_mask_q[r][k]) begin
          state = state ^ ref2_term_q[k];
        end
      end
      expect_next[r] = (due && (ref2_mask_q[r] != '0)) ? ~state : sig[r];
    end
    if (pass_start) begin
      expect_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q <= expect_next;
    end
  end

  // CHECKS
  logic step_ok;
  logic busy_ok;

  assign step_ok = (sig == expect_q);
  assign busy_ok = (busy == (flight_q != '0));

`ifndef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && due) begin
      checked <= checked + 1;
    end
  end
`endif

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_step : assert (step_ok);
      a_busy : assert (busy_ok);
    end
  end
`ifdef COVER
  logic seen_q;        // a beat since the reset
  logic restarted_q;   // a pass start after a beat

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= 1'b0;
      restarted_q <= 1'b0;
    end else begin
      if (tap_valid) begin
        seen_q <= 1'b1;
      end
      if (pass_start && seen_q) begin
        restarted_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_part    : cover (due && (ref2_mask_q[0] != '0) && (ref2_mask_q[0] != '1) &&
                         (ref2_mask_q[1] == '1));
      c_stream  : cover (due && flight_q[0] && tap_valid);
      c_restart : cover (due && restarted_q);
    end
  end
`endif
`else
  a_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig == expect_q);
  a_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy == (flight_q != '0));
  c_part : cover property (@(posedge clk_i) disable iff (!rst_ni)
    due && (ref2_mask_q[0] != '0) && (ref2_mask_q[0] != '1));
`endif

endmodule
