// Quad order through the color dispatch and sequencer, with every quad stamped with its number.
module color_check
  import mdr_pkg::*;
#(
  localparam int unsigned OrdW = 4  // above the quads either stage can hold
)
`ifdef FORMAL
(
  input logic             clk_i,
  input logic             offer,       // new token offered
  input logic [2:0]       kind,
  input logic             shade_ext,
  input logic             late,
  input logic [1:0]       cov,
  input logic             attr_offer,
  input logic             sh_out_ready,
  input logic             ret_offer,
  input logic             ret_kill,    // kill sample 1
  input logic             late_ready,
  input logic             late_offer,
  input logic             late_keep,   // late test keeps sample 1
  input logic             out_ready
)
`endif
;

  // Shading at four quads in flight keeps the in-order queue at its smallest legal size
  localparam mdr_cfg_t ProofCfg = '{
    TargetMax:     256,
    TileSize:      32,
    Attrs:         8,
    ClipRects:     8,
    DrawStates:    16,
    RdOutstanding: 4,
    WrOutstanding: 4,
    ShadeInFlight: 4,
    TileStates:    64,
    BinCacheLines: 2,
    VertexCache:   4
  };
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned SendDepth  = 4;

  int unsigned passed;  // quads out, for the log

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 20000;

  logic            clk_i = 1'b0;
  logic            rst_ni;
  logic            offer;
  logic [2:0]      kind;
  logic            shade_ext;
  logic            late;
  logic [1:0]      cov;
  logic            attr_offer;
  logic            sh_out_ready;
  logic            ret_offer;
  logic            ret_kill;
  logic            late_ready;
  logic            late_offer;
  logic            late_keep;
  logic            out_ready;
  int unsigned     cycle = 0;
  logic [1:0]      phase;

  always #5 clk_i = ~clk_i;

  // The reset falls after time zero so that every flop sees its edge
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end

  // RANDOM STIMULUS
  // Driven on the falling edge. The phase swings the back pressure so that
  // every queue runs full and empty.
  assign phase = 2'(cycle >> 7);

  always @(negedge clk_i) begin
    offer        = ($urandom_range(3) != 0);
    kind         = ($urandom_range(3) != 0) ? TokQuad : 3'($urandom_range(4));
    shade_ext    = 1'($urandom);
    late         = 1'($urandom);
    cov          = 2'($urandom);
    attr_offer   = ($urandom_range(3) != 0);
    sh_out_ready = (phase == 2'd1) ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
    ret_offer    = (phase == 2'd2) ? ($urandom_range(7) == 0) : ($urandom_range(1) == 0);
    ret_kill     = 1'($urandom);
    late_ready   = 1'($urandom);
    late_offer   = (phase == 2'd0) ? ($urandom_range(7) == 0) : ($urandom_range(1) == 0);
    late_keep    = 1'($urandom);
    out_ready    = (phase == 2'd3) ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
    cycle        = cycle + 1;
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("color_check: %0d cycles, %0d quads out, no assertion failed", Cycles, passed);
      $finish;
    end
  end
`endif

  // DUT PORTS
  logic             tok_valid;
  logic             tok_ready;
  mdr_dtok_t        tok;
  logic             attr_ready;
  logic             sh_out_valid;
  mdr_sh_out_t      sh_out;
  logic             sh_ret_valid;
  logic             sh_ret_ready;
  mdr_sh_ret_t      sh_ret;
  logic             queue_valid;
  logic             queue_ready;
  mdr_color_entry_t queue;
  logic             late_valid;
  logic [15:0]      late_kill;
  logic             late_in_valid;
  logic             late_in_ready;
  logic [15:0]      late_in_cov;
  logic             out_valid;
  mdr_color_item_t  out;
  mdr_color_quad_t  out_quad;
  logic             dispatch_idle;
  logic             backlog;
  logic             seq_idle;
  logic             idle;

  // QUAD NUMBERS
  // Every quad taken into the queue gets the next number. The number goes in
  // as the sequence number, the x position and the red byte of pixel 0, so that
  // each quad out shows which one it is.
  mdr_depth_quad_t tok_quad;
  logic            take;
  logic            take_quad;
  logic            take_late;
  logic            leave;   // a quad leaves the sequencer
  logic [OrdW-1:0] taken_q;
  logic [OrdW-1:0] passed_q;
  logic [OrdW-1:0] late_taken_q;
  logic [OrdW-1:0] late_asked_q;
  logic [OrdW-1:0] ext_taken_q;   // attributes trail by at most the send queue
  logic [OrdW-1:0] attr_taken_q;
  logic            attr_hold_q;
  logic            attr_valid;

  assign tok_quad  = mdr_depth_quad_t'(tok.data[$bits(mdr_depth_quad_t)-1:0]);
  assign take      = tok_valid && tok_ready;
  assign take_quad = take && (tok.kind == TokQuad) && ((tok_quad.quad.cov != '0) || tok_quad.late);
  assign take_late = take_quad && tok_quad.late;

  // The attribute stream offers an entry at any time and holds it until it is taken
  assign attr_valid = attr_hold_q || attr_offer;
  assign out_quad  = mdr_color_quad_t'(out.data);
  assign leave     = out_valid && out_ready && (out.kind == TokQuad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      passed_q     <= '0;
      late_taken_q <= '0;
      late_asked_q <= '0;
      ext_taken_q  <= '0;
      attr_taken_q <= '0;
      attr_hold_q  <= 1'b0;
      passed       <= 0;
    end else begin
      ext_taken_q  <= ext_taken_q + OrdW'(take && (tok.kind == TokQuad) && tok_quad.ext);
      attr_taken_q <= attr_taken_q + OrdW'(attr_ready);
      attr_hold_q  <= attr_valid && !attr_ready;
      taken_q      <= taken_q + OrdW'(take_quad);
      passed_q     <= passed_q + OrdW'(leave);
      late_taken_q <= late_taken_q + OrdW'(take_late);
      late_asked_q <= late_asked_q + OrdW'(late_valid && late_ready);
      passed       <= passed + 32'(leave);
    end
  end

  // TOKEN SOURCE
  // Blend, logic op, abort and anti-aliased lines are off. A quad covers
  // sample 0 or nothing, and neither the kill mask nor the late test ever
  // removes sample 0, so only quads that arrive empty and early are dropped.
  // A late quad always carries sample 0. Quads are shaded or late only after
  // a draw token that allows it. A token offered stays up until it is taken.
  logic            draw_seen_q;
  mdr_dtok_t       tok_new;
  mdr_depth_quad_t quad_new;
  mdr_draw_state_t draw_new;
  mdr_prim_info_t  prim_new;
  mdr_dtok_t       tok_hold_q;
  logic            tok_hold_valid_q;

  always_comb begin
    quad_new                    = '0;
    quad_new.ext                = shade_ext && draw_seen_q;
    quad_new.late               = late && draw_seen_q;
    quad_new.color[0][OrdW-1:0] = taken_q;
    quad_new.quad.cov[1:0]      = (cov[0] || late) ? {cov[1], 1'b1} : 2'b00;
    quad_new.quad.qx            = taken_q;
    draw_new                    = '0;
    draw_new.shade_ext          = 1'b1;
    draw_new.late_z             = 1'b1;
    draw_new.color_mask         = 4'hF;
    prim_new                    = '0;
    prim_new.rec_kind           = RecTri;
    tok_new.kind                = (kind > 3'(TokTileEnd)) ? TokQuad : kind;
    unique case (tok_new.kind)
      TokQuad: tok_new.data = DepthPayloadW'(quad_new);
      TokDraw: tok_new.data = DepthPayloadW'(draw_new);
      TokPrim: tok_new.data = DepthPayloadW'(prim_new);
      default: tok_new.data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_hold_valid_q <= 1'b0;
      tok_hold_q       <= '0;
      draw_seen_q      <= 1'b0;
    end else begin
      tok_hold_valid_q <= tok_valid && !tok_ready;
      tok_hold_q       <= tok;
      draw_seen_q      <= draw_seen_q || (take && (tok.kind == TokDraw));
    end
  end

  assign tok_valid = tok_hold_valid_q || offer;
  assign tok       = tok_hold_valid_q ? tok_hold_q : tok_new;

  // SHADING STAGE
  // An in-order queue of the quad numbers sent. It returns the number as the
  // color, at any latency and with any kill mask that keeps sample 0.
  logic            sh_send;
  logic            sh_take;
  logic            shade_room;
  logic            shade_valid;
  logic [OrdW-1:0] shade_head;
  logic [2:0]      shade_count;
  logic            ret_hold_q;
  logic [15:0]     ret_kill_q;
  logic [15:0]     kill;

  assign sh_send = sh_out_valid && sh_out_ready;
  assign sh_take = sh_ret_valid && sh_ret_ready;

  mdr_fifo #(
    .data_t(logic [OrdW-1:0]),
    .Depth (4)
  ) u_shade (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (sh_send),
    .in_ready_o (shade_room),
    .in_data_i  (sh_out.x[OrdW:1]),
    .out_valid_o(shade_valid),
    .out_ready_i(sh_take),
    .out_data_o (shade_head),
    .count_o    (shade_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_hold_q <= 1'b0;
      ret_kill_q <= '0;
    end else begin
      ret_hold_q <= sh_ret_valid && !sh_ret_ready;
      ret_kill_q <= kill;
    end
  end

  assign kill         = ret_hold_q ? ret_kill_q : {14'h0, ret_kill, 1'b0};
  assign sh_ret_valid = ret_hold_q || (ret_offer && shade_valid);
  assign sh_ret.kill  = kill;
  assign sh_ret.color = 128'(shade_head);

  // LATE DEPTH LANE
  // Answers the late requests in order, at any latency, with a coverage that
  // keeps sample 0.
  logic       late_room;
  logic       late_pending;
  logic [2:0] late_count;
  logic       rsp_hold_q;
  logic       rsp_keep_q;
  logic       rsp_keep;

  mdr_fifo #(
    .data_t(logic),
    .Depth (4)
  ) u_late (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (late_valid && late_ready),
    .in_ready_o (late_room),
    .in_data_i  (1'b0),
    .out_valid_o(late_pending),
    .out_ready_i(late_in_valid && late_in_ready),
    .out_data_o (),
    .count_o    (late_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hold_q <= 1'b0;
      rsp_keep_q <= 1'b0;
    end else begin
      rsp_hold_q <= late_in_valid && !late_in_ready;
      rsp_keep_q <= rsp_keep;
    end
  end

  assign rsp_keep      = rsp_hold_q ? rsp_keep_q : late_keep;
  assign late_in_valid = rsp_hold_q || (late_offer && late_pending);
  assign late_in_cov   = {14'h0, rsp_keep, 1'b1};

  // DISPATCH AND SEQUENCER
  // Wired as in the color unit
  mdr_color_dispatch #(
    .Cfg      (ProofCfg),
    .SendDepth(SendDepth)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (1'b0),
    .tok_valid_i   (tok_valid),
    .tok_ready_o   (tok_ready),
    .tok_i         (tok),
    .attr_valid_i  (attr_valid),
    .attr_ready_o  (attr_ready),
    .attr_i        ('0),
    .sh_out_valid_o(sh_out_valid),
    .sh_out_ready_i(sh_out_ready),
    .sh_out_o      (sh_out),
    .queue_valid_o (queue_valid),
    .queue_ready_i (queue_ready),
    .queue_o       (queue),
    .backlog_o     (backlog),
    .idle_o        (dispatch_idle)
  );

  mdr_color_seq #(
    .OrderDepth(OrderDepth)
  ) u_seq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (1'b0),
    .queue_valid_i  (queue_valid),
    .queue_ready_o  (queue_ready),
    .queue_i        (queue),
    .sh_ret_valid_i (sh_ret_valid),
    .sh_ret_ready_o (sh_ret_ready),
    .sh_ret_i       (sh_ret),
    .late_valid_o   (late_valid),
    .late_ready_i   (late_ready),
    .late_kill_o    (late_kill),
    .late_in_valid_i(late_in_valid),
    .late_in_ready_o(late_in_ready),
    .late_in_cov_i  (late_in_cov),
    .out_valid_o    (out_valid),
    .out_ready_i    (out_ready),
    .out_o          (out),
    .idle_o         (seq_idle)
  );

  assign idle = dispatch_idle && seq_idle;

  // CHECKS
  // Sample 0 of every quad out is covered and carries the quad number.
  logic match;
  logic order_ok;
  logic source_ok;
  logic drain_ok;
  logic shade_ok;
  logic late_ok;
  logic join_ok;
  logic attr_ok;
  logic backlog_ok;

  assign match     = (out_quad.color[0][OrdW-1:0] == passed_q) && out_quad.cov[0] &&
                     (out_quad.addr.qx == passed_q);
  assign order_ok  = !leave || match;
  assign source_ok = !leave || (passed_q != taken_q);
  assign drain_ok  = !idle || ((passed_q == taken_q) && !shade_valid && !late_pending);
  assign shade_ok  = !sh_send || shade_room;
  assign late_ok   = !(late_valid && late_ready) || (late_room && (late_asked_q != late_taken_q));
  assign join_ok   = (late_in_valid && late_in_ready) == (leave && out_quad.late);
  assign attr_ok   = !attr_ready || (attr_valid && (attr_taken_q != ext_taken_q));
  assign backlog_ok = !backlog || !dispatch_idle;

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_order  : assert (order_ok);
      a_source : assert (source_ok);
      a_drain  : assert (drain_ok);
      a_shade  : assert (shade_ok);
      a_late   : assert (late_ok);
      a_join   : assert (join_ok);
      a_attr   : assert (attr_ok);
      a_backlog : assert (backlog_ok);
    end
  end

`ifdef COVER
  // Reached within the proof depth: every queue full, late quads answered, and quads pass
  always_comb begin
    if (rst_ni) begin
      c_busy : cover (OrdW'(taken_q - passed_q) == OrdW'(8));
      c_late : cover (late_asked_q == OrdW'(3) && passed_q == OrdW'(2));
      c_flow : cover (passed_q == OrdW'(4));
      c_backlog : cover (backlog && leave);
    end
  end
`endif
`else
  a_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave |-> match);
  a_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave |-> passed_q != taken_q);
  a_drain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle |-> passed_q == taken_q && !shade_valid && !late_pending);
  a_shade : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_send |-> shade_room);
  a_late : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_valid && late_ready |-> late_room && late_asked_q != late_taken_q);
  a_join : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (late_in_valid && late_in_ready) == (leave && out_quad.late));
  a_attr : assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_ready |-> attr_valid && attr_taken_q != ext_taken_q);
  a_backlog : assert property (@(posedge clk_i) disable iff (!rst_ni)
    backlog |-> !dispatch_idle);
`endif

endmodule
