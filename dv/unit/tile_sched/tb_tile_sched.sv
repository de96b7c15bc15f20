// Tile scheduler testbench top with flat ports.
module tb_tile_sched
  import mdr_pkg::*;
#(
  localparam int unsigned DrawW = $bits(mdr_draw_state_t),
  localparam int unsigned RectsW = SigRegions * $bits(mdr_rect_t)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  abort_i,

  input  logic [AddrW-1:0]      bin_base_i,
  input  logic [CoordW-1:0]     target_w_i,
  input  logic [CoordW-1:0]     target_h_i,
  input  logic                  color_load_i,
  input  logic [SigRegions-1:0] sig_enable_i,
  input  logic [RectsW-1:0]     sig_rect_i,       // region r at bits 52r, {x0, y0, x1, y1}
  input  logic                  render_start_i,
  output logic                  render_done_o,

  output logic                  ts_re_o,
  output logic [TileIdxW-1:0]   ts_idx_o,
  input  logic [30:0]           ts_rdata_i,
  output logic                  ts_clr_o,
  output logic [TileIdxW-1:0]   ts_clr_idx_o,

  output logic [AddrW-1:0]      bin_ar_addr_o,
  output logic [3:0]            bin_ar_len_o,
  output logic                  bin_ar_valid_o,
  input  logic                  bin_ar_ready_i,
  input  logic [DataW-1:0]      bin_r_data_i,
  input  logic                  bin_r_last_i,
  input  logic                  bin_r_valid_i,

  output logic [AddrW-1:0]      rec_ar_addr_o,
  output logic [3:0]            rec_ar_len_o,
  output logic                  rec_ar_valid_o,
  input  logic                  rec_ar_ready_i,
  input  logic [DataW-1:0]      rec_r_data_i,
  input  logic                  rec_r_last_i,
  input  logic                  rec_r_valid_i,

  output logic                  dt_re_o,
  output logic [7:0]            dt_raddr_o,
  input  logic [DrawW-1:0]      dt_rdata_i,

  output logic                  tb_begin_valid_o,
  input  logic                  tb_begin_ready_i,
  output logic [TileIdxW-1:0]   tb_begin_index_o,
  output logic [TileCoordW-1:0] tb_begin_tx_o,
  output logic [TileCoordW-1:0] tb_begin_ty_o,
  output logic                  tb_begin_half_o,
  output logic                  tb_begin_last_o,
  output logic                  tb_begin_load_o,
  input  logic [1:0]            tb_half_ready_i,
  input  logic [1:0]            tb_half_free_i,
  input  logic                  store_idle_i,

  output logic                  tok_valid_o,
  input  logic                  tok_ready_i,
  output logic [2:0]            tok_kind_o,
  output logic [TileIdxW-1:0]   tok_index_o,
  output logic [TileCoordW-1:0] tok_tx_o,
  output logic [TileCoordW-1:0] tok_ty_o,
  output logic                  tok_half_o,
  output logic                  tok_last_o,
  output logic [DrawW-1:0]      tok_draw_o,
  output logic [DataW-1:0]      tok_hdr_o,
  output logic [DataW-1:0]      tok_geom_o,
  output logic [DataW-1:0]      tok_zplane_o,

  output logic                  plane_valid_o,
  input  logic                  plane_ready_i,
  output logic [DataW-1:0]      plane_data_o,
  output logic                  plane_last_o,
  output logic                  idle_o
);

  mdr_pass_t       pass;
  mdr_sig_pass_t   sig_pass;
  mdr_rd_req_t     bin_req;
  mdr_rd_rsp_t     bin_rsp;
  mdr_rd_req_t     rec_req;
  mdr_rd_rsp_t     rec_rsp;
  mdr_tb_begin_t   tb_begin;
  mdr_sched_tok_t  tok;
  mdr_plane_beat_t plane;

  always_comb begin
    pass            = '0;
    pass.bin_base   = bin_base_i;
    pass.target_w   = target_w_i;
    pass.target_h   = target_h_i;
    pass.color_load = color_load_i;
    pass.store_en   = 1'b1;
    sig_pass.enable = sig_enable_i;
    sig_pass.rect   = sig_rect_i;
  end

  // MEMORY CLIENTS
  assign bin_ar_addr_o   = bin_req.ar_addr;
  assign bin_ar_len_o    = bin_req.ar_len;
  assign bin_ar_valid_o  = bin_req.ar_valid;
  assign bin_rsp.ar_ready = bin_ar_ready_i;
  assign bin_rsp.r_data  = bin_r_data_i;
  assign bin_rsp.r_err   = 1'b0;
  assign bin_rsp.r_last  = bin_r_last_i;
  assign bin_rsp.r_valid = bin_r_valid_i;
  assign rec_ar_addr_o   = rec_req.ar_addr;
  assign rec_ar_len_o    = rec_req.ar_len;
  assign rec_ar_valid_o  = rec_req.ar_valid;
  assign rec_rsp.ar_ready = rec_ar_ready_i;
  assign rec_rsp.r_data  = rec_r_data_i;
  assign rec_rsp.r_err   = 1'b0;
  assign rec_rsp.r_last  = rec_r_last_i;
  assign rec_rsp.r_valid = rec_r_valid_i;

  // OUTPUT STREAMS
  assign tb_begin_index_o = tb_begin.tile.index;
  assign tb_begin_tx_o    = tb_begin.tile.tx;
  assign tb_begin_ty_o    = tb_begin.tile.ty;
  assign tb_begin_half_o  = tb_begin.tile.half;
  assign tb_begin_last_o  = tb_begin.tile.last;
  assign tb_begin_load_o  = tb_begin.load;
  assign tok_kind_o       = tok.kind;
  assign tok_index_o      = tok.tile.index;
  assign tok_tx_o         = tok.tile.tx;
  assign tok_ty_o         = tok.tile.ty;
  assign tok_half_o       = tok.tile.half;
  assign tok_last_o       = tok.tile.last;
  assign tok_draw_o       = tok.draw;
  assign tok_hdr_o        = tok.hdr;
  assign tok_geom_o       = tok.geom;
  assign tok_zplane_o     = tok.zplane;
  assign plane_data_o     = plane.data;
  assign plane_last_o     = plane.last;

  mdr_tile_sched u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .pass_i          (pass),
    .sig_pass_i      (sig_pass),
    .render_start_i  (render_start_i),
    .render_done_o   (render_done_o),
    .ts_re_o         (ts_re_o),
    .ts_idx_o        (ts_idx_o),
    .ts_rdata_i      (ts_rdata_i),
    .ts_clr_o        (ts_clr_o),
    .ts_clr_idx_o    (ts_clr_idx_o),
    .bin_rd_req_o    (bin_req),
    .bin_rd_rsp_i    (bin_rsp),
    .rec_rd_req_o    (rec_req),
    .rec_rd_rsp_i    (rec_rsp),
    .dt_re_o         (dt_re_o),
    .dt_raddr_o      (dt_raddr_o),
    .dt_rdata_i      (dt_rdata_i),
    .tb_begin_valid_o(tb_begin_valid_o),
    .tb_begin_ready_i(tb_begin_ready_i),
    .tb_begin_o      (tb_begin),
    .tb_half_ready_i (tb_half_ready_i),
    .tb_half_free_i  (tb_half_free_i),
    .store_idle_i    (store_idle_i),
    .tok_valid_o     (tok_valid_o),
    .tok_ready_i     (tok_ready_i),
    .tok_o           (tok),
    .plane_valid_o   (plane_valid_o),
    .plane_ready_i   (plane_ready_i),
    .plane_o         (plane),
    .idle_o          (idle_o)
  );

endmodule
