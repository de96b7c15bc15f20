// Command processor: registers, ring prefetch, command sequencing and fences.
module mdr_cmd_proc
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg        = MdrDefaultCfg,
  parameter type      lite_req_t = mdr_lite_req_t,
  parameter type      lite_rsp_t = mdr_lite_rsp_t,
  parameter type      rd_req_t   = mdr_rd_req_t,
  parameter type      rd_rsp_t   = mdr_rd_rsp_t,
  parameter type      wr_req_t   = mdr_wr_req_t,
  parameter type      wr_rsp_t   = mdr_wr_rsp_t
) (
  input  logic                clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset also feeds the reset-quiet assertion as data.
  input  logic                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  lite_req_t           lite_req_i,
  output lite_rsp_t           lite_rsp_o,
  input  logic                lite_aw_fire_i, // AW handshake at the block's port
  input  logic                lite_w_fire_i,  // W handshake at the block's port
  output rd_req_t             ring_rd_req_o,
  input  rd_rsp_t             ring_rd_rsp_i,
  output wr_req_t             fence_wr_req_o,
  input  wr_rsp_t             fence_wr_rsp_i,
  output logic                draw_valid_o,
  input  logic                draw_ready_i,
  output mdr_draw_cmd_t       draw_o,
  output logic                dst_we_o,
  output logic [7:0]          dst_waddr_o,
  output mdr_draw_state_t     dst_wdata_o,
  output mdr_pass_t           pass_o,
  output logic                pass_start_o,
  output logic                pass_end_o,
  output mdr_sig_pass_t       sig_pass_o,
  input  mdr_sig_values_t     sig_i,
  input  logic                sig_busy_i,
  input  logic                geom_done_i,
  output logic                render_start_o,
  input  logic                render_done_i,
  output logic                abort_o,
  input  logic                units_idle_i,
  input  logic                pool_stall_i,
  output logic [AddrW-1:0]    pool_ext_base_o,
  output logic [AddrW-1:0]    pool_ext_end_o,
  output logic                pool_arm_o,
  input  logic                bus_err_i,
  input  logic [AddrW-1:0]    bus_err_addr_i,
  input  logic [3:0]          bus_err_client_i,
  input  logic                bus_err_pending_i,
  input  logic [1:0]          reject_inc_i,
  input  logic [1:0]          cull_inc_i,
  input  logic                tile_stored_i,
  input  logic [TileIdxW-1:0] tile_stored_idx_i,
  input  logic [31:0]         prims_binned_i,
  input  logic                hiz_drop_i,
  output logic [31:0]         hiz_dropped_o,
  output logic                irq_o
);

  localparam int unsigned IrqFence   = 0;
  localparam int unsigned PassFences = 16;

  logic                enable;
  logic                host_abort;
  logic [AddrW-1:0]    ring_base;
  logic [31:0]         ring_size;
  logic [31:0]         ring_wptr;
  logic                rptr_wr;
  logic [31:0]         rptr_wdata;
  logic [31:0]         time_limit;
  logic                pool_arm_wr;
  logic                pool_arm_q;
  logic [TileIdxW-1:0] last_tile;

  logic                fetch_en;
  logic                flush;
  logic                ring_drained;
  logic                beat_valid;
  logic                beat_ready;
  logic [DataW-1:0]    beat_data;
  logic                beat_err;

  logic [31:0]         rptr;
  logic                ring_halt;
  logic                abort_req;
  logic                pass_active;
  logic [2:0]          phase;
  logic                seq_idle;
  logic [5:0]          seq_irq;
  logic [5:0]          irq_set;
  logic                err_set;
  logic [31:0]         err_addr;
  logic [6:0]          err_info;
  logic                pass_end;

  logic                fence_push;
  logic [AddrW-1:0]    fence_addr;
  logic [31:0]         fence_value;
  logic                fence_full;
  logic                fence_idle;
  logic                fence_done;
  logic                fence_report;
  logic [2:0]          pass_status;
  logic                idle;
  logic [31:0]         pass_count;

  logic                sig_word_we;
  logic [2:0]          sig_word_beat;
  logic                sig_header_bad;
  logic                sig_enabled;
  logic                sig_take;
  logic                sig_record_start;
  logic                sig_record_done;
  logic                sig_record_open;
  wr_req_t             sig_wr_req;
  wr_rsp_t             sig_wr_rsp;
  logic                sig_end;
  logic [31:0]         sig_status;
  mdr_sig_values_t     sig_values;

  // REGISTERS
  mdr_cmd_regs #(
    .lite_req_t(lite_req_t),
    .lite_rsp_t(lite_rsp_t)
  ) u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lite_req_i       (lite_req_i),
    .lite_rsp_o       (lite_rsp_o),
    .lite_aw_fire_i   (lite_aw_fire_i),
    .lite_w_fire_i    (lite_w_fire_i),
    .enable_o         (enable),
    .abort_wr_o       (host_abort),
    .ring_base_o      (ring_base),
    .ring_size_o      (ring_size),
    .ring_wptr_o      (ring_wptr),
    .rptr_wr_o        (rptr_wr),
    .rptr_wdata_o     (rptr_wdata),
    .time_limit_o     (time_limit),
    .pool_ext_base_o  (pool_ext_base_o),
    .pool_ext_end_o   (pool_ext_end_o),
    .pool_arm_wr_o    (pool_arm_wr),
    .idle_i           (idle),
    .pass_active_i    (pass_active),
    .pool_stall_i     (pool_stall_i),
    .ring_halt_i      (ring_halt),
    .phase_i          (phase),
    .rptr_i           (rptr),
    .irq_set_i        (irq_set),
    .err_set_i        (err_set),
    .err_addr_i       (err_addr),
    .err_info_i       (err_info),
    .pass_start_i     (pass_start_o),
    .pass_end_i       (pass_end),
    .pass_status_i    (pass_status),
    .pass_count_o     (pass_count),
    .hiz_drop_i       (hiz_drop_i),
    .hiz_dropped_o    (hiz_dropped_o),
    .sig_end_i        (sig_end),
    .sig_status_i     (sig_status),
    .sig_values_i     (sig_values),
    .reject_inc_i     (reject_inc_i),
    .cull_inc_i       (cull_inc_i),
    .tile_stored_i    (tile_stored_i),
    .tile_stored_idx_i(tile_stored_idx_i),
    .last_tile_o      (last_tile),
    .irq_o            (irq_o)
  );

  // RING PREFETCH
  // No ring read starts while an abort drains or the ring is halted.
  assign fetch_en = enable && !ring_halt && !abort_o;

  mdr_cmd_ring #(
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t)
  ) u_ring (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fetch_en_i  (fetch_en),
    .ring_base_i (ring_base),
    .ring_size_i (ring_size),
    .ring_wptr_i (ring_wptr),
    .flush_i     (flush),
    .flush_off_i (rptr_wdata),
    .rd_req_o    (ring_rd_req_o),
    .rd_rsp_i    (ring_rd_rsp_i),
    .beat_valid_o(beat_valid),
    .beat_ready_i(beat_ready),
    .beat_data_o (beat_data),
    .beat_err_o  (beat_err),
    .drained_o   (ring_drained)
  );

  // SEQUENCER
  mdr_cmd_seq #(
    .Cfg(Cfg)
  ) u_seq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .beat_valid_i      (beat_valid),
    .beat_ready_o      (beat_ready),
    .beat_data_i       (beat_data),
    .beat_err_i        (beat_err),
    .enable_i          (enable),
    .ring_size_i       (ring_size),
    .ring_wptr_i       (ring_wptr),
    .rptr_wr_i         (rptr_wr),
    .rptr_wdata_i      (rptr_wdata),
    .flush_o           (flush),
    .rptr_o            (rptr),
    .ring_halt_o       (ring_halt),
    .ring_drained_i    (ring_drained),
    .draw_valid_o      (draw_valid_o),
    .draw_ready_i      (draw_ready_i),
    .draw_o            (draw_o),
    .dst_we_o          (dst_we_o),
    .dst_waddr_o       (dst_waddr_o),
    .dst_wdata_o       (dst_wdata_o),
    .pass_o            (pass_o),
    .pass_start_o      (pass_start_o),
    .geom_done_i       (geom_done_i),
    .render_start_o    (render_start_o),
    .render_done_i     (render_done_i),
    .abort_o           (abort_o),
    .units_idle_i      (units_idle_i),
    .time_limit_i      (time_limit),
    .sig_word_we_o     (sig_word_we),
    .sig_word_beat_o   (sig_word_beat),
    .sig_header_bad_i  (sig_header_bad),
    .sig_enabled_i     (sig_enabled),
    .sig_take_o        (sig_take),
    .sig_record_start_o(sig_record_start),
    .sig_record_done_i (sig_record_done),
    .host_abort_i      (host_abort),
    .bus_err_i         (bus_err_i),
    .bus_err_addr_i    (bus_err_addr_i),
    .bus_err_client_i  (bus_err_client_i),
    .bus_err_pending_i (bus_err_pending_i),
    .abort_req_o       (abort_req),
    .fence_push_o      (fence_push),
    .fence_addr_o      (fence_addr),
    .fence_value_o     (fence_value),
    .fence_full_i      (fence_full),
    .fence_idle_i      (fence_idle),
    .pass_status_o     (pass_status),
    .pass_active_o     (pass_active),
    .phase_o           (phase),
    .idle_o            (seq_idle),
    .irq_set_o         (seq_irq),
    .err_set_o         (err_set),
    .err_addr_o        (err_addr),
    .err_info_o        (err_info),
    .pass_end_o        (pass_end)
  );

  // FENCES
  assign fence_report = bus_err_i && (bus_err_client_i == {1'b1, 3'(WrFence)});

  mdr_cmd_fence #(
    .wr_req_t(wr_req_t),
    .wr_rsp_t(wr_rsp_t),
    .Depth   (PassFences)
  ) u_fence (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (fence_push),
    .push_addr_i (fence_addr),
    .push_value_i(fence_value),
    .full_o      (fence_full),
    .go_i        (!pass_active),
    .status_i    (pass_status),
    .last_tile_i (last_tile),
    .prims_i     (prims_binned_i),
    .rec_open_i  (sig_record_open),
    .rec_req_i   (sig_wr_req),
    .rec_rsp_o   (sig_wr_rsp),
    .wr_req_o    (fence_wr_req_o),
    .wr_rsp_i    (fence_wr_rsp_i),
    .report_i    (fence_report),
    .done_o      (fence_done),
    .idle_o      (fence_idle)
  );

  always_comb begin
    irq_set           = seq_irq;
    irq_set[IrqFence] = fence_done;
  end

  assign idle = seq_idle && fence_idle && ring_drained;

  assign pass_end_o = pass_end;

  // POOL EXTENSION
  // An abort raised or requested in the same cycle wins over the arm.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_arm_q <= 1'b0;
    end else begin
      pool_arm_q <= pool_arm_wr && pool_stall_i && !abort_o && !abort_req;
    end
  end

  assign pool_arm_o = pool_arm_q;

  // REGION SIGNATURES
  mdr_cmd_sig #(
    .wr_req_t(wr_req_t),
    .wr_rsp_t(wr_rsp_t)
  ) u_sig (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .word_we_i     (sig_word_we),
    .word_beat_i   (sig_word_beat),
    .word_data_i   (beat_data),
    .header_bad_o  (sig_header_bad),
    .enabled_o     (sig_enabled),
    .sig_pass_o    (sig_pass_o),
    .pass_active_i (pass_active),
    .pass_start_i  (pass_start_o),
    .take_i        (sig_take),
    .store_en_i    (pass_o.store_en),
    .sig_i         (sig_i),
    .sig_busy_i    (sig_busy_i),
    .record_start_i(sig_record_start),
    .status_i      (pass_status),
    .pass_count_i  (pass_count),
    .record_done_o (sig_record_done),
    .record_open_o (sig_record_open),
    .wr_req_o      (sig_wr_req),
    .wr_rsp_i      (sig_wr_rsp),
    .end_o         (sig_end),
    .status_o      (sig_status),
    .values_o      (sig_values)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !lite_rsp_o.aw_ready && !lite_rsp_o.w_ready && !lite_rsp_o.b_valid &&
    !lite_rsp_o.ar_ready && !lite_rsp_o.r_valid && !ring_rd_req_o.ar_valid &&
    !fence_wr_req_o.aw_valid && !fence_wr_req_o.w_valid && !draw_valid_o);
  a_fence_report_between : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_report |-> !pass_active);
  a_fence_start_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_start_o |-> fence_idle);
  a_arm_not_abort : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pool_arm_o |-> !abort_o);
`endif

endmodule
