// Coarse rasterizer: corner test of all sixteen 8x8 blocks of the tile, one block out a cycle.
module mdr_raster_coarse
  import mdr_pkg::*;
#(
  parameter int unsigned EdgeW = 36,
  parameter int unsigned CoefW = 22,
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned NumRects   = 8,
  localparam int unsigned TilePix    = 32,
  localparam int unsigned BlockPix   = 8,
  localparam int unsigned TileBlocks = 4,   // blocks per tile edge
  localparam int unsigned NumBlocks  = TileBlocks * TileBlocks,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                              rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                              abort_i,
  input  logic                                              in_valid_i,
  output logic                                              in_ready_o,
  input  mdr_raster_tok_t                                   in_tok_i,
  input  logic                                              in_prim_i,
  input  logic [NumEdges-1:0]                               in_edge_en_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                    in_a_i,
  input  logic [NumEdges-1:0][CoefW-1:0]                    in_b_i,
  input  logic [NumEdges-1:0][EdgeW-1:0]                    in_e0_i,
  input  logic [NumEdges-1:0][NumSamples-1:0][EdgeW-1:0]    in_es_i,
  input  logic [TilePix-1:0]                                in_box_col_i,
  input  logic [TilePix-1:0]                                in_box_row_i,
  input  logic [NumRects-1:0][TilePix-1:0]                  in_clip_col_i,
  input  logic [NumRects-1:0][TilePix-1:0]                  in_clip_row_i,
  input  logic [NumRects-1:0]                               in_incl_i,
  input  logic [NumRects-1:0]                               in_excl_i,
  input  logic [TilePix-1:0]                                in_stip_bits_i,
  input  logic [4:0]                                        in_stip_base_i,
  input  logic                                              in_stip_reverse_i,
  input  logic                                              in_stip_columns_i,
  input  logic                                              in_stip_en_i,
  output logic                                              out_valid_o,
  input  logic                                              out_ready_i,
  output mdr_raster_tok_t                                   out_tok_o,
  output logic                                              out_block_o,  // else a token
  output logic [BlkW-1:0]                                   out_bx_o,
  output logic [BlkW-1:0]                                   out_by_o,
  output logic [NumEdges-1:0]                               out_edge_en_o,
  output logic [NumEdges-1:0][CoefW-1:0]                    out_a_o,
  output logic [NumEdges-1:0][CoefW-1:0]                    out_b_o,
  output logic [NumEdges-1:0][NumSamples-1:0][EdgeW-1:0]    out_es_o,     // tile origin
  output logic [BlockPix*BlockPix-1:0]                      out_pix_o,    // box and clip
  output logic                                              idle_o
);

  // STIPPLE ALIGNMENT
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

  assign box_col = in_box_col_i & (in_stip_columns_i ? stip_mask : '1);
  assign box_row = in_box_row_i & (in_stip_columns_i ? '1 : stip_mask);

  // BLOCK CORNER TEST
  // Each edge is tested at the corner of the block's closed square where it is largest.
  logic [NumEdges-1:0][TileBlocks:0][EdgeW-1:0] step_x;
  logic [NumEdges-1:0][TileBlocks:0][EdgeW-1:0] step_y;
  logic [NumBlocks-1:0]                         edge_pass;
  logic [NumBlocks-1:0]                         box_pass;
  logic [NumBlocks-1:0]                         clip_pass;
  logic [NumBlocks-1:0]                         survivors;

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
      int bx;
      int by;
      logic hit;
      logic hit_incl;
      logic hit_excl;
      bx = b % TileBlocks;
      by = b / TileBlocks;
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
      edge_pass[b] = hit;
      box_pass[b]  = (|box_col[bx*BlockPix+:BlockPix]) &&
                     (|box_row[by*BlockPix+:BlockPix]);
      hit_incl = 1'b0;
      hit_excl = 1'b0;
      for (int r = 0; r < NumRects; r++) begin
        if (in_incl_i[r] && (|in_clip_col_i[r][bx*BlockPix+:BlockPix]) &&
            (|in_clip_row_i[r][by*BlockPix+:BlockPix])) begin
          hit_incl = 1'b1;
        end
        if (in_excl_i[r] && (&in_clip_col_i[r][bx*BlockPix+:BlockPix]) &&
            (&in_clip_row_i[r][by*BlockPix+:BlockPix])) begin
          hit_excl = 1'b1;
        end
      end
      clip_pass[b] = (hit_incl || (in_incl_i == '0)) && !hit_excl;
    end
  end

  assign survivors = in_prim_i ? (edge_pass & box_pass & clip_pass) : '0;

  // HELD PRIMITIVE
  logic                                             alive_q;
  logic                                             held_q;
  logic                                             sent_q;     // token already out
  logic [NumBlocks-1:0]                             pend_q;
  mdr_raster_tok_t                                  h_tok;
  logic [NumEdges-1:0]                              h_en;
  logic [NumEdges-1:0][CoefW-1:0]                   h_a;
  logic [NumEdges-1:0][CoefW-1:0]                   h_b;
  logic [NumEdges-1:0][NumSamples-1:0][EdgeW-1:0]   h_es;
  logic [TilePix-1:0]                               h_box_col;
  logic [TilePix-1:0]                               h_box_row;
  logic [NumRects-1:0][TilePix-1:0]                 h_clip_col;
  logic [NumRects-1:0][TilePix-1:0]                 h_clip_row;
  logic [NumRects-1:0]                              h_incl;
  logic [NumRects-1:0]                              h_excl;

  logic                 out_free;
  logic                 emit;
  logic                 emit_tok;
  logic                 emit_block;
  logic [NumBlocks-1:0] pend_live;
  logic [NumBlocks-1:0] pick;
  logic [NumBlocks-1:0] pend_next;
  logic                 release_held;
  logic                 take;

  // Abort drops the blocks still pending, the token itself still goes out
  assign pend_live    = abort_i ? '0 : pend_q;
  assign pick         = pend_live & (~pend_live + 1'b1);
  assign out_free     = !out_valid_o || out_ready_i;
  assign emit_tok     = held_q && !sent_q && out_free;
  assign emit_block   = held_q && sent_q && (pend_live != '0) && out_free;
  assign emit         = emit_tok || emit_block;
  assign pend_next    = sent_q ? (pend_live & ~pick) : pend_live;
  assign release_held = (emit && (pend_next == '0)) || (held_q && sent_q && (pend_live == '0));
  assign in_ready_o   = alive_q && (!held_q || release_held);
  assign take         = in_valid_i && in_ready_o;
  assign idle_o       = !held_q && !out_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      held_q  <= 1'b0;
      sent_q  <= 1'b0;
      pend_q  <= '0;
    end else begin
      alive_q <= 1'b1;
      if (take) begin
        held_q <= 1'b1;
        sent_q <= 1'b0;
        pend_q <= survivors;
      end else if (emit || release_held) begin
        held_q <= !release_held;
        sent_q <= 1'b1;
        pend_q <= pend_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      h_tok      <= in_tok_i;
      h_en       <= in_edge_en_i;
      h_a        <= in_a_i;
      h_b        <= in_b_i;
      h_es       <= in_es_i;
      h_box_col  <= box_col;
      h_box_row  <= box_row;
      h_clip_col <= in_clip_col_i;
      h_clip_row <= in_clip_row_i;
      h_incl     <= in_incl_i;
      h_excl     <= in_excl_i;
    end
  end

  // BLOCK SELECT
  logic [BlkW-1:0]                                 sel_bx;
  logic [BlkW-1:0]                                 sel_by;
  logic [BlockPix*BlockPix-1:0]                    sel_pix;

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
    logic [BlockPix-1:0]                col_box;
    logic [BlockPix-1:0]                row_box;
    logic [NumRects-1:0][BlockPix-1:0]  col_clip;
    logic [NumRects-1:0][BlockPix-1:0]  row_clip;
    col_box = h_box_col[int'(sel_bx)*BlockPix+:BlockPix];
    row_box = h_box_row[int'(sel_by)*BlockPix+:BlockPix];
    for (int r = 0; r < NumRects; r++) begin
      col_clip[r] = h_clip_col[r][int'(sel_bx)*BlockPix+:BlockPix];
      row_clip[r] = h_clip_row[r][int'(sel_by)*BlockPix+:BlockPix];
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

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (out_free) begin
      out_valid_o <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_block_o <= emit_block;
      if (!emit_block) begin
        out_tok_o <= h_tok;
      end
      out_bx_o      <= sel_bx;
      out_by_o      <= sel_by;
      out_edge_en_o <= h_en;
      out_a_o       <= h_a;
      out_b_o       <= h_b;
      out_es_o      <= h_es;
      out_pix_o     <= sel_pix;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !in_ready_o && !out_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_block_o) && $stable(out_es_o) &&
                                    $stable(out_tok_o) && $stable(out_pix_o));
  a_pick_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(pick));
  a_block_after_token : assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_block |-> h_tok.kind == TokPrim);
  a_pending_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pend_q != '0) |-> held_q);
  a_pending_shrinks : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q && sent_q && !take |=> (pend_q & ~$past(pend_q)) == '0);
`endif

endmodule
