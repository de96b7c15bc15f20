// Fence records: queued while their pass runs, written once it has ended.
module mdr_cmd_fence
  import mdr_pkg::*;
#(
  parameter type         wr_req_t = mdr_wr_req_t,
  parameter type         wr_rsp_t = mdr_wr_rsp_t,
  parameter int unsigned Depth    = 16   // fences of one pass
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                push_i,
  input  logic [AddrW-1:0]    push_addr_i,
  input  logic [31:0]         push_value_i,
  output logic                full_o,
  input  logic                go_i,          // no pass is running
  input  logic [2:0]          status_i,
  input  logic [TileIdxW-1:0] last_tile_i,
  input  logic [31:0]         prims_i,
  input  logic                rec_open_i,    // the region record of the pass owns the port
  input  wr_req_t             rec_req_i,
  output wr_rsp_t             rec_rsp_o,
  output wr_req_t             wr_req_o,
  input  wr_rsp_t             wr_rsp_i,
  input  logic                report_i,      // the arbiter reports an error of this port
  output logic                done_o,
  output logic                idle_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [31:0]      value;
  } fence_t;

  typedef enum logic [1:0] {
    FenceIdle,
    FenceSend,
    FenceResp
  } fence_state_e;

  fence_state_e      state_q;
  fence_t            push_entry;
  fence_t            head;
  logic              head_valid;
  logic              push_ready;
  logic              pop;
  logic [CountW-1:0] count;
  logic              aw_valid_q;
  logic              w_valid_q;
  logic [AddrW-1:0]  addr_q;
  logic [DataW-1:0]  record_q;
  logic              done_q;
  logic              owed_q;
  logic              start;
  wr_req_t           fence_req;
  wr_rsp_t           fence_rsp;

  // QUEUE
  assign push_entry.addr  = push_addr_i;
  assign push_entry.value = push_value_i;
  assign pop              = (state_q == FenceResp) && fence_rsp.b_valid;

  mdr_fifo #(
    .data_t(fence_t),
    .Depth (Depth)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (push_i),
    .in_ready_o (push_ready),
    .in_data_i  (push_entry),
    .out_valid_o(head_valid),
    .out_ready_i(pop),
    .out_data_o (head),
    .count_o    (count)
  );

  assign full_o = !push_ready;

  // ERROR REPORT
  // The arbiter reports an error response to a fence or region record a few cycles after the
  // response. Until then no fence starts and the unit is not idle, so the report never falls
  // into a pass that starts behind the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else begin
      owed_q <= (owed_q && !report_i) || (wr_rsp_i.b_valid && wr_rsp_i.b_err);
    end
  end

  // RECORD WRITE
  assign start = (state_q == FenceIdle) && head_valid && go_i && !owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= FenceIdle;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= pop;
      unique case (state_q)
        FenceIdle: begin
          if (start) begin
            aw_valid_q <= 1'b1;
            w_valid_q  <= 1'b1;
            state_q    <= FenceSend;
          end
        end
        FenceSend: begin
          if (fence_rsp.aw_ready) begin
            aw_valid_q <= 1'b0;
          end
          if (fence_rsp.w_ready) begin
            w_valid_q <= 1'b0;
          end
          if ((!aw_valid_q || fence_rsp.aw_ready) && (!w_valid_q || fence_rsp.w_ready)) begin
            state_q <= FenceResp;
          end
        end
        FenceResp: begin
          if (fence_rsp.b_valid) begin
            state_q <= FenceIdle;
          end
        end
        default: state_q <= FenceIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      addr_q   <= head.addr;
      record_q <= {prims_i, 32'(last_tile_i), 29'd0, status_i, head.value};
    end
  end

  assign fence_req.aw_addr  = addr_q;
  assign fence_req.aw_len   = 4'd0;
  assign fence_req.aw_valid = aw_valid_q;
  assign fence_req.w_data   = record_q;
  assign fence_req.w_strb   = '1;
  assign fence_req.w_last   = 1'b1;
  assign fence_req.w_valid  = w_valid_q;

  // WRITE PORT
  // The region record is written while its pass is active, so it never meets a fence write.
  always_comb begin
    wr_req_o  = rec_open_i ? rec_req_i : fence_req;
    fence_rsp = wr_rsp_i;
    rec_rsp_o = wr_rsp_i;
    if (rec_open_i) begin
      fence_rsp.aw_ready = 1'b0;
      fence_rsp.w_ready  = 1'b0;
      fence_rsp.b_valid  = 1'b0;
    end else begin
      rec_rsp_o.aw_ready = 1'b0;
      rec_rsp_o.w_ready  = 1'b0;
      rec_rsp_o.b_valid  = 1'b0;
    end
  end

  assign done_o = done_q;
  assign idle_o = (state_q == FenceIdle) && !head_valid && !owed_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic unused_signals;
  assign unused_signals = fence_rsp.b_err;

  a_report_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    report_i |-> owed_q);
  a_push_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> push_ready);

  // A pass starts with nothing queued or in flight and nothing leaves the queue until it ends,
  // so the queue holds exactly the fences of the running pass
  a_pass_start_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(go_i) |-> !head_valid && (state_q == FenceIdle) && !owed_q);
  a_pass_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !go_i |-> (state_q == FenceIdle) && !pop);
  a_count_limit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count) <= Depth);
  c_queue_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
    !go_i && full_o);
  a_aw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.aw_valid && !wr_rsp_i.aw_ready |=> wr_req_o.aw_valid && $stable(wr_req_o.aw_addr));
  a_w_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_o.w_valid && !wr_rsp_i.w_ready |=> wr_req_o.w_valid && $stable(wr_req_o.w_data));
  a_b_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_i.b_valid |-> (state_q == FenceResp) || rec_open_i);
  a_record_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_open_i |-> (state_q == FenceIdle) && !aw_valid_q && !w_valid_q);
  a_record_burst : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_open_i && rec_req_i.aw_valid |-> (rec_req_i.aw_len == 4'd3) &&
    (rec_req_i.aw_addr[5:0] == '0));
`endif

endmodule
