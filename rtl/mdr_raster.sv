// Coarse and fine rasterizer of the render pipeline.
module mdr_raster
  import mdr_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // The rasterizer has no configurable depth, the parameter keeps the units uniform
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
  // verilator lint_on UNUSEDPARAM
) (
  input  logic                clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                abort_i,
  input  mdr_pass_t           pass_i,
  input  logic                tok_valid_i,
  output logic                tok_ready_o,
  input  mdr_sched_tok_t      tok_i,
  output logic                out_valid_o,
  input  logic                out_ready_i,
  output mdr_raster_tok_t     out_o,
  output logic                tile_begin_o,
  output logic [TileIdxW-1:0] tile_begin_idx_o,
  output logic                idle_o
);

  localparam int unsigned EdgeW      = 36;
  localparam int unsigned CoefW      = 22;
  localparam int unsigned NumEdges   = 4;
  localparam int unsigned NumSamples = 4;
  localparam int unsigned NumRects   = 8;
  localparam int unsigned TilePix    = 32;
  localparam int unsigned BlockPix   = 8;
  localparam int unsigned BlockQuads = 16;
  localparam int unsigned BlkW       = 2;
  localparam int unsigned EmitDepth  = 4;

  typedef logic [NumEdges-1:0][CoefW-1:0]                  coef_vec_t;
  typedef logic [NumEdges-1:0][EdgeW-1:0]                  edge_vec_t;
  typedef logic [NumEdges-1:0][NumSamples-1:0][EdgeW-1:0]  sample_vec_t;

  // The tile window opens when the tile starts: its begin token leaves behind the last quad of the tile before
  assign tile_begin_o     = out_valid_o && out_ready_i && (out_o.kind == TokTileBegin);
  assign tile_begin_idx_o = out_o.tile.index;

  // FRONT END
  logic                             front_valid;
  logic                             front_ready;
  mdr_raster_tok_t                  front_tok;
  logic                             front_prim;
  logic [NumEdges-1:0]              front_en;
  coef_vec_t                        front_a;
  coef_vec_t                        front_b;
  edge_vec_t                        front_e0;
  sample_vec_t                      front_es;
  logic [TilePix-1:0]               front_box_col;
  logic [TilePix-1:0]               front_box_row;
  logic [NumRects-1:0][TilePix-1:0] front_clip_col;
  logic [NumRects-1:0][TilePix-1:0] front_clip_row;
  logic [NumRects-1:0]              front_incl;
  logic [NumRects-1:0]              front_excl;
  logic [TilePix-1:0]               front_stip_bits;
  logic [4:0]                       front_stip_base;
  logic                             front_stip_reverse;
  logic                             front_stip_columns;
  logic                             front_stip_en;
  logic                             front_idle;

  mdr_raster_front #(
    .EdgeW(EdgeW),
    .CoefW(CoefW)
  ) u_front (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pass_i        (pass_i),
    .in_valid_i    (tok_valid_i),
    .in_ready_o    (tok_ready_o),
    .in_i          (tok_i),
    .out_valid_o   (front_valid),
    .out_ready_i   (front_ready),
    .out_tok_o     (front_tok),
    .out_prim_o    (front_prim),
    .out_edge_en_o (front_en),
    .out_a_o       (front_a),
    .out_b_o       (front_b),
    .out_e0_o      (front_e0),
    .out_es_o      (front_es),
    .out_box_col_o (front_box_col),
    .out_box_row_o (front_box_row),
    .out_clip_col_o(front_clip_col),
    .out_clip_row_o(front_clip_row),
    .out_incl_o    (front_incl),
    .out_excl_o    (front_excl),
    .out_stip_bits_o   (front_stip_bits),
    .out_stip_base_o   (front_stip_base),
    .out_stip_reverse_o(front_stip_reverse),
    .out_stip_columns_o(front_stip_columns),
    .out_stip_en_o     (front_stip_en),
    .idle_o        (front_idle)
  );

  // COARSE
  logic                         coarse_valid;
  logic                         coarse_ready;
  mdr_raster_tok_t              coarse_tok;
  logic                         coarse_block;
  logic [BlkW-1:0]              coarse_bx;
  logic [BlkW-1:0]              coarse_by;
  logic [NumEdges-1:0]          coarse_en;
  coef_vec_t                    coarse_a;
  coef_vec_t                    coarse_b;
  sample_vec_t                  coarse_es;
  logic [BlockPix*BlockPix-1:0] coarse_pix;
  logic                         coarse_idle;

  mdr_raster_coarse #(
    .EdgeW(EdgeW),
    .CoefW(CoefW)
  ) u_coarse (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .in_valid_i   (front_valid),
    .in_ready_o   (front_ready),
    .in_tok_i     (front_tok),
    .in_prim_i    (front_prim),
    .in_edge_en_i (front_en),
    .in_a_i       (front_a),
    .in_b_i       (front_b),
    .in_e0_i      (front_e0),
    .in_es_i      (front_es),
    .in_box_col_i (front_box_col),
    .in_box_row_i (front_box_row),
    .in_clip_col_i(front_clip_col),
    .in_clip_row_i(front_clip_row),
    .in_incl_i    (front_incl),
    .in_excl_i    (front_excl),
    .in_stip_bits_i   (front_stip_bits),
    .in_stip_base_i   (front_stip_base),
    .in_stip_reverse_i(front_stip_reverse),
    .in_stip_columns_i(front_stip_columns),
    .in_stip_en_i     (front_stip_en),
    .out_valid_o  (coarse_valid),
    .out_ready_i  (coarse_ready),
    .out_tok_o    (coarse_tok),
    .out_block_o  (coarse_block),
    .out_bx_o     (coarse_bx),
    .out_by_o     (coarse_by),
    .out_edge_en_o(coarse_en),
    .out_a_o      (coarse_a),
    .out_b_o      (coarse_b),
    .out_es_o     (coarse_es),
    .out_pix_o    (coarse_pix),
    .idle_o       (coarse_idle)
  );

  // FINE
  logic                                      fine_valid;
  logic                                      fine_ready;
  mdr_raster_tok_t                           fine_tok;
  logic                                      fine_block;
  logic [BlkW-1:0]                           fine_bx;
  logic [BlkW-1:0]                           fine_by;
  logic [BlockQuads-1:0]                     fine_quads;
  logic [BlockQuads-1:0][SamplesPerQuad-1:0] fine_cov;
  logic                                      fine_idle;

  mdr_raster_fine #(
    .EdgeW(EdgeW),
    .CoefW(CoefW)
  ) u_fine (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .in_valid_i  (coarse_valid),
    .in_ready_o  (coarse_ready),
    .in_tok_i    (coarse_tok),
    .in_block_i  (coarse_block),
    .in_bx_i     (coarse_bx),
    .in_by_i     (coarse_by),
    .in_edge_en_i(coarse_en),
    .in_a_i      (coarse_a),
    .in_b_i      (coarse_b),
    .in_es_i     (coarse_es),
    .in_pix_i    (coarse_pix),
    .out_valid_o (fine_valid),
    .out_ready_i (fine_ready),
    .out_tok_o   (fine_tok),
    .out_block_o (fine_block),
    .out_bx_o    (fine_bx),
    .out_by_o    (fine_by),
    .out_quads_o (fine_quads),
    .out_cov_o   (fine_cov),
    .idle_o      (fine_idle)
  );

  // EMIT
  logic            emit_valid;
  logic            emit_ready;
  mdr_raster_tok_t emit_tok;
  logic            emit_idle;

  mdr_raster_emit #(
    .Depth(EmitDepth)
  ) u_emit (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .abort_i    (abort_i),
    .in_valid_i (fine_valid),
    .in_ready_o (fine_ready),
    .in_tok_i   (fine_tok),
    .in_block_i (fine_block),
    .in_bx_i    (fine_bx),
    .in_by_i    (fine_by),
    .in_quads_i (fine_quads),
    .in_cov_i   (fine_cov),
    .out_valid_o(emit_valid),
    .out_ready_i(emit_ready),
    .out_o      (emit_tok),
    .idle_o     (emit_idle)
  );

  // SMOOTH COVERAGE
  logic smooth_idle;

  mdr_raster_smooth u_smooth (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .abort_i    (abort_i),
    .in_valid_i (emit_valid),
    .in_ready_o (emit_ready),
    .in_i       (emit_tok),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_o      (out_o),
    .idle_o     (smooth_idle)
  );

  assign idle_o = front_idle && coarse_idle && fine_idle && emit_idle && smooth_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !tok_ready_o && !out_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
  a_idle_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !out_valid_o);
  a_in_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_valid_i && !tok_ready_o |=> tok_valid_i && $stable(tok_i));
  a_begin_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_begin_o |-> out_valid_o && out_ready_i);
  a_quad_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (out_o.kind == TokQuad) |-> (out_o.quad.cov != '0));
`endif

endmodule
