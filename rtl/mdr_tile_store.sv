// Tile store: resolves the color plane of a half and writes the tile's rows to the target.
module mdr_tile_store
  import mdr_pkg::*;
#(
  parameter type wr_req_t = mdr_wr_req_t,
  parameter type wr_rsp_t = mdr_wr_rsp_t,
  localparam int unsigned NumBanks = 4,
  localparam int unsigned WordW = 6
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Only the target fields of the pass and the tile position are used
  input  mdr_pass_t                         pass_i,
  input  logic                              start_i,
  input  mdr_tile_info_t                    tile_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                              busy_o,
  output logic                              done_o,
  output logic                              half_o,

  output logic [4:0]                        rows_read_o,   // quad rows read to the end

  // Load writes into the same half win their banks
  input  logic                              ld_half_i,
  input  logic [NumBanks-1:0]               ld_en_i,

  output logic [NumBanks-1:0]               st_en_o,
  output logic [NumBanks-1:0][WordW-1:0]    st_word_o,
  input  logic [NumBanks-1:0][QuadBits-1:0] st_rdata_i,

  output wr_req_t                           wr_req_o,
  // verilator lint_off UNUSEDSIGNAL
  // A bus error is handled by the abort
  input  wr_rsp_t                           wr_rsp_i
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned RowW   = 6;   // 0..32
  localparam int unsigned BeatW  = 3;
  localparam int unsigned PixelW = 6;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned BurstCountW = 6;

  typedef enum logic [1:0] {
    StoreIdle,
    StoreSetup,
    StoreRun,
    StoreDrain
  } store_state_e;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;
  } beat_t;

  store_state_e          state_q;
  logic                  half_q;
  logic [TileCoordW-1:0] tx_q;
  logic [22:0]           row_offset_q;
  logic [AddrW-1:0]      row_addr_q;
  logic [RowW-1:0]       rows_q;
  logic [BeatW-1:0]      last_beat_q;
  logic [StrbW-1:0]      last_strb_q;
  logic [4:0]            row_q;
  logic [BeatW-1:0]      beat_q;
  logic                  aw_valid_q;
  logic [AddrW-1:0]      aw_addr_q;
  logic [3:0]            aw_len_q;
  logic [BurstCountW-1:0] w_bursts_q;   // bursts with AW accepted and W not finished
  logic [BurstCountW-1:0] b_wait_q;     // bursts with AW accepted and no B yet

  // TILE EXTENT
  logic [CoordW-1:0] x_left;
  logic [CoordW-1:0] y_left;
  logic [PixelW-1:0] width;
  logic [RowW-1:0]   rows;

  assign x_left = pass_i.target_w - {tile_i.tx, 5'd0};
  assign y_left = pass_i.target_h - {tile_i.ty, 5'd0};
  assign width  = (x_left >= CoordW'(32)) ? PixelW'(32) : PixelW'(x_left);
  assign rows   = (y_left >= CoordW'(32)) ? RowW'(32) : RowW'(y_left);

  // BEAT GENERATOR
  logic                  fifo_in_valid;
  logic                  fifo_in_ready;
  beat_t                 fifo_in;
  logic                  fifo_out_valid;
  logic                  fifo_out_ready;
  beat_t                 fifo_out;
  logic [FifoCountW-1:0] fifo_count;
  logic                  s1_valid_q;
  logic                  aw_free;
  logic                  issue;
  logic                  row_end;
  logic                  tile_end;
  logic                  row_split;
  logic                  burst_start;
  logic                  burst_end;

  // A row starts on a 64-byte boundary, so it can only cross a 4 KB page
  // after its fourth beat. Such a row goes out as two bursts.
  assign row_split   = (row_addr_q[11:6] == '1) && (last_beat_q > BeatW'(3));
  assign burst_start = (beat_q == '0) || (row_split && (beat_q == BeatW'(4)));
  assign burst_end   = row_end || (row_split && (beat_q == BeatW'(3)));
  assign aw_free     = !aw_valid_q || wr_rsp_i.aw_ready;
  logic [NumBanks-1:0] plan_banks;
  logic                bank_clash;

  always_comb begin
    plan_banks = '0;
    plan_banks[quad_bank({beat_q[0], 1'b0}, row_q[1])] = 1'b1;
    plan_banks[quad_bank({beat_q[0], 1'b1}, row_q[1])] = 1'b1;
  end

  assign bank_clash  = (ld_half_i == half_q) && ((ld_en_i & plan_banks) != '0);
  assign issue       = (state_q == StoreRun) && !bank_clash &&
                       ((FifoCountW + 1)'(fifo_count) + (FifoCountW + 1)'(s1_valid_q) <
                        (FifoCountW + 1)'(FifoDepth)) &&
                       (!burst_start || aw_free);
  assign row_end     = (beat_q == last_beat_q);
  assign tile_end = row_end && ({1'b0, row_q} == rows_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StoreIdle;
      row_q      <= '0;
      beat_q     <= '0;
      aw_valid_q <= 1'b0;
      w_bursts_q <= '0;
      b_wait_q   <= '0;
    end else begin
      case (state_q)
        StoreIdle: begin
          if (start_i) begin
            state_q <= StoreSetup;
            row_q   <= '0;
            beat_q  <= '0;
          end
        end
        StoreSetup: begin
          state_q <= StoreRun;
        end
        StoreRun: begin
          if (issue) begin
            beat_q <= row_end ? '0 : beat_q + 1'b1;
            if (row_end) begin
              row_q <= row_q + 1'b1;
            end
            if (tile_end) begin
              state_q <= StoreDrain;
            end
          end
        end
        StoreDrain: begin
          if (done_o) begin
            state_q <= StoreIdle;
          end
        end
        default: state_q <= StoreIdle;
      endcase

      if (issue && burst_start) begin
        aw_valid_q <= 1'b1;
      end else if (wr_rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end

      w_bursts_q <= w_bursts_q + BurstCountW'(aw_valid_q && wr_rsp_i.aw_ready) -
                    BurstCountW'(wr_req_o.w_valid && wr_rsp_i.w_ready && fifo_out.last);
      b_wait_q   <= b_wait_q + BurstCountW'(aw_valid_q && wr_rsp_i.aw_ready) -
                    BurstCountW'(wr_rsp_i.b_valid);
    end
  end

  // ROW ADDRESS
  always_ff @(posedge clk_i) begin
    if ((state_q == StoreIdle) && start_i) begin
      half_q       <= tile_i.half;
      tx_q         <= tile_i.tx;
      row_offset_q <= 23'(tile_i.ty * pass_i.target_stride);
      rows_q       <= rows;
      last_beat_q  <= BeatW'((width - 1'b1) >> 2);
      for (int i = 0; i < 4; i++) begin
        last_strb_q[4*i+:4] <= (PixelW'(i) <= ((width - 1'b1) & PixelW'(3))) ? 4'hf : 4'h0;
      end
    end
    if (state_q == StoreSetup) begin
      row_addr_q <= pass_i.target_base + AddrW'({row_offset_q, 5'd0}) + AddrW'({tx_q, 7'd0});
    end
    if (issue && burst_start) begin
      if (beat_q == '0) begin
        aw_addr_q <= row_addr_q;
        aw_len_q  <= row_split ? 4'd3 : 4'(last_beat_q);
      end else begin
        aw_addr_q <= row_addr_q + 32'd64;
        aw_len_q  <= 4'(last_beat_q - BeatW'(4));
      end
    end
    if (issue && row_end) begin
      row_addr_q <= row_addr_q + AddrW'(pass_i.target_stride);
    end
  end

  // QUAD READS
  // Beat k of a row takes one pixel row of quads 2k and 2k+1, which sit in
  // neighbouring banks.
  logic [1:0] s1_bank0_q;
  logic [1:0] s1_bank1_q;
  logic       s1_dy_q;
  logic       s1_last_q;
  logic [StrbW-1:0] s1_strb_q;

  always_comb begin
    st_en_o   = '0;
    st_word_o = '0;
    for (int q = 0; q < 2; q++) begin
      logic [QuadCoordW-1:0] qx;
      logic [1:0]            bank;
      qx   = {beat_q, q[0]};
      bank = quad_bank(qx[1:0], row_q[1]);
      st_en_o[bank]   = issue;
      st_word_o[bank] = {row_q[4:1], qx[3:2]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_bank0_q <= quad_bank({beat_q[0], 1'b0}, row_q[1]);
      s1_bank1_q <= quad_bank({beat_q[0], 1'b1}, row_q[1]);
      s1_dy_q    <= row_q[0];
      s1_last_q  <= burst_end;
      s1_strb_q  <= row_end ? last_strb_q : '1;
    end
  end

  // RESOLVE
  function automatic logic [31:0] resolve(input logic [127:0] sample);
    logic [31:0] pixel;
    for (int c = 0; c < 4; c++) begin
      logic [9:0] sum;
      sum = 10'd2;
      for (int s = 0; s < 4; s++) begin
        sum = sum + 10'(sample[32*s+8*c+:8]);
      end
      pixel[8*c+:8] = sum[9:2];
    end
    return pixel;
  endfunction

  always_comb begin
    logic [1:0][QuadBits-1:0] quad;
    quad[0] = st_rdata_i[s1_bank0_q];
    quad[1] = st_rdata_i[s1_bank1_q];
    for (int q = 0; q < 2; q++) begin
      for (int dx = 0; dx < 2; dx++) begin
        fifo_in.data[32*(2*q+dx)+:32] = resolve(quad[q][128*(2*s1_dy_q+dx)+:128]);
      end
    end
    fifo_in.strb = s1_strb_q;
    fifo_in.last = s1_last_q;
  end

  assign fifo_in_valid = s1_valid_q;

  mdr_fifo #(
    .data_t(beat_t),
    .Depth (FifoDepth)
  ) u_beat_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (fifo_in_valid),
    .in_ready_o (fifo_in_ready),
    .in_data_i  (fifo_in),
    .out_valid_o(fifo_out_valid),
    .out_ready_i(fifo_out_ready),
    .out_data_o (fifo_out),
    .count_o    (fifo_count)
  );

  // WRITE CHANNELS
  assign wr_req_o.aw_valid = aw_valid_q;
  assign wr_req_o.aw_addr  = aw_addr_q;
  assign wr_req_o.aw_len   = aw_len_q;
  assign wr_req_o.w_valid  = fifo_out_valid && (w_bursts_q != '0);
  assign wr_req_o.w_data   = fifo_out.data;
  assign wr_req_o.w_strb   = fifo_out.strb;
  assign wr_req_o.w_last   = fifo_out.last;
  assign fifo_out_ready    = wr_rsp_i.w_ready && (w_bursts_q != '0);

  assign busy_o = (state_q != StoreIdle);
  assign done_o = (state_q == StoreDrain) && !aw_valid_q && !s1_valid_q && !fifo_out_valid &&
                  (w_bursts_q == '0) && (b_wait_q == '0);
  assign half_o = half_q;

  // A quad row is read once both its pixel rows are
  assign rows_read_o = (state_q == StoreRun) ? {1'b0, row_q[4:1]} :
                       (state_q == StoreSetup) ? 5'd0 : 5'd16;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fifo_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_in_valid |-> fifo_in_ready);
  a_aw_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_valid_q && !wr_rsp_i.aw_ready) |=> aw_valid_q && $stable(aw_addr_q));
  a_w_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_req_o.w_valid && !wr_rsp_i.w_ready) |=> wr_req_o.w_valid && $stable(wr_req_o.w_data));
  a_b_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_i.b_valid |-> (b_wait_q != '0));
  a_burst_in_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q |-> ({1'b0, aw_addr_q[11:4]} + 9'(aw_len_q) < 9'h100));
`endif

endmodule
