// Depth and color units joined as in the top, with flat ports for the testbench.
module tb_depth_color
  import mdr_pkg::*;
#(
  parameter int unsigned ShadeInFlight = 32
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        abort_i,

  input  logic                        tok_valid_i,
  output logic                        tok_ready_o,
  input  logic [$bits(mdr_frag_tok_t)-1:0] tok_i,

  output logic                        sh_out_valid_o,
  input  logic                        sh_out_ready_i,
  output logic [$bits(mdr_sh_out_t)-1:0] sh_out_o,
  input  logic                        sh_ret_valid_i,
  output logic                        sh_ret_ready_o,
  input  logic [$bits(mdr_sh_ret_t)-1:0] sh_ret_i,

  output logic [$bits(mdr_tb_rd_req_t)-1:0] zb_rd_req_o,
  input  logic [$bits(mdr_tb_rd_rsp_t)-1:0] zb_rd_rsp_i,
  output logic [$bits(mdr_tb_wr_req_t)-1:0] zb_wr_req_o,
  input  logic                        zb_wr_ready_i,
  output logic [$bits(mdr_tb_rd_req_t)-1:0] cb_rd_req_o,
  input  logic [$bits(mdr_tb_rd_rsp_t)-1:0] cb_rd_rsp_i,
  output logic [$bits(mdr_tb_wr_req_t)-1:0] cb_wr_req_o,
  input  logic                        cb_wr_ready_i,

  output logic                        tile_end_valid_o,
  input  logic                        tile_end_ready_i,
  output logic [$bits(mdr_tile_info_t)-1:0] tile_end_o,

  output logic                        depth_idle_o,
  output logic                        color_idle_o
);

  localparam mdr_cfg_t Cfg = '{
    TargetMax:     MdrDefaultCfg.TargetMax,
    TileSize:      MdrDefaultCfg.TileSize,
    Attrs:         MdrDefaultCfg.Attrs,
    ClipRects:     MdrDefaultCfg.ClipRects,
    DrawStates:    MdrDefaultCfg.DrawStates,
    RdOutstanding: MdrDefaultCfg.RdOutstanding,
    WrOutstanding: MdrDefaultCfg.WrOutstanding,
    ShadeInFlight: ShadeInFlight,
    TileStates:    MdrDefaultCfg.TileStates,
    BinCacheLines: MdrDefaultCfg.BinCacheLines,
    VertexCache:   MdrDefaultCfg.VertexCache
  };

  mdr_frag_tok_t  dtok;
  logic           dtok_valid;
  logic           dtok_ready;
  logic           late_req_valid;
  logic           late_req_ready;
  mdr_frag_tok_t  late_req;
  logic           late_rsp_valid;
  logic           late_rsp_ready;
  mdr_frag_tok_t  late_rsp;
  mdr_tb_rd_req_t zb_rd_req;
  mdr_tb_rd_rsp_t zb_rd_rsp;
  mdr_tb_wr_req_t zb_wr_req;
  mdr_tb_wr_rsp_t zb_wr_rsp;
  mdr_tb_rd_req_t cb_rd_req;
  mdr_tb_rd_rsp_t cb_rd_rsp;
  mdr_tb_wr_req_t cb_wr_req;
  mdr_tb_wr_rsp_t cb_wr_rsp;
  mdr_sh_out_t    sh_out;
  mdr_sh_ret_t    sh_ret;
  mdr_tile_info_t tile_end;

  assign zb_rd_req_o     = zb_rd_req;
  assign zb_rd_rsp       = zb_rd_rsp_i;
  assign zb_wr_req_o     = zb_wr_req;
  assign zb_wr_rsp.ready = zb_wr_ready_i;
  assign cb_rd_req_o     = cb_rd_req;
  assign cb_rd_rsp       = cb_rd_rsp_i;
  assign cb_wr_req_o     = cb_wr_req;
  assign cb_wr_rsp.ready = cb_wr_ready_i;
  assign sh_out_o        = sh_out;
  assign sh_ret          = sh_ret_i;
  assign tile_end_o      = tile_end;

  mdr_depth #(
    .Cfg(Cfg)
  ) u_depth (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .pass_i          ('0),
    .tok_valid_i     (tok_valid_i),
    .tok_ready_o     (tok_ready_o),
    .tok_i           (tok_i),
    .out_valid_o     (dtok_valid),
    .out_ready_i     (dtok_ready),
    .out_o           (dtok),
    .late_valid_i    (late_req_valid),
    .late_ready_o    (late_req_ready),
    .late_i          (late_req),
    .late_out_valid_o(late_rsp_valid),
    .late_out_ready_i(late_rsp_ready),
    .late_out_o      (late_rsp),
    .tb_rd_req_o     (zb_rd_req),
    .tb_rd_rsp_i     (zb_rd_rsp),
    .tb_wr_req_o     (zb_wr_req),
    .tb_wr_rsp_i     (zb_wr_rsp),
    .idle_o          (depth_idle_o)
  );

  mdr_color #(
    .Cfg(Cfg)
  ) u_color (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .pass_i          ('0),
    .tok_valid_i     (dtok_valid),
    .tok_ready_o     (dtok_ready),
    .tok_i           (dtok),
    .sh_out_valid_o  (sh_out_valid_o),
    .sh_out_ready_i  (sh_out_ready_i),
    .sh_out_o        (sh_out),
    .sh_ret_valid_i  (sh_ret_valid_i),
    .sh_ret_ready_o  (sh_ret_ready_o),
    .sh_ret_i        (sh_ret),
    .late_valid_o    (late_req_valid),
    .late_ready_i    (late_req_ready),
    .late_o          (late_req),
    .late_in_valid_i (late_rsp_valid),
    .late_in_ready_o (late_rsp_ready),
    .late_in_i       (late_rsp),
    .tb_rd_req_o     (cb_rd_req),
    .tb_rd_rsp_i     (cb_rd_rsp),
    .tb_wr_req_o     (cb_wr_req),
    .tb_wr_rsp_i     (cb_wr_rsp),
    .tile_end_valid_o(tile_end_valid_o),
    .tile_end_ready_i(tile_end_ready_i),
    .tile_end_o      (tile_end),
    .idle_o          (color_idle_o)
  );

endmodule
