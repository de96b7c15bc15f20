// Quad order through the color write stage, with every quad stamped with its number.
module color_write_check
  import mdr_pkg::*;
#(
  localparam int unsigned OrdW = 4  // above the quads either stage can hold
)
`ifdef FORMAL
(
  input logic        clk_i,
  input logic        offer,      // new token offered
  input logic [2:0]  kind,
  input logic        half,
  input logic        blend,      // needs the stored color
  input logic [1:0]  cov,
  input logic        rd_ready,
  input logic        wr_ready,
  input logic        tile_end_ready
)
`endif
;

  int unsigned written;  // color writes, for the log

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 20000;

  logic        clk_i = 1'b0;
  logic        rst_ni;
  logic        offer;
  logic [2:0]  kind;
  logic        half;
  logic        blend;
  logic [1:0]  cov;
  logic        rd_ready;
  logic        wr_ready;
  logic        tile_end_ready;
  int unsigned cycle = 0;
  logic [1:0]  phase;

  always #5 clk_i = ~clk_i;

  // The reset falls after time zero so that every flop sees its edge
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end

  // RANDOM STIMULUS
  // Driven on the falling edge. The phase swings the back pressure so that
  // the write queue runs full and empty.
  assign phase = 2'(cycle >> 7);

  always @(negedge clk_i) begin
    offer          = ($urandom_range(3) != 0);
    kind           = ($urandom_range(3) != 0) ? TokQuad : 3'($urandom_range(4));
    half           = 1'($urandom);
    blend          = 1'($urandom);
    cov            = 2'($urandom);
    rd_ready       = (phase == 2'd1) ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
    wr_ready       = (phase == 2'd3) ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
    tile_end_ready = 1'($urandom);
    cycle          = cycle + 1;
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("color_write_check: %0d cycles, %0d quads written, no assertion failed", Cycles,
               written);
      $finish;
    end
  end
`endif

  // DUT PORTS
  logic            in_valid;
  logic            in_ready;
  mdr_color_item_t in_item;
  mdr_tb_rd_req_t  tb_rd_req;
  mdr_tb_rd_rsp_t  tb_rd_rsp;
  mdr_tb_wr_req_t  tb_wr_req;
  mdr_tb_wr_rsp_t  tb_wr_rsp;
  logic            tile_end_valid;
  mdr_tile_info_t  tile_end;
  logic            idle;

  // QUAD NUMBERS
  // Quads are written only after the first draw item sets the channel mask,
  // so numbering starts there.
  mdr_color_quad_t in_quad;
  logic            first_draw_q;
  logic            take;
  logic            take_quad;
  logic            write;
  logic [OrdW-1:0] taken_q;
  logic [OrdW-1:0] written_q;

  assign in_quad   = mdr_color_quad_t'(in_item.data);
  assign take      = in_valid && in_ready;
  assign take_quad = take && (in_item.kind == TokQuad) && (in_quad.cov != '0) && first_draw_q;
  assign write     = tb_wr_req.valid && tb_wr_rsp.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      written_q    <= '0;
      written      <= 0;
      first_draw_q <= 1'b0;
    end else begin
      taken_q      <= taken_q + OrdW'(take_quad);
      written_q    <= written_q + OrdW'(write);
      written      <= written + 32'(write);
      first_draw_q <= first_draw_q || (take && (in_item.kind == TokDraw));
    end
  end

  // ITEM SOURCE
  // A quad covers sample 0 or nothing. A draw item turns blending on or off,
  // with factors one and zero, so the number survives a blend.
  mdr_color_item_t item_new;
  mdr_color_quad_t quad_new;
  mdr_draw_state_t draw_new;
  mdr_tile_info_t  tile_new;
  mdr_color_item_t item_hold_q;
  logic            item_hold_valid_q;

  always_comb begin
    quad_new                    = '0;
    quad_new.color[0][OrdW-1:0] = taken_q;
    quad_new.cov[1:0]           = cov[0] ? cov : '0;
    quad_new.addr.half          = half;
    quad_new.addr.qx            = taken_q;
    draw_new                    = '0;
    draw_new.color_mask         = 4'hF;
    draw_new.blend_en           = blend;
    draw_new.blend_src_rgb      = BfOne;
    draw_new.blend_src_a        = BfOne;
    draw_new.blend_dst_rgb      = BfZero;
    draw_new.blend_dst_a        = BfZero;
    draw_new.blend_eq_rgb       = BeAdd;
    draw_new.blend_eq_a         = BeAdd;
    tile_new                    = '0;
    tile_new.half               = half;
    item_new.kind               = (kind == 3'(TokDraw) || kind == 3'(TokTileEnd)) ? kind : TokQuad;
    unique case (item_new.kind)
      TokDraw:    item_new.data = $bits(mdr_color_quad_t)'(draw_new[255:160]);
      TokTileEnd: item_new.data = $bits(mdr_color_quad_t)'(tile_new);
      default:    item_new.data = quad_new;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_hold_valid_q <= 1'b0;
      item_hold_q       <= '0;
    end else begin
      item_hold_valid_q <= in_valid && !in_ready;
      item_hold_q       <= in_item;
    end
  end

  assign in_valid = item_hold_valid_q || offer;
  assign in_item  = item_hold_valid_q ? item_hold_q : item_new;

  // TILE BUFFER
  // Read data comes two cycles after the request is taken.
  logic [1:0] rd_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pipe_q <= '0;
    end else begin
      rd_pipe_q <= {rd_pipe_q[0], tb_rd_req.valid && rd_ready};
    end
  end

  assign tb_rd_rsp.ready      = rd_ready;
  assign tb_rd_rsp.data       = '0;
  assign tb_rd_rsp.data_valid = rd_pipe_q[1];
  assign tb_wr_rsp.ready      = wr_ready;

  mdr_color_write u_write (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (1'b0),
    .in_valid_i      (in_valid),
    .in_ready_o      (in_ready),
    .in_i            (in_item),
    .tb_rd_req_o     (tb_rd_req),
    .tb_rd_rsp_i     (tb_rd_rsp),
    .tb_wr_req_o     (tb_wr_req),
    .tb_wr_rsp_i     (tb_wr_rsp),
    .tile_end_valid_o(tile_end_valid),
    .tile_end_ready_i(tile_end_ready),
    .tile_end_o      (tile_end),
    .idle_o          (idle)
  );

  // CHECKS
  // Sample 0 of every write is covered and carries the quad number. A tile
  // end leaves only after every quad before it is written.
  logic match;
  logic order_ok;
  logic source_ok;
  logic drain_ok;
  logic end_ok;

  assign match     = (tb_wr_req.data[OrdW-1:0] == written_q) && (tb_wr_req.be[3:0] == 4'hF) &&
                     (tb_wr_req.addr.qx == written_q);
  assign order_ok  = !write || match;
  assign source_ok = !write || (written_q != taken_q);
  assign drain_ok  = !idle || (written_q == taken_q);
  assign end_ok    = !tile_end_valid || (written_q == taken_q);

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_order  : assert (order_ok);
      a_source : assert (source_ok);
      a_drain  : assert (drain_ok);
      a_end    : assert (end_ok);
    end
  end
`else
  a_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> match);
  a_source : assert property (@(posedge clk_i) disable iff (!rst_ni)
    write |-> written_q != taken_q);
  a_drain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle |-> written_q == taken_q);
  a_end : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_end_valid |-> written_q == taken_q);
`endif

endmodule
