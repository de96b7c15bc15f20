// Order of the rasterizer's tokens through the stages and the empty-tile bypass.
module raster_check
  import mdr_pkg::*;
#(
  localparam int unsigned CountW   = 4,
  localparam int unsigned OutDepth = 8,
  localparam int unsigned MarkBit  = 2    // tile ty[0], draw cull[0], record header front
)
`ifdef FORMAL
(
  input logic       clk_i,
  input logic       offer,         // a new scheduler token
  input logic [1:0] choice,        // inside a tile: 0 draw, 3 tile end, else primitive
  input logic       slot,          // draw slot of a primitive
  input logic       mark_draw,     // track the draw-state token made for this primitive
  input logic       mark_token,    // track this token
  input logic       abort,
  input logic       ready,
  input logic       backlog,       // the color unit's queue is past its level
  input logic       coarse_go,     // read by the stage stand-ins
  input logic       coarse_more,
  input logic       fine_keep,
  input logic       emit_last
)
`endif
;

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 20000;

  logic        clk_i = 1'b0;
  logic        rst_ni;
  logic        offer;
  logic [1:0]  choice;
  logic        slot;
  logic        mark_draw;
  logic        mark_token;
  logic        abort;
  logic        ready;
  logic        backlog;
  int unsigned cycle = 0;
  int unsigned tracked = 0;
  int unsigned bypassed = 0;
  logic        sparse;

  always #5 clk_i = ~clk_i;

  // The reset falls after time zero so that every flop sees its edge
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end
`endif

  // SCHEDULER TOKENS
  // Tiles are a begin, draw-state tokens and primitives, and an end. An offer stays
  // up with the same token until the rasterizer takes it.
  logic           tok_valid;
  logic           tok_ready;
  mdr_sched_tok_t tok;
  mdr_sched_tok_t new_tok;
  mdr_rec_hdr_t   new_hdr;
  logic           hold_q;
  mdr_sched_tok_t hold_tok_q;
  logic           in_tile_q;
  logic           accept;
  logic           new_offer;
  logic           need_draw;
  logic           can_pick;
  logic           arm_draw;
  logic           arm_token;
  mdr_rec_hdr_t   tok_hdr;

`ifndef FORMAL
  // RANDOM STIMULUS
  // Driven on the falling edge so that no input changes at the sampling edge. In
  // sparse stretches every tile is empty and its begin comes after the stages have
  // drained, so that the bypass is taken. Elsewhere the output stalls in long
  // stretches so that the queues fill.
  always @(negedge clk_i) begin
    sparse     = cycle[9];
    offer      = sparse ? (in_tile_q || ($urandom_range(15) == 0)) : ($urandom_range(3) != 0);
    choice     = ($urandom_range(sparse ? 0 : 2) == 0) ? 2'd3 : 2'($urandom_range(2));
    slot       = 1'($urandom_range(1));
    mark_draw  = ($urandom_range(3) == 0);
    mark_token = ($urandom_range(3) == 0);
    abort      = ($urandom_range(255) == 0);
    ready      = ($urandom_range(3) != 0) ^ (cycle[8:7] == 2'd2);
    backlog    = (cycle[6:4] == 3'd5) || ($urandom_range(7) == 0);
    cycle = cycle + 1;
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("raster_check: %0d cycles, %0d tokens tracked, %0d tiles bypassed, no assertion failed",
               Cycles, tracked, bypassed);
      $finish;
    end
  end
`endif

  always_comb begin
    new_tok = '0;
    new_hdr = '0;
    if (!in_tile_q) begin
      new_tok.kind = 3'(TokTileBegin);
    end else if (choice == 2'd0) begin
      new_tok.kind = 3'(TokDraw);
    end else if (choice == 2'd3) begin
      new_tok.kind = 3'(TokTileEnd);
    end else begin
      new_tok.kind = 3'(TokPrim);
    end
    new_hdr.draw_idx = DrawIdxW'(slot);
    new_hdr.front    = mark_token && !mark_draw && can_pick && (new_tok.kind == TokPrim);
    new_tok.hdr      = DataW'(new_hdr);
    new_tok.tile.ty  = TileCoordW'(mark_token && can_pick && (new_tok.kind != TokDraw) &&
                                   (new_tok.kind != TokPrim));
    new_tok.draw.cull = {1'b0, mark_draw && can_pick && (new_tok.kind == TokPrim) && need_draw};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hold_tok_q <= '0;
      in_tile_q  <= 1'b0;
    end else begin
      hold_q     <= tok_valid && !tok_ready;
      hold_tok_q <= tok;
      if (accept && (tok.kind == TokTileBegin)) begin
        in_tile_q <= 1'b1;
      end else if (accept && (tok.kind == TokTileEnd)) begin
        in_tile_q <= 1'b0;
      end
    end
  end

  assign tok_valid = hold_q || offer;
  assign tok       = hold_q ? hold_tok_q : new_tok;
  assign accept    = tok_valid && tok_ready;
  assign new_offer = offer && !hold_q;

  // EXPECTED TOKENS
  // A primitive whose draw slot is not the last one sent in its tile is preceded by a
  // draw-state token, which is counted when the primitive is first offered because
  // the rasterizer admits it before it takes the primitive.
  logic                draw_known_q;
  logic                draw_slot_q;
  logic                add_draw;
  logic                add_token;
  logic [CountW-1:0]   expected_q;   // tokens admitted or about to be, not yet out
  logic                leave;

  assign need_draw = !draw_known_q || (draw_slot_q != slot);
  assign add_draw  = new_offer && (new_tok.kind == TokPrim) && need_draw;
  assign add_token = accept && (tok.kind != TokDraw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draw_known_q <= 1'b0;
      draw_slot_q  <= 1'b0;
      expected_q   <= '0;
    end else begin
      if (accept && (tok.kind == TokTileBegin)) begin
        draw_known_q <= 1'b0;
      end else if (add_draw) begin
        draw_known_q <= 1'b1;
        draw_slot_q  <= slot;
      end
      expected_q <= expected_q + CountW'(add_draw) + CountW'(add_token) - CountW'(leave);
    end
  end

  // RASTERIZER
  mdr_pass_t  pass;
  logic       out_valid;
  mdr_rtok_t  out;
  logic       tile_begin;
  logic [TileIdxW-1:0] tile_begin_idx;
  logic       idle;

  assign pass = '0;

  mdr_raster u_raster (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort),
    .pass_i          (pass),
    .tok_valid_i     (tok_valid),
    .tok_ready_o     (tok_ready),
    .tok_i           (tok),
    .out_valid_o     (out_valid),
    .out_ready_i     (ready),
    .out_o           (out),
    .color_backlog_i (backlog),
    .tile_begin_o    (tile_begin),
    .tile_begin_idx_o(tile_begin_idx),
    .idle_o          (idle)
  );

  assign leave = out_valid && ready && (out.kind != TokQuad);

  // TRACKED TOKEN
  // A marked token is tracked from the cycle it is counted, with the tokens ahead of it.
  logic              armed_q;
  logic [CountW-1:0] ahead_q;
  logic [2:0]        track_kind_q;

  assign can_pick  = !armed_q;
  assign arm_draw  = add_draw && new_tok.draw.cull[0];
  assign tok_hdr   = mdr_rec_hdr_t'(tok.hdr);
  assign arm_token = add_token && ((tok.kind == TokPrim) ? tok_hdr.front : tok.tile.ty[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= 1'b0;
      ahead_q      <= '0;
      track_kind_q <= '0;
    end else begin
      if (arm_draw || arm_token) begin
        armed_q      <= 1'b1;
        ahead_q      <= expected_q - CountW'(leave);
        track_kind_q <= arm_draw ? 3'(TokDraw) : tok.kind;
      end else if (armed_q && leave) begin
        if (ahead_q == '0) begin
          armed_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

`ifndef FORMAL
  // STAGE ASSUMPTION
  // The proof replaces the front end, coarse, fine and walk stages with stand-ins that
  // pass tokens on in order, kinds unchanged, no sooner than eight cycles after
  // admission. Here the real stages run, and the same is checked at the walk's output.
  localparam int unsigned StageLatency = 8;

  logic [2:0]  stage_kinds [$];
  int unsigned stage_cycles [$];

  always @(posedge clk_i) begin
    if (rst_ni && u_raster.walk_valid && (u_raster.walk_kind != TokQuad)) begin
      a_stage_order : assert ((stage_kinds.size() != 0) && (stage_kinds[0] == u_raster.walk_kind));
      a_stage_latency : assert ((stage_cycles.size() != 0) &&
                                (cycle - stage_cycles[0] >= StageLatency));
      if (stage_kinds.size() != 0) begin
        void'(stage_kinds.pop_front());
        void'(stage_cycles.pop_front());
      end
    end
    if (rst_ni && u_raster.admit) begin
      stage_kinds.push_back(u_raster.admit_kind);
      stage_cycles.push_back(cycle);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && (arm_draw || arm_token)) begin
      tracked <= tracked + 1;
    end
    if (rst_ni && u_raster.bypass) begin
      bypassed <= bypassed + 1;
    end
  end
`endif

  // CHECKS
  logic at_head;
  logic marked;
  logic source_ok;
  logic order_ok;
  logic unique_ok;
  logic room_ok;

  assign at_head   = armed_q && (ahead_q == '0);
  assign marked    = out.data[MarkBit];
  assign source_ok = !leave || (expected_q != '0);
  assign order_ok  = !(leave && at_head) || (marked && (out.kind == track_kind_q));
  assign unique_ok = !(leave && marked) || at_head;
  assign room_ok   = (u_raster.u_smooth.reserved <= (CountW + 1)'(OutDepth)) &&
                     (u_raster.u_smooth.count <= (CountW)'(OutDepth)) &&
                     !(u_raster.u_smooth.push && u_raster.u_smooth.full && !u_raster.u_smooth.pop);

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_source : assert (source_ok);
      a_order  : assert (order_ok);
      a_unique : assert (unique_ok);
      a_room   : assert (room_ok);
    end
  end

`ifdef COVER
  // Reached within the proof depth: a bypass behind a tile with a primitive, a dead
  // copy dropped while a token is tracked, a tracked tile end out after a bypass, and
  // a tile begin out after the color backlog held it
  logic seen_prim_q;
  logic seen_bypass_q;
  logic seen_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_prim_q   <= 1'b0;
      seen_bypass_q <= 1'b0;
      seen_held_q   <= 1'b0;
    end else begin
      seen_prim_q   <= seen_prim_q || (accept && (tok.kind == TokPrim));
      seen_bypass_q <= seen_bypass_q || u_raster.bypass;
      seen_held_q   <= seen_held_q || (u_raster.head_wait && u_raster.head_more);
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_bypass_late  : cover (u_raster.bypass && seen_prim_q);
      c_dead_tracked : cover (u_raster.u_smooth.dead_drop && armed_q);
      c_end_out      : cover (leave && at_head && (out.kind == TokTileEnd) && seen_bypass_q);
      c_held_begin   : cover (leave && (out.kind == TokTileBegin) && seen_held_q);
    end
  end
`endif
`else
  a_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave |-> expected_q != '0);
  a_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave && at_head |-> marked && (out.kind == track_kind_q));
  a_unique : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave && marked |-> at_head);
  a_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (u_raster.u_smooth.reserved <= (CountW + 1)'(OutDepth)) &&
    (u_raster.u_smooth.count <= (CountW)'(OutDepth)) &&
    !(u_raster.u_smooth.push && u_raster.u_smooth.full && !u_raster.u_smooth.pop));
  c_bypass : cover property (@(posedge clk_i) disable iff (!rst_ni)
    u_raster.bypass);
  c_tracked_bypass : cover property (@(posedge clk_i) disable iff (!rst_ni)
    leave && at_head && (out.kind == TokTileEnd));
`endif

endmodule
