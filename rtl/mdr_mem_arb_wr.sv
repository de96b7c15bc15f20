// Write half of the memory arbiter: AW arbitration, W beats in grant order, B routing by ID.
module mdr_mem_arb_wr
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      wr_req_t = mdr_wr_req_t,
  parameter type      wr_rsp_t = mdr_wr_rsp_t,
  localparam int unsigned IdW  = $clog2(NumWrClients),
  localparam int unsigned IdSpan = 1 << IdW
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  wr_req_t [NumWrClients-1:0]     wr_req_i,
  output wr_rsp_t [NumWrClients-1:0]     wr_rsp_o,

  // AW, W and B channels
  output logic [AxiIdW-1:0]              aw_id_o,
  output logic [AddrW-1:0]               aw_addr_o,
  output logic [7:0]                     aw_len_o,
  output logic                           aw_valid_o,
  input  logic                           aw_ready_i,
  output logic [DataW-1:0]               w_data_o,
  output logic [StrbW-1:0]               w_strb_o,
  output logic                           w_last_o,
  output logic                           w_valid_o,
  input  logic                           w_ready_i,
  input  logic [AxiIdW-1:0]              b_id_i,
  input  logic [1:0]                     b_resp_i,
  input  logic                           b_valid_i,
  output logic                           b_ready_o,

  output logic                           err_o,
  output logic [AddrW-1:0]               err_addr_o,
  output logic [IdW-1:0]                 err_id_o,
  output logic                           idle_o
);

  localparam int unsigned Slots  = Cfg.WrOutstanding;
  localparam int unsigned CountW = $clog2(Slots + 1);

  logic [NumWrClients-1:0] req;
  logic [NumWrClients-1:0] req_after;
  logic [IdW-1:0]          pick;
  wr_req_t [IdSpan-1:0]    req_all;      // client requests padded to every index value
  logic [IdW-1:0]          last_q;
  logic                    slots_full;
  logic                    slots_empty;
  logic                    issue;
  logic                    run_q;

  logic [AxiIdW-1:0]       aw_id_q;
  logic [AddrW-1:0]        aw_addr_q;
  logic [3:0]              aw_len_q;
  logic                    aw_valid_q;

  logic                    order_ready;
  logic                    order_valid;
  logic [IdW-1:0]          order_head;
  logic [CountW-1:0]       order_count;
  logic                    w_take;
  logic [DataW-1:0]        w_data_q;
  logic [StrbW-1:0]        w_strb_q;
  logic                    w_last_q;
  logic                    w_valid_q;

  logic                    b_valid_q;
  logic [IdW-1:0]          b_id_q;
  logic                    b_err_q;
  logic                    head_valid;
  logic [AddrW-1:0]        head_addr;
  logic                    err_q;
  logic [AddrW-1:0]        err_addr_q;
  logic [IdW-1:0]          err_id_q;

  // AW ARBITRATION
  always_comb begin
    for (int i = 0; i < NumWrClients; i++) begin
      req[i] = wr_req_i[i].aw_valid;
    end
    req_after = req & ~((NumWrClients'(2'd2) << last_q) - NumWrClients'(1'b1));
    pick = '0;
    for (int i = NumWrClients - 1; i >= 0; i--) begin
      if (req[i]) begin
        pick = IdW'(i);
      end
    end
    if (|req_after) begin
      for (int i = NumWrClients - 1; i >= 0; i--) begin
        if (req_after[i]) begin
          pick = IdW'(i);
        end
      end
    end
  end

  assign issue = run_q && |req && !slots_full && order_ready && (!aw_valid_q || aw_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      aw_valid_q <= 1'b0;
      last_q     <= '0;
    end else begin
      run_q <= 1'b1;
      if (issue) begin
        aw_valid_q <= 1'b1;
        last_q     <= pick;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      aw_id_q   <= AxiIdW'(pick);
      aw_addr_q <= req_all[pick].aw_addr;
      aw_len_q  <= req_all[pick].aw_len;
    end
  end

  assign aw_id_o    = aw_id_q;
  assign aw_addr_o  = aw_addr_q;
  assign aw_len_o   = {4'd0, aw_len_q};
  assign aw_valid_o = aw_valid_q;

  // W ORDER
  mdr_fifo #(
    .data_t(logic [IdW-1:0]),
    .Depth (Slots)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (issue),
    .in_ready_o (order_ready),
    .in_data_i  (pick),
    .out_valid_o(order_valid),
    .out_ready_i(w_take && req_all[order_head].w_last),
    .out_data_o (order_head),
    .count_o    (order_count)
  );

  // Indices past the last client read zero, so every select stays in range
  always_comb begin
    req_all                   = '0;
    req_all[NumWrClients-1:0] = wr_req_i;
  end

  assign w_take = order_valid && req_all[order_head].w_valid && (!w_valid_q || w_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_take) begin
      w_valid_q <= 1'b1;
    end else if (w_ready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      w_data_q <= req_all[order_head].w_data;
      w_strb_q <= req_all[order_head].w_strb;
      w_last_q <= req_all[order_head].w_last;
    end
  end

  assign w_data_o  = w_data_q;
  assign w_strb_o  = w_strb_q;
  assign w_last_o  = w_last_q;
  assign w_valid_o = w_valid_q;

  // OUTSTANDING BURSTS
  mdr_mem_arb_track #(
    .NumIds(NumWrClients),
    .Slots (Slots)
  ) u_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .issue_i     (issue),
    .issue_id_i  (pick),
    .issue_addr_i(req_all[pick].aw_addr),
    .full_o      (slots_full),
    .done_i      (b_valid_q),
    .head_id_i   (b_id_q),
    .head_valid_o(head_valid),
    .head_addr_o (head_addr),
    .empty_o     (slots_empty)
  );

  // B REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      err_q     <= 1'b0;
    end else begin
      b_valid_q <= b_valid_i && run_q;
      err_q     <= b_valid_q && b_err_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      b_id_q  <= IdW'(b_id_i);
      b_err_q <= b_resp_i[1];
    end
    if (b_valid_q) begin
      err_addr_q <= head_addr;
      err_id_q   <= b_id_q;
    end
  end

  assign b_ready_o = run_q;

  // CLIENT RESPONSES
  for (genvar i = 0; i < NumWrClients; i++) begin : g_rsp
    assign wr_rsp_o[i].aw_ready = issue && (pick == IdW'(i));
    assign wr_rsp_o[i].w_ready  = w_take && (order_head == IdW'(i));
    assign wr_rsp_o[i].b_valid  = b_valid_q && (b_id_q == IdW'(i));
    assign wr_rsp_o[i].b_err    = b_err_q;
  end

  assign err_o      = err_q;
  assign err_addr_o = err_addr_q;
  assign err_id_o   = err_id_q;
  assign idle_o     = slots_empty && !aw_valid_q && !w_valid_q && !order_valid && !b_valid_q;

  // EXOKAY and OKAY are not told apart
  logic unused_resp;
  assign unused_resp = b_resp_i[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic unused_head_valid;
  logic unused_order_count;
  assign unused_head_valid  = head_valid;
  assign unused_order_count = ^order_count;

  for (genvar i = 0; i < NumWrClients; i++) begin : g_client_checks
    a_aw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_i[i].aw_valid && !wr_rsp_o[i].aw_ready |=> wr_req_i[i].aw_valid &&
      $stable(wr_req_i[i].aw_addr) && $stable(wr_req_i[i].aw_len));
    a_w_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_i[i].w_valid && !wr_rsp_o[i].w_ready |=> wr_req_i[i].w_valid &&
      $stable(wr_req_i[i].w_data) && $stable(wr_req_i[i].w_last));
    a_no_4k_cross : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_i[i].aw_valid |->
      ({1'b0, wr_req_i[i].aw_addr[11:4]} + 9'(wr_req_i[i].aw_len)) < 9'h100);
    a_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_i[i].aw_valid |-> wr_req_i[i].aw_addr[3:0] == 4'd0);
  end
  a_axi_aw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_addr_o) && $stable(aw_id_o) &&
    $stable(aw_len_o));
  a_axi_w_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_data_o) && $stable(w_last_o));
  a_axi_len : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> aw_len_o < 8'd16);
  a_bid_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i |-> 32'(b_id_i) < NumWrClients);
  a_b_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_q |-> head_valid);
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !aw_valid_o && !w_valid_o &&
    !b_ready_o);
`endif

endmodule
