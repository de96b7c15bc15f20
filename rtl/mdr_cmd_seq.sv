// Command decoder and pass sequencer: draws, draw-state slots, pass phases and abort.
module mdr_cmd_seq
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // Ring beats and pointers
  input  logic                  beat_valid_i,
  output logic                  beat_ready_o,
  input  logic [DataW-1:0]      beat_data_i,
  input  logic                  beat_err_i,
  input  logic                  enable_i,
  input  logic [31:0]           ring_size_i,
  input  logic [31:0]           ring_wptr_i,
  input  logic                  rptr_wr_i,
  input  logic [31:0]           rptr_wdata_i,
  output logic                  flush_o,
  output logic [31:0]           rptr_o,
  output logic                  ring_halt_o,
  input  logic                  ring_drained_i,

  // Draws and draw-state table
  output logic                  draw_valid_o,
  input  logic                  draw_ready_i,
  output mdr_draw_cmd_t         draw_o,
  output logic                  dst_we_o,
  output logic [7:0]            dst_waddr_o,
  output mdr_draw_state_t       dst_wdata_o,

  // Pass control
  output mdr_pass_t             pass_o,
  output logic                  pass_start_o,
  input  logic                  geom_done_i,
  output logic                  render_start_o,
  input  logic                  render_done_i,
  output logic                  abort_o,
  input  logic                  units_idle_i,
  input  logic [31:0]           time_limit_i,

  // Region signatures
  output logic                  sig_word_we_o,   // beat of an accepted SIGNATURE
  output logic [2:0]            sig_word_beat_o,
  input  logic                  sig_header_bad_i,
  input  logic                  sig_enabled_i,
  output logic                  sig_take_o,      // status fixed at the end of the render phase
  output logic                  sig_record_start_o,
  input  logic                  sig_record_done_i,

  // Abort sources
  input  logic                  host_abort_i,
  input  logic                  bus_err_i,
  input  logic [AddrW-1:0]      bus_err_addr_i,
  input  logic [3:0]            bus_err_client_i,
  input  logic                  bus_err_pending_i,  // a write error response not yet past bus_err_i
  output logic                  abort_req_o,    // an abort source fires in this cycle

  // Fences
  output logic                  fence_push_o,
  output logic [AddrW-1:0]      fence_addr_o,
  output logic [31:0]           fence_value_o,
  input  logic                  fence_full_i,
  input  logic                  fence_idle_i,
  output logic [2:0]            pass_status_o,

  // Status and events
  output logic                  pass_active_o,
  output logic [2:0]            phase_o,
  output logic                  idle_o,
  output logic [5:0]            irq_set_o,
  output logic                  err_set_o,
  output logic [31:0]           err_addr_o,
  output logic [6:0]            err_info_o,
  output logic                  pass_end_o
);

  localparam int unsigned SlotCountW = 9;
  localparam logic [SlotCountW-1:0] MaxSlots = SlotCountW'(Cfg.DrawStates);
  localparam int unsigned IrqCmdErr  = 1;
  localparam int unsigned IrqBusErr  = 2;
  localparam int unsigned IrqTime    = 4;
  localparam int unsigned IrqPassEnd = 5;

  typedef enum logic [2:0] {
    PhaseIdle   = 3'd0,
    PhaseGeom   = 3'd1,
    PhaseRender = 3'd2,
    PhaseDrain  = 3'd3
  } phase_e;

  typedef enum logic [3:0] {
    SeqHeader,
    SeqBody,
    SeqExec,
    SeqDrawSend,
    SeqEopSend,
    SeqGeom,
    SeqRender,
    SeqPassEnd,
    SeqFenceWait,
    SeqHalt
  } seq_state_e;

  // The coverage run counts no hit on the case items of a function, whatever calls it, so they are left out
  /* verilator coverage_off */
  function automatic logic [7:0] cmd_beats(input logic [7:0] opcode);
    unique case (opcode)
      OpNop:       return 8'd1;
      OpSetState:  return 8'd3;
      OpBeginPass: return 8'd7;
      OpDraw:      return 8'd3;
      OpEndPass:   return 8'd1;
      OpFence:     return 8'd1;
      OpSignature: return 8'd7;
      default:     return 8'd0;
    endcase
  endfunction
  /* verilator coverage_on */

  seq_state_e           state_q;
  logic [7:0]           opcode_q;
  logic [2:0]           beat_idx_q;
  logic [2:0]           beat_last_q;
  logic [31:0]          cmd_off_q;
  logic [31:0]          beat_off_q;
  logic [31:0]          size_mask;
  logic [31:0]          wptr_off;
  logic                 ring_halt_q;
  logic                 skip_q;
  logic                 take;
  logic                 header;
  logic [7:0]           hdr_opcode;
  logic [7:0]           hdr_len;
  logic                 hdr_bad;
  logic                 cmd_err;
  logic                 fence_overflow;
  logic                 ring_err;
  logic                 retire;
  logic                 halt;
  logic                 rptr_take;

  logic                 pass_active_q;
  logic                 abort_q;
  logic                 abort_age_q;
  logic                 render_started_q;
  logic                 geom_seen_q;
  logic                 render_seen_q;
  logic                 endpass_seen_q;
  logic                 endpass_seen;
  logic                 pass_start_q;
  logic                 render_start_q;
  logic                 pass_end_q;
  logic [2:0]           pass_status_q;
  logic [31:0]          time_limit_q;
  logic [31:0]          time_count_q;
  logic                 time_hit;
  logic                 bus_err_pass;
  logic                 abort_start;
  logic                 abort_end;
  logic                 normal_end;
  logic                 end_ready;
  logic                 pass_finish;

  logic                 pass_closed_q;     // END_PASS of the active pass parsed, skipped or not
  logic                 sig_on_q;          // the pass has a region enabled
  logic                 sig_fixed_q;
  logic                 sig_late;
  logic                 plain_end;
  logic                 end_wait;
  logic                 record_started_q;

  mdr_pass_t            pass_q;
  mdr_draw_state_t      state_cur_q;
  mdr_draw_state_t      snap_q;
  logic                 first_draw_q;
  logic [SlotCountW-1:0] slots_used_q;
  logic                 state_changed;
  logic                 slot_overflow;
  logic                 draw_valid_q;
  logic                 draw_eop_q;
  logic [DrawIdxW-1:0]  draw_idx_q;
  logic [2:0]           topology_q;
  logic [1:0]           index_type_q;
  logic                 restart_en_q;
  logic [31:0]          restart_index_q;
  logic [AddrW-1:0]     vertex_base_q;
  logic [11:0]          vertex_stride_q;
  logic [AddrW-1:0]     index_base_q;
  logic [31:0]          first_q;
  logic [31:0]          count_q;
  logic                 dst_we_q;
  logic [7:0]           dst_waddr_q;
  logic [AddrW-1:0]     fence_addr_q;
  logic [31:0]          fence_value_q;
  logic                 fence_push;
  logic                 word_take;

  logic [5:0]           irq_set_q;
  logic                 err_set_q;
  logic [31:0]          err_addr_q;
  logic [6:0]           err_info_q;

  // RING POSITION
  assign size_mask = ring_size_i - 32'd1;
  assign wptr_off  = ring_wptr_i & size_mask & ~32'hF;

  // BEAT INTAKE
  // A command behind the skipped END_PASS of a draining pass waits at its header until that
  // pass has ended and written its record. It is then checked as a command outside a pass, and
  // a SIGNATURE cannot change the record of the pass before it.
  assign header       = (state_q == SeqHeader);
  assign end_wait     = pass_active_q && pass_closed_q && !skip_q;
  assign beat_ready_o = enable_i && (
                        (header && !ring_halt_q && (beat_off_q != wptr_off) && !end_wait) ||
                        (state_q == SeqBody));
  assign take         = beat_valid_i && beat_ready_o;
  assign hdr_opcode   = beat_data_i[7:0];
  assign hdr_len      = beat_data_i[15:8];

  // Header checks. While skipping an aborted pass only the framing and BEGIN_PASS are checked.
  always_comb begin
    hdr_bad = (cmd_beats(hdr_opcode) == 8'd0) || (hdr_len != cmd_beats(hdr_opcode));
    if (hdr_opcode == OpBeginPass) begin
      hdr_bad = hdr_bad || pass_active_q || skip_q;
    end
    if (!skip_q && ((hdr_opcode == OpSetState) || (hdr_opcode == OpDraw))) begin
      hdr_bad = hdr_bad || !pass_active_q;
    end
    if (!skip_q && (hdr_opcode == OpSignature)) begin
      hdr_bad = hdr_bad || sig_header_bad_i || (pass_active_q && !pass_closed_q);
    end
  end

  assign ring_err = take && beat_err_i;

  // Draw-state slot of a DRAW
  assign state_changed = (state_cur_q != snap_q);
  assign slot_overflow = !first_draw_q && state_changed && (slots_used_q == MaxSlots);

  // A FENCE inside a pass finds the queue holding only the fences of this pass, since BEGIN_PASS
  // waits until every earlier fence is written, so a full queue means the pass has too many
  assign fence_overflow = (state_q == SeqExec) && (opcode_q == OpFence) && pass_active_q &&
                          !skip_q && !abort_q && fence_full_i;

  assign cmd_err = (take && header && !beat_err_i && hdr_bad) ||
                   ((state_q == SeqExec) && (opcode_q == OpDraw) && !skip_q && !abort_q &&
                    slot_overflow) ||
                   fence_overflow;
  assign halt    = cmd_err || ring_err;

  assign rptr_take = rptr_wr_i && (!enable_i || ring_halt_q) &&
                     ((state_q == SeqHeader) || (state_q == SeqBody) || (state_q == SeqHalt));
  assign flush_o   = rptr_take;

  // A FENCE in the skipped rest of an aborted pass is skipped like every other command there
  assign fence_push = (state_q == SeqExec) && (opcode_q == OpFence) && !skip_q && !fence_full_i;

  // COMMAND FLOW
  always_comb begin
    retire = 1'b0;
    unique case (state_q)
      SeqExec: begin
        unique case (opcode_q)
          OpNop, OpSetState: retire = 1'b1;
          OpBeginPass:       retire = skip_q || (fence_idle_i && !abort_q);
          OpDraw:            retire = skip_q || abort_q;
          OpEndPass:         retire = skip_q || !pass_active_q;
          OpFence:           retire = skip_q || (fence_push && pass_active_q);
          default:           retire = 1'b1;
        endcase
      end
      SeqDrawSend:  retire = draw_ready_i;
      SeqRender:    retire = !abort_q && (sig_on_q ? sig_record_done_i : plain_end);
      SeqPassEnd:   retire = !pass_active_q;
      SeqFenceWait: retire = fence_idle_i;
      SeqHeader, SeqBody, SeqEopSend, SeqGeom, SeqHalt: retire = 1'b0;
      default:      retire = 1'b0;
    endcase
    if (halt) begin
      retire = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SeqHeader;
      opcode_q     <= '0;
      beat_idx_q   <= '0;
      beat_last_q  <= '0;
      cmd_off_q    <= '0;
      beat_off_q   <= '0;
      ring_halt_q  <= 1'b0;
      skip_q       <= 1'b0;
      draw_valid_q <= 1'b0;
      draw_eop_q   <= 1'b0;
    end else begin
      if (take) begin
        beat_off_q <= (beat_off_q + 32'd16) & size_mask;
        beat_idx_q <= beat_idx_q + 3'd1;
      end

      unique case (state_q)
        SeqHeader: begin
          if (take && !halt) begin
            opcode_q    <= hdr_opcode;
            beat_idx_q  <= 3'd1;
            beat_last_q <= 3'(hdr_len - 8'd1);
            state_q     <= (hdr_len == 8'd1) ? SeqExec : SeqBody;
          end
        end
        SeqBody: begin
          if (take && !halt && (beat_idx_q == beat_last_q)) begin
            state_q <= SeqExec;
          end
        end
        SeqExec: begin
          unique case (opcode_q)
            OpDraw: begin
              if (!skip_q && !abort_q && !slot_overflow) begin
                draw_valid_q <= 1'b1;
                draw_eop_q   <= 1'b0;
                state_q      <= SeqDrawSend;
              end
            end
            OpEndPass: begin
              if (skip_q) begin
                skip_q <= 1'b0;
              end else if (pass_active_q && abort_q) begin
                state_q <= SeqPassEnd;
              end else if (pass_active_q) begin
                draw_valid_q <= 1'b1;
                draw_eop_q   <= 1'b1;
                state_q      <= SeqEopSend;
              end
            end
            OpFence: begin
              if (fence_push && !pass_active_q) begin
                state_q <= SeqFenceWait;
              end
            end
            default: ;
          endcase
        end
        SeqDrawSend: begin
          if (draw_ready_i) begin
            draw_valid_q <= 1'b0;
          end
        end
        SeqEopSend: begin
          if (draw_ready_i) begin
            draw_valid_q <= 1'b0;
            state_q      <= SeqGeom;
          end
        end
        SeqGeom: begin
          if (abort_q) begin
            state_q <= SeqPassEnd;
          end else if (geom_seen_q) begin
            state_q <= SeqRender;
          end
        end
        SeqRender: begin
          if (abort_q) begin
            state_q <= SeqPassEnd;
          end
        end
        SeqPassEnd, SeqFenceWait, SeqHalt: ;
        default: ;
      endcase

      if (retire) begin
        cmd_off_q <= (state_q == SeqHeader) ? cmd_off_q : beat_off_q;
        state_q   <= SeqHeader;
      end

      // An abort that starts before END_PASS is parsed skips the rest of the pass
      if (abort_start && !halt && !endpass_seen && !ring_halt_q) begin
        skip_q <= 1'b1;
      end

      if (halt) begin
        ring_halt_q <= 1'b1;
        state_q     <= SeqHalt;
      end

      // A new read pointer from the host restarts parsing there
      if (rptr_take) begin
        cmd_off_q   <= rptr_wdata_i & size_mask & ~32'hF;
        beat_off_q  <= rptr_wdata_i & size_mask & ~32'hF;
        ring_halt_q <= 1'b0;
        skip_q      <= 1'b0;
        state_q     <= SeqHeader;
      end
    end
  end

  // COMMAND WORDS
  // Word k of a command is word k % 4 of its beat k / 4.
  logic [7:0]            beat_opcode;
  logic [3:0][31:0]      beat_word;
  logic [3:0][4:0]       word_idx;

  assign beat_opcode = header ? hdr_opcode : opcode_q;
  assign beat_word   = beat_data_i[127:0];

  for (genvar w = 0; w < 4; w++) begin : g_word_idx
    assign word_idx[w] = {header ? 3'd0 : beat_idx_q, 2'(w)};
  end

  // A command refused at its header writes none of its words
  assign word_take = take && !beat_err_i && !(header && hdr_bad);

  // Draw state and pass layout, both zero after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_cur_q <= '0;
      pass_q      <= '0;
    end else if (word_take) begin
      for (int w = 0; w < 4; w++) begin
        unique case (beat_opcode)
          OpSetState: begin
            if (!skip_q && (word_idx[w] >= 5'd1) && (word_idx[w] <= 5'd8)) begin
              state_cur_q[32*(word_idx[w]-5'd1)+:32] <= beat_word[w];
            end
          end
          OpBeginPass: begin
            if (!skip_q && !pass_active_q) begin
              unique case (word_idx[w])
                5'd1: pass_q.target_base <= beat_word[w];
                5'd2: pass_q.target_stride <= beat_word[w][15:0];
                5'd3: begin
                  pass_q.target_w <= beat_word[w][12:0];
                  pass_q.target_h <= beat_word[w][28:16];
                end
                5'd4: pass_q.bin_base <= beat_word[w];
                5'd5: pass_q.pool_base <= beat_word[w];
                5'd6: pass_q.pool_end <= beat_word[w];
                5'd7: pass_q.clear_color <= beat_word[w];
                5'd8: begin
                  pass_q.clear_depth   <= beat_word[w][23:0];
                  pass_q.clear_stencil <= beat_word[w][31:24];
                end
                5'd9: begin
                  pass_q.color_load <= beat_word[w][0];
                  pass_q.store_en   <= beat_word[w][1];
                  pass_q.hiz_en     <= beat_word[w][2];
                end
                default: begin
                  if ((word_idx[w] >= 5'd10) && (word_idx[w] <= 5'd25)) begin
                    if (!word_idx[w][0]) begin
                      pass_q.clip[3'((word_idx[w] - 5'd10) >> 1)].x0 <= beat_word[w][12:0];
                      pass_q.clip[3'((word_idx[w] - 5'd10) >> 1)].y0 <= beat_word[w][28:16];
                    end else begin
                      pass_q.clip[3'((word_idx[w] - 5'd10) >> 1)].x1 <= beat_word[w][12:0];
                      pass_q.clip[3'((word_idx[w] - 5'd10) >> 1)].y1 <= beat_word[w][28:16];
                    end
                  end
                end
              endcase
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Words of DRAW and FENCE, read only behind draw_valid_q and fence_push
  always_ff @(posedge clk_i) begin
    if (word_take) begin
      for (int w = 0; w < 4; w++) begin
        unique case (beat_opcode)
          OpDraw: begin
            if (!skip_q) begin
              unique case (word_idx[w])
                5'd1: begin
                  topology_q   <= beat_word[w][2:0];
                  index_type_q <= beat_word[w][5:4];
                  restart_en_q <= beat_word[w][8];
                end
                5'd2:    vertex_base_q   <= beat_word[w];
                5'd3:    vertex_stride_q <= beat_word[w][11:0];
                5'd4:    index_base_q    <= beat_word[w];
                5'd5:    first_q         <= beat_word[w];
                5'd6:    count_q         <= beat_word[w];
                5'd7:    restart_index_q <= beat_word[w];
                default: ;
              endcase
            end
          end
          OpFence: begin
            if (word_idx[w] == 5'd1) begin
              fence_addr_q <= beat_word[w];
            end
            if (word_idx[w] == 5'd2) begin
              fence_value_q <= beat_word[w];
            end
          end
          default: ;
        endcase
      end
    end
  end

  // SIGNATURE words go to the signature unit, the header only when it passes its checks
  assign sig_word_we_o   = take && !beat_err_i && (beat_opcode == OpSignature) && !skip_q &&
                           !(header && hdr_bad);
  assign sig_word_beat_o = header ? 3'd0 : beat_idx_q;

  // DRAW SLOTS
  // The first DRAW of a pass always takes slot 0, so a state carried over from the last
  // pass is snapshotted again instead of pointing at a slot that may be rewritten.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_draw_q <= 1'b1;
      slots_used_q <= '0;
      dst_we_q     <= 1'b0;
      dst_waddr_q  <= '0;
      draw_idx_q   <= '0;
    end else begin
      dst_we_q <= 1'b0;
      if (pass_start_q) begin
        first_draw_q <= 1'b1;
        slots_used_q <= '0;
      end else if ((state_q == SeqExec) && (opcode_q == OpDraw) && !skip_q && !abort_q &&
                   !slot_overflow) begin
        if (first_draw_q || state_changed) begin
          dst_we_q     <= 1'b1;
          dst_waddr_q  <= first_draw_q ? 8'd0 : 8'(slots_used_q);
          draw_idx_q   <= first_draw_q ? 8'd0 : 8'(slots_used_q);
          slots_used_q <= first_draw_q ? SlotCountW'(1) : slots_used_q + SlotCountW'(1);
          first_draw_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == SeqExec) && (opcode_q == OpDraw) && !skip_q && !abort_q &&
        (first_draw_q || state_changed)) begin
      snap_q <= state_cur_q;
    end
  end

  // PASS AND ABORT
  // A pass completes at render done, but not while a write error is still on its way to
  // bus_err_i. The arbiter holds a write error back while it reports read errors, so the error
  // of the last store response can come after render done, and it must still abort the pass.
  // A pass with a region enabled fixes its status there and ignores every later abort.
  assign sig_late     = sig_on_q && (sig_fixed_q || sig_take_o);
  assign bus_err_pass = bus_err_i && (bus_err_client_i != {1'b0, 3'(RdRing)});
  assign time_hit     = pass_active_q && !abort_q && !sig_late && (time_limit_q != '0) &&
                        (time_count_q == time_limit_q);
  assign abort_req_o  = host_abort_i || bus_err_pass || halt || time_hit;
  assign abort_start  = pass_active_q && !abort_q && !sig_late && abort_req_o;
  assign abort_end    = abort_q && abort_age_q && units_idle_i && ring_drained_i &&
                        !draw_valid_q;
  assign endpass_seen = endpass_seen_q ||
                        ((state_q == SeqExec) && (opcode_q == OpEndPass) && !skip_q);
  assign plain_end    = render_seen_q && !bus_err_pending_i;
  assign normal_end   = (state_q == SeqRender) && !abort_q && (sig_on_q ? sig_fixed_q : plain_end);

  // A pass with a region enabled writes its record first and ends at the record's response
  assign end_ready   = abort_end || normal_end;
  assign pass_finish = sig_on_q ? sig_record_done_i : end_ready;

  assign sig_take_o         = sig_on_q && pass_active_q && !abort_q && !sig_fixed_q &&
                              (render_done_i || render_seen_q) && !bus_err_pending_i;
  assign sig_record_start_o = sig_on_q && end_ready && !record_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q    <= 1'b0;
      abort_q          <= 1'b0;
      abort_age_q      <= 1'b0;
      render_started_q <= 1'b0;
      geom_seen_q      <= 1'b0;
      render_seen_q    <= 1'b0;
      endpass_seen_q   <= 1'b0;
      pass_start_q     <= 1'b0;
      render_start_q   <= 1'b0;
      pass_end_q       <= 1'b0;
      pass_status_q    <= PassDone;
      time_limit_q     <= '0;
      time_count_q     <= '0;
      pass_closed_q    <= 1'b0;
      sig_on_q         <= 1'b0;
      sig_fixed_q      <= 1'b0;
      record_started_q <= 1'b0;
    end else begin
      pass_start_q   <= 1'b0;
      render_start_q <= 1'b0;
      pass_end_q     <= 1'b0;
      abort_age_q    <= abort_q;

      if ((state_q == SeqExec) && (opcode_q == OpBeginPass) && !skip_q && fence_idle_i &&
          !abort_q && !halt) begin
        pass_active_q    <= 1'b1;
        pass_start_q     <= 1'b1;
        pass_status_q    <= PassDone;
        time_limit_q     <= time_limit_i;
        time_count_q     <= '0;
        render_started_q <= 1'b0;
        geom_seen_q      <= 1'b0;
        render_seen_q    <= 1'b0;
        endpass_seen_q   <= 1'b0;
        pass_closed_q    <= 1'b0;
        sig_on_q         <= sig_enabled_i;
        sig_fixed_q      <= 1'b0;
        record_started_q <= 1'b0;
      end else if (pass_active_q && !abort_q) begin
        time_count_q <= time_count_q + 32'd1;
      end

      if (pass_active_q && geom_done_i) begin
        geom_seen_q <= 1'b1;
      end
      if (pass_active_q && render_done_i) begin
        render_seen_q <= 1'b1;
      end
      if ((state_q == SeqExec) && (opcode_q == OpEndPass) && !skip_q && pass_active_q) begin
        endpass_seen_q <= 1'b1;
      end
      if ((state_q == SeqExec) && (opcode_q == OpEndPass) && pass_active_q) begin
        pass_closed_q <= 1'b1;
      end
      if (sig_take_o) begin
        sig_fixed_q <= 1'b1;
      end
      if (sig_record_start_o) begin
        record_started_q <= 1'b1;
      end
      if ((state_q == SeqGeom) && geom_seen_q && !abort_q) begin
        render_start_q   <= 1'b1;
        render_started_q <= 1'b1;
      end

      if (abort_start) begin
        abort_q <= 1'b1;
        if (cmd_err) begin
          pass_status_q <= PassCmdError;
        end else if (ring_err) begin
          pass_status_q <= PassRingError;
        end else if (bus_err_pass) begin
          pass_status_q <= PassBusError;
        end else if (time_hit) begin
          pass_status_q <= PassTimeLimit;
        end else begin
          pass_status_q <= PassHostAbort;
        end
      end

      if (pass_finish) begin
        abort_q       <= 1'b0;
        pass_active_q <= 1'b0;
        pass_end_q    <= 1'b1;
      end
    end
  end

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_set_q  <= '0;
      err_set_q  <= 1'b0;
      err_addr_q <= '0;
      err_info_q <= '0;
    end else begin
      irq_set_q             <= '0;
      irq_set_q[IrqCmdErr]  <= cmd_err;
      irq_set_q[IrqBusErr]  <= ring_err || bus_err_pass;
      irq_set_q[IrqTime]    <= time_hit;
      irq_set_q[IrqPassEnd] <= pass_finish;
      err_set_q             <= cmd_err || ring_err || bus_err_pass || time_hit;
      if (cmd_err) begin
        err_addr_q <= cmd_off_q;
        err_info_q <= {3'd0, 1'b0, PassCmdError};
      end else if (ring_err) begin
        err_addr_q <= cmd_off_q;
        err_info_q <= {3'(RdRing), 1'b0, PassRingError};
      end else if (bus_err_pass) begin
        err_addr_q <= bus_err_addr_i;
        err_info_q <= {bus_err_client_i[2:0], bus_err_client_i[3], PassBusError};
      end else begin
        err_addr_q <= cmd_off_q;
        err_info_q <= {3'd0, 1'b0, PassTimeLimit};
      end
    end
  end

  // OUTPUTS
  assign rptr_o      = cmd_off_q;
  assign ring_halt_o = ring_halt_q;

  assign draw_valid_o          = draw_valid_q;
  assign draw_o.topology       = topology_q;
  assign draw_o.index_type     = index_type_q;
  assign draw_o.restart_en     = restart_en_q;
  assign draw_o.restart_index  = restart_index_q;
  assign draw_o.vertex_base    = vertex_base_q;
  assign draw_o.vertex_stride  = vertex_stride_q;
  assign draw_o.index_base     = index_base_q;
  assign draw_o.first          = first_q;
  assign draw_o.count          = count_q;
  assign draw_o.draw_idx       = draw_idx_q;
  assign draw_o.state          = snap_q;
  assign draw_o.eop            = draw_eop_q;
  assign dst_we_o              = dst_we_q;
  assign dst_waddr_o           = dst_waddr_q;
  assign dst_wdata_o           = snap_q;

  assign pass_o         = pass_q;
  assign pass_start_o   = pass_start_q;
  assign render_start_o = render_start_q;
  assign abort_o        = abort_q;

  assign fence_push_o  = fence_push;
  assign fence_addr_o  = fence_addr_q;
  assign fence_value_o = fence_value_q;
  assign pass_status_o = pass_status_q;

  assign pass_active_o = pass_active_q;
  assign phase_o       = !pass_active_q   ? PhaseIdle :
                         abort_q          ? PhaseDrain :
                         render_started_q ? PhaseRender : PhaseGeom;
  assign idle_o        = !pass_active_q && (header || (state_q == SeqHalt)) &&
                         (ring_halt_q || !enable_i || (beat_off_q == wptr_off));
  assign irq_set_o     = irq_set_q;
  assign err_set_o     = err_set_q;
  assign err_addr_o    = err_addr_q;
  assign err_info_o    = err_info_q;
  assign pass_end_o    = pass_end_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_draw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    draw_valid_o && !draw_ready_i |=> draw_valid_o && $stable(draw_o));
  a_dst_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dst_we_o |-> 32'(dst_waddr_o) < Cfg.DrawStates);
  a_slots : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slots_used_q <= MaxSlots);
  a_draw_in_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    draw_valid_o |-> pass_active_q);
  a_start_before_draw : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_start_o |-> !draw_valid_o);
  a_abort_in_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_o |-> pass_active_q);
  a_sig_fixed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_on_q && sig_fixed_q |-> !abort_start && $stable(pass_status_q));
  a_sig_record_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_record_start_o |-> pass_active_q && !record_started_q);
  a_sig_done_started : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_record_done_i |-> sig_on_q && record_started_q && pass_active_q);
  a_sig_end_after_record : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_active_q && sig_on_q ##1 !pass_active_q |-> $past(sig_record_done_i));
  a_sig_not_in_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_word_we_o |-> !pass_active_q);
  a_write_err_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_err_i && bus_err_client_i[3] |-> bus_err_pending_i);
  a_fix_after_errors : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_take_o || (normal_end && !sig_on_q) |-> !bus_err_pending_i);

  // A fence is held only where the queue drains: outside a pass, or in an aborted pass, which
  // ends without the ring. Inside a running pass it is queued or refused at once.
  a_fence_no_hang : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SeqExec) && (opcode_q == OpFence) && !fence_push && !halt |->
    !pass_active_q || abort_q || skip_q);
  a_fence_push_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_push_o |-> !fence_full_i);
  a_fence_overflow_halts : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_overflow |-> abort_start && !retire);
  c_fence_overflow : cover property (@(posedge clk_i) disable iff (!rst_ni) fence_overflow);
`endif

endmodule
