// Color plane read-modify-write in token order, and the tile-end handshake.
module mdr_color_write
  import mdr_pkg::*;
(
  input  logic           clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic           rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  logic           in_valid_i,
  output logic           in_ready_o,
  // verilator lint_off UNUSEDSIGNAL
  // The header and the attributes are not needed for the write
  input  mdr_frag_tok_t  in_i,
  // verilator lint_on UNUSEDSIGNAL

  output mdr_tb_rd_req_t tb_rd_req_o,
  input  mdr_tb_rd_rsp_t tb_rd_rsp_i,
  output mdr_tb_wr_req_t tb_wr_req_o,
  input  mdr_tb_wr_rsp_t tb_wr_rsp_i,

  output logic           tile_end_valid_o,
  input  logic           tile_end_ready_i,
  output mdr_tile_info_t tile_end_o,

  output logic           idle_o
);

  localparam int unsigned WrDepth  = 5;   // three stages in flight and one write leaving
  localparam int unsigned QuadIdxW = 1 + 2 * QuadCoordW;
  localparam int unsigned WrCntW   = $clog2(WrDepth + 1);
  localparam int unsigned SampleW  = 32;

  typedef logic [QuadIdxW-1:0] quad_idx_t;

  typedef struct packed {
    mdr_draw_state_t  draw;
    logic [3:0][31:0] color;
    logic [15:0]      cov;
    quad_idx_t        addr;
    logic             read;    // needs the stored color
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

  // STAGE A
  logic           a_valid_q;
  logic           a_tile_end_q;
  mdr_tile_info_t a_tile_q;
  op_t            a_q;
  logic           a_advance;
  logic           a_free;
  logic           b_valid_q;
  logic           c_valid_q;
  logic           d_valid_q;
  op_t            b_q;
  op_t            c_q;
  op_t            d_q;
  logic [QuadBits-1:0] d_dst_q;
  logic           in_quad;
  op_t            a_next;
  logic [15:0]    in_be_any;
  logic           in_write;

  assign a_free     = !a_valid_q || a_advance;
  assign in_ready_o = active_q && a_free;
  assign in_quad    = in_i.kind == TokQuad;

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      in_be_any[k] = in_i.frag.quad.cov[k] && (in_i.draw.color_mask != '0);
    end
    a_next.draw  = in_i.draw;
    a_next.color = in_i.frag.color;
    a_next.cov   = in_i.frag.quad.cov;
    a_next.addr  = {in_i.tile.half, in_i.frag.quad.qy, in_i.frag.quad.qx};
    in_write     = in_quad && (in_be_any != '0);
    a_next.read  = in_write && (in_i.draw.blend_en || in_i.draw.logic_en);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q    <= 1'b0;
      a_tile_end_q <= 1'b0;
    end else if (a_free && active_q) begin
      a_valid_q    <= in_valid_i && (in_quad ? in_write : (in_i.kind == TokTileEnd));
      a_tile_end_q <= in_i.kind == TokTileEnd;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_free && in_valid_i) begin
      a_q      <= a_next;
      a_tile_q <= in_i.tile;
    end
  end

  // WRITE QUEUE
  // Five entries with one-hot pointers
  wr_entry_t [WrDepth-1:0] wq_q;
  logic [WrDepth-1:0]      wq_valid_q;
  logic [WrDepth-1:0]      wq_rd_q;
  logic [WrDepth-1:0]      wq_wr_q;
  logic [WrCntW-1:0]       wq_count_q;
  logic                    wq_push;
  logic                    wq_pop;
  wr_entry_t               wq_in;
  wr_entry_t               wq_head;

  always_comb begin
    wq_head = '0;
    for (int i = 0; i < WrDepth; i++) begin
      if (wq_rd_q[i]) begin
        wq_head = wq_q[i];
      end
    end
  end

  assign wq_pop = ((wq_valid_q & wq_rd_q) != '0) && tb_wr_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
      wq_rd_q    <= WrDepth'(1);
      wq_wr_q    <= WrDepth'(1);
      wq_count_q <= '0;
    end else begin
      wq_valid_q <= (wq_valid_q & ~(wq_pop ? wq_rd_q : '0)) | (wq_push ? wq_wr_q : '0);
      if (wq_pop) begin
        wq_rd_q <= {wq_rd_q[WrDepth-2:0], wq_rd_q[WrDepth-1]};
      end
      if (wq_push) begin
        wq_wr_q <= {wq_wr_q[WrDepth-2:0], wq_wr_q[WrDepth-1]};
      end
      if (wq_push && !wq_pop) begin
        wq_count_q <= wq_count_q + 1'b1;
      end else if (wq_pop && !wq_push) begin
        wq_count_q <= wq_count_q - 1'b1;
      end
    end
  end

  for (genvar i = 0; i < WrDepth; i++) begin : g_wq
    always_ff @(posedge clk_i) begin
      if (wq_push && wq_wr_q[i]) begin
        wq_q[i] <= wq_in;
      end
    end
  end

  assign tb_wr_req_o.valid = (wq_valid_q & wq_rd_q) != '0;
  assign tb_wr_req_o.addr  = quad_addr(wq_head.addr);
  assign tb_wr_req_o.data  = wq_head.data;
  assign tb_wr_req_o.be    = wq_head.be;

  // ISSUE
  // Reads do not wait for older writes of their quad: stage C merges them in
  // from the write history and from the write leaving stage D.
  logic [2:0] inflight;
  logic       wq_credit;
  logic       drained;

  assign inflight  = 3'(b_valid_q) + 3'(c_valid_q) + 3'(d_valid_q);
  assign wq_credit = (32'(wq_count_q) + 32'(inflight)) < WrDepth;
  assign drained   = !b_valid_q && !c_valid_q && !d_valid_q && (wq_count_q == '0);

  assign tb_rd_req_o.valid = a_valid_q && !a_tile_end_q && a_q.read && wq_credit;
  assign tb_rd_req_o.addr  = quad_addr(a_q.addr);

  assign tile_end_valid_o = a_valid_q && a_tile_end_q && drained;
  assign tile_end_o       = a_tile_q;

  always_comb begin
    if (!a_valid_q) begin
      a_advance = 1'b0;
    end else if (a_tile_end_q) begin
      a_advance = tile_end_valid_o && tile_end_ready_i;
    end else if (a_q.read) begin
      a_advance = tb_rd_req_o.valid && tb_rd_rsp_i.ready;
    end else begin
      a_advance = wq_credit;
    end
  end

  // STAGES B TO D
  // The stored color arrives in stage C and is registered before the blend.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_advance && !a_tile_end_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
    end
  end

  // WRITE HISTORY
  // The last writes, youngest first. A read issues only while the queue and
  // the stages ahead of it hold fewer than WrDepth writes, so every write it
  // cannot see in the returned data is among them or leaves stage D in the
  // same cycle.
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
      if (hist_valid_q[i] && (hist_q[i].addr == c_q.addr)) begin
        for (int b = 0; b < QuadBits / 8; b++) begin
          if (hist_q[i].be[b]) begin
            stored[8*b +: 8] = hist_q[i].data[8*b +: 8];
          end
        end
      end
    end
    if (wq_push && (wq_in.addr == c_q.addr)) begin
      for (int b = 0; b < QuadBits / 8; b++) begin
        if (wq_in.be[b]) begin
          stored[8*b +: 8] = wq_in.data[8*b +: 8];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    b_q     <= a_q;
    c_q     <= b_q;
    d_q     <= c_q;
    d_dst_q <= stored;
  end

  // BLEND
  logic [QuadBits-1:0]   result;
  logic [QuadBits/8-1:0] result_be;

  for (genvar k = 0; k < SamplesPerQuad; k++) begin : g_sample
    logic [31:0] blended;

    mdr_color_blend u_blend (
      .draw_i (d_q.draw),
      .src_i  (d_q.color[k/4]),
      .dst_i  (d_dst_q[SampleW*k +: SampleW]),
      .color_o(blended)
    );

    assign result[SampleW*k +: SampleW] = d_q.read ? blended : d_q.color[k/4];
    assign result_be[4*k +: 4]          = d_q.cov[k] ? d_q.draw.color_mask : 4'h0;
  end

  assign wq_push = d_valid_q;
  assign wq_in   = '{addr: d_q.addr, data: result, be: result_be};

  assign idle_o = !a_valid_q && drained;

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tb_rd_req_o.valid && !tb_wr_req_o.valid && !tile_end_valid_o);
  a_wr_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tb_wr_req_o.valid && !tb_wr_rsp_i.ready |=> tb_wr_req_o.valid && $stable(tb_wr_req_o));
  a_tile_end_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_end_valid_o && !tile_end_ready_i |=> tile_end_valid_o && $stable(tile_end_o));
  a_read_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (c_valid_q && c_q.read) == tb_rd_rsp_i.data_valid);
  a_wq_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push |-> (wq_count_q != WrCntW'(WrDepth)) || wq_pop);
  a_wq_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot(wq_rd_q) && $onehot(wq_wr_q));
`endif

endmodule
