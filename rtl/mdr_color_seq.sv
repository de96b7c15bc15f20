// In-order sequencer: joins shaded and bypass quads, applies kill and smoothing, routes late depth.
module mdr_color_seq
  import mdr_pkg::*;
#(
  parameter int unsigned DirectDepth = 4,
  parameter int unsigned OrderDepth  = 16
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          abort_i,

  input  logic          tag_valid_i,
  output logic          tag_ready_o,
  input  logic          tag_i,
  input  logic          pend_valid_i,
  output logic          pend_ready_o,
  input  mdr_frag_tok_t pend_i,
  input  logic          byp_valid_i,
  output logic          byp_ready_o,
  input  mdr_frag_tok_t byp_i,
  input  logic          sh_ret_valid_i,
  output logic          sh_ret_ready_o,
  input  mdr_sh_ret_t   sh_ret_i,

  output logic          late_valid_o,
  input  logic          late_ready_i,
  output mdr_frag_tok_t late_o,
  input  logic          late_in_valid_i,
  output logic          late_in_ready_o,
  input  mdr_frag_tok_t late_in_i,

  output logic          out_valid_o,
  input  logic          out_ready_i,
  output mdr_frag_tok_t out_o,

  output logic          idle_o
);

  localparam int unsigned DirCntW     = $clog2(DirectDepth + 1);
  localparam int unsigned OrdCntW     = $clog2(OrderDepth + 1);

  typedef struct packed {
    logic [2:0]          kind;
    mdr_tile_info_t      tile;
    mdr_draw_state_t     draw;
    logic [DataW-1:0]    hdr;
    logic [3:0][31:0]    color;
    mdr_quad_t           quad;
  } direct_t;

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

  // POP IN ORDER
  logic          s_valid_q;
  mdr_frag_tok_t s_q;
  logic [15:0]   s_kill_q;
  logic          s_free;
  logic          s_leave;
  logic          take;
  mdr_frag_tok_t take_tok;
  logic [15:0]   take_kill;

  logic          ret_valid;
  logic          ret_ready;
  mdr_sh_ret_t   ret;

  // The shading return lands in a slice of its own, so the ready seen by the
  // shader is a register and not a function of the pop below. The slice
  // passes a return straight on when empty to keep the shading latency.
  mdr_skid #(
    .data_t     (mdr_sh_ret_t),
    .FallThrough(1'b1)
  ) u_ret_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (sh_ret_valid_i),
    .in_ready_o (sh_ret_ready_o),
    .in_data_i  (sh_ret_i),
    .out_valid_o(ret_valid),
    .out_ready_i(ret_ready),
    .out_data_o (ret)
  );

  assign take         = active_q && s_free && tag_valid_i &&
                        (tag_i ? (pend_valid_i && ret_valid) : byp_valid_i);
  assign tag_ready_o  = take;
  assign pend_ready_o = take && tag_i;
  assign byp_ready_o  = take && !tag_i;
  assign ret_ready    = take && tag_i;

  // Smoothing scales alpha by the pixel coverage of an anti-aliased line
  always_comb begin
    take_tok  = tag_i ? pend_i : byp_i;
    take_kill = tag_i ? ret.kill : '0;
    if (tag_i) begin
      take_tok.frag.color = ret.color;
    end
    if (take_tok.hdr[1:0] == RecSmooth) begin
      for (int p = 0; p < 4; p++) begin
        take_tok.frag.color[p][31:24] = mul255(take_tok.frag.color[p][31:24],
                                               take_tok.frag.quad.smooth[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
    end else if (s_free) begin
      s_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_free && take) begin
      s_q      <= take_tok;
      s_kill_q <= take_kill;
    end
  end

  // ROUTE
  // A quad marked late goes through the depth unit with its kill mask in
  // attribute word 0. An early-mode quad is tested there with its full
  // coverage, so the kill mask removes only its color.
  logic          s_quad;
  logic          s_late;
  logic          s_drop;
  logic          order_room;
  logic          dir_room;
  logic          dir_push;
  logic          order_push;
  logic [15:0]   live_cov;
  direct_t       dir_in;
  direct_t       dir_out;
  logic          dir_valid;
  logic          dir_pop;
  logic          order_valid;
  logic          order_late;
  logic [DirCntW-1:0] dir_count;
  logic [OrdCntW-1:0] order_count;

  assign s_quad   = s_q.kind == TokQuad;
  assign s_late   = s_quad && s_q.late;
  assign live_cov = s_q.frag.quad.cov & ~s_kill_q;
  assign s_drop   = s_quad && !s_late && (abort_i || (live_cov == '0));

  always_comb begin
    late_o                    = s_q;
    late_o.frag.attr          = '0;
    late_o.frag.kill          = s_kill_q;
    late_o.frag.quad.cov      = s_q.draw.late_z ? live_cov : s_q.frag.quad.cov;
  end

  assign late_valid_o = s_valid_q && s_late && order_room;
  assign dir_push     = s_valid_q && !s_late && !s_drop && order_room && dir_room;
  assign order_push   = (late_valid_o && late_ready_i) || dir_push;

  always_comb begin
    if (!s_valid_q) begin
      s_leave = 1'b0;
    end else if (s_late) begin
      s_leave = late_valid_o && late_ready_i;
    end else if (s_drop) begin
      s_leave = 1'b1;
    end else begin
      s_leave = dir_push;
    end
  end

  assign s_free = !s_valid_q || s_leave;

  assign dir_in = '{kind:  s_q.kind,
                    tile:  s_q.tile,
                    draw:  s_q.draw,
                    hdr:   s_q.hdr,
                    color: s_q.frag.color,
                    quad:  '{smooth: s_q.frag.quad.smooth,
                             cov:    live_cov,
                             qx:     s_q.frag.quad.qx,
                             qy:     s_q.frag.quad.qy}};

  mdr_fifo #(
    .data_t(direct_t),
    .Depth (DirectDepth)
  ) u_direct_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (dir_push),
    .in_ready_o (dir_room),
    .in_data_i  (dir_in),
    .out_valid_o(dir_valid),
    .out_ready_i(dir_pop),
    .out_data_o (dir_out),
    .count_o    (dir_count)
  );

  mdr_fifo #(
    .data_t(logic),
    .Depth (OrderDepth)
  ) u_order_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (order_push),
    .in_ready_o (order_room),
    .in_data_i  (s_late),
    .out_valid_o(order_valid),
    .out_ready_i(order_valid && (order_late ? (late_in_valid_i && late_in_ready_o) : dir_pop)),
    .out_data_o (order_late),
    .count_o    (order_count)
  );

  // MERGE IN ORDER
  // Quads coming back from late depth lose their killed samples here. During
  // an abort every quad is dropped and only the tokens go on.
  logic          merge_valid;
  mdr_frag_tok_t merge_tok;
  logic          merge_drop;

  always_comb begin
    merge_tok = '0;
    if (order_late) begin
      merge_tok                = late_in_i;
      merge_tok.frag.attr      = '0;
      merge_tok.frag.quad.cov  = late_in_i.frag.quad.cov & ~late_in_i.frag.kill;
    end else begin
      merge_tok.kind       = dir_out.kind;
      merge_tok.tile       = dir_out.tile;
      merge_tok.draw       = dir_out.draw;
      merge_tok.hdr        = dir_out.hdr;
      merge_tok.frag.color = dir_out.color;
      merge_tok.frag.quad  = dir_out.quad;
    end
  end

  assign merge_valid     = active_q && order_valid && (order_late ? late_in_valid_i : dir_valid);
  assign merge_drop      = (merge_tok.kind == TokQuad) &&
                           (abort_i || (merge_tok.frag.quad.cov == '0));
  assign out_valid_o     = merge_valid && !merge_drop;
  assign out_o           = merge_tok;
  assign late_in_ready_o = active_q && order_valid && order_late && (merge_drop || out_ready_i);
  assign dir_pop         = active_q && order_valid && !order_late && dir_valid &&
                           (merge_drop || out_ready_i);

  assign idle_o = !s_valid_q && (dir_count == '0) && (order_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !sh_ret_ready_o && !late_valid_o && !late_in_ready_o && !out_valid_o);
  a_late_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_valid_o && !late_ready_i |=> late_valid_o && $stable(late_o));
  a_ret_needs_tag : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid && ret_ready |-> tag_valid_i && tag_i && pend_valid_i);
  a_late_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_in_valid_i && late_in_ready_o |-> late_in_i.kind == TokQuad);
`endif

endmodule
