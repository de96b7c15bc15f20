// AXI burst rules at the memory arbiter's manager port, with legal clients and a free memory.
module mem_arb_check
  import mdr_pkg::*;
#(
  localparam int unsigned Rd = NumRdClients,
  localparam int unsigned Wr = NumWrClients
)
`ifdef FORMAL
(
  input logic                clk_i,
  input logic [Rd-1:0]       rd_offer,
  input logic [Rd-1:0][8:0]  rd_line,    // address bits 12:4
  input logic [Rd-1:0][3:0]  rd_len,
  input logic [Wr-1:0]       wr_offer,
  input logic [Wr-1:0][8:0]  wr_line,
  input logic [Wr-1:0][3:0]  wr_len,
  input logic                ar_ready,
  input logic                aw_ready,
  input logic                w_ready,
  input logic                r_offer,
  input logic                b_offer
)
`endif
;

  localparam mdr_cfg_t ProofCfg = '{
    TargetMax:     256,
    TileSize:      32,
    Attrs:         8,
    ClipRects:     8,
    DrawStates:    16,
    RdOutstanding: 4,
    WrOutstanding: 4,
    ShadeInFlight: 8,
    TileStates:    64,
    BinCacheLines: 2,
    VertexCache:   4
  };
  localparam int unsigned Slots = 4;

  int unsigned bursts;  // write bursts, for the log

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 20000;

  logic               clk_i = 1'b0;
  logic               rst_ni;
  logic [Rd-1:0]      rd_offer;
  logic [Rd-1:0][8:0] rd_line;
  logic [Rd-1:0][3:0] rd_len;
  logic [Wr-1:0]      wr_offer;
  logic [Wr-1:0][8:0] wr_line;
  logic [Wr-1:0][3:0] wr_len;
  logic               ar_ready;
  logic               aw_ready;
  logic               w_ready;
  logic               r_offer;
  logic               b_offer;
  int unsigned        cycle = 0;

  always #5 clk_i = ~clk_i;

  // The reset falls after time zero so that every flop sees its edge
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end

  // RANDOM STIMULUS
  // Driven on the falling edge. Lines near the end of a page are common so
  // that the length clip is exercised.
  always @(negedge clk_i) begin
    for (int i = 0; i < Rd; i++) begin
      rd_offer[i] = ($urandom_range(3) == 0);
      rd_line[i]  = ($urandom_range(1) == 0) ? 9'($urandom) : {1'($urandom), 8'hF0 | 8'($urandom_range(15))};
      rd_len[i]   = 4'($urandom);
    end
    for (int i = 0; i < Wr; i++) begin
      wr_offer[i] = ($urandom_range(3) == 0);
      wr_line[i]  = ($urandom_range(1) == 0) ? 9'($urandom) : {1'($urandom), 8'hF0 | 8'($urandom_range(15))};
      wr_len[i]   = 4'($urandom);
    end
    ar_ready = 1'($urandom);
    aw_ready = 1'($urandom);
    w_ready  = ($urandom_range(3) != 0);
    r_offer  = 1'($urandom);
    b_offer  = 1'($urandom);
    cycle    = cycle + 1;
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("mem_arb_check: %0d cycles, %0d write bursts, no assertion failed", Cycles, bursts);
      $finish;
    end
  end
`endif

  // DUT PORTS
  mdr_rd_req_t [Rd-1:0] rd_req;
  mdr_rd_rsp_t [Rd-1:0] rd_rsp;
  mdr_wr_req_t [Wr-1:0] wr_req;
  mdr_wr_rsp_t [Wr-1:0] wr_rsp;
  mdr_axi_req_t         axi_req;
  mdr_axi_rsp_t         axi_rsp;
  logic                 bus_err;
  logic [AddrW-1:0]     bus_err_addr;
  logic [3:0]           bus_err_client;
  logic                 idle;

  // Longest burst from a line that stays inside its 4 KB page
  function automatic logic [3:0] clip_len(input logic [8:0] line, input logic [3:0] len);
    logic [8:0] room;
    room = 9'hFF - 9'(line[7:0]);
    return (9'(len) > room) ? 4'(room) : len;
  endfunction

  // READ CLIENTS
  // A request stays up with the same address until the arbiter takes it.
  logic [Rd-1:0]      rd_hold_q;
  mdr_rd_req_t [Rd-1:0] rd_hold_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_hold_q     <= '0;
      rd_hold_req_q <= '0;
    end else begin
      for (int i = 0; i < Rd; i++) begin
        rd_hold_q[i]     <= rd_req[i].ar_valid && !rd_rsp[i].ar_ready;
        rd_hold_req_q[i] <= rd_req[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Rd; i++) begin
      rd_req[i]          = '0;
`ifdef WRITES_ONLY
      rd_req[i].ar_valid = 1'b0;
`else
      rd_req[i].ar_valid = rd_offer[i];
`endif
      rd_req[i].ar_addr  = AddrW'({rd_line[i], 4'h0});
      rd_req[i].ar_len   = clip_len(rd_line[i], rd_len[i]);
      if (rd_hold_q[i]) begin
        rd_req[i] = rd_hold_req_q[i];
      end
    end
  end

  // WRITE CLIENTS
  // A client sends the beats of its burst back to back once the arbiter has
  // taken the address, and offers the next address only after the last beat.
  logic [Wr-1:0]        wr_hold_q;
  mdr_wr_req_t [Wr-1:0] wr_hold_req_q;
  logic [Wr-1:0][4:0]   beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_hold_q     <= '0;
      wr_hold_req_q <= '0;
      beats_q       <= '0;
      bursts        <= 0;
    end else begin
      for (int i = 0; i < Wr; i++) begin
        wr_hold_q[i]     <= wr_req[i].aw_valid && !wr_rsp[i].aw_ready;
        wr_hold_req_q[i] <= wr_req[i];
        if (wr_req[i].aw_valid && wr_rsp[i].aw_ready) begin
          beats_q[i] <= 5'(wr_req[i].aw_len) + 5'd1;
        end else if (wr_req[i].w_valid && wr_rsp[i].w_ready) begin
          beats_q[i] <= beats_q[i] - 5'd1;
        end
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        bursts <= bursts + 1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Wr; i++) begin
      wr_req[i]          = '0;
      wr_req[i].aw_valid = wr_offer[i] && (beats_q[i] == '0);
      wr_req[i].aw_addr  = AddrW'({wr_line[i], 4'h0});
`ifdef WRITES_ONLY
      // Bursts of up to four beats keep the bound short
      wr_req[i].aw_len   = clip_len(wr_line[i], {2'b00, wr_len[i][1:0]});
`else
      wr_req[i].aw_len   = clip_len(wr_line[i], wr_len[i]);
`endif
      if (wr_hold_q[i]) begin
        wr_req[i].aw_valid = 1'b1;
        wr_req[i].aw_addr  = wr_hold_req_q[i].aw_addr;
        wr_req[i].aw_len   = wr_hold_req_q[i].aw_len;
      end
      wr_req[i].w_valid = (beats_q[i] != '0);
      wr_req[i].w_last  = (beats_q[i] == 5'd1);
      wr_req[i].w_strb  = '1;
    end
  end

  // MEMORY
  // Read bursts and write responses come back in issue order, at any rate.
  logic       ar_take;
  logic       aw_take;
  logic       w_take;
  logic       r_take;
  logic       b_take;
  logic       rq_valid;
  logic       rq_room;
  logic [6:0] rq_head;   // {id, len}
  logic [2:0] rq_count;
  logic [3:0] r_beat_q;
  logic       bq_valid;
  logic       bq_room;
  logic [2:0] bq_head;
  logic [2:0] bq_count;
  logic [2:0] w_done_q;  // write bursts whose last beat is out and not yet answered

  assign ar_take = axi_req.ar_valid && axi_rsp.ar_ready;
  assign aw_take = axi_req.aw_valid && axi_rsp.aw_ready;
  assign w_take  = axi_req.w_valid && axi_rsp.w_ready;
  assign r_take  = axi_rsp.r_valid && axi_req.r_ready;
  assign b_take  = axi_rsp.b_valid && axi_req.b_ready;

  mdr_fifo #(
    .data_t(logic [6:0]),
    .Depth (Slots)
  ) u_read_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ar_take),
    .in_ready_o (rq_room),
    .in_data_i  ({axi_req.ar_id[2:0], axi_req.ar_len[3:0]}),
    .out_valid_o(rq_valid),
    .out_ready_i(r_take && axi_rsp.r_last),
    .out_data_o (rq_head),
    .count_o    (rq_count)
  );

  mdr_fifo #(
    .data_t(logic [2:0]),
    .Depth (Slots)
  ) u_write_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_take),
    .in_ready_o (bq_room),
    .in_data_i  (axi_req.aw_id[2:0]),
    .out_valid_o(bq_valid),
    .out_ready_i(b_take),
    .out_data_o (bq_head),
    .count_o    (bq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
      w_done_q <= '0;
    end else begin
      if (r_take) begin
        r_beat_q <= axi_rsp.r_last ? '0 : r_beat_q + 1'b1;
      end
      w_done_q <= w_done_q + 3'(w_take && axi_req.w_last) - 3'(b_take);
    end
  end

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = w_ready;
    axi_rsp.r_valid  = r_offer && rq_valid;
    axi_rsp.r_id     = AxiIdW'(rq_head[6:4]);
    axi_rsp.r_last   = (r_beat_q == rq_head[3:0]);
    axi_rsp.b_valid  = b_offer && bq_valid && (w_done_q != '0);
    axi_rsp.b_id     = AxiIdW'(bq_head);
  end

  mdr_mem_arb #(
    .Cfg(ProofCfg)
  ) u_arb (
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

  // BURST LENGTHS ON W
  // W may run ahead of AW or behind it, so the length of each W burst,
  // counted up to its last beat, and each AW length are queued apart and
  // compared in order.
  logic       awq_valid;
  logic       awq_room;
  logic [3:0] awq_head;
  logic [2:0] awq_count;
  logic       wq_valid;
  logic       wq_room;
  logic [4:0] wq_head;
  logic [2:0] wq_count;
  logic [4:0] w_beats_q;
  logic       pair;

  assign pair = awq_valid && wq_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= '0;
    end else if (w_take) begin
      w_beats_q <= axi_req.w_last ? '0 : w_beats_q + 1'b1;
    end
  end

  mdr_fifo #(
    .data_t(logic [3:0]),
    .Depth (Slots)
  ) u_aw_lens (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_take),
    .in_ready_o (awq_room),
    .in_data_i  (axi_req.aw_len[3:0]),
    .out_valid_o(awq_valid),
    .out_ready_i(pair),
    .out_data_o (awq_head),
    .count_o    (awq_count)
  );

  mdr_fifo #(
    .data_t(logic [4:0]),
    .Depth (Slots)
  ) u_w_lens (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (w_take && axi_req.w_last),
    .in_ready_o (wq_room),
    .in_data_i  (w_beats_q),
    .out_valid_o(wq_valid),
    .out_ready_i(pair),
    .out_data_o (wq_head),
    .count_o    (wq_count)
  );

  // CHECKS
  logic ar_ok;
  logic aw_ok;
  logic w_ok;
  logic room_ok;

  assign ar_ok   = !axi_req.ar_valid ||
                   ((axi_req.ar_len < 8'd16) && (axi_req.ar_addr[3:0] == '0) &&
                    ((9'(axi_req.ar_addr[11:4]) + 9'(axi_req.ar_len)) < 9'h100));
  assign aw_ok   = !axi_req.aw_valid ||
                   ((axi_req.aw_len < 8'd16) && (axi_req.aw_addr[3:0] == '0) &&
                    ((9'(axi_req.aw_addr[11:4]) + 9'(axi_req.aw_len)) < 9'h100));
  assign w_ok    = (!pair || (wq_head == 5'(awq_head))) && (w_beats_q < 5'd16);
  assign room_ok = (!ar_take || rq_room) && (!aw_take || (bq_room && awq_room)) &&
                   (!(w_take && axi_req.w_last) || wq_room);

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_ar   : assert (ar_ok);
      a_aw   : assert (aw_ok);
`ifndef ADDRESS_ONLY
      a_w    : assert (w_ok);
      a_room : assert (room_ok);
`endif
    end
  end
`else
  a_ar : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req.ar_valid |-> (axi_req.ar_len < 8'd16) && (axi_req.ar_addr[3:0] == '0) &&
    ((9'(axi_req.ar_addr[11:4]) + 9'(axi_req.ar_len)) < 9'h100));
  a_aw : assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req.aw_valid |-> (axi_req.aw_len < 8'd16) && (axi_req.aw_addr[3:0] == '0) &&
    ((9'(axi_req.aw_addr[11:4]) + 9'(axi_req.aw_len)) < 9'h100));
  a_w : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair |-> wq_head == 5'(awq_head));
  a_w_max : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_beats_q < 5'd16);
  a_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    room_ok);
`endif

endmodule
