// Color plane read-modify-write in item order, and the tile-end handshake.
module mdr_color_write
  import mdr_pkg::*;
(
  input  logic            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic            rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic            abort_i,

  input  logic            in_valid_i,
  output logic            in_ready_o,
  input  mdr_color_item_t in_i,

  output mdr_tb_rd_req_t  tb_rd_req_o,
  input  mdr_tb_rd_rsp_t  tb_rd_rsp_i,
  output mdr_tb_wr_req_t  tb_wr_req_o,
  input  mdr_tb_wr_rsp_t  tb_wr_rsp_i,

  output logic            tile_end_valid_o,
  input  logic            tile_end_ready_i,
  output mdr_tile_info_t  tile_end_o,

  output logic            idle_o
);

  localparam int unsigned Stages    = 4;    // B, C, D and the blend output E
  localparam int unsigned WrDepth   = 5;    // the stages and the next issue
  localparam int unsigned WrCntW    = $clog2(WrDepth + 1);
  localparam int unsigned QuadAddrW = $bits(mdr_quad_addr_t);
  localparam int unsigned ByteW     = QuadBits / 8;
  localparam int unsigned BlendLsb  = 160;  // draw-state words 5 to 7
  localparam int unsigned BlendW    = 96;
  localparam int unsigned TileW     = $bits(mdr_tile_info_t);

  typedef struct packed {
    logic             load_draw;  // a draw item: loads the blend state in stage D
    logic [15:0]      cov;
    mdr_quad_addr_t   addr;
    logic [3:0][31:0] color;      // source color, or draw-state words 5 to 7 in the low bits
  } op_t;

  typedef struct packed {
    mdr_quad_addr_t      addr;
    logic [QuadBits-1:0] data;
    logic [ByteW-1:0]    be;
  } wr_entry_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ISSUE STATE
  // Only what the issue decision needs, loaded when a draw item issues
  logic [3:0] issue_mask_q;
  logic       issue_read_q;

  // ISSUE
  // The head enters stage B only against a free entry of the write queue for
  // every stage in flight, so the stages never wait. The tile buffer's ready
  // moves only the queue pointers.
  // verilator lint_off UNUSEDSIGNAL
  // The late mark is spent in the sequencer, and a draw item holds more than the issue reads
  mdr_color_quad_t  in_quad;
  mdr_draw_state_t  in_draw;
  // verilator lint_on UNUSEDSIGNAL
  logic             is_quad;
  logic             is_draw;
  logic             is_end;
  logic             writes;
  logic             reads;
  logic [2:0]       inflight;
  logic             credit;
  logic             drained;
  logic             issue;
  logic             b_valid_q;
  logic             c_valid_q;
  logic             d_valid_q;
  logic             e_write;
  logic [WrCntW-1:0] wq_count;

  assign in_quad = mdr_color_quad_t'(in_i.data);
  assign in_draw = mdr_draw_state_t'({in_i.data[BlendW-1:0], BlendLsb'(0)});
  assign is_quad = in_i.kind == TokQuad;
  assign is_draw = in_i.kind == TokDraw;
  assign is_end  = in_i.kind == TokTileEnd;
  assign writes  = is_quad && (in_quad.cov != '0) && (issue_mask_q != '0) && !abort_i;
  assign reads   = writes && issue_read_q;

  assign inflight = 3'(b_valid_q) + 3'(c_valid_q) + 3'(d_valid_q) + 3'(e_write);
  assign credit   = (32'(wq_count) + 32'(inflight)) < WrDepth;
  assign drained  = (inflight == '0) && (wq_count == '0);

  always_comb begin
    if (is_end) begin
      in_ready_o = active_q && drained && tile_end_ready_i;
    end else if (reads) begin
      in_ready_o = active_q && credit && tb_rd_rsp_i.ready;
    end else begin
      in_ready_o = active_q && credit;
    end
  end

  assign issue = in_valid_i && in_ready_o;

  assign tb_rd_req_o.valid = active_q && in_valid_i && reads && credit;
  assign tb_rd_req_o.addr  = in_quad.addr;

  assign tile_end_valid_o = active_q && in_valid_i && is_end && drained;
  assign tile_end_o       = mdr_tile_info_t'(in_i.data[TileW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_mask_q <= '0;
      issue_read_q <= 1'b0;
    end else if (issue && is_draw) begin
      issue_mask_q <= in_draw.color_mask;
      issue_read_q <= in_draw.blend_en || in_draw.logic_en;
    end
  end

  // STAGES B TO D
  // Data registers load every cycle. The stored color arrives in stage C and
  // is registered before the blend.
  op_t b_q;
  op_t c_q;
  op_t d_q;
  op_t issue_op;

  always_comb begin
    issue_op.load_draw = is_draw;
    issue_op.cov       = in_quad.cov;
    issue_op.addr      = in_quad.addr;
    issue_op.color     = in_quad.color;
    if (is_draw) begin
      issue_op.color = $bits(issue_op.color)'(in_i.data[BlendW-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else begin
      b_valid_q <= issue && (writes || is_draw);
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_q <= issue_op;
    c_q <= b_q;
    d_q <= c_q;
  end

  // WRITE HISTORY
  // A read issues only while the write queue and the stages hold fewer than
  // WrDepth items. When its data arrives in stage C, every older write that
  // the data may miss is among the last WrDepth - 1 writes, is leaving the
  // blend in this cycle, or is in stage D and is merged there a cycle later.
  mdr_quad_addr_t      e_addr;
  logic [QuadBits-1:0] e_data;
  logic [ByteW-1:0]    e_be;
  logic [QuadBits-1:0] stored;
  logic [QuadBits-1:0] d_stored_q;
  logic                d_forward_q;

  mdr_wr_history #(
    .Depth    (WrDepth - 1),
    .QuadAddrW(QuadAddrW)
  ) u_history (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (tile_end_valid_o && tile_end_ready_i),
    .push_i     (e_write),
    .push_addr_i(e_addr),
    .push_data_i(e_data),
    .push_be_i  (e_be),
    .rd_addr_i  (c_q.addr),
    .rd_data_i  (tb_rd_rsp_i.data),
    .merged_o   (stored)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_forward_q <= 1'b0;
    end else begin
      d_forward_q <= c_valid_q && !c_q.load_draw && d_valid_q && !d_q.load_draw &&
                     (c_q.addr == d_q.addr);
    end
  end

  always_ff @(posedge clk_i) begin
    d_stored_q <= stored;
  end

  // STAGE D: BLEND
  mdr_draw_state_t     blend_draw_q;
  logic [BlendW-1:0]   d_blend;
  logic [QuadBits-1:0] dst;

  assign d_blend = BlendW'(d_q.color);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blend_draw_q <= '0;
    end else if (d_valid_q && d_q.load_draw) begin
      blend_draw_q <= mdr_draw_state_t'({d_blend, BlendLsb'(0)});
    end
  end

  assign dst = d_forward_q ? merge_quad_bytes(d_stored_q, e_data, e_be) : d_stored_q;

  mdr_color_blend u_blend (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(d_valid_q && !d_q.load_draw),
    .draw_i (blend_draw_q),
    .addr_i (d_q.addr),
    .src_i  (d_q.color),
    .dst_i  (dst),
    .cov_i  (d_q.cov),
    .valid_o(e_write),
    .addr_o (e_addr),
    .data_o (e_data),
    .be_o   (e_be)
  );

  // WRITE QUEUE
  // The blend output always enters the queue, and an empty queue offers it
  // in the same cycle. The tile buffer's ready moves only the pointers, so it
  // never reaches the entry enables.
  localparam int unsigned PtrW = $clog2(WrDepth);

  wr_entry_t         wq_q [WrDepth];
  wr_entry_t         wq_in;
  wr_entry_t         wq_head;
  logic [PtrW-1:0]   wq_wr_q;
  logic [PtrW-1:0]   wq_rd_q;
  logic [WrCntW-1:0] wq_count_q;
  logic              wq_pop;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(WrDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign wq_in    = '{addr: e_addr, data: e_data, be: e_be};
  assign wq_pop   = tb_wr_req_o.valid && tb_wr_rsp_i.ready;
  assign wq_count = wq_count_q;

  // The pointer never passes the last entry, so the select covers the entries only
  always_comb begin
    wq_head = wq_in;
    if (wq_count_q != '0) begin
      for (int i = 0; i < WrDepth; i++) begin
        if (wq_rd_q == PtrW'(i)) begin
          wq_head = wq_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_wr_q    <= '0;
      wq_rd_q    <= '0;
      wq_count_q <= '0;
    end else begin
      if (e_write) begin
        wq_wr_q <= next_ptr(wq_wr_q);
      end
      if (wq_pop) begin
        wq_rd_q <= next_ptr(wq_rd_q);
      end
      wq_count_q <= wq_count_q + WrCntW'(e_write) - WrCntW'(wq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_write) begin
      wq_q[wq_wr_q] <= wq_in;
    end
  end

  assign tb_wr_req_o.valid = (wq_count_q != '0) || e_write;
  assign tb_wr_req_o.addr  = wq_head.addr;
  assign tb_wr_req_o.data  = wq_head.data;
  assign tb_wr_req_o.be    = wq_head.be;

  assign idle_o = drained;

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !in_ready_o && !tb_rd_req_o.valid && !tb_wr_req_o.valid && !tile_end_valid_o);
  a_wr_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_wr_req_o.valid && !tb_wr_rsp_i.ready |=> tb_wr_req_o.valid && $stable(tb_wr_req_o));
  a_tile_end_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_end_valid_o && !tile_end_ready_i |=> tile_end_valid_o && $stable(tile_end_o));
  a_read_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_rd_req_o.valid && tb_rd_rsp_i.ready |-> ##2 tb_rd_rsp_i.data_valid);
  a_read_only_when_asked : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_rd_rsp_i.data_valid |-> $past(tb_rd_req_o.valid && tb_rd_rsp_i.ready, 2));
  a_wq_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    e_write |-> (wq_count_q != WrCntW'(WrDepth)) || wq_pop);
  a_wq_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wq_count_q) <= WrDepth);
  a_inflight : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wq_count) + 32'(inflight) <= WrDepth);
  a_stages : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(inflight) <= Stages);
  a_issue_at_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> in_valid_i);
`endif

endmodule
