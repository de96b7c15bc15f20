// Region signatures of the command processor: configuration, pass results and the 64-byte record.
module mdr_cmd_sig
  import mdr_pkg::*;
#(
  parameter type wr_req_t = mdr_wr_req_t,
  parameter type wr_rsp_t = mdr_wr_rsp_t
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  // SIGNATURE command beats
  input  logic             word_we_i,       // beat of an accepted SIGNATURE
  input  logic [2:0]       word_beat_i,
  input  logic [DataW-1:0] word_data_i,
  output logic             header_bad_o,    // base or slot count of a header beat is illegal
  output logic             enabled_o,
  output mdr_sig_pass_t    sig_pass_o,

  // Pass
  input  logic             pass_active_i,
  input  logic             pass_start_i,
  input  logic             take_i,          // status fixed at the end of the render phase
  input  logic             store_en_i,
  input  mdr_sig_values_t  sig_i,
  input  logic             sig_busy_i,
  input  logic             record_start_i,
  input  logic [2:0]       status_i,
  input  logic [31:0]      pass_count_i,
  output logic             record_done_o,

  // Record write
  output logic             record_open_o,
  output wr_req_t          wr_req_o,
  input  wr_rsp_t          wr_rsp_i,

  // Pass results, valid in the cycle of the pass end
  output logic             end_o,
  output logic [31:0]      status_o,
  output mdr_sig_values_t  values_o
);

  localparam int unsigned SlotW       = 8;
  localparam int unsigned RecordBeats = 4;
  localparam int unsigned BeatW       = $clog2(RecordBeats);
  localparam int unsigned BaseLsb     = 6;     // 64-byte records
  localparam int unsigned FailedBit   = 30;

  typedef enum logic [1:0] {
    RecIdle,
    RecSend,
    RecResp
  } rec_state_e;

  logic [AddrW-1:BaseLsb]            base_q;
  logic [SlotW-1:0]                  slot_mask_q;     // slot count - 1
  logic [SlotW-1:0]                  slot_q;          // records written under this configuration
  logic [SigRegions-1:0]             enable_q;
  logic [SigRegions-1:0]             enable_next_q;
  logic [SigRegions-1:0]             compare_q;
  mdr_rect_t [SigRegions-1:0]        rect_q;
  logic [SigRegions-1:0][31:0]       expected_q;

  logic [3:0][31:0]                  word;
  logic [8:0]                        slot_count;
  logic                              valid_q;
  mdr_sig_values_t                   values;
  logic [SigRegions-1:0]             mismatch;

  rec_state_e                        state_q;
  logic                              aw_valid_q;
  logic                              w_valid_q;
  logic [BeatW-1:0]                  beat_q;
  logic [AddrW-1:0]                  addr_q;
  logic [31:0]                       pass_num_q;
  logic [31:0]                       rec_status_q;
  logic [RecordBeats-1:0][DataW-1:0] record;
  logic                              w_done;
  logic                              end_q;
  logic                              failed_q;

  // HEADER CHECKS
  assign word         = word_data_i[127:0];
  assign slot_count   = word[2][8:0];
  assign header_bad_o = (word[1][BaseLsb-1:0] != '0) || (slot_count == '0) ||
                        ((slot_count & (slot_count - 9'd1)) != '0);

  // CONFIGURATION
  // The header clears the enables and the last beat sets them, so a SIGNATURE cut off by a
  // ring error or a new read pointer leaves no region enabled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q        <= '0;
      slot_mask_q   <= '0;
      slot_q        <= '0;
      enable_q      <= '0;
      enable_next_q <= '0;
      compare_q     <= '0;
    end else begin
      if (word_we_i && (word_beat_i == 3'd0)) begin
        base_q        <= word[1][AddrW-1:BaseLsb];
        slot_mask_q   <= SlotW'(slot_count - 9'd1);
        enable_q      <= '0;
        enable_next_q <= word[2][23:16];
        compare_q     <= word[2][31:24];
        slot_q        <= '0;
      end
      if (word_we_i && (word_beat_i == 3'd6)) begin
        enable_q <= enable_next_q;
      end
      if (record_done_o) begin
        slot_q <= slot_q + 8'd1;
      end
    end
  end

  // Rectangle r is in words 3 + 2r and 4 + 2r, expected value r in word 19 + r
  for (genvar r = 0; r < SigRegions; r++) begin : g_region
    localparam int unsigned LoWord  = 3 + 2 * r;
    localparam int unsigned HiWord  = 4 + 2 * r;
    localparam int unsigned ExpWord = 19 + r;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rect_q[r]     <= '0;
        expected_q[r] <= '0;
      end else if (word_we_i) begin
        if (word_beat_i == 3'(LoWord / 4)) begin
          rect_q[r].x0 <= word[LoWord%4][12:0];
          rect_q[r].y0 <= word[LoWord%4][28:16];
        end
        if (word_beat_i == 3'(HiWord / 4)) begin
          rect_q[r].x1 <= word[HiWord%4][12:0];
          rect_q[r].y1 <= word[HiWord%4][28:16];
        end
        if (word_beat_i == 3'(ExpWord / 4)) begin
          expected_q[r] <= word[ExpWord%4];
        end
      end
    end
  end

  assign enabled_o         = |enable_q;
  assign sig_pass_o.enable = enable_q;
  assign sig_pass_o.rect   = rect_q;

  // PASS RESULTS
  // Signatures are zero unless the pass completed with store on, so an aborted pass needs no take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (pass_start_i) begin
      valid_q <= 1'b0;
    end else if (take_i) begin
      valid_q <= store_en_i;
    end
  end

  // The values come straight from sig_i, which the tile buffer holds from the take until the next
  // pass starts, so they need no copy of their own up to the pass end.
  always_comb begin
    for (int r = 0; r < SigRegions; r++) begin
      values[r]   = (valid_q && enable_q[r]) ? sig_i[r] : 32'd0;
      mismatch[r] = valid_q && enable_q[r] && compare_q[r] && (values[r] != expected_q[r]);
    end
  end

  // RECORD WRITE
  assign w_done = !w_valid_q || (wr_rsp_i.w_ready && (beat_q == BeatW'(RecordBeats - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RecIdle;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      beat_q     <= '0;
      end_q      <= 1'b0;
      failed_q   <= 1'b0;
    end else begin
      end_q <= record_done_o;
      if (record_done_o) begin
        failed_q <= wr_rsp_i.b_err;
      end
      unique case (state_q)
        RecIdle: begin
          if (record_start_i) begin
            aw_valid_q <= 1'b1;
            w_valid_q  <= 1'b1;
            beat_q     <= '0;
            state_q    <= RecSend;
          end
        end
        RecSend: begin
          if (wr_rsp_i.aw_ready) begin
            aw_valid_q <= 1'b0;
          end
          if (w_valid_q && wr_rsp_i.w_ready) begin
            beat_q <= beat_q + 2'd1;
          end
          if (w_done) begin
            w_valid_q <= 1'b0;
          end
          if ((!aw_valid_q || wr_rsp_i.aw_ready) && w_done) begin
            state_q <= RecResp;
          end
        end
        RecResp: begin
          if (wr_rsp_i.b_valid) begin
            state_q <= RecIdle;
          end
        end
        default: state_q <= RecIdle;
      endcase
    end
  end

  mdr_sig_values_t rec_values_q;

  // The record takes its signatures into registers of its own at its start, so the route from
  // the tile buffer's CRC registers ends in this unit and not in the arbiter's write register
  always_ff @(posedge clk_i) begin
    if ((state_q == RecIdle) && record_start_i) begin
      addr_q       <= {base_q + (AddrW - BaseLsb)'(slot_q & slot_mask_q), BaseLsb'(0)};
      pass_num_q   <= pass_count_i + 32'd1;
      rec_status_q <= {valid_q, 4'd0, status_i, compare_q & enable_q, enable_q, mismatch};
      rec_values_q <= values;
    end
  end

  // Beats: pass and status, signatures, zeros, pass again
  assign record[0] = {rec_values_q[1], rec_values_q[0], rec_status_q, pass_num_q};
  assign record[1] = {rec_values_q[5], rec_values_q[4], rec_values_q[3], rec_values_q[2]};
  assign record[2] = {64'd0, rec_values_q[7], rec_values_q[6]};
  assign record[3] = {pass_num_q, 96'd0};

  assign record_done_o = (state_q == RecResp) && wr_rsp_i.b_valid;
  assign record_open_o = (state_q != RecIdle);

  assign wr_req_o.aw_addr  = addr_q;
  assign wr_req_o.aw_len   = 4'(RecordBeats - 1);
  assign wr_req_o.aw_valid = aw_valid_q;
  assign wr_req_o.w_data   = record[beat_q];
  assign wr_req_o.w_strb   = '1;
  assign wr_req_o.w_last   = (beat_q == BeatW'(RecordBeats - 1));
  assign wr_req_o.w_valid  = w_valid_q;

  assign end_o    = end_q;
  assign status_o = rec_status_q | (32'(failed_q) << FailedBit);
  assign values_o = values;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> !sig_busy_i);
  a_values_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q && (pass_active_i || end_q) |-> $stable(sig_i));
  a_take_in_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> pass_active_i && enabled_o);
  a_record_shape : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.aw_valid |-> (wr_req_o.aw_len == 4'(RecordBeats - 1)) &&
    (wr_req_o.aw_addr[BaseLsb-1:0] == '0));
  a_record_beats : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.w_valid && wr_rsp_i.w_ready && wr_req_o.w_last |-> (state_q == RecSend) &&
    (beat_q == BeatW'(RecordBeats - 1)));
  a_record_in_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_open_o |-> pass_active_i);
  a_start_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_start_i |-> (state_q == RecIdle) && enabled_o);
  a_config_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_active_i |-> !word_we_i);
  a_aw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.aw_valid && !wr_rsp_i.aw_ready |=> wr_req_o.aw_valid && $stable(wr_req_o.aw_addr));
  a_w_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.w_valid && !wr_rsp_i.w_ready |=> wr_req_o.w_valid && $stable(wr_req_o.w_data));
  a_b_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_i.b_valid |-> state_q == RecResp);
  a_record_values : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != RecIdle) |-> (rec_values_q == values));
`endif

endmodule
