// Color front end: sends external quads to shading, queues bypass quads and tokens in order.
module mdr_color_dispatch
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t    Cfg         = MdrDefaultCfg,
  parameter int unsigned BypassDepth = 4
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          abort_i,

  input  logic          tok_valid_i,
  output logic          tok_ready_o,
  input  mdr_frag_tok_t tok_i,

  output logic          sh_out_valid_o,
  input  logic          sh_out_ready_i,
  output mdr_sh_out_t   sh_out_o,

  // Order of the items: 1 shaded, 0 bypass
  output logic          tag_valid_o,
  input  logic          tag_ready_i,
  output logic          tag_o,
  output logic          pend_valid_o,
  input  logic          pend_ready_i,
  output mdr_frag_tok_t pend_o,
  output logic          byp_valid_o,
  input  logic          byp_ready_i,
  output mdr_frag_tok_t byp_o,

  output logic          idle_o
);

  localparam int unsigned TagDepth   = Cfg.ShadeInFlight;
  localparam int unsigned TagCntW    = $clog2(TagDepth + 1);
  localparam int unsigned BypCntW    = $clog2(BypassDepth + 1);

  // Queued quads keep only what the back end reads: draw-state words 4 to 7
  // (depth, stencil, blend, logic op, mask), late_z, the record kind and the
  // late mark.
  localparam int unsigned DrawKeepLsb = 128;
  localparam int unsigned DrawKeepW   = 128;
  localparam int unsigned LateZBit    = 8;

  typedef struct packed {
    logic                 half;
    logic [DrawKeepW-1:0] draw;
    logic                 late_z;
    logic [1:0]           rec_kind;
    logic                 late;
    logic [15:0][ZW-1:0]  z;
    mdr_quad_t            quad;
  } pend_t;

  typedef struct packed {
    logic [2:0]           kind;
    mdr_tile_info_t       tile;
    logic [DrawKeepW-1:0] draw;
    logic                 late_z;
    logic [1:0]           rec_kind;
    logic                 late;
    logic [3:0][31:0]     color;
    logic [15:0][ZW-1:0]  z;
    mdr_quad_t            quad;
  } byp_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // CLASSIFY
  logic is_quad;
  logic late;
  logic drop;
  logic ext;
  logic tag_room;
  logic pend_room;
  logic byp_room;
  logic sh_free;
  logic sh_valid_q;
  logic accept;

  assign is_quad = tok_i.kind == TokQuad;
  assign late    = tok_i.late;
  assign drop    = is_quad && ((tok_i.frag.quad.cov == '0) || (abort_i && !late));
  assign ext     = is_quad && !drop && tok_i.draw.shade_ext && !abort_i;
  assign sh_free = !sh_valid_q || sh_out_ready_i;

  always_comb begin
    if (drop) begin
      accept = 1'b1;
    end else if (ext) begin
      accept = tag_room && pend_room && sh_free;
    end else begin
      accept = tag_room && byp_room;
    end
  end

  assign tok_ready_o = active_q && accept;

  logic push_tag;
  logic push_pend;
  logic push_byp;

  assign push_tag  = tok_valid_i && tok_ready_o && !drop;
  assign push_pend = push_tag && ext;
  assign push_byp  = push_tag && !ext;

  // SHADING OUTPUT
  mdr_sh_out_t sh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_valid_q <= 1'b0;
    end else if (push_pend) begin
      sh_valid_q <= 1'b1;
    end else if (sh_out_ready_i) begin
      sh_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_pend) begin
      sh_q.attr     <= tok_i.frag.attr;
      sh_q.front    <= tok_i.hdr[2];
      sh_q.seq      <= tok_i.hdr[36:21];
      sh_q.draw_idx <= tok_i.hdr[20:13];
      sh_q.cov      <= tok_i.frag.quad.cov;
      sh_q.x        <= CoordW'({tok_i.tile.tx, tok_i.frag.quad.qx, 1'b0});
      sh_q.y        <= CoordW'({tok_i.tile.ty, tok_i.frag.quad.qy, 1'b0});
    end
  end

  assign sh_out_valid_o = sh_valid_q;
  assign sh_out_o       = sh_q;

  // QUEUES
  logic               tag_ready_in;
  logic               pend_ready_in;
  logic               byp_ready_in;
  logic [TagCntW-1:0] tag_count;
  logic [TagCntW-1:0] pend_count;
  logic [BypCntW-1:0] byp_count;
  pend_t              pend_in;
  pend_t              pend_out;
  byp_t               byp_in;
  byp_t               byp_out;

  assign tag_room  = tag_ready_in;
  assign pend_room = pend_ready_in;
  assign byp_room  = byp_ready_in;

  logic [DrawKeepW-1:0] draw_keep;

  assign draw_keep = tok_i.draw[DrawKeepLsb +: DrawKeepW];
  assign pend_in   = '{half:     tok_i.tile.half,
                       draw:     draw_keep,
                       late_z:   tok_i.draw.late_z,
                       rec_kind: tok_i.hdr[1:0],
                       late:     late,
                       z:        tok_i.frag.z,
                       quad:     tok_i.frag.quad};
  assign byp_in    = '{kind:     tok_i.kind,
                       tile:     tok_i.tile,
                       draw:     draw_keep,
                       late_z:   tok_i.draw.late_z,
                       rec_kind: tok_i.hdr[1:0],
                       late:     late,
                       color:    tok_i.frag.color,
                       z:        tok_i.frag.z,
                       quad:     tok_i.frag.quad};

  mdr_fifo #(
    .data_t(logic),
    .Depth (TagDepth)
  ) u_tag_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (push_tag),
    .in_ready_o (tag_ready_in),
    .in_data_i  (ext),
    .out_valid_o(tag_valid_o),
    .out_ready_i(tag_ready_i),
    .out_data_o (tag_o),
    .count_o    (tag_count)
  );

  mdr_color_pend #(
    .data_t(pend_t),
    .Depth (TagDepth)
  ) u_pend_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (push_pend),
    .in_ready_o (pend_ready_in),
    .in_data_i  (pend_in),
    .out_valid_o(pend_valid_o),
    .out_ready_i(pend_ready_i),
    .out_data_o (pend_out),
    .count_o    (pend_count)
  );

  // A deep bypass queue goes to RAM, because flops of that size are left to macros
  if (BypassDepth * $bits(byp_t) > 4096) begin : g_byp_ram
    logic [$clog2(BypassDepth + 4)-1:0] byp_held;

    mdr_beat_buf #(
      .Width($bits(byp_t)),
      .Depth(BypassDepth)
    ) u_byp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_byp),
      .in_ready_o (byp_ready_in),
      .in_data_i  (byp_in),
      .out_valid_o(byp_valid_o),
      .out_ready_i(byp_ready_i),
      .out_data_o (byp_out),
      .count_o    (byp_held)
    );

    assign byp_count = BypCntW'(byp_held != '0);
  end else begin : g_byp_flops
    mdr_fifo #(
      .data_t(byp_t),
      .Depth (BypassDepth)
    ) u_byp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_byp),
      .in_ready_o (byp_ready_in),
      .in_data_i  (byp_in),
      .out_valid_o(byp_valid_o),
      .out_ready_i(byp_ready_i),
      .out_data_o (byp_out),
      .count_o    (byp_count)
    );
  end

  // Fields not kept read as zero
  always_comb begin
    pend_o                                   = '0;
    pend_o.kind                              = TokQuad;
    pend_o.tile.half                         = pend_out.half;
    pend_o.draw[DrawKeepLsb +: DrawKeepW]    = pend_out.draw;
    pend_o.draw[LateZBit]                    = pend_out.late_z;
    pend_o.hdr[1:0]                          = pend_out.rec_kind;
    pend_o.late                              = pend_out.late;
    pend_o.frag.z                            = pend_out.z;
    pend_o.frag.quad                         = pend_out.quad;
  end

  always_comb begin
    byp_o                                    = '0;
    byp_o.kind                               = byp_out.kind;
    byp_o.tile                               = byp_out.tile;
    byp_o.draw[DrawKeepLsb +: DrawKeepW]     = byp_out.draw;
    byp_o.draw[LateZBit]                     = byp_out.late_z;
    byp_o.hdr[1:0]                           = byp_out.rec_kind;
    byp_o.late                               = byp_out.late;
    byp_o.frag.color                         = byp_out.color;
    byp_o.frag.z                             = byp_out.z;
    byp_o.frag.quad                          = byp_out.quad;
  end

  assign idle_o = !sh_valid_q && (tag_count == '0) && (pend_count == '0) && (byp_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !sh_out_valid_o && !tag_valid_o && !pend_valid_o && !byp_valid_o);
  a_sh_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_out_valid_o && !sh_out_ready_i |=> sh_out_valid_o && $stable(sh_out_o));
  a_sh_cov : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_out_valid_o |-> sh_out_o.cov != '0);
  a_pend_tags : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_count <= tag_count);
  a_in_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_valid_i && !tok_ready_o |=> tok_valid_i);
`endif

endmodule
