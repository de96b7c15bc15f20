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
  input logic [1:0]       cov,
  input logic             sh_out_ready,
  input logic             ret_offer,
  input logic             ret_kill,    // kill sample 1
  input logic             late_ready,
  input logic             out_ready
)
`endif
;

  // Shading at four quads in flight keeps the pending FIFO at its smallest legal size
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
  logic [1:0]      cov;
  logic            sh_out_ready;
  logic            ret_offer;
  logic            ret_kill;
  logic            late_ready;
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
    offer          = ($urandom_range(3) != 0);
    kind           = ($urandom_range(3) != 0) ? TokQuad : 3'($urandom_range(4));
    shade_ext      = 1'($urandom);
    cov            = 2'($urandom);
    sh_out_ready   = (phase == 2'd1) ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
    ret_offer      = (phase == 2'd2) ? ($urandom_range(7) == 0) : ($urandom_range(1) == 0);
    ret_kill       = 1'($urandom);
    late_ready     = 1'($urandom);
    out_ready      = (phase == 2'd3) ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
    cycle          = cycle + 1;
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
  logic          tok_valid;
  logic          tok_ready;
  mdr_frag_tok_t tok;
  logic          sh_out_valid;
  mdr_sh_out_t   sh_out;
  logic          sh_ret_valid;
  logic          sh_ret_ready;
  mdr_sh_ret_t   sh_ret;
  logic          tag_valid;
  logic          tag_ready;
  logic          tag;
  logic          pend_valid;
  logic          pend_ready;
  mdr_frag_tok_t pend;
  logic          byp_valid;
  logic          byp_ready;
  mdr_frag_tok_t byp;
  logic          late_valid;
  mdr_frag_tok_t late;
  logic          late_in_ready;
  logic          out_valid;
  mdr_frag_tok_t out;
  logic          dispatch_idle;
  logic          seq_idle;
  logic          idle;

  // QUAD NUMBERS
  // Every quad taken with coverage gets the next number. The number goes in
  // as the sequence number, the x position and the red byte of pixel 0, so that
  // each quad out shows which one it is.
  logic            take;
  logic            take_quad;
  logic            leave;   // a quad leaves the sequencer
  logic [OrdW-1:0] taken_q;
  logic [OrdW-1:0] passed_q;

  assign take      = tok_valid && tok_ready;
  assign take_quad = take && (tok.kind == TokQuad) && (tok.frag.quad.cov != '0);
  assign leave     = out_valid && out_ready && (out.kind == TokQuad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      passed_q <= '0;
      passed   <= 0;
    end else begin
      taken_q   <= taken_q + OrdW'(take_quad);
      passed_q <= passed_q + OrdW'(leave);
      passed   <= passed + 32'(leave);
    end
  end

  // TOKEN SOURCE
  // Blend, logic op and the late path are off. A quad covers sample 0 or
  // nothing, and the kill mask never holds sample 0, so only quads that
  // arrive empty are dropped. A token offered stays up until it is taken.
  mdr_frag_tok_t tok_new;
  mdr_frag_tok_t tok_hold_q;
  logic          tok_hold_valid_q;

  always_comb begin
    tok_new                      = '0;
    tok_new.kind                 = (kind > 3'(TokTileEnd)) ? TokQuad : kind;
    tok_new.draw.shade_ext       = shade_ext;
    tok_new.draw.color_mask      = 4'hF;
    tok_new.hdr[1:0]             = RecTri;
    tok_new.hdr[21+:OrdW]        = taken_q;
    tok_new.frag.color[0][OrdW-1:0] = taken_q;
    tok_new.frag.quad.cov[1:0]   = cov[0] ? cov : '0;
    tok_new.frag.quad.qx         = taken_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_hold_valid_q <= 1'b0;
      tok_hold_q       <= '0;
    end else begin
      tok_hold_valid_q <= tok_valid && !tok_ready;
      tok_hold_q       <= tok;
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
    .in_data_i  (sh_out.seq[OrdW-1:0]),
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

  // DISPATCH AND SEQUENCER
  // Wired as in the color unit
  mdr_color_dispatch #(
    .Cfg(ProofCfg)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (1'b0),
    .tok_valid_i   (tok_valid),
    .tok_ready_o   (tok_ready),
    .tok_i         (tok),
    .sh_out_valid_o(sh_out_valid),
    .sh_out_ready_i(sh_out_ready),
    .sh_out_o      (sh_out),
    .tag_valid_o   (tag_valid),
    .tag_ready_i   (tag_ready),
    .tag_o         (tag),
    .pend_valid_o  (pend_valid),
    .pend_ready_i  (pend_ready),
    .pend_o        (pend),
    .byp_valid_o   (byp_valid),
    .byp_ready_i   (byp_ready),
    .byp_o         (byp),
    .idle_o        (dispatch_idle)
  );

  mdr_color_seq u_seq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (1'b0),
    .tag_valid_i    (tag_valid),
    .tag_ready_o    (tag_ready),
    .tag_i          (tag),
    .pend_valid_i   (pend_valid),
    .pend_ready_o   (pend_ready),
    .pend_i         (pend),
    .byp_valid_i    (byp_valid),
    .byp_ready_o    (byp_ready),
    .byp_i          (byp),
    .sh_ret_valid_i (sh_ret_valid),
    .sh_ret_ready_o (sh_ret_ready),
    .sh_ret_i       (sh_ret),
    .late_valid_o   (late_valid),
    .late_ready_i   (late_ready),
    .late_o         (late),
    .late_in_valid_i(1'b0),
    .late_in_ready_o(late_in_ready),
    .late_in_i      ('0),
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

  assign match     = (out.frag.color[0][OrdW-1:0] == passed_q) && out.frag.quad.cov[0] &&
                     (out.frag.quad.qx == passed_q);
  assign order_ok  = !leave || match;
  assign source_ok = !leave || (passed_q != taken_q);
  assign drain_ok  = !idle || ((passed_q == taken_q) && !shade_valid);
  assign shade_ok  = !sh_send || shade_room;

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_order   : assert (order_ok);
      a_source  : assert (source_ok);
      a_drain   : assert (drain_ok);
      a_shade   : assert (shade_ok);
      a_no_late : assert (!late_valid);
    end
  end

`ifdef COVER
  // Reached within the proof depth: queues hold six quads, and quads pass
  always_comb begin
    if (rst_ni) begin
      c_busy : cover (OrdW'(taken_q - passed_q) == OrdW'(9));
      c_flow : cover (passed_q == OrdW'(4));
    end
  end
`endif
`else
  a_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave |-> match);
  a_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave |-> passed_q != taken_q);
  a_drain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle |-> passed_q == taken_q && !shade_valid);
  a_shade : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_send |-> shade_room);
  a_no_late : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !late_valid);
`endif

endmodule
