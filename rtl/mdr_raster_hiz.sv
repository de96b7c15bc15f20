// Hierarchical depth: per-block depth ranges of the tile, and the drop of blocks that cannot pass.
module mdr_raster_hiz
  import mdr_pkg::*;
#(
  parameter int unsigned PlaneW = 64,          // zbase width, signed, 16 fraction bits
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2
) (
  input  logic                                      clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                      abort_i,
  input  logic                                      enable_i,       // pass flag hiz_en, stable in a pass
  input  logic [ZW-1:0]                             clear_depth_i,  // stable in a pass
  input  logic                                      in_valid_i,     // no ready: taken every cycle it is high
  input  logic                                      in_block_i,     // a block, else a token of kind in_kind_i
  input  logic [2:0]                                in_kind_i,
  input  logic [BlkW-1:0]                           in_bx_i,
  input  logic [BlkW-1:0]                           in_by_i,
  input  logic [BlockQuads-1:0]                     in_quads_i,     // quads with a covered sample
  input  logic [BlockQuads-1:0][SamplesPerQuad-1:0] in_cov_i,       // the block's fine mask
  // verilator lint_off UNUSEDSIGNAL
  // Only the depth and stencil fields and late_z of the draw state are read
  input  mdr_draw_state_t                           in_draw_i,      // with a draw-state token
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                      in_smooth_i,    // with a primitive token: record kind 2
  input  logic signed [PlaneW-1:0]                  in_zbase_i,     // with a primitive token: v at the tile origin
  input  logic signed [ZGradW-1:0]                  in_gx_i,        // with a primitive token
  input  logic signed [ZGradW-1:0]                  in_gy_i,        // with a primitive token
  output logic                                      out_valid_o,
  output logic                                      out_block_o,
  output logic [2:0]                                out_kind_o,
  output logic [BlkW-1:0]                           out_bx_o,
  output logic [BlkW-1:0]                           out_by_o,
  output logic [BlockQuads-1:0]                     out_quads_o,    // cleared for a dropped block
  output logic [BlockQuads-1:0][SamplesPerQuad-1:0] out_cov_o,
  output logic                                      out_drop_o,     // with out_valid_o: the block was dropped
  output logic                                      idle_o
);

  localparam int unsigned Latency   = 2;                    // cycles from in_valid_i to out_valid_o
  localparam int unsigned TileBlocks = 4;
  localparam int unsigned NumBlocks  = TileBlocks * TileBlocks;
  localparam int unsigned LayerBits  = BlockQuads * SamplesPerQuad;
  localparam int unsigned SumW       = PlaneW + 2;          // zbase and the block offsets without overflow
  localparam int unsigned StepW      = ZGradW + 10;         // gradient times 0 to 3 * 128
  localparam int unsigned FracBits   = 16;
  localparam logic [ZW-1:0] ZMax     = '1;

  typedef logic [ZW-1:0] depth_t;

  // DRAW STATE
  // Kept as a draw-state token passes, read by the blocks behind it one cycle later.
  logic       draw_valid;
  logic       depth_en_q;
  logic       depth_write_q;
  mdr_cmp_e   depth_func_q;
  logic       stencil_keep_q;   // a failing sample leaves the stencil as it is
  logic       layer_ok_q;       // early and without stencil, so the fine mask is what is written

  assign draw_valid = in_valid_i && !in_block_i && (in_kind_i == TokDraw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_en_q     <= 1'b0;
      depth_write_q  <= 1'b0;
      depth_func_q   <= CmpNever;
      stencil_keep_q <= 1'b0;
      layer_ok_q     <= 1'b0;
    end else if (draw_valid) begin
      depth_en_q     <= in_draw_i.depth_en;
      depth_write_q  <= in_draw_i.depth_write;
      depth_func_q   <= mdr_cmp_e'(in_draw_i.depth_func);
      stencil_keep_q <= !in_draw_i.stencil_en ||
                        ((in_draw_i.stencil_sfail == StKeep) && (in_draw_i.stencil_zfail == StKeep));
      layer_ok_q     <= !in_draw_i.late_z && !in_draw_i.stencil_en;
    end
  end

  // PRIMITIVE PLANE
  // The corner terms of the block's own square are folded into two bases at the
  // primitive token, with the rounding half, so a block adds only its offset.
  logic                    prim_valid;
  logic signed [SumW-1:0]  corner_x;
  logic signed [SumW-1:0]  corner_y;
  logic signed [SumW-1:0]  base_lo;
  logic signed [SumW-1:0]  base_hi;
  logic signed [SumW-1:0]  base_lo_q;
  logic signed [SumW-1:0]  base_hi_q;
  logic signed [ZGradW-1:0] gx_q;
  logic signed [ZGradW-1:0] gy_q;
  logic signed [StepW-1:0] gx3_q;
  logic signed [StepW-1:0] gy3_q;
  logic                    smooth_q;

  assign prim_valid = in_valid_i && !in_block_i && (in_kind_i == TokPrim);
  assign corner_x   = (SumW'(in_gx_i) <<< 7) - SumW'(in_gx_i);
  assign corner_y   = (SumW'(in_gy_i) <<< 7) - SumW'(in_gy_i);

  always_comb begin
    base_lo = SumW'(in_zbase_i) + SumW'(1 << (FracBits - 1));
    base_hi = base_lo;
    if (in_gx_i < 0) begin
      base_lo = base_lo + corner_x;
    end else begin
      base_hi = base_hi + corner_x;
    end
    if (in_gy_i < 0) begin
      base_lo = base_lo + corner_y;
    end else begin
      base_hi = base_hi + corner_y;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_lo_q <= '0;
      base_hi_q <= '0;
      gx_q      <= '0;
      gy_q      <= '0;
      gx3_q     <= '0;
      gy3_q     <= '0;
      smooth_q  <= 1'b0;
    end else if (prim_valid) begin
      base_lo_q <= base_lo;
      base_hi_q <= base_hi;
      gx_q      <= in_gx_i;
      gy_q      <= in_gy_i;
      gx3_q     <= (StepW'(in_gx_i) <<< 8) + (StepW'(in_gx_i) <<< 7);
      gy3_q     <= (StepW'(in_gy_i) <<< 8) + (StepW'(in_gy_i) <<< 7);
      smooth_q  <= in_smooth_i;
    end
  end

  // BLOCK RANGE
  function automatic logic signed [StepW-1:0] block_step(input logic signed [ZGradW-1:0] grad,
                                                         input logic signed [StepW-1:0]  grad3,
                                                         input logic [BlkW-1:0]          step);
    case (step)
      2'd1:    return StepW'(grad) <<< 7;
      2'd2:    return StepW'(grad) <<< 8;
      2'd3:    return grad3;
      default: return '0;
    endcase
  endfunction

  function automatic depth_t to_depth(input logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] whole;
    whole = value >>> FracBits;
    if (whole < 0) begin
      return '0;
    end
    if (whole > $signed(SumW'(ZMax))) begin
      return ZMax;
    end
    return depth_t'(whole);
  endfunction

  logic signed [SumW-1:0] offset;
  depth_t                 pmin;
  depth_t                 pmax;

  assign offset = SumW'(block_step(gx_q, gx3_q, in_bx_i)) + SumW'(block_step(gy_q, gy3_q, in_by_i));
  assign pmin   = to_depth(base_lo_q + offset);
  assign pmax   = to_depth(base_hi_q + offset);

  // STAGE 1
  logic                                      s1_valid_q;
  logic                                      s1_block_q;
  logic [2:0]                                s1_kind_q;
  logic [BlkW-1:0]                           s1_bx_q;
  logic [BlkW-1:0]                           s1_by_q;
  logic [BlockQuads-1:0]                     s1_quads_q;
  logic [BlockQuads-1:0][SamplesPerQuad-1:0] s1_cov_q;
  depth_t                                    s1_pmin_q;
  depth_t                                    s1_pmax_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_block_q <= in_block_i;
      s1_kind_q  <= in_kind_i;
      s1_bx_q    <= in_bx_i;
      s1_by_q    <= in_by_i;
      s1_quads_q <= in_block_i ? in_quads_i : '0;
      s1_cov_q   <= in_cov_i;
      s1_pmin_q  <= pmin;
      s1_pmax_q  <= pmax;
    end
  end

  // BLOCK STATE
  // Read and written in the same stage, so a block sees the update of the block just ahead.
  depth_t                         zlo_q   [NumBlocks];
  depth_t                         zhi_q   [NumBlocks];
  logic [NumBlocks-1:0]           layer_q;       // layer not empty
  logic [NumBlocks-1:0]           layer_up_q;
  depth_t                         bound_q [NumBlocks];
  logic [LayerBits-1:0]           mask_q  [NumBlocks];
  logic [LayerBits-1:0]           cov_bits;

  logic [$clog2(NumBlocks)-1:0] index;
  logic                         tile_begin;
  depth_t                       zlo;
  depth_t                       zhi;
  logic                         part;
  logic                         tested;
  logic                         drop;
  logic                         update;

  assign index      = {s1_by_q, s1_bx_q};
  assign cov_bits   = LayerBits'(s1_cov_q);
  assign tile_begin = s1_valid_q && !s1_block_q && (s1_kind_q == TokTileBegin);
  assign zlo        = zlo_q[index];
  assign zhi        = zhi_q[index];
  assign part       = s1_valid_q && s1_block_q && (s1_quads_q != '0) && enable_i && !abort_i;
  assign tested     = part && depth_en_q && stencil_keep_q;
  assign update     = part && !drop && depth_en_q && depth_write_q;

  // TEST
  always_comb begin
    logic fails;
    case (depth_func_q)
      CmpNever:   fails = 1'b1;
      CmpLess:    fails = (s1_pmin_q >= zhi);
      CmpLequal:  fails = (s1_pmin_q > zhi);
      CmpGreater: fails = (s1_pmax_q <= zlo);
      CmpGequal:  fails = (s1_pmax_q < zlo);
      CmpEqual:   fails = (s1_pmax_q < zlo) || (s1_pmin_q > zhi);
      CmpNotequal, CmpAlways: fails = 1'b0;
      default:    fails = 1'b0;
    endcase
    drop = tested && fails;
  end

  // WIDENING, LAYER JOIN AND NARROWING
  logic                 raise;
  logic                 lower;
  logic                 join_up;
  logic                 joins;
  depth_t               next_zlo;
  depth_t               next_zhi;
  logic                 next_layer;
  logic                 next_up;
  depth_t               next_bound;
  logic [LayerBits-1:0] next_mask;

  assign raise   = (depth_func_q == CmpGreater) || (depth_func_q == CmpGequal) ||
                   (depth_func_q == CmpNotequal) || (depth_func_q == CmpAlways);
  assign lower   = (depth_func_q == CmpLess) || (depth_func_q == CmpLequal) ||
                   (depth_func_q == CmpNotequal) || (depth_func_q == CmpAlways);
  assign join_up = (depth_func_q == CmpGreater) || (depth_func_q == CmpGequal);
  assign joins   = layer_ok_q && !smooth_q && (raise || lower);

  always_comb begin
    logic keep_layer;
    next_zlo   = zlo;
    next_zhi   = zhi;
    next_up    = layer_up_q[index];
    next_bound = bound_q[index];
    next_mask  = mask_q[index];
    keep_layer = layer_q[index];

    if (raise && (s1_pmax_q > next_zhi)) begin
      next_zhi = s1_pmax_q;
    end
    if (lower && (s1_pmin_q < next_zlo)) begin
      next_zlo = s1_pmin_q;
    end
    if ((raise && !next_up) || (lower && next_up)) begin
      keep_layer = 1'b0;
    end
    next_layer = keep_layer;

    if (joins) begin
      if (!keep_layer) begin
        next_bound = join_up ? s1_pmin_q : s1_pmax_q;
        next_mask  = cov_bits;
      end else begin
        if (join_up && (s1_pmin_q < next_bound)) begin
          next_bound = s1_pmin_q;
        end
        if (!join_up && (s1_pmax_q > next_bound)) begin
          next_bound = s1_pmax_q;
        end
        next_mask = next_mask | cov_bits;
      end
      next_up    = join_up;
      next_layer = 1'b1;
      if (&next_mask) begin
        next_layer = 1'b0;
        if (join_up && (next_bound > next_zlo)) begin
          next_zlo = next_bound;
        end
        if (!join_up && (next_bound < next_zhi)) begin
          next_zhi = next_bound;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBlocks; b++) begin
        zlo_q[b]   <= '0;
        zhi_q[b]   <= '0;
        bound_q[b] <= '0;
      end
      layer_q    <= '0;
      layer_up_q <= '0;
    end else if (tile_begin) begin
      for (int b = 0; b < NumBlocks; b++) begin
        zlo_q[b] <= clear_depth_i;
        zhi_q[b] <= clear_depth_i;
      end
      layer_q <= '0;
    end else if (update) begin
      zlo_q[index]      <= next_zlo;
      zhi_q[index]      <= next_zhi;
      layer_q[index]    <= next_layer;
      layer_up_q[index] <= next_up;
      bound_q[index]    <= next_bound;
    end
  end

  // An empty layer ignores its mask, so the mask needs neither reset nor clearing
  always_ff @(posedge clk_i) begin
    if (update && joins) begin
      mask_q[index] <= next_mask;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_drop_o  <= 1'b0;
    end else begin
      out_valid_o <= s1_valid_q;
      out_drop_o  <= drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      out_block_o <= s1_block_q;
      out_kind_o  <= s1_kind_q;
      out_bx_o    <= s1_bx_q;
      out_by_o    <= s1_by_q;
      out_quads_o <= drop ? '0 : s1_quads_q;
      out_cov_o   <= s1_cov_q;
    end
  end

  assign idle_o = !in_valid_i && !s1_valid_q && !out_valid_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_in_reset : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !out_valid_o);
  a_from_input : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> $past(in_valid_i, Latency));
  a_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> ##Latency out_valid_o && (out_block_o == $past(in_block_i, Latency)) &&
                   (out_kind_o == $past(in_kind_i, Latency)));
  a_token_whole : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_block_i |-> ##Latency !out_drop_o);
  a_drop_block : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_drop_o |-> out_valid_o && out_block_o && (out_quads_o == '0));
  a_drop_enabled : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop |-> enable_i && depth_en_q && stencil_keep_q);
  a_keep_quads : assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_block_q && !drop |=> out_quads_o == $past(s1_quads_q));
  a_pmin_below_pmax : assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_block_q |-> s1_pmin_q <= s1_pmax_q);
  a_out_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown({out_block_o, out_kind_o, out_drop_o}));
  a_block_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_block_o |-> !$isunknown({out_bx_o, out_by_o, out_quads_o, out_cov_o}));
  a_idle_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !out_valid_o);

  // Test plan cover points
  c_hiz_drop_never : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop && (depth_func_q == CmpNever));
  c_hiz_drop_less : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop && (depth_func_q == CmpLess));
  c_hiz_drop_lequal : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop && (depth_func_q == CmpLequal));
  c_hiz_drop_greater : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop && (depth_func_q == CmpGreater));
  c_hiz_drop_gequal : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop && (depth_func_q == CmpGequal));
  c_hiz_drop_equal : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drop && (depth_func_q == CmpEqual));
  c_hiz_narrow_two : cover property (@(posedge clk_i) disable iff (!rst_ni)
    update && joins && layer_q[index] && (layer_up_q[index] == join_up) && (&next_mask) &&
    !(&mask_q[index]));
  c_hiz_restart_unchanged : cover property (@(posedge clk_i) disable iff (!rst_ni)
    update && layer_q[index] && ((raise && !layer_up_q[index]) || (lower && layer_up_q[index])) &&
    !(raise && (s1_pmax_q > zhi)) && !(lower && (s1_pmin_q < zlo)));
  c_hiz_smooth_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
    update && smooth_q && layer_ok_q && (raise || lower));

  // Blocks of one tile block with only tokens between them, as the last block of a primitive and
  // the first of the next one arrive
  logic [$clog2(NumBlocks)-1:0] last_index_q;
  logic [1:0]                   since_q;     // cycles since the last block, 3 for none in this tile

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= 2'd3;
    end else if (part) begin
      since_q <= 2'd0;
    end else if (tile_begin) begin
      since_q <= 2'd3;
    end else if (since_q != 2'd3) begin
      since_q <= since_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part) begin
      last_index_q <= index;
    end
  end

  c_hiz_back_to_back : cover property (@(posedge clk_i) disable iff (!rst_ni)
    part && (since_q != 2'd3) && (index == last_index_q));

  for (genvar b = 0; b < NumBlocks; b++) begin : g_range
    a_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
      zlo_q[b] <= zhi_q[b]);
  end
`endif

endmodule
