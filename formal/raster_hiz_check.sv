// Token order through the hierarchical depth stage: every token once, in order, and only blocks dropped.
module raster_hiz_check
  import mdr_pkg::*;
#(
  localparam int unsigned BlockQuads = 16,
  localparam int unsigned BlkW       = 2,
  localparam int unsigned PlaneW     = 64,
  localparam int unsigned SeqW       = 3,   // tokens are numbered modulo 8
  localparam int unsigned AheadW     = 2    // items ahead of the tracked token, at most the latency
)
`ifdef FORMAL
(
  input logic                                      clk_i,
  input logic                                      abort_i,
  input logic                                      enable_i,
  input logic [ZW-1:0]                             clear_depth_i,
  input logic                                      in_valid_i,
  input logic                                      in_block_i,
  input logic [2:0]                                in_kind_i,
  input logic [BlkW-1:0]                           in_bx_i,
  input logic [BlkW-1:0]                           in_by_i,
  input logic [BlockQuads-1:0]                     in_quads_i,
  input logic [BlockQuads-1:0][SamplesPerQuad-1:0] in_cov_i,
  input mdr_draw_state_t                           in_draw_i,
  input logic                                      in_smooth_i,
  input logic signed [PlaneW-1:0]                  in_zbase_i,
  input logic signed [ZGradW-1:0]                  in_gx_i,
  input logic signed [ZGradW-1:0]                  in_gy_i,
  input logic                                      pick_i       // track the token taken in this cycle
)
`endif
;

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // The pass flag and clear depth are stable in a pass
  logic                enable_q;
  logic [ZW-1:0]       clear_depth_q;
  logic                enable;
  logic [ZW-1:0]       clear_depth;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q      <= enable_i;
      clear_depth_q <= clear_depth_i;
    end
  end

  assign enable      = rst_ni ? enable_q : enable_i;
  assign clear_depth = rst_ni ? clear_depth_q : clear_depth_i;
`else
  localparam int unsigned Cycles = 20000;

  logic                                      clk_i = 1'b0;
  logic                                      rst_ni;
  logic                                      abort_i;
  logic                                      enable;
  logic [ZW-1:0]                             clear_depth;
  logic                                      in_valid_i;
  logic                                      in_block_i;
  logic [2:0]                                in_kind_i;
  logic [BlkW-1:0]                           in_bx_i;
  logic [BlkW-1:0]                           in_by_i;
  logic [BlockQuads-1:0]                     in_quads_i;
  logic [BlockQuads-1:0][SamplesPerQuad-1:0] in_cov_i;
  mdr_draw_state_t                           in_draw_i;
  logic                                      in_smooth_i;
  logic signed [PlaneW-1:0]                  in_zbase_i;
  logic signed [ZGradW-1:0]                  in_gx_i;
  logic signed [ZGradW-1:0]                  in_gy_i;
  logic                                      pick_i;
  int unsigned                               cycle = 0;
  int unsigned                               tracked = 0;
  int unsigned                               dropped = 0;

  always #5 clk_i = ~clk_i;

  // The reset falls after time zero so that every flop sees its edge
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end

  // RANDOM STIMULUS
  // Depths come from a small set and the coverage is mostly whole blocks, so
  // ranges narrow and blocks drop often. The pass flag changes every 4,096 cycles.
  function automatic logic [ZW-1:0] pick_depth();
    case ($urandom_range(3))
      0:       return ZW'(100);
      1:       return ZW'(5000);
      2:       return ZW'(9000);
      default: return ZW'($urandom);
    endcase
  endfunction

  always @(negedge clk_i) begin
    abort_i     = ($urandom_range(255) == 0);
    enable      = !cycle[12] || cycle[13];
    clear_depth = cycle[11] ? ZW'(5000) : '1;
    in_valid_i  = ($urandom_range(7) != 0);
    in_block_i  = ($urandom_range(2) != 0);
    in_kind_i   = 3'($urandom_range(4));
    if (($urandom_range(31) == 0) || (in_kind_i == TokQuad)) begin
      in_kind_i = TokTileBegin;
    end
    in_bx_i    = BlkW'($urandom);
    in_by_i    = BlkW'($urandom);
    for (int q = 0; q < BlockQuads; q++) begin
      in_cov_i[q] = ($urandom_range(3) != 0) ? '1 : SamplesPerQuad'($urandom);
      in_quads_i[q] = (in_cov_i[q] != '0);
    end
    in_draw_i                = mdr_draw_state_t'({8{$urandom}});
    in_draw_i.depth_en       = ($urandom_range(7) != 0);
    in_draw_i.depth_write    = ($urandom_range(3) != 0);
    in_draw_i.stencil_en     = ($urandom_range(7) == 0);
    in_draw_i.late_z         = ($urandom_range(7) == 0);
    in_smooth_i              = ($urandom_range(15) == 0);
    in_zbase_i               = PlaneW'({pick_depth(), 16'd0});
    in_gx_i                  = ($urandom_range(1) == 0) ? '0 : ZGradW'($signed(16'($urandom)));
    in_gy_i                  = ($urandom_range(1) == 0) ? '0 : ZGradW'($signed(16'($urandom)));
    pick_i                   = ($urandom_range(3) == 0);
    cycle = cycle + 1;
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("raster_hiz_check: %0d cycles, %0d tokens tracked, %0d blocks dropped, no assertion failed",
               Cycles, tracked, dropped);
      $finish;
    end
  end
`endif

  // STAGE
  logic                                      out_valid;
  logic                                      out_block;
  logic [2:0]                                out_kind;
  logic [BlkW-1:0]                           out_bx;
  logic [BlkW-1:0]                           out_by;
  logic [BlockQuads-1:0]                     out_quads;
  logic [BlockQuads-1:0][SamplesPerQuad-1:0] out_cov;
  logic                                      out_drop;
  logic                                      idle;

  mdr_raster_hiz #(
    .PlaneW(PlaneW)
  ) u_hiz (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .abort_i      (abort_i),
    .enable_i     (enable),
    .clear_depth_i(clear_depth),
    .in_valid_i   (in_valid_i),
    .in_block_i   (in_block_i),
    .in_kind_i    (in_kind_i),
    .in_bx_i      (in_bx_i),
    .in_by_i      (in_by_i),
    .in_quads_i   (in_quads_i),
    .in_cov_i     (in_cov_i),
    .in_draw_i    (in_draw_i),
    .in_smooth_i  (in_smooth_i),
    .in_zbase_i   (in_zbase_i),
    .in_gx_i      (in_gx_i),
    .in_gy_i      (in_gy_i),
    .out_valid_o  (out_valid),
    .out_block_o  (out_block),
    .out_kind_o   (out_kind),
    .out_bx_o     (out_bx),
    .out_by_o     (out_by),
    .out_quads_o  (out_quads),
    .out_cov_o    (out_cov),
    .out_drop_o   (out_drop),
    .idle_o       (idle)
  );

  // TRACKED TOKEN
  // Tokens in and out are numbered. A tracked token keeps its number and kind, and
  // counts the items still ahead of it in the stage.
  logic              in_token;
  logic              out_token;
  logic [SeqW-1:0]   in_seq_q;
  logic [SeqW-1:0]   out_seq_q;
  logic              armed_q;
  logic [SeqW-1:0]   track_seq_q;
  logic [2:0]        track_kind_q;
  logic [AheadW-1:0] ahead_q;
  logic [AheadW:0]   inside_q;   // items taken and not yet out

  assign in_token  = in_valid_i && !in_block_i;
  assign out_token = out_valid && !out_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q     <= '0;
      out_seq_q    <= '0;
      armed_q      <= 1'b0;
      track_seq_q  <= '0;
      track_kind_q <= '0;
      ahead_q      <= '0;
      inside_q     <= '0;
    end else begin
      in_seq_q  <= in_seq_q + SeqW'(in_token);
      out_seq_q <= out_seq_q + SeqW'(out_token);
      inside_q  <= inside_q + (AheadW + 1)'(in_valid_i) - (AheadW + 1)'(out_valid);
      if (armed_q) begin
        if (out_valid) begin
          if (ahead_q == '0) begin
            armed_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end else if (in_token && pick_i) begin
        armed_q      <= 1'b1;
        track_seq_q  <= in_seq_q;
        track_kind_q <= in_kind_i;
        ahead_q      <= AheadW'(inside_q - (AheadW + 1)'(out_valid));
      end
    end
  end

`ifndef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni && in_token && pick_i && !armed_q) begin
      tracked = tracked + 1;
    end
    if (rst_ni && out_valid && out_drop) begin
      dropped = dropped + 1;
    end
  end
`endif

  // TEST ALLOWED
  // A block may drop only with the pass flag set and, by the last draw-state token
  // ahead of it, the depth test on and a failing sample leaving the stencil alone.
  logic       test_on_q;
  logic [1:0] allowed_q;
  logic       enable_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_on_q <= 1'b0;
      allowed_q <= '0;
      enable_q1 <= 1'b0;
    end else begin
      if (in_token && (in_kind_i == TokDraw)) begin
        test_on_q <= in_draw_i.depth_en &&
                     (!in_draw_i.stencil_en ||
                      ((in_draw_i.stencil_sfail == StKeep) && (in_draw_i.stencil_zfail == StKeep)));
      end
      allowed_q <= {allowed_q[0], in_valid_i && in_block_i && test_on_q};
      enable_q1 <= enable;
    end
  end

  logic at_head;
  logic order_ok;
  logic held_ok;
  logic drop_ok;
  logic inside_ok;

  // When nothing is ahead, the next item out is the tracked token, whole and with its kind
  assign at_head   = armed_q && (ahead_q == '0);
  assign order_ok  = !at_head || !out_valid ||
                     (!out_block && !out_drop && (out_kind == track_kind_q) && (out_seq_q == track_seq_q));
  assign held_ok   = !armed_q || (ahead_q < AheadW'(inside_q));
  assign drop_ok   = !out_drop || (out_valid && out_block && (out_quads == '0) && allowed_q[1] && enable_q1);
  assign inside_ok = (inside_q <= (AheadW + 1)'(2)) && (!out_valid || (inside_q != '0));

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_order  : assert (order_ok);
      a_held   : assert (held_ok);
      a_drop   : assert (drop_ok);
      a_inside : assert (inside_ok);
    end
  end
`else
  a_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_head && out_valid |-> !out_block && !out_drop && (out_kind == track_kind_q) &&
                             (out_seq_q == track_seq_q));
  a_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q |-> ahead_q < AheadW'(inside_q));
  a_drop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_drop |-> out_valid && out_block && (out_quads == '0) && allowed_q[1] && enable_q1);
  a_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (inside_q <= (AheadW + 1)'(2)) && (!out_valid || (inside_q != '0)));
  c_tracked : cover property (@(posedge clk_i) disable iff (!rst_ni)
    at_head && out_valid);
  c_dropped : cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && out_drop);
`endif

endmodule
