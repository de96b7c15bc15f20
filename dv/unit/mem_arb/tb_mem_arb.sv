// Test wrapper of the memory arbiter with flat client ports and an AXI4 port by name.
module tb_mem_arb
  import mdr_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  input  logic [NumRdClients*AddrW-1:0]   rd_ar_addr,
  input  logic [NumRdClients*4-1:0]       rd_ar_len,
  input  logic [NumRdClients-1:0]         rd_ar_valid,
  output logic [NumRdClients-1:0]         rd_ar_ready,
  output logic [NumRdClients-1:0]         rd_r_valid,
  output logic [NumRdClients-1:0]         rd_r_last,
  output logic [NumRdClients-1:0]         rd_r_err,
  output logic [DataW-1:0]                rd_r_data,

  input  logic [NumWrClients*AddrW-1:0]   wr_aw_addr,
  input  logic [NumWrClients*4-1:0]       wr_aw_len,
  input  logic [NumWrClients-1:0]         wr_aw_valid,
  output logic [NumWrClients-1:0]         wr_aw_ready,
  input  logic [NumWrClients*DataW-1:0]   wr_w_data,
  input  logic [NumWrClients-1:0]         wr_w_last,
  input  logic [NumWrClients-1:0]         wr_w_valid,
  output logic [NumWrClients-1:0]         wr_w_ready,
  output logic [NumWrClients-1:0]         wr_b_valid,
  output logic [NumWrClients-1:0]         wr_b_err,

  output logic                            bus_err,
  output logic [AddrW-1:0]                bus_err_addr,
  output logic [3:0]                      bus_err_client,
  output logic                            idle,

  output logic [AxiIdW-1:0]               m_axi_awid,
  output logic [AddrW-1:0]                m_axi_awaddr,
  output logic [7:0]                      m_axi_awlen,
  output logic [2:0]                      m_axi_awsize,
  output logic [1:0]                      m_axi_awburst,
  output logic                            m_axi_awvalid,
  input  logic                            m_axi_awready,
  output logic [DataW-1:0]                m_axi_wdata,
  output logic [StrbW-1:0]                m_axi_wstrb,
  output logic                            m_axi_wlast,
  output logic                            m_axi_wvalid,
  input  logic                            m_axi_wready,
  input  logic [AxiIdW-1:0]               m_axi_bid,
  input  logic [1:0]                      m_axi_bresp,
  input  logic                            m_axi_bvalid,
  output logic                            m_axi_bready,
  output logic [AxiIdW-1:0]               m_axi_arid,
  output logic [AddrW-1:0]                m_axi_araddr,
  output logic [7:0]                      m_axi_arlen,
  output logic [2:0]                      m_axi_arsize,
  output logic [1:0]                      m_axi_arburst,
  output logic                            m_axi_arvalid,
  input  logic                            m_axi_arready,
  input  logic [AxiIdW-1:0]               m_axi_rid,
  input  logic [DataW-1:0]                m_axi_rdata,
  input  logic [1:0]                      m_axi_rresp,
  input  logic                            m_axi_rlast,
  input  logic                            m_axi_rvalid,
  output logic                            m_axi_rready
);

  mdr_rd_req_t [NumRdClients-1:0] rd_req;
  mdr_rd_rsp_t [NumRdClients-1:0] rd_rsp;
  mdr_wr_req_t [NumWrClients-1:0] wr_req;
  mdr_wr_rsp_t [NumWrClients-1:0] wr_rsp;
  mdr_axi_req_t                   axi_req;
  mdr_axi_rsp_t                   axi_rsp;

  for (genvar i = 0; i < NumRdClients; i++) begin : g_rd
    assign rd_req[i].ar_addr  = rd_ar_addr[i*AddrW+:AddrW];
    assign rd_req[i].ar_len   = rd_ar_len[i*4+:4];
    assign rd_req[i].ar_valid = rd_ar_valid[i];
    assign rd_ar_ready[i]     = rd_rsp[i].ar_ready;
    assign rd_r_valid[i]      = rd_rsp[i].r_valid;
    assign rd_r_last[i]       = rd_rsp[i].r_last;
    assign rd_r_err[i]        = rd_rsp[i].r_err;
  end
  assign rd_r_data = rd_rsp[0].r_data;

  for (genvar i = 0; i < NumWrClients; i++) begin : g_wr
    assign wr_req[i].aw_addr  = wr_aw_addr[i*AddrW+:AddrW];
    assign wr_req[i].aw_len   = wr_aw_len[i*4+:4];
    assign wr_req[i].aw_valid = wr_aw_valid[i];
    assign wr_req[i].w_data   = wr_w_data[i*DataW+:DataW];
    assign wr_req[i].w_strb   = '1;
    assign wr_req[i].w_last   = wr_w_last[i];
    assign wr_req[i].w_valid  = wr_w_valid[i];
    assign wr_aw_ready[i]     = wr_rsp[i].aw_ready;
    assign wr_w_ready[i]      = wr_rsp[i].w_ready;
    assign wr_b_valid[i]      = wr_rsp[i].b_valid;
    assign wr_b_err[i]        = wr_rsp[i].b_err;
  end

  mdr_mem_arb #(
    .Cfg(MdrDefaultCfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_req_i        (rd_req),
    .rd_rsp_o        (rd_rsp),
    .wr_req_i        (wr_req),
    .wr_rsp_o        (wr_rsp),
    .axi_req_o       (axi_req),
    .axi_rsp_i       (axi_rsp),
    .bus_err_o       (bus_err),
    .bus_err_addr_o  (bus_err_addr),
    .bus_err_client_o(bus_err_client),
    .idle_o          (idle)
  );

  assign m_axi_awid    = axi_req.aw_id;
  assign m_axi_awaddr  = axi_req.aw_addr;
  assign m_axi_awlen   = axi_req.aw_len;
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awvalid = axi_req.aw_valid;
  assign m_axi_wdata   = axi_req.w_data;
  assign m_axi_wstrb   = axi_req.w_strb;
  assign m_axi_wlast   = axi_req.w_last;
  assign m_axi_wvalid  = axi_req.w_valid;
  assign m_axi_bready  = axi_req.b_ready;
  assign m_axi_arid    = axi_req.ar_id;
  assign m_axi_araddr  = axi_req.ar_addr;
  assign m_axi_arlen   = axi_req.ar_len;
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arvalid = axi_req.ar_valid;
  assign m_axi_rready  = axi_req.r_ready;

  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready  = m_axi_wready;
  assign axi_rsp.b_id     = m_axi_bid;
  assign axi_rsp.b_resp   = m_axi_bresp;
  assign axi_rsp.b_valid  = m_axi_bvalid;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r_id     = m_axi_rid;
  assign axi_rsp.r_data   = m_axi_rdata;
  assign axi_rsp.r_resp   = m_axi_rresp;
  assign axi_rsp.r_last   = m_axi_rlast;
  assign axi_rsp.r_valid  = m_axi_rvalid;

endmodule
