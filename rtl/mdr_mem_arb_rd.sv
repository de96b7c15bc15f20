// Read half of the memory arbiter: AR arbitration, R routing by ID and read error capture.
module mdr_mem_arb_rd
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg      = MdrDefaultCfg,
  parameter type      rd_req_t = mdr_rd_req_t,
  parameter type      rd_rsp_t = mdr_rd_rsp_t,
  localparam int unsigned IdW  = $clog2(NumRdClients),
  localparam int unsigned IdSpan = 1 << IdW
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  rd_req_t [NumRdClients-1:0]     rd_req_i,
  output rd_rsp_t [NumRdClients-1:0]     rd_rsp_o,

  // AR and R channels
  output logic [AxiIdW-1:0]              ar_id_o,
  output logic [AddrW-1:0]               ar_addr_o,
  output logic [7:0]                     ar_len_o,
  output logic                           ar_valid_o,
  input  logic                           ar_ready_i,
  input  logic [AxiIdW-1:0]              r_id_i,
  input  logic [DataW-1:0]               r_data_i,
  input  logic [1:0]                     r_resp_i,
  input  logic                           r_last_i,
  input  logic                           r_valid_i,
  output logic                           r_ready_o,

  output logic                           err_o,
  output logic [AddrW-1:0]               err_addr_o,
  output logic [IdW-1:0]                 err_id_o,
  output logic                           idle_o
);

  localparam int unsigned Slots = Cfg.RdOutstanding;

  // Record and bin-list reads first, tile loads last, round robin inside each group
  localparam logic [NumRdClients-1:0] HighGroup = (1 << RdRecord) | (1 << RdBin);
  localparam logic [NumRdClients-1:0] LowGroup  = (1 << RdLoad);
  localparam logic [NumRdClients-1:0] MidGroup  = ~(HighGroup | LowGroup);

  logic [NumRdClients-1:0] req;
  logic [NumRdClients-1:0] cand;
  logic [NumRdClients-1:0] cand_after;
  logic [IdW-1:0]          pick;
  rd_req_t [IdSpan-1:0]    req_all;      // client requests padded to every index value
  logic [IdW-1:0]          last_q;
  logic                    slots_full;
  logic                    slots_empty;
  logic                    issue;

  logic [AxiIdW-1:0]       ar_id_q;
  logic [AddrW-1:0]        ar_addr_q;
  logic [3:0]              ar_len_q;
  logic                    ar_valid_q;
  logic                    r_ready_q;

  logic                    r_valid_q;
  logic [IdW-1:0]          r_id_q;
  logic [DataW-1:0]        r_data_q;
  logic                    r_err_q;
  logic                    r_last_q;
  logic [IdSpan-1:0]       burst_err_q;  // one per value of the client index
  logic                    head_valid;
  logic [AddrW-1:0]        head_addr;
  logic                    err_q;
  logic [AddrW-1:0]        err_addr_q;
  logic [IdW-1:0]          err_id_q;

  // ARBITRATION
  always_comb begin
    for (int i = 0; i < NumRdClients; i++) begin
      req[i] = rd_req_i[i].ar_valid;
    end
    if (|(req & HighGroup)) begin
      cand = req & HighGroup;
    end else if (|(req & MidGroup)) begin
      cand = req & MidGroup;
    end else begin
      cand = req & LowGroup;
    end
    cand_after = cand & ~((NumRdClients'(2'd2) << last_q) - NumRdClients'(1'b1));
    pick = '0;
    for (int i = NumRdClients - 1; i >= 0; i--) begin
      if (cand[i]) begin
        pick = IdW'(i);
      end
    end
    if (|cand_after) begin
      for (int i = NumRdClients - 1; i >= 0; i--) begin
        if (cand_after[i]) begin
          pick = IdW'(i);
        end
      end
    end
  end

  // r_ready_q doubles as the out-of-reset flag for every ready toward the clients
  assign issue = r_ready_q && |req && !slots_full && (!ar_valid_q || ar_ready_i);

  // AR REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      last_q     <= '0;
      r_ready_q  <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      if (issue) begin
        ar_valid_q <= 1'b1;
        last_q     <= pick;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_id_q   <= AxiIdW'(pick);
      ar_addr_q <= req_all[pick].ar_addr;
      ar_len_q  <= req_all[pick].ar_len;
    end
  end

  assign ar_id_o    = ar_id_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_len_o   = {4'd0, ar_len_q};
  assign ar_valid_o = ar_valid_q;
  assign r_ready_o  = r_ready_q;

  // OUTSTANDING BURSTS
  mdr_mem_arb_track #(
    .NumIds(NumRdClients),
    .Slots (Slots)
  ) u_track (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .issue_i     (issue),
    .issue_id_i  (pick),
    .issue_addr_i(req_all[pick].ar_addr),
    .full_o      (slots_full),
    .done_i      (r_valid_q && r_last_q),
    .head_id_i   (r_id_q),
    .head_valid_o(head_valid),
    .head_addr_o (head_addr),
    .empty_o     (slots_empty)
  );

  // R REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      r_id_q   <= IdW'(r_id_i);
      r_data_q <= r_data_i;
      r_err_q  <= r_resp_i[1];
      r_last_q <= r_last_i;
    end
  end

  // R ROUTING
  for (genvar i = 0; i < NumRdClients; i++) begin : g_rsp
    assign rd_rsp_o[i].ar_ready = issue && (pick == IdW'(i));
    assign rd_rsp_o[i].r_valid  = r_valid_q && (r_id_q == IdW'(i));
    assign rd_rsp_o[i].r_data   = r_data_q;
    assign rd_rsp_o[i].r_err    = r_err_q;
    assign rd_rsp_o[i].r_last   = r_last_q;
  end

  // Indices past the last client read zero, so every select stays in range
  always_comb begin
    req_all                   = '0;
    req_all[NumRdClients-1:0] = rd_req_i;
  end

  // ERROR CAPTURE
  // Only the first failing beat of a burst is reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_err_q <= '0;
      err_q       <= 1'b0;
    end else begin
      err_q <= r_valid_q && r_err_q && !burst_err_q[r_id_q];
      if (r_valid_q) begin
        burst_err_q[r_id_q] <= r_err_q && !r_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      err_addr_q <= head_addr;
      err_id_q   <= r_id_q;
    end
  end

  assign err_o      = err_q;
  assign err_addr_o = err_addr_q;
  assign err_id_o   = err_id_q;
  assign idle_o     = slots_empty && !ar_valid_q && !r_valid_q;

  // EXOKAY and OKAY are not told apart
  logic unused_resp;
  assign unused_resp = r_resp_i[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic unused_head_valid;
  assign unused_head_valid = head_valid;

  for (genvar i = 0; i < NumRdClients; i++) begin : g_client_checks
    a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i[i].ar_valid && !rd_rsp_o[i].ar_ready |=> rd_req_i[i].ar_valid);
    a_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i[i].ar_valid && !rd_rsp_o[i].ar_ready |=>
      $stable(rd_req_i[i].ar_addr) && $stable(rd_req_i[i].ar_len));
    a_no_4k_cross : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i[i].ar_valid |->
      ({1'b0, rd_req_i[i].ar_addr[11:4]} + 9'(rd_req_i[i].ar_len)) < 9'h100);
    a_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i[i].ar_valid |-> rd_req_i[i].ar_addr[3:0] == 4'd0);
  end
  a_axi_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_addr_o) && $stable(ar_id_o) &&
    $stable(ar_len_o));
  a_axi_len : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> ar_len_o < 8'd16);
  a_rid_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i |-> 32'(r_id_i) < NumRdClients);
  a_r_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q |-> head_valid);
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !ar_valid_o && !r_ready_o);
`endif

endmodule
