// Coarse rasterizer: corner test of all sixteen 8x8 blocks of the tile, one block issued a cycle.
module mdr_raster_coarse
  import mdr_pkg::*;
#(
  parameter int unsigned EdgeW  = 36,
  parameter int unsigned CoefW  = 22,
  parameter int unsigned BoundW = 6,
  parameter int unsigned BlockW = 32,   // block-origin edge value, saturated
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned NumRects   = 8,
  localparam int unsigned TilePix    = 32,
  localparam int unsigned BlockPix   = 8,
  localparam int unsigned TileBlocks = 4,   // blocks per tile edge
  localparam int unsigned NumBlocks  = TileBlocks * TileBlocks,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                           clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                           rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                           abort_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the clip rectangles of the pass layout are used here
  input  mdr_pass_t                                      pass_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                           in_valid_i,
  output logic                                           in_pop_o,
  input  logic [2:0]                                     in_kind_i,
  input  logic [TileCoordW-1:0]                          in_tx_i,
  input  logic [TileCoordW-1:0]                          in_ty_i,
  input  logic [NumEdges-1:0]                            in_edge_en_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                 in_a_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                 in_b_i,
  input  logic [NumEdges-1:0][EdgeW-1:0]                 in_e0_i,
  input  logic                                           in_pixel_i,
  input  logic                                           in_msaa4_i,
  input  logic [NumSamples-1:0][7:0]                     in_samples_i,
  input  logic [BoundW-1:0]                              in_x0_i,
  input  logic [BoundW-1:0]                              in_x1_i,
  input  logic [BoundW-1:0]                              in_y0_i,
  input  logic [BoundW-1:0]                              in_y1_i,
  input  logic [NumRects-1:0]                            in_incl_i,
  input  logic [NumRects-1:0]                            in_excl_i,
  input  logic [TilePix-1:0]                             in_stip_bits_i,
  input  logic [4:0]                                     in_stip_base_i,
  input  logic                                           in_stip_reverse_i,
  input  logic                                           in_stip_columns_i,
  input  logic                                           in_stip_en_i,
  input  logic                                           credit_i,      // room behind the fine stage
  output logic                                           out_valid_o,
  output logic                                           out_block_o,   // else a token
  output logic [2:0]                                     out_kind_o,
  output logic [BlkW-1:0]                                out_bx_o,
  output logic [BlkW-1:0]                                out_by_o,
  output logic [NumEdges-1:0]                            out_edge_en_o, // with a primitive token
  output logic [NumEdges-1:0][CoefW-1:0]                 out_a_o,       // with a primitive token
  output logic [NumEdges-1:0][CoefW-1:0]                 out_b_o,       // with a primitive token
  output logic [NumEdges-1:0][NumSamples-1:0][BlockW-1:0] out_be_o,     // block origin
  output logic [BlockPix*BlockPix-1:0]                   out_pix_o,     // box and clip
  output logic                                           idle_o
);

  localparam int unsigned OffW   = CoefW + 7;
  localparam int unsigned LocW   = 14;
  localparam int unsigned SampW  = 5;

  typedef logic [NumEdges-1:0][CoefW-1:0] coef_vec_t;

  // Pixels lo <= p < hi of the tile as a bit mask
  function automatic logic [TilePix-1:0] range_mask(input logic [BoundW-1:0] lo,
                                                    input logic [BoundW-1:0] hi);
    logic [TilePix-1:0] mask;
    for (int p = 0; p < TilePix; p++) begin
      mask[p] = (lo <= BoundW'(p)) && (BoundW'(p) < hi);
    end
    return mask;
  endfunction

  function automatic logic [BoundW-1:0] to_bound(input logic [LocW-1:0] value);
    if ($signed(value) < 0) begin
      return '0;
    end
    if ($signed(value) > $signed(LocW'(TilePix))) begin
      return BoundW'(TilePix);
    end
    return BoundW'(value);
  endfunction

  function automatic logic [EdgeW-1:0] times_block(input logic [CoefW-1:0] coef, input int k);
    logic [EdgeW-1:0] wide;
    wide = EdgeW'($signed(coef)) <<< 7;
    case (k)
      1:       return wide;
      2:       return wide <<< 1;
      3:       return (wide <<< 1) + wide;
      4:       return wide <<< 2;
      default: return '0;
    endcase
  endfunction

  // ISSUE CONTROL
  logic                 alive_q;
  logic [NumBlocks-1:0] pend_q;
  logic [NumBlocks-1:0] pick;
  logic                 issue_block;
  logic                 issue_token;
  logic                 load_prim;
  logic                 load_tile;

  // Abort drops the blocks still pending, every token still goes out. The pick is
  // taken from the register alone, so abort reaches only the issue strobes.
  assign pick        = pend_q & (~pend_q + 1'b1);
  assign issue_block = alive_q && credit_i && !abort_i && (pend_q != '0);
  assign issue_token = alive_q && credit_i && (abort_i || (pend_q == '0)) && in_valid_i;
  assign in_pop_o    = issue_token;
  assign load_prim   = issue_token && (in_kind_i == TokPrim);
  assign load_tile   = issue_token && (in_kind_i == TokTileBegin);
  assign idle_o      = (pend_q == '0) && !out_valid_o;

  // TILE CLIP BOUNDS
  logic [NumRects-1:0][BoundW-1:0]  clip_x0_q;
  logic [NumRects-1:0][BoundW-1:0]  clip_x1_q;
  logic [NumRects-1:0][BoundW-1:0]  clip_y0_q;
  logic [NumRects-1:0][BoundW-1:0]  clip_y1_q;
  logic [NumRects-1:0][TilePix-1:0] clip_col;
  logic [NumRects-1:0][TilePix-1:0] clip_row;

  always_ff @(posedge clk_i) begin
    if (load_tile) begin
      for (int r = 0; r < NumRects; r++) begin
        clip_x0_q[r] <= to_bound(LocW'(pass_i.clip[r].x0) - LocW'({in_tx_i, 5'd0}));
        clip_x1_q[r] <= to_bound(LocW'(pass_i.clip[r].x1) - LocW'({in_tx_i, 5'd0}));
        clip_y0_q[r] <= to_bound(LocW'(pass_i.clip[r].y0) - LocW'({in_ty_i, 5'd0}));
        clip_y1_q[r] <= to_bound(LocW'(pass_i.clip[r].y1) - LocW'({in_ty_i, 5'd0}));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumRects; r++) begin
      clip_col[r] = range_mask(clip_x0_q[r], clip_x1_q[r]);
      clip_row[r] = range_mask(clip_y0_q[r], clip_y1_q[r]);
    end
  end

  // BOX AND STIPPLE
  // The stipple bits count from the line's start, folded here into the box masks.
  logic [TilePix-1:0] stip_mask;
  logic [TilePix-1:0] stip_reversed;
  logic [TilePix-1:0] box_col;
  logic [TilePix-1:0] box_row;

  always_comb begin
    for (int m = 0; m < TilePix; m++) begin
      stip_reversed[TilePix-1-m] = in_stip_bits_i[m];
    end
    if (!in_stip_en_i) begin
      stip_mask = '1;
    end else if (in_stip_reverse_i) begin
      stip_mask = stip_reversed >> (5'(TilePix - 1) - in_stip_base_i);
    end else begin
      stip_mask = in_stip_bits_i << in_stip_base_i;
    end
  end

  assign box_col = range_mask(in_x0_i, in_x1_i) & (in_stip_columns_i ? stip_mask : '1);
  assign box_row = range_mask(in_y0_i, in_y1_i) & (in_stip_columns_i ? '1 : stip_mask);

  // BLOCK CORNER TEST
  // Each edge is tested at the corner of the block's closed square where it is largest.
  logic [NumEdges-1:0][TileBlocks:0][EdgeW-1:0] step_x;
  logic [NumEdges-1:0][TileBlocks:0][EdgeW-1:0] step_y;
  logic [NumBlocks-1:0]                         survivors;

  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      for (int k = 0; k <= TileBlocks; k++) begin
        step_x[e][k] = times_block(in_a_i[e], k);
        step_y[e][k] = times_block(in_b_i[e], k);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumBlocks; b++) begin
      int   bx;
      int   by;
      logic hit;
      logic hit_incl;
      logic hit_excl;
      bx  = b % TileBlocks;
      by  = b / TileBlocks;
      hit = 1'b1;
      for (int e = 0; e < NumEdges; e++) begin
        logic [EdgeW-1:0] corner;
        logic             a_pos;
        logic             b_pos;
        a_pos  = !in_a_i[e][CoefW-1] && (in_a_i[e] != '0);
        b_pos  = !in_b_i[e][CoefW-1] && (in_b_i[e] != '0);
        corner = in_e0_i[e] + step_x[e][bx + int'(a_pos)] + step_y[e][by + int'(b_pos)];
        if (in_edge_en_i[e] && corner[EdgeW-1]) begin
          hit = 1'b0;
        end
      end
      if (!(|box_col[bx*BlockPix+:BlockPix]) || !(|box_row[by*BlockPix+:BlockPix])) begin
        hit = 1'b0;
      end
      hit_incl = 1'b0;
      hit_excl = 1'b0;
      for (int r = 0; r < NumRects; r++) begin
        if (in_incl_i[r] && (|clip_col[r][bx*BlockPix+:BlockPix]) &&
            (|clip_row[r][by*BlockPix+:BlockPix])) begin
          hit_incl = 1'b1;
        end
        if (in_excl_i[r] && (&clip_col[r][bx*BlockPix+:BlockPix]) &&
            (&clip_row[r][by*BlockPix+:BlockPix])) begin
          hit_excl = 1'b1;
        end
      end
      survivors[b] = hit && (hit_incl || (in_incl_i == '0)) && !hit_excl;
    end
  end

  // HELD PRIMITIVE
  coef_vec_t                      h_a;
  coef_vec_t                      h_b;
  logic [NumEdges-1:0][EdgeW-1:0] h_e0;
  logic                           h_pixel;
  logic                           h_msaa4;
  logic [NumSamples-1:0][7:0]     h_samples;
  logic [TilePix-1:0]             h_box_col;
  logic [TilePix-1:0]             h_box_row;
  logic [NumRects-1:0]            h_incl;
  logic [NumRects-1:0]            h_excl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      pend_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      if (load_prim) begin
        pend_q <= abort_i ? '0 : survivors;
      end else if (issue_block) begin
        pend_q <= pend_q & ~pick;
      end else if (abort_i) begin
        pend_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_prim) begin
      h_a       <= in_a_i;
      h_b       <= in_b_i;
      h_e0      <= in_e0_i;
      h_pixel   <= in_pixel_i;
      h_msaa4   <= in_msaa4_i;
      h_samples <= in_samples_i;
      h_box_col <= box_col;
      h_box_row <= box_row;
      h_incl    <= in_incl_i;
      h_excl    <= in_excl_i;
    end
  end

  // BLOCK SELECT
  logic [BlkW-1:0]              sel_bx;
  logic [BlkW-1:0]              sel_by;
  logic [BlockPix*BlockPix-1:0] sel_pix;

  always_comb begin
    logic [3:0] index;
    index = '0;
    for (int b = NumBlocks - 1; b >= 0; b--) begin
      if (pick[b]) begin
        index = 4'(b);
      end
    end
    sel_bx = index[1:0];
    sel_by = index[3:2];
  end

  // Pixel pass mask of the block: header box and clip rectangles
  always_comb begin
    logic [BlockPix-1:0]               col_box;
    logic [BlockPix-1:0]               row_box;
    logic [NumRects-1:0][BlockPix-1:0] col_clip;
    logic [NumRects-1:0][BlockPix-1:0] row_clip;
    col_box = h_box_col[int'(sel_bx)*BlockPix+:BlockPix];
    row_box = h_box_row[int'(sel_by)*BlockPix+:BlockPix];
    for (int r = 0; r < NumRects; r++) begin
      col_clip[r] = clip_col[r][int'(sel_bx)*BlockPix+:BlockPix];
      row_clip[r] = clip_row[r][int'(sel_by)*BlockPix+:BlockPix];
    end
    for (int j = 0; j < BlockPix; j++) begin
      for (int i = 0; i < BlockPix; i++) begin
        logic hit_incl;
        logic hit_excl;
        hit_incl = 1'b0;
        hit_excl = 1'b0;
        for (int r = 0; r < NumRects; r++) begin
          if (col_clip[r][i] && row_clip[r][j]) begin
            hit_incl = hit_incl || h_incl[r];
            hit_excl = hit_excl || h_excl[r];
          end
        end
        sel_pix[j*BlockPix+i] = col_box[i] && row_box[j] &&
                                (hit_incl || (h_incl == '0)) && !hit_excl;
      end
    end
  end

  // BLOCK-ORIGIN EDGE VALUES
  // Sample s of pixel (i, j) of the block has E = be + 16*(A*i + B*j), and that term
  // stays below 2^29 in magnitude, so be is clamped to 31 bits without changing a sign.
  logic [NumEdges-1:0][NumSamples-1:0][BlockW-1:0] be;

  function automatic logic [BlockW-1:0] clamp_block(input logic [EdgeW-1:0] value);
    logic signed [EdgeW-1:0] hi;
    logic signed [EdgeW-1:0] lo;
    hi = EdgeW'((64'sd1 <<< (BlockW - 2)) - 1);
    lo = -EdgeW'(64'sd1 <<< (BlockW - 2));
    if ($signed(value) > hi) begin
      return BlockW'(hi);
    end
    if ($signed(value) < lo) begin
      return BlockW'(lo);
    end
    return BlockW'(value);
  endfunction

  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      logic             a_pos;
      logic             b_pos;
      logic [EdgeW-1:0] block_step;
      a_pos      = !h_a[e][CoefW-1] && (h_a[e] != '0);
      b_pos      = !h_b[e][CoefW-1] && (h_b[e] != '0);
      block_step = times_block(h_a[e], int'(sel_bx)) + times_block(h_b[e], int'(sel_by));
      for (int s = 0; s < NumSamples; s++) begin
        logic [SampW-1:0] sx;
        logic [SampW-1:0] sy;
        logic [OffW-1:0]  offset;
        // Sample 0 alone in 1x, the pixel corner where the edge is largest in pixel mode
        if (h_pixel) begin
          sx = a_pos ? SampW'(16) : '0;
          sy = b_pos ? SampW'(16) : '0;
        end else if (h_msaa4) begin
          sx = SampW'(h_samples[s][3:0]);
          sy = SampW'(h_samples[s][7:4]);
        end else begin
          sx = SampW'(h_samples[0][3:0]);
          sy = SampW'(h_samples[0][7:4]);
        end
        offset = OffW'($signed(h_a[e]) * $signed({1'b0, sx})) +
                 OffW'($signed(h_b[e]) * $signed({1'b0, sy}));
        be[e][s] = clamp_block(h_e0[e] + EdgeW'($signed(offset)) + block_step);
      end
    end
  end

  // ISSUE REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= issue_block || issue_token;
    end
  end

  // The fine stage takes the coefficients from the primitive token and keeps them
  always_ff @(posedge clk_i) begin
    if (issue_block || issue_token) begin
      out_block_o <= issue_block;
      out_kind_o  <= issue_block ? 3'(TokQuad) : in_kind_i;
    end
    if (load_prim) begin
      out_edge_en_o <= in_edge_en_i;
      out_a_o       <= in_a_i;
      out_b_o       <= in_b_i;
    end
    if (issue_block) begin
      out_bx_o  <= sel_bx;
      out_by_o  <= sel_by;
      out_be_o  <= be;
      out_pix_o <= sel_pix;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_pop_o && !out_valid_o);
  a_pick_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(pick));
  a_one_issue : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(issue_block && issue_token));
  a_issue_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_block || issue_token) |-> credit_i);
  a_pending_shrinks : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_prim |=> (pend_q & ~$past(pend_q)) == '0);
  a_block_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_block_o |-> !$isunknown({out_bx_o, out_by_o, out_pix_o}));
  a_prim_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_block_o && (out_kind_o == TokPrim) |-> !$isunknown(out_edge_en_o));
`endif

endmodule
