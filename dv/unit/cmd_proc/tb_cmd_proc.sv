// Test wrapper of the command processor with flat ports.
module tb_cmd_proc
  import mdr_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic [LiteAddrW-1:0]  s_axil_awaddr,
  input  logic                  s_axil_awvalid,
  output logic                  s_axil_awready,
  input  logic [31:0]           s_axil_wdata,
  input  logic [3:0]            s_axil_wstrb,
  input  logic                  s_axil_wvalid,
  output logic                  s_axil_wready,
  output logic [1:0]            s_axil_bresp,
  output logic                  s_axil_bvalid,
  input  logic                  s_axil_bready,
  input  logic [LiteAddrW-1:0]  s_axil_araddr,
  input  logic                  s_axil_arvalid,
  output logic                  s_axil_arready,
  output logic [31:0]           s_axil_rdata,
  output logic [1:0]            s_axil_rresp,
  output logic                  s_axil_rvalid,
  input  logic                  s_axil_rready,

  output logic [AddrW-1:0]      ring_ar_addr,
  output logic [3:0]            ring_ar_len,
  output logic                  ring_ar_valid,
  input  logic                  ring_ar_ready,
  input  logic [DataW-1:0]      ring_r_data,
  input  logic                  ring_r_err,
  input  logic                  ring_r_last,
  input  logic                  ring_r_valid,

  output logic [AddrW-1:0]      fence_aw_addr,
  output logic [3:0]            fence_aw_len,
  output logic                  fence_aw_valid,
  input  logic                  fence_aw_ready,
  output logic [DataW-1:0]      fence_w_data,
  output logic [StrbW-1:0]      fence_w_strb,
  output logic                  fence_w_last,
  output logic                  fence_w_valid,
  input  logic                  fence_w_ready,
  input  logic                  fence_b_err,
  input  logic                  fence_b_valid,

  output logic                  draw_valid,
  input  logic                  draw_ready,
  output logic [2:0]            draw_topology,
  output logic [1:0]            draw_index_type,
  output logic                  draw_restart_en,
  output logic [31:0]           draw_restart_index,
  output logic [31:0]           draw_vertex_base,
  output logic [11:0]           draw_vertex_stride,
  output logic [31:0]           draw_index_base,
  output logic [31:0]           draw_first,
  output logic [31:0]           draw_count,
  output logic [7:0]            draw_idx,
  output logic [255:0]          draw_state,
  output logic                  draw_eop,
  output logic                  dst_we,
  output logic [7:0]            dst_waddr,
  output logic [255:0]          dst_wdata,

  output logic [31:0]           pass_target_base,
  output logic [15:0]           pass_target_stride,
  output logic [12:0]           pass_target_w,
  output logic [12:0]           pass_target_h,
  output logic [31:0]           pass_bin_base,
  output logic [31:0]           pass_pool_base,
  output logic [31:0]           pass_pool_end,
  output logic [31:0]           pass_clear_color,
  output logic [23:0]           pass_clear_depth,
  output logic [7:0]            pass_clear_stencil,
  output logic                  pass_color_load,
  output logic                  pass_store_en,
  output logic                  pass_hiz_en,
  output logic [8*52-1:0]       pass_clip,
  output logic                  pass_start,
  output logic                  pass_end,
  output logic [7:0]            sig_enable,
  output logic [8*52-1:0]       sig_rect,
  input  logic [8*32-1:0]       sig_values,
  input  logic                  sig_busy,
  input  logic                  geom_done,
  output logic                  render_start,
  input  logic                  render_done,
  output logic                  abort,
  input  logic                  units_idle,
  input  logic                  pool_stall,
  output logic [31:0]           pool_ext_base,
  output logic [31:0]           pool_ext_end,
  output logic                  pool_arm,
  input  logic                  bus_err,
  input  logic [31:0]           bus_err_addr,
  input  logic [3:0]            bus_err_client,
  input  logic                  bus_err_pending,
  input  logic [1:0]            reject_inc,
  input  logic [1:0]            cull_inc,
  input  logic                  tile_stored,
  input  logic [TileIdxW-1:0]   tile_stored_idx,
  input  logic                  hiz_drop,
  output logic [31:0]           hiz_dropped,
  output logic                  irq
);

  mdr_lite_req_t   lite_req;
  mdr_lite_rsp_t   lite_rsp;
  mdr_rd_req_t     ring_req;
  mdr_rd_rsp_t     ring_rsp;
  mdr_wr_req_t     fence_req;
  mdr_wr_rsp_t     fence_rsp;
  mdr_draw_cmd_t   draw;
  mdr_draw_state_t dst_state;
  mdr_pass_t       pass;
  mdr_sig_pass_t   sig_pass;

  assign lite_req.aw_addr  = s_axil_awaddr;
  assign lite_req.aw_valid = s_axil_awvalid;
  assign lite_req.w_data   = s_axil_wdata;
  assign lite_req.w_strb   = s_axil_wstrb;
  assign lite_req.w_valid  = s_axil_wvalid;
  assign lite_req.b_ready  = s_axil_bready;
  assign lite_req.ar_addr  = s_axil_araddr;
  assign lite_req.ar_valid = s_axil_arvalid;
  assign lite_req.r_ready  = s_axil_rready;
  assign s_axil_awready    = lite_rsp.aw_ready;
  assign s_axil_wready     = lite_rsp.w_ready;
  assign s_axil_bresp      = lite_rsp.b_resp;
  assign s_axil_bvalid     = lite_rsp.b_valid;
  assign s_axil_arready    = lite_rsp.ar_ready;
  assign s_axil_rdata      = lite_rsp.r_data;
  assign s_axil_rresp      = lite_rsp.r_resp;
  assign s_axil_rvalid     = lite_rsp.r_valid;

  assign ring_ar_addr      = ring_req.ar_addr;
  assign ring_ar_len       = ring_req.ar_len;
  assign ring_ar_valid     = ring_req.ar_valid;
  assign ring_rsp.ar_ready = ring_ar_ready;
  assign ring_rsp.r_data   = ring_r_data;
  assign ring_rsp.r_err    = ring_r_err;
  assign ring_rsp.r_last   = ring_r_last;
  assign ring_rsp.r_valid  = ring_r_valid;

  assign fence_aw_addr      = fence_req.aw_addr;
  assign fence_aw_len       = fence_req.aw_len;
  assign fence_aw_valid     = fence_req.aw_valid;
  assign fence_w_data       = fence_req.w_data;
  assign fence_w_strb       = fence_req.w_strb;
  assign fence_w_last       = fence_req.w_last;
  assign fence_w_valid      = fence_req.w_valid;
  assign fence_rsp.aw_ready = fence_aw_ready;
  assign fence_rsp.w_ready  = fence_w_ready;
  assign fence_rsp.b_err    = fence_b_err;
  assign fence_rsp.b_valid  = fence_b_valid;

  assign draw_topology      = draw.topology;
  assign draw_index_type    = draw.index_type;
  assign draw_restart_en    = draw.restart_en;
  assign draw_restart_index = draw.restart_index;
  assign draw_vertex_base   = draw.vertex_base;
  assign draw_vertex_stride = draw.vertex_stride;
  assign draw_index_base    = draw.index_base;
  assign draw_first         = draw.first;
  assign draw_count         = draw.count;
  assign draw_idx           = draw.draw_idx;
  assign draw_state         = draw.state;
  assign draw_eop           = draw.eop;
  assign dst_wdata          = dst_state;

  assign pass_target_base   = pass.target_base;
  assign pass_target_stride = pass.target_stride;
  assign pass_target_w      = pass.target_w;
  assign pass_target_h      = pass.target_h;
  assign pass_bin_base      = pass.bin_base;
  assign pass_pool_base     = pass.pool_base;
  assign pass_pool_end      = pass.pool_end;
  assign pass_clear_color   = pass.clear_color;
  assign pass_clear_depth   = pass.clear_depth;
  assign pass_clear_stencil = pass.clear_stencil;
  assign pass_color_load    = pass.color_load;
  assign pass_store_en      = pass.store_en;
  assign pass_hiz_en        = pass.hiz_en;
  assign pass_clip          = pass.clip;
  assign sig_enable         = sig_pass.enable;
  assign sig_rect           = sig_pass.rect;

  // Port handshakes, registered as the top level hands them on
  logic lite_aw_fire_q;
  logic lite_w_fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lite_aw_fire_q <= 1'b0;
      lite_w_fire_q  <= 1'b0;
    end else begin
      lite_aw_fire_q <= s_axil_awvalid && s_axil_awready;
      lite_w_fire_q  <= s_axil_wvalid && s_axil_wready;
    end
  end

  mdr_cmd_proc #(
    .Cfg(MdrDefaultCfg)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lite_req_i       (lite_req),
    .lite_rsp_o       (lite_rsp),
    .lite_aw_fire_i   (lite_aw_fire_q),
    .lite_w_fire_i    (lite_w_fire_q),
    .ring_rd_req_o    (ring_req),
    .ring_rd_rsp_i    (ring_rsp),
    .fence_wr_req_o   (fence_req),
    .fence_wr_rsp_i   (fence_rsp),
    .draw_valid_o     (draw_valid),
    .draw_ready_i     (draw_ready),
    .draw_o           (draw),
    .dst_we_o         (dst_we),
    .dst_waddr_o      (dst_waddr),
    .dst_wdata_o      (dst_state),
    .pass_o           (pass),
    .pass_start_o     (pass_start),
    .pass_end_o       (pass_end),
    .sig_pass_o       (sig_pass),
    .sig_i            (sig_values),
    .sig_busy_i       (sig_busy),
    .geom_done_i      (geom_done),
    .render_start_o   (render_start),
    .render_done_i    (render_done),
    .abort_o          (abort),
    .units_idle_i     (units_idle),
    .pool_stall_i     (pool_stall),
    .pool_ext_base_o  (pool_ext_base),
    .pool_ext_end_o   (pool_ext_end),
    .pool_arm_o       (pool_arm),
    .bus_err_i        (bus_err),
    .bus_err_addr_i   (bus_err_addr),
    .bus_err_client_i (bus_err_client),
    .bus_err_pending_i(bus_err_pending),
    .reject_inc_i     (reject_inc),
    .cull_inc_i       (cull_inc),
    .tile_stored_i    (tile_stored),
    .tile_stored_idx_i(tile_stored_idx),
    .prims_binned_i   (32'd0),
    .hiz_drop_i       (hiz_drop),
    .hiz_dropped_o    (hiz_dropped),
    .irq_o            (irq)
  );

endmodule
