// Color unit with flat ports for the testbench.
module tb_color
  import mdr_pkg::*;
#(
  parameter int unsigned ShadeInFlight = 64
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                abort_i,

  input  logic                                tok_valid_i,
  output logic                                tok_ready_o,
  input  logic [$bits(mdr_dtok_t)-1:0]        tok_i,
  input  logic                                attr_valid_i,
  output logic                                attr_ready_o,
  input  logic [$bits(mdr_attr_quad_t)-1:0]   attr_i,

  output logic                                sh_out_valid_o,
  input  logic                                sh_out_ready_i,
  output logic [$bits(mdr_sh_out_t)-1:0]      sh_out_o,
  input  logic                                sh_ret_valid_i,
  output logic                                sh_ret_ready_o,
  input  logic [$bits(mdr_sh_ret_t)-1:0]      sh_ret_i,

  output logic                                late_valid_o,
  input  logic                                late_ready_i,
  output logic [SamplesPerQuad-1:0]           late_kill_o,
  input  logic                                late_in_valid_i,
  output logic                                late_in_ready_o,
  input  logic [SamplesPerQuad-1:0]           late_in_cov_i,

  output logic [$bits(mdr_tb_rd_req_t)-1:0]   cb_rd_req_o,
  input  logic [$bits(mdr_tb_rd_rsp_t)-1:0]   cb_rd_rsp_i,
  output logic [$bits(mdr_tb_wr_req_t)-1:0]   cb_wr_req_o,
  input  logic                                cb_wr_ready_i,

  output logic                                tile_end_valid_o,
  input  logic                                tile_end_ready_i,
  output logic [$bits(mdr_tile_info_t)-1:0]   tile_end_o,

  output logic                                backlog_o,
  output logic                                idle_o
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

  mdr_sh_out_t    sh_out;
  mdr_tb_rd_req_t cb_rd_req;
  mdr_tb_wr_req_t cb_wr_req;
  mdr_tb_wr_rsp_t cb_wr_rsp;
  mdr_tile_info_t tile_end;

  assign sh_out_o        = sh_out;
  assign cb_rd_req_o     = cb_rd_req;
  assign cb_wr_req_o     = cb_wr_req;
  assign cb_wr_rsp.ready = cb_wr_ready_i;
  assign tile_end_o      = tile_end;

  mdr_color #(
    .Cfg(Cfg)
  ) u_color (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .abort_i         (abort_i),
    .pass_i          ('0),
    .tok_valid_i     (tok_valid_i),
    .tok_ready_o     (tok_ready_o),
    .tok_i           (mdr_dtok_t'(tok_i)),
    .attr_valid_i    (attr_valid_i),
    .attr_ready_o    (attr_ready_o),
    .attr_i          (mdr_attr_quad_t'(attr_i)),
    .sh_out_valid_o  (sh_out_valid_o),
    .sh_out_ready_i  (sh_out_ready_i),
    .sh_out_o        (sh_out),
    .sh_ret_valid_i  (sh_ret_valid_i),
    .sh_ret_ready_o  (sh_ret_ready_o),
    .sh_ret_i        (mdr_sh_ret_t'(sh_ret_i)),
    .late_valid_o    (late_valid_o),
    .late_ready_i    (late_ready_i),
    .late_kill_o     (late_kill_o),
    .late_in_valid_i (late_in_valid_i),
    .late_in_ready_o (late_in_ready_o),
    .late_in_cov_i   (late_in_cov_i),
    .tb_rd_req_o     (cb_rd_req),
    .tb_rd_rsp_i     (mdr_tb_rd_rsp_t'(cb_rd_rsp_i)),
    .tb_wr_req_o     (cb_wr_req),
    .tb_wr_rsp_i     (cb_wr_rsp),
    .tile_end_valid_o(tile_end_valid_o),
    .tile_end_ready_i(tile_end_ready_i),
    .tile_end_o      (tile_end),
    .backlog_o       (backlog_o),
    .idle_o          (idle_o)
  );

endmodule
