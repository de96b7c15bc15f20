// Memory arbiter: six read and three write clients onto one AXI4 manager port.
module mdr_mem_arb
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg       = MdrDefaultCfg,
  parameter type      rd_req_t  = mdr_rd_req_t,
  parameter type      rd_rsp_t  = mdr_rd_rsp_t,
  parameter type      wr_req_t  = mdr_wr_req_t,
  parameter type      wr_rsp_t  = mdr_wr_rsp_t,
  parameter type      axi_req_t = mdr_axi_req_t,
  parameter type      axi_rsp_t = mdr_axi_rsp_t
) (
  input  logic                       clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset also feeds the reset-quiet assertion as data.
  input  logic                       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  rd_req_t [NumRdClients-1:0] rd_req_i,
  output rd_rsp_t [NumRdClients-1:0] rd_rsp_o,
  input  wr_req_t [NumWrClients-1:0] wr_req_i,
  output wr_rsp_t [NumWrClients-1:0] wr_rsp_o,
  output axi_req_t                   axi_req_o,
  input  axi_rsp_t                   axi_rsp_i,
  output logic                       bus_err_o,
  output logic [AddrW-1:0]           bus_err_addr_o,
  output logic [3:0]                 bus_err_client_o,  // {is_write, id}
  output logic                       wr_err_pending_o,  // a write error until it is on bus_err_o
  output logic                       idle_o
);

  localparam int unsigned RdIdW = $clog2(NumRdClients);
  localparam int unsigned WrIdW = $clog2(NumWrClients);

  logic             rd_err;
  logic [AddrW-1:0] rd_err_addr;
  logic [RdIdW-1:0] rd_err_id;
  logic             rd_idle;
  logic             wr_err;
  logic [AddrW-1:0] wr_err_addr;
  logic [WrIdW-1:0] wr_err_id;
  logic             wr_idle;

  // READS
  mdr_mem_arb_rd #(
    .Cfg     (Cfg),
    .rd_req_t(rd_req_t),
    .rd_rsp_t(rd_rsp_t)
  ) u_rd (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd_req_i  (rd_req_i),
    .rd_rsp_o  (rd_rsp_o),
    .ar_id_o   (axi_req_o.ar_id),
    .ar_addr_o (axi_req_o.ar_addr),
    .ar_len_o  (axi_req_o.ar_len),
    .ar_valid_o(axi_req_o.ar_valid),
    .ar_ready_i(axi_rsp_i.ar_ready),
    .r_id_i    (axi_rsp_i.r_id),
    .r_data_i  (axi_rsp_i.r_data),
    .r_resp_i  (axi_rsp_i.r_resp),
    .r_last_i  (axi_rsp_i.r_last),
    .r_valid_i (axi_rsp_i.r_valid),
    .r_ready_o (axi_req_o.r_ready),
    .err_o     (rd_err),
    .err_addr_o(rd_err_addr),
    .err_id_o  (rd_err_id),
    .idle_o    (rd_idle)
  );

  // WRITES
  mdr_mem_arb_wr #(
    .Cfg     (Cfg),
    .wr_req_t(wr_req_t),
    .wr_rsp_t(wr_rsp_t)
  ) u_wr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_req_i  (wr_req_i),
    .wr_rsp_o  (wr_rsp_o),
    .aw_id_o   (axi_req_o.aw_id),
    .aw_addr_o (axi_req_o.aw_addr),
    .aw_len_o  (axi_req_o.aw_len),
    .aw_valid_o(axi_req_o.aw_valid),
    .aw_ready_i(axi_rsp_i.aw_ready),
    .w_data_o  (axi_req_o.w_data),
    .w_strb_o  (axi_req_o.w_strb),
    .w_last_o  (axi_req_o.w_last),
    .w_valid_o (axi_req_o.w_valid),
    .w_ready_i (axi_rsp_i.w_ready),
    .b_id_i    (axi_rsp_i.b_id),
    .b_resp_i  (axi_rsp_i.b_resp),
    .b_valid_i (axi_rsp_i.b_valid),
    .b_ready_o (axi_req_o.b_ready),
    .err_o     (wr_err),
    .err_addr_o(wr_err_addr),
    .err_id_o  (wr_err_id),
    .idle_o    (wr_idle)
  );

  // BUS ERROR REPORT
  // A write error that meets a read error waits one cycle in its own register.
  logic             wr_err_held_q;
  logic [AddrW-1:0] wr_err_addr_q;
  logic [WrIdW-1:0] wr_err_id_q;
  logic             bus_err_q;
  logic [AddrW-1:0] bus_err_addr_q;
  logic [3:0]       bus_err_client_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_err_held_q <= 1'b0;
      bus_err_q     <= 1'b0;
    end else begin
      bus_err_q     <= rd_err || wr_err || wr_err_held_q;
      wr_err_held_q <= rd_err && (wr_err || wr_err_held_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_err) begin
      wr_err_addr_q <= wr_err_addr;
      wr_err_id_q   <= wr_err_id;
    end
    if (rd_err) begin
      bus_err_addr_q   <= rd_err_addr;
      bus_err_client_q <= {1'b0, 3'(rd_err_id)};
    end else if (wr_err_held_q) begin
      bus_err_addr_q   <= wr_err_addr_q;
      bus_err_client_q <= {1'b1, 3'(wr_err_id_q)};
    end else begin
      bus_err_addr_q   <= wr_err_addr;
      bus_err_client_q <= {1'b1, 3'(wr_err_id)};
    end
  end

  assign bus_err_o        = bus_err_q;
  assign bus_err_addr_o   = bus_err_addr_q;
  assign bus_err_client_o = bus_err_client_q;
  assign wr_err_pending_o = wr_err || wr_err_held_q || (bus_err_q && bus_err_client_q[3]);
  assign idle_o           = rd_idle && wr_idle && !wr_err_held_q && !bus_err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !axi_req_o.ar_valid && !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.r_ready &&
    !axi_req_o.b_ready);
  a_no_4k_ar : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid |-> ({1'b0, axi_req_o.ar_addr[11:4]} + 9'(axi_req_o.ar_len)) < 9'h100);
  a_no_4k_aw : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> ({1'b0, axi_req_o.aw_addr[11:4]} + 9'(axi_req_o.aw_len)) < 9'h100);
`endif

endmodule
