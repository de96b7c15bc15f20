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
  output mdr_rtok_t           out_o,
  input  logic                color_backlog_i,  // hold the next tile begin
  output logic                tile_begin_o,
  output logic [TileIdxW-1:0] tile_begin_idx_o,
  output logic                hiz_drop_o,     // one block dropped by hierarchical depth
  output logic                idle_o
);

  localparam int unsigned EdgeW      = 36;
  localparam int unsigned CoefW      = 22;
  localparam int unsigned BoundW     = 6;
  localparam int unsigned BlockW     = 32;
  localparam int unsigned NumEdges   = 4;
  localparam int unsigned NumSamples = 4;
  localparam int unsigned NumRects   = 8;
  localparam int unsigned TilePix    = 32;
  localparam int unsigned BlockPix   = 8;
  localparam int unsigned BlockQuads = 16;
  localparam int unsigned BlkW       = 2;
  localparam int unsigned PrimDepth  = 4;   // front end: three stages and the queue head
  localparam int unsigned BlockDepth = 4;   // fine stage: one stage and room to run ahead
  localparam int unsigned HizStages  = 2;
  localparam int unsigned HizDepth   = 4;   // depth stage: two stages and the queue head
  localparam int unsigned PlaneW     = 64;
  localparam int unsigned OutDepth   = 8;   // quad walk and smooth stages: five stages
  localparam int unsigned TokDepth   = 8;   // tokens between the input and the output
  localparam int unsigned TokPtrW    = $clog2(TokDepth);
  localparam int unsigned TokCountW  = $clog2(TokDepth + 1);

  // ADMISSION
  // A primitive whose draw slot differs from the last draw-state token of the tile
  // is preceded by one, made from its own draw state while the primitive waits. The
  // scheduler's draw-state tokens are taken and dropped.
  logic                alive_q;
  logic                draw_known_q;
  logic [DrawIdxW-1:0] draw_slot_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the draw slot of the header is read at admission
  mdr_rec_hdr_t        in_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                in_drop;
  logic                need_draw;
  logic                room;
  logic                admit;
  logic [2:0]          admit_kind;
  logic                front_credit;
  logic                tok_full;

  assign in_hdr     = mdr_rec_hdr_t'(tok_i.hdr);
  assign in_drop    = (tok_i.kind == TokDraw);
  assign need_draw  = (tok_i.kind == TokPrim) &&
                      (!draw_known_q || (in_hdr.draw_idx != draw_slot_q));
  assign room       = front_credit && !tok_full;
  assign admit      = alive_q && tok_valid_i && !in_drop && room;
  assign admit_kind = need_draw ? 3'(TokDraw) : tok_i.kind;
  assign tok_ready_o = alive_q && (in_drop || (room && !need_draw));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q      <= 1'b0;
      draw_known_q <= 1'b0;
      draw_slot_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      if (admit && (admit_kind == TokTileBegin)) begin
        draw_known_q <= 1'b0;
      end else if (admit && (admit_kind == TokDraw)) begin
        draw_known_q <= 1'b1;
        draw_slot_q  <= in_hdr.draw_idx;
      end
    end
  end

  // TOKEN PAYLOADS
  // Tokens other than quads leave their payload here at admission, in order. The
  // smooth stage reads each one as its token passes, the output as it leaves.
  logic [RastPayloadW-1:0] tok_q [TokDepth];
  logic [RastPayloadW-1:0] tok_next;
  logic [TokPtrW-1:0]      tok_wr;
  logic [TokPtrW-1:0]      tok_rd;
  logic [TokPtrW-1:0]      tok_smooth_addr;
  logic [TokCountW-1:0]    tok_count;
  logic                    tok_empty;
  logic                    tok_pop;

  always_comb begin
    tok_next = '0;
    if (need_draw) begin
      tok_next[$bits(mdr_draw_state_t)-1:0] = tok_i.draw;
    end else if (tok_i.kind == TokPrim) begin
      tok_next[$bits(mdr_prim_data_t)-1:0] = {tok_i.geom, tok_i.hdr};
    end else begin
      tok_next[$bits(mdr_tile_info_t)-1:0] = tok_i.tile;
    end
  end

  mdr_ring_ptr #(
    .Depth(TokDepth)
  ) u_tok_ptr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush_i (1'b0),
    .push_i  (admit),
    .pop_i   (tok_pop),
    .wr_idx_o(tok_wr),
    .rd_idx_o(tok_rd),
    .count_o (tok_count),
    .full_o  (tok_full),
    .empty_o (tok_empty)
  );

  always_ff @(posedge clk_i) begin
    if (admit) begin
      tok_q[tok_wr] <= tok_next;
    end
  end

  // EMPTY TILES
  // A tile end admitted at most two cycles behind its begin, when no token before the
  // begin is still on its way to the output queue, bypasses the stages: the begin is
  // written to the output queue in that cycle and the end in the next. Their copies run
  // on and are dropped ahead of the smooth stages, so the front end and the coarse and
  // fine stages keep their plain token flow.
  localparam int unsigned LiveW = TokCountW + 1;

  logic             bypass;
  logic             bypass_room;
  logic             tok_push;
  logic [LiveW-1:0] live_q;        // admitted tokens not yet in the output queue
  logic             after_prim_q;  // the last admitted token was a primitive
  logic [1:0]       lone_q;        // age of a begin admitted with nothing ahead of it
  logic             settled;

  assign settled = (live_q == LiveW'(tok_push)) && !after_prim_q;
  assign bypass  = admit && (admit_kind == TokTileEnd) && (lone_q != '0) && bypass_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= '0;
      after_prim_q <= 1'b0;
      lone_q       <= '0;
    end else begin
      live_q <= live_q + LiveW'(admit) - LiveW'(tok_push) - (bypass ? LiveW'(2) : '0);
      if (admit) begin
        after_prim_q <= (admit_kind == TokPrim);
        lone_q       <= {1'b0, (admit_kind == TokTileBegin) && settled};
      end else begin
        lone_q <= {lone_q[0], 1'b0};
      end
    end
  end

  // FRONT END
  logic                             prim_valid;
  logic                             prim_pop;
  logic [2:0]                       prim_kind;
  logic [TileCoordW-1:0]            prim_tx;
  logic [TileCoordW-1:0]            prim_ty;
  logic [NumEdges-1:0]              prim_en;
  logic [NumEdges-1:0][CoefW-1:0]   prim_a;
  logic [NumEdges-1:0][CoefW-1:0]   prim_b;
  logic [NumEdges-1:0][EdgeW-1:0]   prim_e0;
  logic                             prim_pixel;
  logic                             prim_msaa4;
  logic [NumSamples-1:0][7:0]       prim_samples;
  logic [BoundW-1:0]                prim_x0;
  logic [BoundW-1:0]                prim_x1;
  logic [BoundW-1:0]                prim_y0;
  logic [BoundW-1:0]                prim_y1;
  logic [NumRects-1:0]              prim_incl;
  logic [NumRects-1:0]              prim_excl;
  logic [TilePix-1:0]               prim_stip_bits;
  logic [4:0]                       prim_stip_base;
  logic                             prim_stip_reverse;
  logic                             prim_stip_columns;
  logic                             prim_stip_en;
  logic                             front_idle;

  mdr_raster_front #(
    .EdgeW (EdgeW),
    .CoefW (CoefW),
    .BoundW(BoundW),
    .Depth (PrimDepth)
  ) u_front (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .in_valid_i        (admit),
    .in_kind_i         (admit_kind),
    .in_i              (tok_i),
    .credit_o          (front_credit),
    .out_valid_o       (prim_valid),
    .out_pop_i         (prim_pop),
    .out_kind_o        (prim_kind),
    .out_tx_o          (prim_tx),
    .out_ty_o          (prim_ty),
    .out_edge_en_o     (prim_en),
    .out_a_o           (prim_a),
    .out_b_o           (prim_b),
    .out_e0_o          (prim_e0),
    .out_pixel_o       (prim_pixel),
    .out_msaa4_o       (prim_msaa4),
    .out_samples_o     (prim_samples),
    .out_x0_o          (prim_x0),
    .out_x1_o          (prim_x1),
    .out_y0_o          (prim_y0),
    .out_y1_o          (prim_y1),
    .out_incl_o        (prim_incl),
    .out_excl_o        (prim_excl),
    .out_stip_bits_o   (prim_stip_bits),
    .out_stip_base_o   (prim_stip_base),
    .out_stip_reverse_o(prim_stip_reverse),
    .out_stip_columns_o(prim_stip_columns),
    .out_stip_en_o     (prim_stip_en),
    .idle_o            (front_idle)
  );

  // DEPTH PLANE
  logic                     plane_valid;
  logic                     plane_pop;
  logic signed [PlaneW-1:0] plane_zbase;
  logic signed [ZGradW-1:0] plane_gx;
  logic signed [ZGradW-1:0] plane_gy;
  logic                     plane_idle;

  mdr_raster_zplane #(
    .PlaneW(PlaneW),
    .Depth (TokDepth)
  ) u_zplane (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (admit),
    .in_kind_i  (admit_kind),
    .in_i       (tok_i),
    .out_valid_o(plane_valid),
    .out_pop_i  (plane_pop),
    .out_zbase_o(plane_zbase),
    .out_gx_o   (plane_gx),
    .out_gy_o   (plane_gy),
    .idle_o     (plane_idle)
  );

  // COARSE
  logic                                            issue_valid;
  logic                                            issue_block;
  logic [2:0]                                      issue_kind;
  logic [BlkW-1:0]                                 issue_bx;
  logic [BlkW-1:0]                                 issue_by;
  logic [NumEdges-1:0]                             issue_en;
  logic [NumEdges-1:0][CoefW-1:0]                  issue_a;
  logic [NumEdges-1:0][CoefW-1:0]                  issue_b;
  logic [NumEdges-1:0][NumSamples-1:0][BlockW-1:0] issue_be;
  logic [BlockPix*BlockPix-1:0]                    issue_pix;
  logic                                            block_credit;
  logic                                            coarse_idle;

  mdr_raster_coarse #(
    .EdgeW (EdgeW),
    .CoefW (CoefW),
    .BoundW(BoundW),
    .BlockW(BlockW)
  ) u_coarse (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .pass_i           (pass_i),
    .in_valid_i       (prim_valid),
    .in_pop_o         (prim_pop),
    .in_kind_i        (prim_kind),
    .in_tx_i          (prim_tx),
    .in_ty_i          (prim_ty),
    .in_edge_en_i     (prim_en),
    .in_a_i           (prim_a),
    .in_b_i           (prim_b),
    .in_e0_i          (prim_e0),
    .in_pixel_i       (prim_pixel),
    .in_msaa4_i       (prim_msaa4),
    .in_samples_i     (prim_samples),
    .in_x0_i          (prim_x0),
    .in_x1_i          (prim_x1),
    .in_y0_i          (prim_y0),
    .in_y1_i          (prim_y1),
    .in_incl_i        (prim_incl),
    .in_excl_i        (prim_excl),
    .in_stip_bits_i   (prim_stip_bits),
    .in_stip_base_i   (prim_stip_base),
    .in_stip_reverse_i(prim_stip_reverse),
    .in_stip_columns_i(prim_stip_columns),
    .in_stip_en_i     (prim_stip_en),
    .credit_i         (block_credit),
    .out_valid_o      (issue_valid),
    .out_block_o      (issue_block),
    .out_kind_o       (issue_kind),
    .out_bx_o         (issue_bx),
    .out_by_o         (issue_by),
    .out_edge_en_o    (issue_en),
    .out_a_o          (issue_a),
    .out_b_o          (issue_b),
    .out_be_o         (issue_be),
    .out_pix_o        (issue_pix),
    .idle_o           (coarse_idle)
  );

  // FINE
  logic                                      block_valid;
  logic                                      block_pop;
  logic                                      block_is_block;
  logic [2:0]                                block_kind;
  logic [BlkW-1:0]                           block_bx;
  logic [BlkW-1:0]                           block_by;
  logic [BlockQuads-1:0]                     block_quads;
  logic [BlockQuads-1:0][SamplesPerQuad-1:0] block_cov;
  logic                                      fine_idle;

  mdr_raster_fine #(
    .CoefW (CoefW),
    .BlockW(BlockW),
    .Depth (BlockDepth)
  ) u_fine (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .in_valid_i  (issue_valid),
    .in_block_i  (issue_block),
    .in_kind_i   (issue_kind),
    .in_bx_i     (issue_bx),
    .in_by_i     (issue_by),
    .in_edge_en_i(issue_en),
    .in_a_i      (issue_a),
    .in_b_i      (issue_b),
    .in_be_i     (issue_be),
    .in_pix_i    (issue_pix),
    .credit_o    (block_credit),
    .out_valid_o (block_valid),
    .out_pop_i   (block_pop),
    .out_block_o (block_is_block),
    .out_kind_o  (block_kind),
    .out_bx_o    (block_bx),
    .out_by_o    (block_by),
    .out_quads_o (block_quads),
    .out_cov_o   (block_cov),
    .idle_o      (fine_idle)
  );

  // HIERARCHICAL DEPTH
  // The stage takes a fine-stage item whenever its queue has room for everything in
  // its stages. Tokens read their payload in order, as in the smooth stage, and each
  // primitive token takes the next rebased plane.
  typedef struct packed {
    logic                                      block;
    logic [2:0]                                kind;
    logic [BlkW-1:0]                           bx;
    logic [BlkW-1:0]                           by;
    logic [BlockQuads-1:0]                     quads;
    logic [BlockQuads-1:0][SamplesPerQuad-1:0] cov;
    logic                                      drop;
  } hiz_entry_t;

  localparam int unsigned HizPtrW   = $clog2(HizDepth);
  localparam int unsigned HizCountW = $clog2(HizDepth + 1);

  logic                     hiz_take;
  logic                     hiz_token;
  logic [TokPtrW-1:0]       hiz_tok_ptr_q;
  logic [HizStages-1:0]     hiz_sent_q;
  // verilator lint_off UNUSEDSIGNAL
  // The stage reads the draw state of a draw-state token and the record kind of a primitive
  logic [RastPayloadW-1:0]  hiz_payload;
  mdr_rec_hdr_t             hiz_hdr;
  // verilator lint_on UNUSEDSIGNAL
  hiz_entry_t               hiz_out;
  logic                     hiz_out_valid;
  logic                     hiz_idle;
  logic                     hiz_drop_q;
  hiz_entry_t               hiz_q [HizDepth];
  hiz_entry_t               hiz_head;
  logic [HizPtrW-1:0]       hiz_wr;
  logic [HizPtrW-1:0]       hiz_rd;
  logic [HizCountW-1:0]     hiz_count;
  logic                     hiz_empty;
  logic                     hiz_full;
  logic                     hiz_pop;
  logic [HizCountW:0]       hiz_reserved;

  assign hiz_reserved = (HizCountW + 1)'(hiz_count) + (HizCountW + 1)'(hiz_sent_q[0]) +
                        (HizCountW + 1)'(hiz_sent_q[1]);
  assign hiz_take     = block_valid && (hiz_reserved < (HizCountW + 1)'(HizDepth));
  assign hiz_token    = hiz_take && !block_is_block;
  assign block_pop    = hiz_take;
  assign plane_pop    = hiz_token && (block_kind == TokPrim);
  assign hiz_payload  = tok_q[hiz_tok_ptr_q];
  assign hiz_hdr      = mdr_rec_hdr_t'(hiz_payload[$bits(mdr_rec_hdr_t)-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hiz_tok_ptr_q <= '0;
      hiz_sent_q    <= '0;
      hiz_drop_q    <= 1'b0;
    end else begin
      hiz_sent_q <= {hiz_sent_q[HizStages-2:0], hiz_take};
      hiz_drop_q <= hiz_out_valid && hiz_out.drop;
      if (hiz_token) begin
        hiz_tok_ptr_q <= (hiz_tok_ptr_q == TokPtrW'(TokDepth - 1)) ? '0 : hiz_tok_ptr_q + 1'b1;
      end
    end
  end

  assign hiz_drop_o = hiz_drop_q;

  mdr_raster_hiz #(
    .PlaneW(PlaneW)
  ) u_hiz (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .enable_i     (pass_i.hiz_en),
    .clear_depth_i(pass_i.clear_depth),
    .in_valid_i   (hiz_take),
    .in_block_i   (block_is_block),
    .in_kind_i    (block_kind),
    .in_bx_i      (block_bx),
    .in_by_i      (block_by),
    .in_quads_i   (block_quads),
    .in_cov_i     (block_cov),
    .in_draw_i    (mdr_draw_state_t'(hiz_payload[$bits(mdr_draw_state_t)-1:0])),
    .in_smooth_i  (hiz_hdr.kind == RecSmooth),
    .in_zbase_i   (plane_zbase),
    .in_gx_i      (plane_gx),
    .in_gy_i      (plane_gy),
    .out_valid_o  (hiz_out_valid),
    .out_block_o  (hiz_out.block),
    .out_kind_o   (hiz_out.kind),
    .out_bx_o     (hiz_out.bx),
    .out_by_o     (hiz_out.by),
    .out_quads_o  (hiz_out.quads),
    .out_cov_o    (hiz_out.cov),
    .out_drop_o   (hiz_out.drop),
    .idle_o       (hiz_idle)
  );

  mdr_ring_ptr #(
    .Depth(HizDepth)
  ) u_hiz_ptr (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush_i (1'b0),
    .push_i  (hiz_out_valid),
    .pop_i   (hiz_pop),
    .wr_idx_o(hiz_wr),
    .rd_idx_o(hiz_rd),
    .count_o (hiz_count),
    .full_o  (hiz_full),
    .empty_o (hiz_empty)
  );

  always_ff @(posedge clk_i) begin
    if (hiz_out_valid) begin
      hiz_q[hiz_wr] <= hiz_out;
    end
  end

  assign hiz_head = hiz_q[hiz_rd];

  // QUAD WALK
  logic                      walk_valid;
  logic [2:0]                walk_kind;
  logic [QuadCoordW-1:0]     walk_qx;
  logic [QuadCoordW-1:0]     walk_qy;
  logic [SamplesPerQuad-1:0] walk_cov;
  logic                      out_credit;
  logic                      emit_idle;

  mdr_raster_emit u_emit (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .abort_i    (abort_i),
    .in_valid_i (!hiz_empty),
    .in_pop_o   (hiz_pop),
    .in_block_i (hiz_head.block),
    .in_kind_i  (hiz_head.kind),
    .in_bx_i    (hiz_head.bx),
    .in_by_i    (hiz_head.by),
    .in_quads_i (hiz_head.quads),
    .in_cov_i   (hiz_head.cov),
    .in_drop_i  (hiz_head.drop),
    .credit_i   (out_credit),
    .out_valid_o(walk_valid),
    .out_kind_o (walk_kind),
    .out_qx_o   (walk_qx),
    .out_qy_o   (walk_qy),
    .out_cov_o  (walk_cov),
    .idle_o     (emit_idle)
  );

  // SMOOTH COVERAGE AND OUTPUT QUEUE
  logic       head_valid;
  logic       head_more;
  logic       head_pop;
  logic [2:0] head_kind;
  mdr_quad_t  head_quad;
  logic       smooth_idle;

  mdr_raster_smooth #(
    .TokDepth(TokDepth),
    .Depth   (OutDepth)
  ) u_smooth (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .in_valid_i   (walk_valid),
    .in_kind_i    (walk_kind),
    .in_qx_i      (walk_qx),
    .in_qy_i      (walk_qy),
    .in_cov_i     (walk_cov),
    .tok_addr_o   (tok_smooth_addr),
    .tok_data_i   (tok_q[tok_smooth_addr]),
    .credit_o     (out_credit),
    .bypass_i     (bypass),
    .bypass_room_o(bypass_room),
    .tok_push_o   (tok_push),
    .out_valid_o  (head_valid),
    .out_more_o   (head_more),
    .out_pop_i    (head_pop),
    .out_kind_o   (head_kind),
    .out_quad_o   (head_quad),
    .idle_o       (smooth_idle)
  );

  // OUTPUT
  // The output ready moves only the read side of the output queue and the payload
  // table. During abort a quad not yet offered is dropped at the head. A tile begin
  // waits until the item behind it has arrived, so the tile starts with its first
  // token ready, as it does when it follows the tile before.
  //
  // A tile begin also waits while the color unit reports a backlog, so the work of
  // the tile before drains ahead of the new window. The backlog moves only the same
  // read side. This cannot deadlock, because the color unit's queue empties without
  // further tokens from here: its items wait only for attributes already on their
  // way, shading returns, late depth responses and tile-buffer writes. A begin
  // already offered stays offered, and an abort does not wait.
  logic           head_token;
  logic           head_wait;
  logic           head_drop;
  logic           hold_q;
  logic           backlog_q;
  // verilator lint_off UNUSEDSIGNAL
  // The tile window event reports the index only
  mdr_tile_info_t head_tile;
  // verilator lint_on UNUSEDSIGNAL

  assign head_token  = (head_kind != TokQuad);
  assign head_wait   = (head_kind == TokTileBegin) &&
                       (!head_more || (backlog_q && !hold_q && !abort_i));
  assign head_drop   = head_valid && !head_token && abort_i && !hold_q;
  assign out_valid_o = head_valid && !head_drop && !head_wait;
  assign head_pop    = (out_valid_o && out_ready_i) || head_drop;
  assign tok_pop     = out_valid_o && out_ready_i && head_token;
  assign head_tile   = mdr_tile_info_t'(tok_q[tok_rd][$bits(mdr_tile_info_t)-1:0]);

  always_comb begin
    out_o.kind = head_kind;
    out_o.data = '0;
    if (head_token) begin
      out_o.data = tok_q[tok_rd];
    end else begin
      out_o.data[$bits(mdr_quad_t)-1:0] = head_quad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q    <= 1'b0;
      backlog_q <= 1'b0;
    end else begin
      hold_q    <= out_valid_o && !out_ready_i;
      backlog_q <= color_backlog_i;
    end
  end

  // The tile window opens when the tile starts: its begin token leaves behind the last quad of the tile before
  assign tile_begin_o     = out_valid_o && out_ready_i && (head_kind == TokTileBegin);
  assign tile_begin_idx_o = head_tile.index;

  assign idle_o = front_idle && plane_idle && coarse_idle && fine_idle && hiz_idle && hiz_empty &&
                  emit_idle && smooth_idle && tok_empty;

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
  a_begin_followed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (head_kind == TokTileBegin) |-> head_more);
  a_begin_backlog : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (head_kind == TokTileBegin) && !hold_q && !abort_i |-> !backlog_q);
  a_quad_covered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !head_token |-> (head_quad.cov != '0));
  a_token_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_count <= TokCountW'(TokDepth));
  a_token_present : assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head_token |-> !tok_empty);
  a_draw_before_prim : assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit && (admit_kind == TokPrim) |-> draw_known_q && (in_hdr.draw_idx == draw_slot_q));
  a_admit_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit |-> front_credit);
  a_live_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q <= LiveW'(TokDepth));
  a_live_tokens : assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q <= LiveW'(tok_count));
  a_hiz_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    hiz_reserved <= (HizCountW + 1)'(HizDepth));
  a_hiz_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    hiz_out_valid |-> !hiz_full || hiz_pop);
  a_hiz_in_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    hiz_sent_q[HizStages-1] == hiz_out_valid);
  a_plane_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    plane_pop |-> plane_valid);
  // The bypassed begin is still in the front end, well ahead of the smooth stages
  a_bypass_begin_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bypass |-> !front_idle);
`endif

endmodule
