// AXI4-Lite register file of the command processor, with interrupts and counters.
module mdr_cmd_regs
  import mdr_pkg::*;
#(
  parameter type lite_req_t = mdr_lite_req_t,
  parameter type lite_rsp_t = mdr_lite_rsp_t
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  lite_req_t           lite_req_i,
  output lite_rsp_t           lite_rsp_o,
  input  logic                lite_aw_fire_i, // AW handshake at the block's port, a cycle ago
  input  logic                lite_w_fire_i,  // W handshake at the block's port, a cycle ago

  // Control toward the ring and the sequencer
  output logic                enable_o,
  output logic                abort_wr_o,     // CTRL.ABORT written with 1
  output logic [AddrW-1:0]    ring_base_o,
  output logic [31:0]         ring_size_o,
  output logic [31:0]         ring_wptr_o,
  output logic                rptr_wr_o,
  output logic [31:0]         rptr_wdata_o,
  output logic [31:0]         time_limit_o,
  output logic [AddrW-1:0]    pool_ext_base_o,
  output logic [AddrW-1:0]    pool_ext_end_o,
  output logic                pool_arm_wr_o,

  // Status and events
  input  logic                idle_i,
  input  logic                pass_active_i,
  input  logic                pool_stall_i,
  input  logic                ring_halt_i,
  input  logic [2:0]          phase_i,
  input  logic [31:0]         rptr_i,
  input  logic [5:0]          irq_set_i,      // bits 5:0 of IRQ_STATUS
  input  logic                err_set_i,
  input  logic [31:0]         err_addr_i,
  input  logic [6:0]          err_info_i,
  input  logic                pass_start_i,
  input  logic                pass_end_i,
  input  logic [2:0]          pass_status_i,
  output logic [31:0]         pass_count_o,
  input  logic                hiz_drop_i,     // one block dropped by hierarchical depth
  output logic [31:0]         hiz_dropped_o,
  input  logic                sig_end_i,      // pass end of a pass with a region enabled
  input  logic [31:0]         sig_status_i,
  input  mdr_sig_values_t     sig_values_i,
  input  logic [1:0]          reject_inc_i,
  input  logic [1:0]          cull_inc_i,
  input  logic                tile_stored_i,
  input  logic [TileIdxW-1:0] tile_stored_idx_i,
  output logic [TileIdxW-1:0] last_tile_o,
  output logic                irq_o
);

  // REGISTER MAP
  typedef enum logic [9:0] {
    RegId          = 10'h000,
    RegVersion     = 10'h001,
    RegCtrl        = 10'h002,
    RegStatus      = 10'h003,
    RegIrqStatus   = 10'h004,
    RegIrqEnable   = 10'h005,
    RegRingBase    = 10'h006,
    RegRingSize    = 10'h007,
    RegRingRptr    = 10'h008,
    RegRingWptr    = 10'h009,
    RegTimeLimit   = 10'h00A,
    RegErrAddr     = 10'h00B,
    RegErrInfo     = 10'h00C,
    RegPoolExtBase = 10'h00D,
    RegPoolExtEnd  = 10'h00E,
    RegPoolExtArm  = 10'h00F,
    RegCntReject   = 10'h010,
    RegCntCull     = 10'h011,
    RegLastTile    = 10'h012,
    RegPassCount   = 10'h013,
    RegSigStatus   = 10'h014,
    RegSigPass     = 10'h015,
    RegSigMismatch = 10'h016,
    RegSigFirst    = 10'h017,
    RegSig0        = 10'h018,
    RegSig1        = 10'h019,
    RegSig2        = 10'h01A,
    RegSig3        = 10'h01B,
    RegSig4        = 10'h01C,
    RegSig5        = 10'h01D,
    RegSig6        = 10'h01E,
    RegSig7        = 10'h01F,
    RegHizDropped  = 10'h020
  } reg_e;

  localparam logic [31:0] IdValue      = 32'h4D44_5231;
  localparam logic [31:0] VersionValue = 32'h0001_0200;
  localparam logic [1:0]  RespOkay     = 2'b00;
  localparam logic [1:0]  RespSlvErr   = 2'b10;
  localparam int unsigned IrqW         = 7;
  localparam int unsigned IrqCmdErr    = 1;
  localparam int unsigned IrqBusErr    = 2;
  localparam int unsigned IrqPool      = 3;
  localparam int unsigned IrqTime      = 4;
  localparam int unsigned HizCountW    = 31;
  localparam int unsigned OpenMax      = 3;  // two in the port slice and one held here
  localparam int unsigned OpenW        = $clog2(OpenMax + 1);

  function automatic logic reg_mapped(input logic [9:0] word);
    return word <= 10'(RegHizDropped);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value,
                                        input logic [31:0] new_value,
                                        input logic [3:0]  strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  logic                ready_q;
  logic                aw_held_q;
  logic [9:0]          aw_word_q;
  logic                w_held_q;
  logic [31:0]         w_data_q;
  logic [3:0]          w_strb_q;
  logic                b_valid_q;
  logic [1:0]          b_resp_q;
  logic                r_valid_q;
  logic [31:0]         r_data_q;
  logic [1:0]          r_resp_q;
  logic                wr_fire;
  logic                ar_fire;

  logic                enable_q;
  logic [IrqW-1:0]     irq_base_q;
  logic [IrqW-1:0]     irq_base_next;
  logic [IrqW-1:0]     irq_status;
  logic [IrqW-1:0]     irq_enable_q;
  logic [AddrW-1:0]    ring_base_q;
  logic [31:0]         ring_size_q;
  logic [31:0]         ring_wptr_q;
  logic [31:0]         time_limit_q;
  logic [31:0]         err_addr_q;
  logic [6:0]          err_info_q;
  logic [AddrW-1:0]    pool_ext_base_q;
  logic [AddrW-1:0]    pool_ext_end_q;
  logic [31:0]         cnt_reject_q;
  logic [31:0]         cnt_cull_q;
  logic [TileIdxW-1:0] last_tile_q;
  logic [31:0]         pass_count_q;
  logic [31:0]         pass_next;
  logic [31:0]         sig_status_q;
  logic [31:0]         sig_pass_q;
  mdr_sig_values_t     sig_values_q;
  logic [31:0]         sig_read_pass_q;   // read latch, taken by a SIG_STATUS read
  mdr_sig_values_t     sig_read_values_q;
  logic [7:0]          sig_base_q;
  logic [7:0]          sig_base_next;
  logic [7:0]          sig_mismatch;
  logic [31:0]         sig_first_q;
  logic [31:0]         sig_first_next;
  logic [7:0]          sig_clear;
  logic [7:0]          sig_set;
  logic                sig_miss;
  logic                pool_stall_q;
  logic                irq_q;
  logic [IrqW-1:0]     irq_clear;
  logic [IrqW-1:0]     irq_events;
  logic [31:0]         read_value;

  logic [OpenW-1:0]    aw_open_q;
  logic [OpenW-1:0]    aw_open_next;
  logic [OpenW-1:0]    w_open_q;
  logic [OpenW-1:0]    w_open_next;
  logic [OpenW-1:0]    open_q;
  logic [OpenW-1:0]    open_next;
  logic [IrqW-1:0]     behind_irq_q     [OpenMax];
  logic [IrqW-1:0]     behind_irq_next  [OpenMax];
  logic [7:0]          behind_sig_q     [OpenMax];
  logic [7:0]          behind_sig_next  [OpenMax];
  logic [31:0]         behind_pass_q    [OpenMax];  // first pass that set a bit behind the write
  logic [31:0]         behind_pass_next [OpenMax];
  logic [IrqW-1:0]     irq_pend_q;       // events of the cycle before
  logic [7:0]          sig_pend_q;
  logic                miss_pend_q;
  logic [31:0]         pass_pend_q;

  logic [HizCountW-1:0] hiz_count_q;
  logic [HizCountW-1:0] hiz_count_next;
  logic [31:0]          hiz_dropped_q;

  // WRITE CHANNEL
  // aw and w are held separately so they can come in either order.
  assign wr_fire = aw_held_q && w_held_q && !b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
    end else begin
      ready_q <= 1'b1;
      if (lite_req_i.aw_valid && lite_rsp_o.aw_ready) begin
        aw_held_q <= 1'b1;
      end else if (wr_fire) begin
        aw_held_q <= 1'b0;
      end
      if (lite_req_i.w_valid && lite_rsp_o.w_ready) begin
        w_held_q <= 1'b1;
      end else if (wr_fire) begin
        w_held_q <= 1'b0;
      end
      if (wr_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= reg_mapped(aw_word_q) ? RespOkay : RespSlvErr;
      end else if (lite_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lite_req_i.aw_valid && lite_rsp_o.aw_ready) begin
      aw_word_q <= lite_req_i.aw_addr[LiteAddrW-1:2];
    end
    if (lite_req_i.w_valid && lite_rsp_o.w_ready) begin
      w_data_q <= lite_req_i.w_data;
      w_strb_q <= lite_req_i.w_strb;
    end
  end

  // READ CHANNEL
  assign ar_fire = lite_req_i.ar_valid && lite_rsp_o.ar_ready;

  always_comb begin
    read_value = '0;
    unique case (lite_req_i.ar_addr[LiteAddrW-1:2])
      RegId:          read_value = IdValue;
      RegVersion:     read_value = VersionValue;
      RegCtrl:        read_value = {31'd0, enable_q};
      RegStatus:      read_value = {25'd0, phase_i, ring_halt_i, pool_stall_i, pass_active_i,
                                    idle_i};
      RegIrqStatus:   read_value = 32'(irq_status);
      RegIrqEnable:   read_value = 32'(irq_enable_q);
      RegRingBase:    read_value = ring_base_q;
      RegRingSize:    read_value = ring_size_q;
      RegRingRptr:    read_value = rptr_i;
      RegRingWptr:    read_value = ring_wptr_q;
      RegTimeLimit:   read_value = time_limit_q;
      RegErrAddr:     read_value = err_addr_q;
      RegErrInfo:     read_value = 32'(err_info_q);
      RegPoolExtBase: read_value = pool_ext_base_q;
      RegPoolExtEnd:  read_value = pool_ext_end_q;
      RegCntReject:   read_value = cnt_reject_q;
      RegCntCull:     read_value = cnt_cull_q;
      RegLastTile:    read_value = 32'(last_tile_q);
      RegPassCount:   read_value = pass_count_q;
      RegSigStatus:   read_value = sig_status_q;
      RegSigPass:     read_value = sig_read_pass_q;
      RegSigMismatch: read_value = 32'(sig_mismatch);
      RegSigFirst:    read_value = sig_first_q;
      RegSig0:        read_value = sig_read_values_q[0];
      RegSig1:        read_value = sig_read_values_q[1];
      RegSig2:        read_value = sig_read_values_q[2];
      RegSig3:        read_value = sig_read_values_q[3];
      RegSig4:        read_value = sig_read_values_q[4];
      RegSig5:        read_value = sig_read_values_q[5];
      RegSig6:        read_value = sig_read_values_q[6];
      RegSig7:        read_value = sig_read_values_q[7];
      RegHizDropped:  read_value = hiz_dropped_q;
      default:        read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= RespOkay;
    end else if (ar_fire) begin
      r_valid_q <= 1'b1;
      r_resp_q  <= reg_mapped(lite_req_i.ar_addr[LiteAddrW-1:2]) ? RespOkay : RespSlvErr;
    end else if (lite_req_i.r_ready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      r_data_q <= read_value;
    end
  end

  assign lite_rsp_o.aw_ready = ready_q && !aw_held_q;
  assign lite_rsp_o.w_ready  = ready_q && !w_held_q;
  assign lite_rsp_o.b_valid  = b_valid_q;
  assign lite_rsp_o.b_resp   = b_resp_q;
  assign lite_rsp_o.ar_ready = ready_q && !r_valid_q;
  assign lite_rsp_o.r_valid  = r_valid_q;
  assign lite_rsp_o.r_data   = r_data_q;
  assign lite_rsp_o.r_resp   = r_resp_q;

  // WRITE DECODE
  function automatic logic write_to(input logic fire, input logic [9:0] word, input reg_e target);
    return fire && (word == 10'(target));
  endfunction

  assign abort_wr_o    = write_to(wr_fire, aw_word_q, RegCtrl) && w_strb_q[0] && w_data_q[1];
  assign rptr_wr_o     = write_to(wr_fire, aw_word_q, RegRingRptr);
  assign rptr_wdata_o  = merge(rptr_i, w_data_q, w_strb_q);
  assign pool_arm_wr_o = write_to(wr_fire, aw_word_q, RegPoolExtArm);

  // INTERRUPTS
  always_comb begin
    irq_clear = '0;
    if (write_to(wr_fire, aw_word_q, RegIrqStatus) && w_strb_q[0]) begin
      irq_clear = w_data_q[IrqW-1:0];
    end
    irq_events          = {sig_miss, irq_set_i};  // bit 6 signature mismatch
    irq_events[IrqPool] = irq_set_i[IrqPool] || (pool_stall_i && !pool_stall_q);
  end

  // OPEN WRITES
  // A write is open from the later of its AW and W handshakes at the block's port until it
  // lands here. Writes pair in order, so the open ones are as many as the fewer of the two.
  // The handshakes arrive registered, so the events of a cycle are ordered against the
  // writes one cycle later, and the views below include them in the meantime.
  assign aw_open_next = aw_open_q + OpenW'(lite_aw_fire_i) - OpenW'(wr_fire);
  assign w_open_next  = w_open_q + OpenW'(lite_w_fire_i) - OpenW'(wr_fire);
  assign open_q       = (aw_open_q < w_open_q) ? aw_open_q : w_open_q;
  assign open_next    = (aw_open_next < w_open_next) ? aw_open_next : w_open_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
    end else begin
      aw_open_q <= aw_open_next;
      w_open_q  <= w_open_next;
    end
  end

  // CLEAR ORDER
  // A write-one-to-clear may clear only the bits set before its later port handshake, but it
  // lands here some cycles after that. The base holds the bits that the oldest open write may
  // clear. An event is queued behind the writes open at the end of its cycle and joins the base
  // when the last of them lands. A pass that ends behind open writes keeps its number in the
  // queue and decides SIG_FIRST there, from the base that the write ahead of it leaves.
  assign sig_set = sig_end_i ? sig_status_i[7:0] : 8'd0;

  always_comb begin
    irq_base_next    = irq_base_q;
    sig_base_next    = sig_base_q;
    behind_irq_next  = behind_irq_q;
    behind_sig_next  = behind_sig_q;
    behind_pass_next = behind_pass_q;
    sig_first_next   = sig_first_q;

    // Landing write
    if (wr_fire) begin
      if ((behind_sig_q[0] != '0) && ((sig_base_q & ~sig_clear) == '0)) begin
        sig_first_next = behind_pass_q[0];
      end
      irq_base_next = (irq_base_q & ~irq_clear) | behind_irq_q[0];
      sig_base_next = (sig_base_q & ~sig_clear) | behind_sig_q[0];
      for (int unsigned j = 0; j < OpenMax - 1; j++) begin
        behind_irq_next[j]  = behind_irq_q[j+1];
        behind_sig_next[j]  = behind_sig_q[j+1];
        behind_pass_next[j] = behind_pass_q[j+1];
      end
      behind_irq_next[OpenMax-1] = '0;
      behind_sig_next[OpenMax-1] = '0;
    end

    // New events
    if (open_next == '0) begin
      if (miss_pend_q && (sig_base_next == '0)) begin
        sig_first_next = pass_pend_q;
      end
      irq_base_next = irq_base_next | irq_pend_q;
      sig_base_next = sig_base_next | sig_pend_q;
    end
    for (int unsigned j = 0; j < OpenMax; j++) begin
      if (open_next == OpenW'(j + 1)) begin
        if (miss_pend_q && (behind_sig_next[j] == '0)) begin
          behind_pass_next[j] = pass_pend_q;
        end
        behind_irq_next[j] = behind_irq_next[j] | irq_pend_q;
        behind_sig_next[j] = behind_sig_next[j] | sig_pend_q;
      end
    end
  end

  always_comb begin
    irq_status   = irq_base_q | irq_pend_q;
    sig_mismatch = sig_base_q | sig_pend_q;
    for (int unsigned j = 0; j < OpenMax; j++) begin
      irq_status   = irq_status | behind_irq_q[j];
      sig_mismatch = sig_mismatch | behind_sig_q[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_irq_q <= '{default: '0};
      behind_sig_q <= '{default: '0};
      irq_pend_q   <= '0;
      sig_pend_q   <= '0;
      miss_pend_q  <= 1'b0;
    end else begin
      behind_irq_q <= behind_irq_next;
      behind_sig_q <= behind_sig_next;
      irq_pend_q   <= irq_events;
      sig_pend_q   <= sig_set;
      miss_pend_q  <= sig_miss;
    end
  end

  always_ff @(posedge clk_i) begin
    behind_pass_q <= behind_pass_next;
    if (sig_miss) begin
      pass_pend_q <= pass_next;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      irq_base_q      <= '0;
      irq_enable_q    <= '0;
      ring_base_q     <= '0;
      ring_size_q     <= '0;
      ring_wptr_q     <= '0;
      time_limit_q    <= '0;
      err_addr_q      <= '0;
      err_info_q      <= '0;
      pool_ext_base_q <= '0;
      pool_ext_end_q  <= '0;
      cnt_reject_q    <= '0;
      cnt_cull_q      <= '0;
      last_tile_q     <= '0;
      pass_count_q    <= '0;
      pool_stall_q    <= 1'b0;
      irq_q           <= 1'b0;
    end else begin
      pool_stall_q <= pool_stall_i;
      irq_base_q   <= irq_base_next;
      irq_q        <= |(irq_status & irq_enable_q);

      if (write_to(wr_fire, aw_word_q, RegCtrl) && w_strb_q[0]) begin
        enable_q <= w_data_q[0];
      end
      if (write_to(wr_fire, aw_word_q, RegIrqEnable)) begin
        irq_enable_q <= IrqW'(merge(32'(irq_enable_q), w_data_q, w_strb_q));
      end
      if (write_to(wr_fire, aw_word_q, RegRingBase)) begin
        ring_base_q <= merge(ring_base_q, w_data_q, w_strb_q) & ~32'hF;
      end
      if (write_to(wr_fire, aw_word_q, RegRingSize)) begin
        ring_size_q <= merge(ring_size_q, w_data_q, w_strb_q);
      end
      if (write_to(wr_fire, aw_word_q, RegRingWptr)) begin
        ring_wptr_q <= merge(ring_wptr_q, w_data_q, w_strb_q);
      end
      if (write_to(wr_fire, aw_word_q, RegTimeLimit)) begin
        time_limit_q <= merge(time_limit_q, w_data_q, w_strb_q);
      end
      if (write_to(wr_fire, aw_word_q, RegPoolExtBase)) begin
        pool_ext_base_q <= merge(pool_ext_base_q, w_data_q, w_strb_q);
      end
      if (write_to(wr_fire, aw_word_q, RegPoolExtEnd)) begin
        pool_ext_end_q <= merge(pool_ext_end_q, w_data_q, w_strb_q);
      end

      // First error since the error interrupts were last all clear
      if (err_set_i && !(irq_status[IrqCmdErr] || irq_status[IrqBusErr] ||
                         irq_status[IrqTime])) begin
        err_addr_q <= err_addr_i;
        err_info_q <= err_info_i;
      end

      // Counters: a write wins over an increment
      if (write_to(wr_fire, aw_word_q, RegCntReject)) begin
        cnt_reject_q <= merge(cnt_reject_q, w_data_q, w_strb_q);
      end else begin
        cnt_reject_q <= cnt_reject_q + 32'(reject_inc_i[0]) + 32'(reject_inc_i[1]);
      end
      if (write_to(wr_fire, aw_word_q, RegCntCull)) begin
        cnt_cull_q <= merge(cnt_cull_q, w_data_q, w_strb_q);
      end else begin
        cnt_cull_q <= cnt_cull_q + 32'(cull_inc_i[0]) + 32'(cull_inc_i[1]);
      end
      if (tile_stored_i) begin
        last_tile_q <= tile_stored_idx_i;
      end
      if (pass_end_i) begin
        pass_count_q <= pass_next;
      end
    end
  end

  // HIERARCHICAL DEPTH
  // The count saturates, and the register takes it with the pass status at the pass-end edge.
  always_comb begin
    hiz_count_next = hiz_count_q;
    if (hiz_drop_i && (hiz_count_q != '1)) begin
      hiz_count_next = hiz_count_q + HizCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hiz_count_q   <= '0;
      hiz_dropped_q <= '0;
    end else begin
      hiz_count_q <= pass_start_i ? '0 : hiz_count_next;
      if (pass_end_i) begin
        hiz_dropped_q <= {pass_status_i == PassDone, hiz_count_next};
      end
    end
  end

  // REGION SIGNATURES
  // A SIG_STATUS read latches the values that it sees, so the reads behind it see one pass.
  assign pass_next = pass_count_q + 32'd1;
  assign sig_miss  = sig_end_i && (sig_status_i[7:0] != '0);
  assign sig_clear = (write_to(wr_fire, aw_word_q, RegSigMismatch) && w_strb_q[0]) ?
                     w_data_q[7:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_status_q      <= '0;
      sig_pass_q        <= '0;
      sig_values_q      <= '0;
      sig_read_pass_q   <= '0;
      sig_read_values_q <= '0;
      sig_base_q        <= '0;
      sig_first_q       <= '0;
    end else begin
      if (sig_end_i) begin
        sig_status_q <= sig_status_i;
        sig_pass_q   <= pass_next;
        sig_values_q <= sig_values_i;
      end
      if (ar_fire && (lite_req_i.ar_addr[LiteAddrW-1:2] == 10'(RegSigStatus))) begin
        sig_read_pass_q   <= sig_pass_q;
        sig_read_values_q <= sig_values_q;
      end
      sig_base_q  <= sig_base_next;
      sig_first_q <= sig_first_next;
    end
  end

  assign enable_o        = enable_q;
  assign ring_base_o     = ring_base_q;
  assign ring_size_o     = ring_size_q;
  assign ring_wptr_o     = ring_wptr_q;
  assign time_limit_o    = time_limit_q;
  assign pool_ext_base_o = pool_ext_base_q;
  assign pool_ext_end_o  = pool_ext_end_q;
  assign last_tile_o     = last_tile_q;
  assign pass_count_o    = pass_count_q;
  assign hiz_dropped_o   = hiz_dropped_q;
  assign irq_o           = irq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lite_rsp_o.b_valid && !lite_req_i.b_ready |=> lite_rsp_o.b_valid &&
    $stable(lite_rsp_o.b_resp));
  a_r_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lite_rsp_o.r_valid && !lite_req_i.r_ready |=> lite_rsp_o.r_valid &&
    $stable(lite_rsp_o.r_data) && $stable(lite_rsp_o.r_resp));
  a_one_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_fire |-> !b_valid_q);
  a_sig_end_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_end_i |-> pass_end_i);
  c_sig_mismatch : cover property (@(posedge clk_i) disable iff (!rst_ni)
    sig_end_i && (sig_status_i[7:0] != '0));

  // Open writes stay within the port slice and the held write
  a_aw_open_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (aw_open_q == OpenW'(OpenMax)) |-> !(lite_aw_fire_i && !wr_fire));
  a_w_open_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (w_open_q == OpenW'(OpenMax)) |-> !(lite_w_fire_i && !wr_fire));
  a_land_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_fire |-> (aw_open_q + OpenW'(lite_aw_fire_i) != '0) && (w_open_q + OpenW'(lite_w_fire_i) != '0));
  for (genvar j = 0; j < OpenMax; j++) begin : g_behind
    a_behind_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (open_q <= OpenW'(unsigned'(j))) |-> (behind_irq_q[j] == '0) && (behind_sig_q[j] == '0));
  end
  c_event_behind_clear : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (irq_clear & behind_irq_q[0]) != '0);
  c_first_behind : cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_fire && (behind_sig_q[0] != '0) && ((sig_base_q & ~sig_clear) == '0));
`endif

endmodule
