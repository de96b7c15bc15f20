// Shading dispatch: sends external quads to shading and queues every item in order.
module mdr_color_dispatch
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t    Cfg       = MdrDefaultCfg,
  parameter int unsigned SendDepth = 8    // covers the attributes trailing their quads
) (
  input  logic             clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic             rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic             abort_i,

  input  logic             tok_valid_i,
  output logic             tok_ready_o,
  input  mdr_dtok_t        tok_i,
  input  logic             attr_valid_i,
  output logic             attr_ready_o,
  input  mdr_attr_quad_t   attr_i,

  output logic             sh_out_valid_o,
  input  logic             sh_out_ready_i,
  output mdr_sh_out_t      sh_out_o,

  output logic             queue_valid_o,
  input  logic             queue_ready_i,
  output mdr_color_entry_t queue_o,

  output logic             backlog_o,   // the in-order queue holds more than BacklogLevel items
  output logic             idle_o
);

  localparam int unsigned Depth     = Cfg.ShadeInFlight;
  localparam int unsigned CountW    = $clog2(Depth + 1);
  localparam int unsigned SendCntW  = $clog2(SendDepth + 1);
  localparam int unsigned QuadW     = $bits(mdr_depth_quad_t);
  localparam int unsigned TileW     = $bits(mdr_tile_info_t);
  localparam int unsigned PrimW     = $bits(mdr_prim_info_t);
  localparam int unsigned BlendLsb  = 160;  // draw-state words 5 to 7
  localparam int unsigned BlendW    = 96;
  localparam int unsigned ItemDataW = $bits(mdr_color_quad_t);
  localparam int unsigned AlphaLsb  = 24;
  // Half the queue. A shading stage that returns every quad 16 cycles later keeps
  // 16 to 20 entries in use, so the rasterizer's next tile begin is not held in
  // nominal operation, and a backlog down to this level drains inside the 64
  // cycles of an empty tile's window.
  localparam int unsigned BacklogLevel = Depth / 2;

  function automatic logic [7:0] mul255(input logic [7:0] a, input logic [7:0] b);
    logic [15:0] t;
    logic [16:0] rounded;
    logic [16:0] total;
    t       = a * b;
    rounded = 17'(t) + 17'd128;
    total   = rounded + 17'(rounded[16:8]);
    return 8'(total >> 8);
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // TILE, DRAW AND PRIMITIVE STATE
  logic [TileCoordW-1:0] tile_tx_q;
  logic [TileCoordW-1:0] tile_ty_q;
  logic                  tile_half_q;
  mdr_prim_info_t        prim_q;
  logic                  shade_ext_q;
  logic                  late_z_q;
  mdr_depth_quad_t       quad;
  // verilator lint_off UNUSEDSIGNAL
  // Tokens hold more than this unit keeps
  mdr_draw_state_t       draw;
  mdr_tile_info_t        tile;
  // verilator lint_on UNUSEDSIGNAL
  logic                  is_quad;
  logic                  is_draw;
  logic                  is_prim;
  logic                  is_begin;
  logic                  is_end;
  logic                  fire;

  assign quad     = mdr_depth_quad_t'(tok_i.data[QuadW-1:0]);
  assign draw     = mdr_draw_state_t'(tok_i.data);
  assign tile     = mdr_tile_info_t'(tok_i.data[TileW-1:0]);
  assign is_quad  = tok_i.kind == TokQuad;
  assign is_draw  = tok_i.kind == TokDraw;
  assign is_prim  = tok_i.kind == TokPrim;
  assign is_begin = tok_i.kind == TokTileBegin;
  assign is_end   = tok_i.kind == TokTileEnd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_tx_q   <= '0;
      tile_ty_q   <= '0;
      tile_half_q <= 1'b0;
      prim_q      <= '0;
      shade_ext_q <= 1'b0;
      late_z_q    <= 1'b0;
    end else if (fire) begin
      if (is_begin) begin
        tile_tx_q   <= tile.tx;
        tile_ty_q   <= tile.ty;
        tile_half_q <= tile.half;
      end
      if (is_prim) begin
        prim_q <= mdr_prim_info_t'(tok_i.data[PrimW-1:0]);
      end
      if (is_draw) begin
        shade_ext_q <= draw.shade_ext;
        late_z_q    <= draw.late_z;
      end
    end
  end

  // CLASSIFY
  // A late quad always takes an entry, because the depth unit holds it until
  // its late request. Other quads without coverage, and all of them during an
  // abort, leave here. Tile begin and primitive tokens end here.
  logic covered;
  logic send;
  logic keep;
  logic need_attr;
  logic room;
  logic send_room;
  logic accept;
  logic push;

  assign covered   = quad.quad.cov != '0;
  assign send      = is_quad && quad.ext && covered && !abort_i;
  assign keep      = is_draw || is_end || (is_quad && (quad.late || (covered && !abort_i)));
  assign need_attr = is_quad && quad.ext;
  assign accept    = (!need_attr || send_room) && (!keep || room);

  assign tok_ready_o = active_q && accept;
  assign fire        = tok_valid_i && tok_ready_o;
  assign push        = fire && keep;

  // SHADING OUTPUT
  // Attributes trail their quads by the interpolator's perspective stage, so
  // an external quad waits for them in the send queue and not at the input.
  // Every external quad pops its attributes there, sent or not.
  typedef struct packed {
    logic                  send;
    logic                  front;
    logic [SeqW-1:0]       seq;
    logic [DrawIdxW-1:0]   draw_idx;
    logic [15:0]           cov;
    logic [CoordW-1:0]     y;
    logic [CoordW-1:0]     x;
  } send_t;

  send_t              send_in;
  send_t              send_head;
  logic               send_valid;
  logic               send_pop;
  logic [SendCntW-1:0] send_count;

  assign send_in = '{send:     send,
                     front:    prim_q.front,
                     seq:      prim_q.seq,
                     draw_idx: prim_q.draw_idx,
                     cov:      quad.quad.cov,
                     y:        CoordW'({tile_ty_q, quad.quad.qy, 1'b0}),
                     x:        CoordW'({tile_tx_q, quad.quad.qx, 1'b0})};

  mdr_fifo #(
    .data_t(send_t),
    .Depth (SendDepth)
  ) u_send_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (fire && need_attr),
    .in_ready_o (send_room),
    .in_data_i  (send_in),
    .out_valid_o(send_valid),
    .out_ready_i(send_pop),
    .out_data_o (send_head),
    .count_o    (send_count)
  );

  assign send_pop     = send_valid && attr_valid_i && (!send_head.send || sh_out_ready_i);
  assign attr_ready_o = send_pop;

  assign sh_out_valid_o    = send_valid && attr_valid_i && send_head.send;
  assign sh_out_o.attr     = attr_i;
  assign sh_out_o.front    = send_head.front;
  assign sh_out_o.seq      = send_head.seq;
  assign sh_out_o.draw_idx = send_head.draw_idx;
  assign sh_out_o.cov      = send_head.cov;
  assign sh_out_o.x        = send_head.x;
  assign sh_out_o.y        = send_head.y;

  // QUEUE ENTRY
  // A bypass quad of an anti-aliased line gets its alpha scaled here, a
  // shaded one in the sequencer when its color comes back.
  logic             scale;
  mdr_color_quad_t  body;
  mdr_color_entry_t entry;

  assign scale = prim_q.rec_kind == RecSmooth;

  always_comb begin
    body.late  = quad.late;
    body.color = quad.color;
    body.cov   = quad.quad.cov;
    body.addr  = '{half: tile_half_q, qx: quad.quad.qx, qy: quad.quad.qy};
    if (send) begin
      body.color    = '0;
      body.color[0] = quad.quad.smooth;
    end else if (scale) begin
      for (int p = 0; p < 4; p++) begin
        body.color[p][AlphaLsb +: 8] = mul255(quad.color[p][AlphaLsb +: 8], quad.quad.smooth[p]);
      end
    end
  end

  always_comb begin
    entry.shaded    = send;
    entry.scale     = scale;
    entry.item.kind = tok_i.kind;
    if (is_draw) begin
      entry.item.data = ItemDataW'(tok_i.data[BlendLsb +: BlendW]);
    end else if (is_end) begin
      entry.item.data = ItemDataW'(tok_i.data[TileW-1:0]);
    end else begin
      entry.item.data = body;
    end
  end

  // IN-ORDER QUEUE
  // Its free entries are the credits of sh_out, so no more quads are at
  // shading than the queue holds.
  logic [CountW-1:0] count;

  assign room = (count != CountW'(Depth));

  mdr_ahead_queue #(
    .data_t    (mdr_color_entry_t),
    .Depth     (Depth),
    .AheadDepth(4)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push),
    .in_data_i  (entry),
    .out_valid_o(queue_valid_o),
    .out_ready_i(queue_ready_i),
    .out_data_o (queue_o),
    .count_o    (count)
  );

  // BACKLOG
  // Registered here, and once more at the rasterizer, which is far away
  logic backlog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= 1'b0;
    end else begin
      backlog_q <= (count > CountW'(BacklogLevel));
    end
  end

  assign backlog_o = backlog_q;

  assign idle_o = (count == '0) && (send_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !attr_ready_o && !sh_out_valid_o && !queue_valid_o);
  a_in_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_valid_i && !tok_ready_o |=> tok_valid_i && $stable(tok_i));
  a_sh_cov : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_out_valid_o |-> sh_out_o.cov != '0);
  a_sh_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_out_valid_o && !sh_out_ready_i |=> sh_out_valid_o && $stable(sh_out_o));
  a_attr_taken : assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_ready_o |-> attr_valid_i && send_valid);
  a_send_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire && need_attr |-> send_room);
  a_ext_draw : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire && is_quad && quad.ext |-> shade_ext_q);
  a_late_draw : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire && is_quad && quad.late |-> late_z_q);
  a_push_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> room);
  a_backlog_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    backlog_o |-> !idle_o);
`endif

endmodule
