// Depth and stencil unit: early and late tests with a shared read-modify-write of the depth plane.
module mdr_depth
  import mdr_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // Kept for a uniform instantiation, no size here depends on it
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
  // verilator lint_on UNUSEDPARAM
) (
  input  logic           clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic           rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic           abort_i,
  input  mdr_pass_t      pass_i,

  input  logic           tok_valid_i,
  output logic           tok_ready_o,
  input  mdr_frag_tok_t  tok_i,
  output logic           out_valid_o,
  input  logic           out_ready_i,
  output mdr_frag_tok_t  out_o,

  input  logic           late_valid_i,
  output logic           late_ready_o,
  input  mdr_frag_tok_t  late_i,
  output logic           late_out_valid_o,
  input  logic           late_out_ready_i,
  output mdr_frag_tok_t  late_out_o,

  output mdr_tb_rd_req_t tb_rd_req_o,
  input  mdr_tb_rd_rsp_t tb_rd_rsp_i,
  output mdr_tb_wr_req_t tb_wr_req_o,
  input  mdr_tb_wr_rsp_t tb_wr_rsp_i,

  output logic           idle_o
);

  localparam int unsigned OutDepth   = 5;   // results of each lane, covers its three stages
  localparam int unsigned WrDepth    = 4;
  localparam int unsigned LateCntW   = 7;   // late accesses outstanding, per quad and in all
  localparam int unsigned QuadIdxW   = 1 + 2 * QuadCoordW;
  localparam int unsigned NumQuads   = 1 << QuadIdxW;
  localparam int unsigned OutCntW    = $clog2(OutDepth + 1);
  localparam int unsigned WrPtrW     = $clog2(WrDepth);
  localparam int unsigned WrCntW     = $clog2(WrDepth + 1);

  typedef logic [QuadIdxW-1:0] quad_idx_t;

  // Two lanes share the read port: early accesses and late accesses. Only a
  // lane that tests needs the port, so an untested early quad and a late
  // test move in the same cycle.
  localparam int unsigned Early = 0;
  localparam int unsigned Late  = 1;
  localparam int unsigned Lanes = 2;

  typedef struct packed {
    mdr_frag_tok_t tok;
    quad_idx_t     addr;
    logic          test;   // reads and tests the depth plane
  } op_t;

  typedef struct packed {
    quad_idx_t             addr;
    logic [QuadBits-1:0]   data;
    logic [QuadBits/8-1:0] be;
  } wr_entry_t;

  function automatic mdr_quad_addr_t quad_addr(input quad_idx_t idx);
    return '{half: idx[QuadIdxW-1], qy: idx[2*QuadCoordW-1:QuadCoordW], qx: idx[QuadCoordW-1:0]};
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // PIPELINE STATE
  logic [Lanes-1:0] a_valid_q;
  logic [Lanes-1:0] b_valid_q;
  logic [Lanes-1:0] c_valid_q;
  op_t  [Lanes-1:0] a_q;
  op_t  [Lanes-1:0] b_q;
  op_t  [Lanes-1:0] c_q;
  logic [Lanes-1:0] a_advance;
  logic [Lanes-1:0] a_free;
  logic [Lanes-1:0] grant;
  op_t  [Lanes-1:0] a_next;

  // Result queues
  logic                 out_push;
  logic                 out_room;
  mdr_frag_tok_t        out_push_tok;
  logic [OutCntW-1:0]   out_count;
  logic                 late_push;
  logic                 late_room;
  mdr_frag_tok_t        late_push_tok;
  logic [OutCntW-1:0]   late_count;

  // CREDITS
  logic out_credit;
  logic late_credit;

  assign out_credit  = (32'(out_count) + 32'(a_valid_q[Early]) + 32'(b_valid_q[Early]) +
                        32'(c_valid_q[Early])) < OutDepth;
  assign late_credit = (32'(late_count) + 32'(a_valid_q[Late]) + 32'(b_valid_q[Late]) +
                        32'(c_valid_q[Late])) < OutDepth;

  // LATE COUNTS
  logic [NumQuads-1:0][LateCntW-1:0] late_cnt_q;
  logic [LateCntW-1:0]               late_total_q;
  quad_idx_t early_addr;
  quad_idx_t late_addr;
  logic      early_has_cov;
  logic      early_to_late;
  logic      early_cnt_full;
  logic      count_up;
  logic      count_down;

  assign early_addr     = {tok_i.tile.half, tok_i.frag.quad.qy, tok_i.frag.quad.qx};
  assign late_addr      = {late_i.tile.half, late_i.frag.quad.qy, late_i.frag.quad.qx};
  assign early_has_cov  = (tok_i.kind == TokQuad) && (tok_i.frag.quad.cov != '0);
  assign early_to_late  = early_has_cov && !abort_i && tok_i.draw.late_z;
  // A quad never holds more late accesses than all quads together, so the
  // total alone keeps every count in range and the ready does not wait for
  // the count of the incoming quad.
  assign early_cnt_full = late_total_q == '1;

  // ISSUE
  // An early access enters only with its output slot reserved, a late one
  // only with room in the late queue, so a full queue on one side never
  // blocks the other.
  assign late_ready_o = active_q && a_free[Late] && late_credit;
  assign tok_ready_o  = active_q && a_free[Early] && out_credit && !early_cnt_full;
  assign grant[Late]  = late_ready_o && late_valid_i;
  assign grant[Early] = tok_ready_o && tok_valid_i;
  assign count_up     = grant[Early] && early_to_late;
  assign count_down   = grant[Late];

  always_comb begin
    a_next[Early].tok  = tok_i;
    a_next[Early].addr = early_addr;
    a_next[Early].test = early_has_cov && !early_to_late && !abort_i &&
                         (tok_i.draw.depth_en || tok_i.draw.stencil_en);
    a_next[Early].tok.late = early_to_late;
    // The late lane carries only the kill mask of the attributes
    a_next[Late].tok   = late_i;
    a_next[Late].tok.frag.attr = '0;
    a_next[Late].tok.frag.kill = late_i.frag.kill;
    a_next[Late].addr  = late_addr;
    a_next[Late].test  = (late_i.frag.quad.cov != '0) && !abort_i &&
                         (late_i.draw.depth_en || late_i.draw.stencil_en);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_cnt_q   <= '0;
      late_total_q <= '0;
    end else begin
      for (int q = 0; q < NumQuads; q++) begin
        if (count_up && (early_addr == QuadIdxW'(q)) &&
            !(count_down && (late_addr == QuadIdxW'(q)))) begin
          late_cnt_q[q] <= late_cnt_q[q] + 1'b1;
        end else if (count_down && (late_addr == QuadIdxW'(q)) &&
                     !(count_up && (early_addr == QuadIdxW'(q)))) begin
          late_cnt_q[q] <= late_cnt_q[q] - 1'b1;
        end
      end
      if (count_up && !count_down) begin
        late_total_q <= late_total_q + 1'b1;
      end else if (count_down && !count_up) begin
        late_total_q <= late_total_q - 1'b1;
      end
    end
  end

  // WRITE QUEUE
  wr_entry_t [WrDepth-1:0] wq_q;
  logic [WrDepth-1:0]      wq_valid_q;
  logic [WrPtrW-1:0]       wq_rd_q;
  logic [WrPtrW-1:0]       wq_wr_q;
  logic [WrCntW-1:0]       wq_count_q;
  logic                    wq_push;
  logic                    wq_pop;
  wr_entry_t               wq_in;

  assign wq_pop = wq_valid_q[wq_rd_q] && tb_wr_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
      wq_rd_q    <= '0;
      wq_wr_q    <= '0;
      wq_count_q <= '0;
    end else begin
      if (wq_pop) begin
        wq_valid_q[wq_rd_q] <= 1'b0;
        wq_rd_q             <= wq_rd_q + 1'b1;
      end
      if (wq_push) begin
        wq_valid_q[wq_wr_q] <= 1'b1;
        wq_wr_q             <= wq_wr_q + 1'b1;
      end
      if (wq_push && !wq_pop) begin
        wq_count_q <= wq_count_q + 1'b1;
      end else if (wq_pop && !wq_push) begin
        wq_count_q <= wq_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_push) begin
      wq_q[wq_wr_q] <= wq_in;
    end
  end

  assign tb_wr_req_o.valid = wq_valid_q[wq_rd_q];
  assign tb_wr_req_o.addr  = quad_addr(wq_q[wq_rd_q].addr);
  assign tb_wr_req_o.data  = wq_q[wq_rd_q].data;
  assign tb_wr_req_o.be    = wq_q[wq_rd_q].be;

  // READ ISSUE
  // Reads do not wait for older writes of their quad: stage C forwards them
  // from the write history below.
  logic [Lanes-1:0] hazard;
  logic [Lanes-1:0] ready_to_read;
  logic [2:0]       tests_inflight;
  logic             wq_credit;
  logic             read_late;
  logic             read_early;

  // An early test of a quad with late accesses outstanding waits for them,
  // so that sh_out carries the coverage after every older depth update and
  // the result does not depend on the shading latency.
  assign hazard[Late]  = 1'b0;
  assign hazard[Early] = (late_cnt_q[a_q[Early].addr] != '0) ||
                         (a_valid_q[Late] && a_q[Late].test &&
                          (a_q[Late].addr == a_q[Early].addr));

  always_comb begin
    tests_inflight = '0;
    for (int l = 0; l < Lanes; l++) begin
      tests_inflight = tests_inflight + 3'(b_valid_q[l] && b_q[l].test) +
                       3'(c_valid_q[l] && c_q[l].test);
    end
  end

  assign wq_credit = (32'(wq_count_q) + 32'(tests_inflight)) < WrDepth;

  for (genvar l = 0; l < Lanes; l++) begin : g_ready
    assign ready_to_read[l] = a_valid_q[l] && a_q[l].test && !hazard[l] && wq_credit;
  end

  assign read_late  = ready_to_read[Late];
  assign read_early = ready_to_read[Early] && !read_late;

  assign tb_rd_req_o.valid = read_late || read_early;
  assign tb_rd_req_o.addr  = quad_addr(read_late ? a_q[Late].addr : a_q[Early].addr);

  assign a_advance[Late]  = a_valid_q[Late] &&
                            (!a_q[Late].test || (read_late && tb_rd_rsp_i.ready));
  assign a_advance[Early] = a_valid_q[Early] &&
                            (!a_q[Early].test || (read_early && tb_rd_rsp_i.ready));

  // STAGES
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign a_free[l] = !a_valid_q[l] || a_advance[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_valid_q[l] <= 1'b0;
        b_valid_q[l] <= 1'b0;
        c_valid_q[l] <= 1'b0;
      end else begin
        if (a_free[l]) begin
          a_valid_q[l] <= grant[l];
        end
        b_valid_q[l] <= a_advance[l];
        c_valid_q[l] <= b_valid_q[l];
      end
    end

    always_ff @(posedge clk_i) begin
      if (a_free[l]) begin
        a_q[l] <= a_next[l];
      end
      b_q[l] <= a_q[l];
      c_q[l] <= b_q[l];
    end
  end

  // TEST
  // At most one lane holds a test in stage C, because reads issue one a cycle.
  logic                  c_test_late;
  // verilator lint_off UNUSEDSIGNAL
  // The test reads only the draw state, depth and coverage
  mdr_frag_tok_t         c_test_tok;
  // verilator lint_on UNUSEDSIGNAL
  quad_idx_t             c_test_addr;
  logic [QuadBits-1:0]   test_new;
  logic [QuadBits/8-1:0] test_be;
  logic [15:0]           test_pass;

  assign c_test_late = c_valid_q[Late] && c_q[Late].test;
  assign c_test_tok  = c_test_late ? c_q[Late].tok : c_q[Early].tok;
  assign c_test_addr = c_test_late ? c_q[Late].addr : c_q[Early].addr;

  // WRITE HISTORY
  // The last writes, youngest first. A read issues only while the queue and
  // the tests ahead of it hold fewer than WrDepth writes, so every write it
  // cannot see in the returned data is among them.
  localparam int unsigned HistDepth = WrDepth;

  wr_entry_t [HistDepth-1:0] hist_q;
  logic [HistDepth-1:0]      hist_valid_q;
  logic [QuadBits-1:0]       stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
    end else if (wq_push) begin
      hist_valid_q <= {hist_valid_q[HistDepth-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (wq_push) begin
      hist_q <= {hist_q[HistDepth-2:0], wq_in};
    end
  end

  // Oldest first, so the youngest write of each byte wins
  always_comb begin
    stored = tb_rd_rsp_i.data;
    for (int i = HistDepth - 1; i >= 0; i--) begin
      if (hist_valid_q[i] && (hist_q[i].addr == c_test_addr)) begin
        for (int b = 0; b < QuadBits / 8; b++) begin
          if (hist_q[i].be[b]) begin
            stored[8*b +: 8] = hist_q[i].data[8*b +: 8];
          end
        end
      end
    end
  end

  mdr_depth_test u_test (
    .draw_i(c_test_tok.draw),
    .z_i   (c_test_tok.frag.z),
    .cov_i (c_test_tok.frag.quad.cov),
    .old_i (stored),
    .new_o (test_new),
    .be_o  (test_be),
    .pass_o(test_pass)
  );

  assign wq_push = tb_rd_rsp_i.data_valid && (test_be != '0);
  assign wq_in   = '{addr: c_test_addr, data: test_new, be: test_be};

  always_comb begin
    out_push_tok  = c_q[Early].tok;
    late_push_tok = c_q[Late].tok;
    if (c_q[Early].test) begin
      out_push_tok.frag.quad.cov = test_pass;
    end
    if (c_q[Late].test) begin
      late_push_tok.frag.quad.cov = test_pass;
    end
  end

  assign out_push  = c_valid_q[Early];
  assign late_push = c_valid_q[Late];

  // RESULT QUEUES
  // Each queue is cut into flop FIFOs of at most 4096 bits that move in step.
  localparam int unsigned TokW   = $bits(mdr_frag_tok_t);
  localparam int unsigned SliceW = 4096 / OutDepth;
  localparam int unsigned Slices = (TokW + SliceW - 1) / SliceW;

  logic [Lanes-1:0]                     q_push;
  logic [Lanes-1:0]                     q_pop;
  logic [Lanes-1:0][Slices*SliceW-1:0]  q_in;
  // verilator lint_off UNUSEDSIGNAL
  // Padding of the last slice
  logic [Lanes-1:0][Slices*SliceW-1:0]  q_out;
  // verilator lint_on UNUSEDSIGNAL
  logic [Lanes-1:0][Slices-1:0]         q_room;
  logic [Lanes-1:0][Slices-1:0]         q_valid;
  logic [Lanes-1:0][OutCntW-1:0]        q_count;

  assign q_push[Early] = out_push;
  assign q_push[Late]  = late_push;
  assign q_in[Early]   = (Slices * SliceW)'(out_push_tok);
  assign q_in[Late]    = (Slices * SliceW)'(late_push_tok);
  assign q_pop[Early]  = out_valid_o && out_ready_i;
  assign q_pop[Late]   = late_out_valid_o && late_out_ready_i;

  for (genvar l = 0; l < Lanes; l++) begin : g_queue
    for (genvar i = 0; i < Slices; i++) begin : g_slice
      logic [OutCntW-1:0] count;

      mdr_fifo #(
        .data_t(logic [SliceW-1:0]),
        .Depth (OutDepth)
      ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (q_push[l]),
        .in_ready_o (q_room[l][i]),
        .in_data_i  (q_in[l][i*SliceW +: SliceW]),
        .out_valid_o(q_valid[l][i]),
        .out_ready_i(q_pop[l]),
        .out_data_o (q_out[l][i*SliceW +: SliceW]),
        .count_o    (count)
      );

      if (i == 0) begin : g_count
        assign q_count[l] = count;
      end else begin : g_no_count
        logic unused_count;
        assign unused_count = ^count;
      end
    end
  end

  assign out_room         = &q_room[Early];
  assign late_room        = &q_room[Late];
  assign out_valid_o      = &q_valid[Early];
  assign late_out_valid_o = &q_valid[Late];
  assign out_o            = mdr_frag_tok_t'(q_out[Early][TokW-1:0]);
  assign late_out_o       = mdr_frag_tok_t'(q_out[Late][TokW-1:0]);
  assign out_count        = q_count[Early];
  assign late_count       = q_count[Late];

  assign idle_o = (a_valid_q == '0) && (b_valid_q == '0) && (c_valid_q == '0) &&
                  (out_count == '0) && (late_count == '0) && (wq_count_q == '0) &&
                  (late_total_q == '0);

  // The pass layout is not needed here, the tile buffer clears the plane.
  logic unused_pass;
  assign unused_pass = ^pass_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !late_ready_o && !out_valid_o && !late_out_valid_o &&
    !tb_rd_req_o.valid && !tb_wr_req_o.valid);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
  a_late_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_out_valid_o && !late_out_ready_i |=> late_out_valid_o && $stable(late_out_o));
  a_wr_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_wr_req_o.valid && !tb_wr_rsp_i.ready |=> tb_wr_req_o.valid && $stable(tb_wr_req_o));
  a_read_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((c_valid_q[Early] && c_q[Early].test) || c_test_late) == tb_rd_rsp_i.data_valid);
  a_one_test : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(c_valid_q[Early] && c_q[Early].test && c_test_late));
  a_out_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(out_push && !out_room) && !(late_push && !late_room));
  a_slices_in_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (q_valid[Early] == '0 || q_valid[Early] == '1) &&
    (q_valid[Late] == '0 || q_valid[Late] == '1));
  a_wq_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push |-> (wq_count_q != WrCntW'(WrDepth)) || wq_pop);
  a_late_no_underflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant[Late] |-> (late_cnt_q[late_addr] != '0) && (late_total_q != '0));
`endif

endmodule
