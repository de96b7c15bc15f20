// Tile-based rasterizer top: geometry units, render pipeline and memory port.
module mdr_rast
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // AXI4-Lite subordinate
  input  logic [LiteAddrW-1:0]  s_axil_awaddr,
  input  logic [2:0]            s_axil_awprot,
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
  input  logic [2:0]            s_axil_arprot,
  input  logic                  s_axil_arvalid,
  output logic                  s_axil_arready,
  output logic [31:0]           s_axil_rdata,
  output logic [1:0]            s_axil_rresp,
  output logic                  s_axil_rvalid,
  input  logic                  s_axil_rready,

  // AXI4 manager
  output logic [AxiIdW-1:0]     m_axi_awid,
  output logic [AddrW-1:0]      m_axi_awaddr,
  output logic [7:0]            m_axi_awlen,
  output logic [2:0]            m_axi_awsize,
  output logic [1:0]            m_axi_awburst,
  output logic                  m_axi_awlock,
  output logic [3:0]            m_axi_awcache,
  output logic [2:0]            m_axi_awprot,
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [DataW-1:0]      m_axi_wdata,
  output logic [StrbW-1:0]      m_axi_wstrb,
  output logic                  m_axi_wlast,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  input  logic [AxiIdW-1:0]     m_axi_bid,
  input  logic [1:0]            m_axi_bresp,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  output logic [AxiIdW-1:0]     m_axi_arid,
  output logic [AddrW-1:0]      m_axi_araddr,
  output logic [7:0]            m_axi_arlen,
  output logic [2:0]            m_axi_arsize,
  output logic [1:0]            m_axi_arburst,
  output logic                  m_axi_arlock,
  output logic [3:0]            m_axi_arcache,
  output logic [2:0]            m_axi_arprot,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  input  logic [AxiIdW-1:0]     m_axi_rid,
  input  logic [DataW-1:0]      m_axi_rdata,
  input  logic [1:0]            m_axi_rresp,
  input  logic                  m_axi_rlast,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,

  // Quads to the shading stage
  output logic                  sh_out_valid,
  input  logic                  sh_out_ready,
  output logic [CoordW-1:0]     sh_out_x,
  output logic [CoordW-1:0]     sh_out_y,
  output logic [15:0]           sh_out_cov,
  output logic [DrawIdxW-1:0]   sh_out_draw,
  output logic [SeqW-1:0]       sh_out_seq,
  output logic                  sh_out_front,
  output logic [1023:0]         sh_out_attr,

  // Shaded quads back, in order
  input  logic                  sh_ret_valid,
  output logic                  sh_ret_ready,
  input  logic [127:0]          sh_ret_color,
  input  logic [15:0]           sh_ret_kill,

  output logic                  irq_o
);

  logic rst_n;

  // RESET
  mdr_reset_sync u_reset_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // PORT SLICES
  // Every channel of the block's ports passes a register slice, so outputs
  // come from flops and inputs land in flops before any logic.
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    logic [7:0]        len;
  } axi_addr_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [DataW-1:0]  data;
    logic [1:0]        resp;
    logic              last;
  } axi_r_t;

  typedef struct packed {
    logic [LiteDataW-1:0]   data;
    logic [LiteDataW/8-1:0] strb;
  } lite_w_t;

  typedef struct packed {
    logic [LiteDataW-1:0] data;
    logic [1:0]           resp;
  } lite_r_t;

  mdr_lite_req_t lite_req;
  mdr_lite_rsp_t lite_rsp;
  mdr_axi_req_t  axi_req;
  mdr_axi_rsp_t  axi_rsp;
  axi_addr_t     m_aw;
  axi_w_t        m_w;
  axi_b_t        m_b;
  axi_addr_t     m_ar;
  axi_r_t        m_r;
  lite_w_t       s_w;
  lite_r_t       s_r;
  lite_w_t       s_w_in;
  lite_r_t       s_r_in;
  logic          lite_aw_fire;
  logic          lite_w_fire;
  logic [8:0]    port_busy;
  logic          ports_idle;
  axi_addr_t     m_aw_in;
  axi_w_t        m_w_in;
  axi_b_t        m_b_in;
  axi_addr_t     m_ar_in;
  axi_r_t        m_r_in;

  // Protection attributes are ignored, every register is open to every manager
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  mdr_skid #(
    .data_t(logic [LiteAddrW-1:0])
  ) u_port_lite_aw (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_awvalid),
    .in_ready_o (s_axil_awready),
    .in_data_i  (s_axil_awaddr),
    .out_valid_o(lite_req.aw_valid),
    .out_ready_i(lite_rsp.aw_ready),
    .out_data_o (lite_req.aw_addr)
  );

  // Slice inputs are assigned first, since a member name in a pattern on a port
  // connection would be taken for an implicit net
  assign s_w_in = '{data: s_axil_wdata, strb: s_axil_wstrb};
  assign s_r_in = '{data: lite_rsp.r_data, resp: lite_rsp.r_resp};

  mdr_skid #(
    .data_t(lite_w_t)
  ) u_port_lite_w (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_wvalid),
    .in_ready_o (s_axil_wready),
    .in_data_i  (s_w_in),
    .out_valid_o(lite_req.w_valid),
    .out_ready_i(lite_rsp.w_ready),
    .out_data_o (s_w)
  );

  assign lite_req.w_data = s_w.data;
  assign lite_req.w_strb = s_w.strb;

  // The register file orders its clears by the handshakes at the port, not at its slice output
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lite_aw_fire <= 1'b0;
      lite_w_fire  <= 1'b0;
    end else begin
      lite_aw_fire <= s_axil_awvalid && s_axil_awready;
      lite_w_fire  <= s_axil_wvalid && s_axil_wready;
    end
  end

  mdr_skid #(
    .data_t(logic [1:0])
  ) u_port_lite_b (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (lite_rsp.b_valid),
    .in_ready_o (lite_req.b_ready),
    .in_data_i  (lite_rsp.b_resp),
    .out_valid_o(s_axil_bvalid),
    .out_ready_i(s_axil_bready),
    .out_data_o (s_axil_bresp)
  );

  mdr_skid #(
    .data_t(logic [LiteAddrW-1:0])
  ) u_port_lite_ar (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (s_axil_arvalid),
    .in_ready_o (s_axil_arready),
    .in_data_i  (s_axil_araddr),
    .out_valid_o(lite_req.ar_valid),
    .out_ready_i(lite_rsp.ar_ready),
    .out_data_o (lite_req.ar_addr)
  );

  mdr_skid #(
    .data_t(lite_r_t)
  ) u_port_lite_r (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (lite_rsp.r_valid),
    .in_ready_o (lite_req.r_ready),
    .in_data_i  (s_r_in),
    .out_valid_o(s_axil_rvalid),
    .out_ready_i(s_axil_rready),
    .out_data_o (s_r)
  );

  assign s_axil_rdata = s_r.data;
  assign s_axil_rresp = s_r.resp;

  assign m_aw_in = '{id: axi_req.aw_id, addr: axi_req.aw_addr, len: axi_req.aw_len};
  assign m_w_in  = '{data: axi_req.w_data, strb: axi_req.w_strb, last: axi_req.w_last};
  assign m_b_in  = '{id: m_axi_bid, resp: m_axi_bresp};
  assign m_ar_in = '{id: axi_req.ar_id, addr: axi_req.ar_addr, len: axi_req.ar_len};
  assign m_r_in  = '{id: m_axi_rid, data: m_axi_rdata, resp: m_axi_rresp, last: m_axi_rlast};

  mdr_skid #(
    .data_t(axi_addr_t)
  ) u_port_aw (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (axi_req.aw_valid),
    .in_ready_o (axi_rsp.aw_ready),
    .in_data_i  (m_aw_in),
    .out_valid_o(m_axi_awvalid),
    .out_ready_i(m_axi_awready),
    .out_data_o (m_aw)
  );

  mdr_skid #(
    .data_t(axi_w_t)
  ) u_port_w (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (axi_req.w_valid),
    .in_ready_o (axi_rsp.w_ready),
    .in_data_i  (m_w_in),
    .out_valid_o(m_axi_wvalid),
    .out_ready_i(m_axi_wready),
    .out_data_o (m_w)
  );

  mdr_skid #(
    .data_t(axi_b_t)
  ) u_port_b (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (m_axi_bvalid),
    .in_ready_o (m_axi_bready),
    .in_data_i  (m_b_in),
    .out_valid_o(axi_rsp.b_valid),
    .out_ready_i(axi_req.b_ready),
    .out_data_o (m_b)
  );

  mdr_skid #(
    .data_t(axi_addr_t)
  ) u_port_ar (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (axi_req.ar_valid),
    .in_ready_o (axi_rsp.ar_ready),
    .in_data_i  (m_ar_in),
    .out_valid_o(m_axi_arvalid),
    .out_ready_i(m_axi_arready),
    .out_data_o (m_ar)
  );

  mdr_skid #(
    .data_t(axi_r_t)
  ) u_port_r (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (m_axi_rvalid),
    .in_ready_o (m_axi_rready),
    .in_data_i  (m_r_in),
    .out_valid_o(axi_rsp.r_valid),
    .out_ready_i(axi_req.r_ready),
    .out_data_o (m_r)
  );

  assign m_axi_awid      = m_aw.id;
  assign m_axi_awaddr    = m_aw.addr;
  assign m_axi_awlen     = m_aw.len;
  assign m_axi_awsize    = 3'd4;
  assign m_axi_awburst   = 2'b01;
  assign m_axi_awlock    = 1'b0;
  assign m_axi_awcache   = 4'b0011;
  assign m_axi_awprot    = 3'b000;
  assign m_axi_wdata     = m_w.data;
  assign m_axi_wstrb     = m_w.strb;
  assign m_axi_wlast     = m_w.last;
  assign m_axi_arid      = m_ar.id;
  assign m_axi_araddr    = m_ar.addr;
  assign m_axi_arlen     = m_ar.len;
  assign m_axi_arsize    = 3'd4;
  assign m_axi_arburst   = 2'b01;
  assign m_axi_arlock    = 1'b0;
  assign m_axi_arcache   = 4'b0011;
  assign m_axi_arprot    = 3'b000;
  assign axi_rsp.b_id    = m_b.id;
  assign axi_rsp.b_resp  = m_b.resp;
  assign axi_rsp.r_id    = m_r.id;
  assign axi_rsp.r_data  = m_r.data;
  assign axi_rsp.r_resp  = m_r.resp;
  assign axi_rsp.r_last  = m_r.last;

  // Shading ports
  logic        sh_out_valid_c;
  logic        sh_out_ready_c;
  mdr_sh_out_t sh_out_c;
  logic        sh_ret_valid_c;
  logic        sh_ret_ready_c;
  mdr_sh_ret_t sh_ret_c;
  mdr_sh_out_t sh_out_p;
  mdr_sh_ret_t sh_ret_p;
  mdr_sh_ret_t sh_ret_in;

  mdr_skid #(
    .data_t(mdr_sh_out_t)
  ) u_port_sh_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (sh_out_valid_c),
    .in_ready_o (sh_out_ready_c),
    .in_data_i  (sh_out_c),
    .out_valid_o(sh_out_valid),
    .out_ready_i(sh_out_ready),
    .out_data_o (sh_out_p)
  );

  assign sh_out_x     = sh_out_p.x;
  assign sh_out_y     = sh_out_p.y;
  assign sh_out_cov   = sh_out_p.cov;
  assign sh_out_draw  = sh_out_p.draw_idx;
  assign sh_out_seq   = sh_out_p.seq;
  assign sh_out_front = sh_out_p.front;
  assign sh_out_attr  = sh_out_p.attr;

  assign sh_ret_in = '{kill: sh_ret_kill, color: sh_ret_color};

  mdr_skid #(
    .data_t(mdr_sh_ret_t)
  ) u_port_sh_ret (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (sh_ret_valid),
    .in_ready_o (sh_ret_ready),
    .in_data_i  (sh_ret_in),
    .out_valid_o(sh_ret_valid_c),
    .out_ready_i(sh_ret_ready_c),
    .out_data_o (sh_ret_p)
  );

  assign sh_ret_c = sh_ret_p;

  // A slice with an entry means traffic is still under way at a port
  assign port_busy = {lite_req.aw_valid, lite_req.w_valid, s_axil_bvalid, lite_req.ar_valid,
                      s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, axi_rsp.b_valid,
                      axi_rsp.r_valid};
  assign ports_idle = (port_busy == '0) && !m_axi_arvalid && !sh_out_valid && !sh_ret_valid_c;

  // MEMORY CLIENTS
  mdr_rd_req_t [NumRdClients-1:0] rd_req;
  mdr_rd_rsp_t [NumRdClients-1:0] rd_rsp;
  mdr_wr_req_t [NumWrClients-1:0] wr_req;
  mdr_wr_rsp_t [NumWrClients-1:0] wr_rsp;

  logic             bus_err;
  logic [AddrW-1:0] bus_err_addr;
  logic [3:0]       bus_err_client;
  logic             bus_err_pending;
  logic             arb_idle;

  mdr_mem_arb #(
    .Cfg      (Cfg),
    .rd_req_t (mdr_rd_req_t),
    .rd_rsp_t (mdr_rd_rsp_t),
    .wr_req_t (mdr_wr_req_t),
    .wr_rsp_t (mdr_wr_rsp_t),
    .axi_req_t(mdr_axi_req_t),
    .axi_rsp_t(mdr_axi_rsp_t)
  ) u_mem_arb (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .rd_req_i        (rd_req),
    .rd_rsp_o        (rd_rsp),
    .wr_req_i        (wr_req),
    .wr_rsp_o        (wr_rsp),
    .axi_req_o       (axi_req),
    .axi_rsp_i       (axi_rsp),
    .bus_err_o       (bus_err),
    .bus_err_addr_o  (bus_err_addr),
    .bus_err_client_o(bus_err_client),
    .wr_err_pending_o(bus_err_pending),
    .idle_o          (arb_idle)
  );

  // COMMAND PROCESSOR
  logic            draw_valid;
  logic            draw_ready;
  mdr_draw_cmd_t   draw_cmd;
  logic            dst_we;
  logic [7:0]      dst_waddr;
  mdr_draw_state_t dst_wdata;
  mdr_pass_t       pass;
  logic            pass_start;
  mdr_sig_pass_t   sig_pass;
  mdr_sig_values_t sig_values;
  logic            sig_busy;
  logic            geom_done;
  logic            render_start;
  logic            render_done;
  logic            abort;
  logic            units_idle;
  logic            pool_stall;
  logic [AddrW-1:0] pool_ext_base;
  logic [AddrW-1:0] pool_ext_end;
  logic            pool_arm;
  logic [1:0]      reject_inc;
  logic [1:0]      cull_inc;
  logic            tile_stored;
  logic [TileIdxW-1:0] tile_stored_idx;
  logic [31:0]     prims_binned;
  logic            hiz_drop;
  // verilator lint_off UNUSEDSIGNAL
  // Pass-end events are read by the testbench only
  logic            pass_end;
  logic [31:0]     hiz_dropped_reg;
  // verilator lint_on UNUSEDSIGNAL

  mdr_cmd_proc #(
    .Cfg       (Cfg),
    .lite_req_t(mdr_lite_req_t),
    .lite_rsp_t(mdr_lite_rsp_t),
    .rd_req_t  (mdr_rd_req_t),
    .rd_rsp_t  (mdr_rd_rsp_t),
    .wr_req_t  (mdr_wr_req_t),
    .wr_rsp_t  (mdr_wr_rsp_t)
  ) u_cmd_proc (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .lite_req_i       (lite_req),
    .lite_rsp_o       (lite_rsp),
    .lite_aw_fire_i   (lite_aw_fire),
    .lite_w_fire_i    (lite_w_fire),
    .ring_rd_req_o    (rd_req[RdRing]),
    .ring_rd_rsp_i    (rd_rsp[RdRing]),
    .fence_wr_req_o   (wr_req[WrFence]),
    .fence_wr_rsp_i   (wr_rsp[WrFence]),
    .draw_valid_o     (draw_valid),
    .draw_ready_i     (draw_ready),
    .draw_o           (draw_cmd),
    .dst_we_o         (dst_we),
    .dst_waddr_o      (dst_waddr),
    .dst_wdata_o      (dst_wdata),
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
    .prims_binned_i   (prims_binned),
    .hiz_drop_i       (hiz_drop),
    .hiz_dropped_o    (hiz_dropped_reg),
    .irq_o            (irq_o)
  );

  // DRAW-STATE TABLE
  logic            dt_re;
  logic [7:0]      dt_raddr;
  mdr_draw_state_t dt_rdata;

  mdr_draw_table #(
    .Cfg(Cfg)
  ) u_draw_table (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .we_i   (dst_we),
    .waddr_i(dst_waddr),
    .wdata_i(dst_wdata),
    .re_i   (dt_re),
    .raddr_i(dt_raddr),
    .rdata_o(dt_rdata)
  );

  // PRIMITIVE ASSEMBLY
  logic      prim_valid;
  logic      prim_ready;
  mdr_prim_t prim;
  logic      pa_idle;

  mdr_prim_asm #(
    .Cfg     (Cfg),
    .rd_req_t(mdr_rd_req_t),
    .rd_rsp_t(mdr_rd_rsp_t)
  ) u_prim_asm (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .abort_i     (abort),
    .draw_valid_i(draw_valid),
    .draw_ready_o(draw_ready),
    .draw_i      (draw_cmd),
    .idx_rd_req_o(rd_req[RdIndex]),
    .idx_rd_rsp_i(rd_rsp[RdIndex]),
    .vtx_rd_req_o(rd_req[RdVertex]),
    .vtx_rd_rsp_i(rd_rsp[RdVertex]),
    .prim_valid_o(prim_valid),
    .prim_ready_i(prim_ready),
    .prim_o      (prim),
    .idle_o      (pa_idle)
  );

  // SETUP
  logic           tri_in_valid;
  logic           tri_in_ready;
  mdr_prim_t      tri_in;
  logic           line_in_valid;
  logic           line_in_ready;
  mdr_prim_t      line_in;
  logic           tri_rec_valid;
  logic           tri_rec_ready;
  mdr_setup_rec_t tri_rec;
  logic           line_rec_valid;
  logic           line_rec_ready;
  mdr_setup_rec_t line_rec;
  logic           rec_valid;
  logic           rec_ready;
  mdr_setup_rec_t rec;
  logic           route_idle;
  logic           ts_idle;
  logic           ls_idle;

  mdr_setup_route #(
    .Cfg(Cfg)
  ) u_setup_route (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .prim_valid_i    (prim_valid),
    .prim_ready_o    (prim_ready),
    .prim_i          (prim),
    .tri_valid_o     (tri_in_valid),
    .tri_ready_i     (tri_in_ready),
    .tri_o           (tri_in),
    .line_valid_o    (line_in_valid),
    .line_ready_i    (line_in_ready),
    .line_o          (line_in),
    .tri_rec_valid_i (tri_rec_valid),
    .tri_rec_ready_o (tri_rec_ready),
    .tri_rec_i       (tri_rec),
    .line_rec_valid_i(line_rec_valid),
    .line_rec_ready_o(line_rec_ready),
    .line_rec_i      (line_rec),
    .rec_valid_o     (rec_valid),
    .rec_ready_i     (rec_ready),
    .rec_o           (rec),
    .idle_o          (route_idle)
  );

  mdr_tri_setup #(
    .Cfg(Cfg)
  ) u_tri_setup (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .abort_i     (abort),
    .pass_i      (pass),
    .prim_valid_i(tri_in_valid),
    .prim_ready_o(tri_in_ready),
    .prim_i      (tri_in),
    .rec_valid_o (tri_rec_valid),
    .rec_ready_i (tri_rec_ready),
    .rec_o       (tri_rec),
    .reject_o    (reject_inc[0]),
    .cull_o      (cull_inc[0]),
    .idle_o      (ts_idle)
  );

  mdr_line_setup #(
    .Cfg(Cfg)
  ) u_line_setup (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .abort_i     (abort),
    .pass_i      (pass),
    .prim_valid_i(line_in_valid),
    .prim_ready_o(line_in_ready),
    .prim_i      (line_in),
    .rec_valid_o (line_rec_valid),
    .rec_ready_i (line_rec_ready),
    .rec_o       (line_rec),
    .reject_o    (reject_inc[1]),
    .cull_o      (cull_inc[1]),
    .idle_o      (ls_idle)
  );

  // BINNER
  logic                  sched_ts_re;
  logic [TileIdxW-1:0]   sched_ts_idx;
  mdr_tile_state_t       sched_ts_rdata;
  logic                  sched_ts_clr;
  logic [TileIdxW-1:0]   sched_ts_clr_idx;
  logic                  bin_idle;

  mdr_binner #(
    .Cfg     (Cfg),
    .wr_req_t(mdr_wr_req_t),
    .wr_rsp_t(mdr_wr_rsp_t)
  ) u_binner (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .abort_i        (abort),
    .pass_i         (pass),
    .pass_start_i   (pass_start),
    .rec_valid_i    (rec_valid),
    .rec_ready_o    (rec_ready),
    .rec_i          (rec),
    .wr_req_o       (wr_req[WrBinner]),
    .wr_rsp_i       (wr_rsp[WrBinner]),
    .pool_ext_base_i(pool_ext_base),
    .pool_ext_end_i (pool_ext_end),
    .pool_arm_i     (pool_arm),
    .pool_stall_o   (pool_stall),
    .geom_done_o    (geom_done),
    .prims_o        (prims_binned),
    .ts_re_i        (sched_ts_re),
    .ts_idx_i       (sched_ts_idx),
    .ts_rdata_o     (sched_ts_rdata),
    .ts_clr_i       (sched_ts_clr),
    .ts_clr_idx_i   (sched_ts_clr_idx),
    .idle_o         (bin_idle)
  );

  // TILE SCHEDULER
  logic            tb_begin_valid;
  logic            tb_begin_ready;
  mdr_tb_begin_t   tb_begin;
  logic [1:0]      tb_half_ready;
  logic [1:0]      tb_half_free;
  logic            store_idle;
  logic            stok_valid_s;
  logic            stok_ready_s;
  mdr_sched_tok_t  stok_s;
  logic            plane_valid_s;
  logic            plane_ready_s;
  mdr_plane_beat_t plane_s;
  logic            stok_valid;
  logic            stok_ready;
  mdr_sched_tok_t  stok;
  logic            plane_valid;
  logic            plane_ready;
  mdr_plane_beat_t plane;
  logic            sched_idle;

  mdr_tile_sched #(
    .Cfg     (Cfg),
    .rd_req_t(mdr_rd_req_t),
    .rd_rsp_t(mdr_rd_rsp_t)
  ) u_tile_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .abort_i         (abort),
    .pass_i          (pass),
    .sig_pass_i      (sig_pass),
    .render_start_i  (render_start),
    .render_done_o   (render_done),
    .ts_re_o         (sched_ts_re),
    .ts_idx_o        (sched_ts_idx),
    .ts_rdata_i      (sched_ts_rdata),
    .ts_clr_o        (sched_ts_clr),
    .ts_clr_idx_o    (sched_ts_clr_idx),
    .bin_rd_req_o    (rd_req[RdBin]),
    .bin_rd_rsp_i    (rd_rsp[RdBin]),
    .rec_rd_req_o    (rd_req[RdRecord]),
    .rec_rd_rsp_i    (rd_rsp[RdRecord]),
    .dt_re_o         (dt_re),
    .dt_raddr_o      (dt_raddr),
    .dt_rdata_i      (dt_rdata),
    .tb_begin_valid_o(tb_begin_valid),
    .tb_begin_ready_i(tb_begin_ready),
    .tb_begin_o      (tb_begin),
    .tb_half_ready_i (tb_half_ready),
    .tb_half_free_i  (tb_half_free),
    .store_idle_i    (store_idle),
    .tok_valid_o     (stok_valid_s),
    .tok_ready_i     (stok_ready_s),
    .tok_o           (stok_s),
    .plane_valid_o   (plane_valid_s),
    .plane_ready_i   (plane_ready_s),
    .plane_o         (plane_s),
    .idle_o          (sched_idle)
  );

  // Register slices between the render units keep every ready path inside one unit
  mdr_skid #(
    .data_t(mdr_sched_tok_t)
  ) u_skid_sched (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (stok_valid_s),
    .in_ready_o (stok_ready_s),
    .in_data_i  (stok_s),
    .out_valid_o(stok_valid),
    .out_ready_i(stok_ready),
    .out_data_o (stok)
  );

  mdr_skid #(
    .data_t(mdr_plane_beat_t)
  ) u_skid_plane (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (plane_valid_s),
    .in_ready_o (plane_ready_s),
    .in_data_i  (plane_s),
    .out_valid_o(plane_valid),
    .out_ready_i(plane_ready),
    .out_data_o (plane)
  );

  // RASTERIZER
  logic      rtok_valid_s;
  logic      rtok_ready_s;
  mdr_rtok_t rtok_s;
  logic      rtok_valid;
  logic      rtok_ready;
  mdr_rtok_t rtok;
  // verilator lint_off UNUSEDSIGNAL
  // Tile window events are read by the testbench only
  logic                tile_win_open;
  logic [TileIdxW-1:0] tile_win_open_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic      rast_idle;
  logic      color_backlog;

  mdr_raster #(
    .Cfg(Cfg)
  ) u_raster (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .abort_i         (abort),
    .pass_i          (pass),
    .tok_valid_i     (stok_valid),
    .tok_ready_o     (stok_ready),
    .tok_i           (stok),
    .out_valid_o     (rtok_valid_s),
    .out_ready_i     (rtok_ready_s),
    .out_o           (rtok_s),
    .color_backlog_i (color_backlog),
    .tile_begin_o    (tile_win_open),
    .tile_begin_idx_o(tile_win_open_idx),
    .hiz_drop_o      (hiz_drop),
    .idle_o          (rast_idle)
  );

  mdr_skid #(
    .data_t(mdr_rtok_t)
  ) u_skid_raster (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (rtok_valid_s),
    .in_ready_o (rtok_ready_s),
    .in_data_i  (rtok_s),
    .out_valid_o(rtok_valid),
    .out_ready_i(rtok_ready),
    .out_data_o (rtok)
  );

  // INTERPOLATOR
  logic           ftok_valid_s;
  logic           ftok_ready_s;
  mdr_ftok_t      ftok_s;
  logic           ftok_valid;
  logic           ftok_ready;
  mdr_ftok_t      ftok;
  logic           attr_valid_s;
  logic           attr_ready_s;
  mdr_attr_quad_t attr_s;
  logic           attr_valid;
  logic           attr_ready;
  mdr_attr_quad_t attr;
  logic           interp_idle;

  mdr_interp #(
    .Cfg(Cfg)
  ) u_interp (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .tok_valid_i  (rtok_valid),
    .tok_ready_o  (rtok_ready),
    .tok_i        (rtok),
    .plane_valid_i(plane_valid),
    .plane_ready_o(plane_ready),
    .plane_i      (plane),
    .out_valid_o  (ftok_valid_s),
    .out_ready_i  (ftok_ready_s),
    .out_o        (ftok_s),
    .attr_valid_o (attr_valid_s),
    .attr_ready_i (attr_ready_s),
    .attr_o       (attr_s),
    .idle_o       (interp_idle)
  );

  mdr_skid #(
    .data_t(mdr_ftok_t)
  ) u_skid_interp (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (ftok_valid_s),
    .in_ready_o (ftok_ready_s),
    .in_data_i  (ftok_s),
    .out_valid_o(ftok_valid),
    .out_ready_i(ftok_ready),
    .out_data_o (ftok)
  );

  mdr_skid #(
    .data_t(mdr_attr_quad_t)
  ) u_skid_attr (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (attr_valid_s),
    .in_ready_o (attr_ready_s),
    .in_data_i  (attr_s),
    .out_valid_o(attr_valid),
    .out_ready_i(attr_ready),
    .out_data_o (attr)
  );

  // DEPTH AND STENCIL
  logic                                  dtok_valid_s;
  logic                                  dtok_ready_s;
  mdr_dtok_t                             dtok_s;
  logic                                  dtok_valid;
  logic                                  dtok_ready;
  mdr_dtok_t                             dtok;
  logic                                  late_req_valid_s;
  logic                                  late_req_ready_s;
  logic [SamplesPerQuad-1:0]             late_req_kill_s;
  logic                                  late_req_valid;
  logic                                  late_req_ready;
  logic [SamplesPerQuad-1:0]             late_req_kill;
  logic                                  late_rsp_valid_s;
  logic                                  late_rsp_ready_s;
  logic [SamplesPerQuad-1:0]             late_rsp_cov_s;
  logic                                  late_rsp_valid;
  logic                                  late_rsp_ready;
  logic [SamplesPerQuad-1:0]             late_rsp_cov;
  mdr_tb_rd_req_t [NumDepthLanes-1:0]    zb_rd_req;
  mdr_tb_rd_rsp_t [NumDepthLanes-1:0]    zb_rd_rsp;
  mdr_tb_wr_req_t [NumDepthLanes-1:0]    zb_wr_req;
  mdr_tb_wr_rsp_t [NumDepthLanes-1:0]    zb_wr_rsp;
  logic                                  depth_idle;

  mdr_depth #(
    .Cfg(Cfg)
  ) u_depth (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .abort_i         (abort),
    .pass_i          (pass),
    .tok_valid_i     (ftok_valid),
    .tok_ready_o     (ftok_ready),
    .tok_i           (ftok),
    .out_valid_o     (dtok_valid_s),
    .out_ready_i     (dtok_ready_s),
    .out_o           (dtok_s),
    .late_valid_i    (late_req_valid),
    .late_ready_o    (late_req_ready),
    .late_kill_i     (late_req_kill),
    .late_out_valid_o(late_rsp_valid_s),
    .late_out_ready_i(late_rsp_ready_s),
    .late_out_cov_o  (late_rsp_cov_s),
    .tb_rd_req_o     (zb_rd_req),
    .tb_rd_rsp_i     (zb_rd_rsp),
    .tb_wr_req_o     (zb_wr_req),
    .tb_wr_rsp_i     (zb_wr_rsp),
    .idle_o          (depth_idle)
  );

  mdr_skid #(
    .data_t(mdr_dtok_t)
  ) u_skid_depth (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (dtok_valid_s),
    .in_ready_o (dtok_ready_s),
    .in_data_i  (dtok_s),
    .out_valid_o(dtok_valid),
    .out_ready_i(dtok_ready),
    .out_data_o (dtok)
  );

  mdr_skid #(
    .data_t(logic [SamplesPerQuad-1:0])
  ) u_skid_late_req (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (late_req_valid_s),
    .in_ready_o (late_req_ready_s),
    .in_data_i  (late_req_kill_s),
    .out_valid_o(late_req_valid),
    .out_ready_i(late_req_ready),
    .out_data_o (late_req_kill)
  );

  mdr_skid #(
    .data_t(logic [SamplesPerQuad-1:0])
  ) u_skid_late_rsp (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .in_valid_i (late_rsp_valid_s),
    .in_ready_o (late_rsp_ready_s),
    .in_data_i  (late_rsp_cov_s),
    .out_valid_o(late_rsp_valid),
    .out_ready_i(late_rsp_ready),
    .out_data_o (late_rsp_cov)
  );

  // COLOR BACK END
  mdr_tb_rd_req_t cb_rd_req;
  mdr_tb_rd_rsp_t cb_rd_rsp;
  mdr_tb_wr_req_t cb_wr_req;
  mdr_tb_wr_rsp_t cb_wr_rsp;
  logic           tile_end_valid;
  logic           tile_end_ready;
  mdr_tile_info_t tile_end;
  logic           color_idle;

  mdr_color #(
    .Cfg(Cfg)
  ) u_color (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .abort_i         (abort),
    .pass_i          (pass),
    .tok_valid_i     (dtok_valid),
    .tok_ready_o     (dtok_ready),
    .tok_i           (dtok),
    .attr_valid_i    (attr_valid),
    .attr_ready_o    (attr_ready),
    .attr_i          (attr),
    .sh_out_valid_o  (sh_out_valid_c),
    .sh_out_ready_i  (sh_out_ready_c),
    .sh_out_o        (sh_out_c),
    .sh_ret_valid_i  (sh_ret_valid_c),
    .sh_ret_ready_o  (sh_ret_ready_c),
    .sh_ret_i        (sh_ret_c),
    .late_valid_o    (late_req_valid_s),
    .late_ready_i    (late_req_ready_s),
    .late_kill_o     (late_req_kill_s),
    .late_in_valid_i (late_rsp_valid),
    .late_in_ready_o (late_rsp_ready),
    .late_in_cov_i   (late_rsp_cov),
    .tb_rd_req_o     (cb_rd_req),
    .tb_rd_rsp_i     (cb_rd_rsp),
    .tb_wr_req_o     (cb_wr_req),
    .tb_wr_rsp_i     (cb_wr_rsp),
    .tile_end_valid_o(tile_end_valid),
    .tile_end_ready_i(tile_end_ready),
    .tile_end_o      (tile_end),
    .backlog_o       (color_backlog),
    .idle_o          (color_idle)
  );

  // TILE BUFFER
  logic tb_idle;

  mdr_tile_buf #(
    .Cfg     (Cfg),
    .rd_req_t(mdr_rd_req_t),
    .rd_rsp_t(mdr_rd_rsp_t),
    .wr_req_t(mdr_wr_req_t),
    .wr_rsp_t(mdr_wr_rsp_t)
  ) u_tile_buf (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .abort_i          (abort),
    .pass_i           (pass),
    .pass_start_i     (pass_start),
    .sig_pass_i       (sig_pass),
    .sig_o            (sig_values),
    .sig_busy_o       (sig_busy),
    .begin_valid_i    (tb_begin_valid),
    .begin_ready_o    (tb_begin_ready),
    .begin_i          (tb_begin),
    .half_ready_o     (tb_half_ready),
    .half_free_o      (tb_half_free),
    .zb_rd_req_i      (zb_rd_req),
    .zb_rd_rsp_o      (zb_rd_rsp),
    .zb_wr_req_i      (zb_wr_req),
    .zb_wr_rsp_o      (zb_wr_rsp),
    .cb_rd_req_i      (cb_rd_req),
    .cb_rd_rsp_o      (cb_rd_rsp),
    .cb_wr_req_i      (cb_wr_req),
    .cb_wr_rsp_o      (cb_wr_rsp),
    .tile_end_valid_i (tile_end_valid),
    .tile_end_ready_o (tile_end_ready),
    .tile_end_i       (tile_end),
    .load_rd_req_o    (rd_req[RdLoad]),
    .load_rd_rsp_i    (rd_rsp[RdLoad]),
    .store_wr_req_o   (wr_req[WrStore]),
    .store_wr_rsp_i   (wr_rsp[WrStore]),
    .tile_stored_o    (tile_stored),
    .tile_stored_idx_o(tile_stored_idx),
    .store_idle_o     (store_idle),
    .idle_o           (tb_idle)
  );

  // TILE WINDOW EVENTS
  // Observed by the testbench for the per-tile render bound
  // verilator lint_off UNUSEDSIGNAL
  logic                tile_win_close;
  logic [TileIdxW-1:0] tile_win_close_idx;
  // verilator lint_on UNUSEDSIGNAL

  assign tile_win_close     = tile_end_valid && tile_end_ready;
  assign tile_win_close_idx = tile_end.index;

  assign units_idle = arb_idle && pa_idle && route_idle && ts_idle && ls_idle && bin_idle &&
                      sched_idle && rast_idle && interp_idle && depth_idle && color_idle &&
                      tb_idle && ports_idle && !stok_valid && !plane_valid && !rtok_valid &&
                      !ftok_valid && !attr_valid && !dtok_valid && !late_req_valid &&
                      !late_rsp_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked from the second clock edge in reset, because a simulator clears the flops at the reset's
  // edge and a start in a random state without that edge is cleared only by the first clock.
  a_rst_quiet : assert property (@(posedge clk_i) !rst_n ##1 !rst_n |->
    !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid &&
    !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !sh_out_valid && !sh_ret_ready);
  a_axi_4k_ar : assert property (@(posedge clk_i) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_araddr[11:4] + m_axi_arlen) < 9'h100);
  a_axi_4k_aw : assert property (@(posedge clk_i) disable iff (!rst_n)
    m_axi_awvalid |-> (m_axi_awaddr[11:4] + m_axi_awlen) < 9'h100);
  a_axi_len : assert property (@(posedge clk_i) disable iff (!rst_n)
    (m_axi_arvalid |-> m_axi_arlen < 8'd16) and (m_axi_awvalid |-> m_axi_awlen < 8'd16));

  // COVER POINTS
  c_pool_stall : cover property (@(posedge clk_i) disable iff (!rst_n)
    $rose(pool_stall));
  c_pool_arm : cover property (@(posedge clk_i) disable iff (!rst_n)
    pool_stall && pool_arm);
  c_abort_busy : cover property (@(posedge clk_i) disable iff (!rst_n)
    $rose(abort) && !units_idle);
  c_abort_shading : cover property (@(posedge clk_i) disable iff (!rst_n)
    abort && sh_ret_valid);
  c_bus_error : cover property (@(posedge clk_i) disable iff (!rst_n)
    bus_err);
  c_both_halves_busy : cover property (@(posedge clk_i) disable iff (!rst_n)
    tb_half_free == 2'b00);
  c_store_under_render : cover property (@(posedge clk_i) disable iff (!rst_n)
    !store_idle && rtok_valid);
  c_return_stall_in_store : cover property (@(posedge clk_i) disable iff (!rst_n)
    sh_ret_valid && !sh_ret_ready && !store_idle);
  c_shading_backpressure : cover property (@(posedge clk_i) disable iff (!rst_n)
    sh_out_valid && !sh_out_ready);
  c_memory_backpressure : cover property (@(posedge clk_i) disable iff (!rst_n)
    (m_axi_arvalid && !m_axi_arready) || (m_axi_wvalid && !m_axi_wready));
  c_tile_overlap : cover property (@(posedge clk_i) disable iff (!rst_n)
    tile_win_open && (tile_win_open_idx != tile_win_close_idx) && !tile_win_close);
  c_late_depth : cover property (@(posedge clk_i) disable iff (!rst_n)
    late_req_valid && late_req_ready);
  c_sig_abort : cover property (@(posedge clk_i) disable iff (!rst_n)
    $rose(abort) && (sig_pass.enable != '0));
`endif

endmodule
