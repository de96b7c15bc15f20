// Tile buffer testbench top with flat ports.
module tb_tile_buf
  import mdr_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  abort_i,

  input  logic [AddrW-1:0]      target_base_i,
  input  logic [15:0]           target_stride_i,
  input  logic [CoordW-1:0]     target_w_i,
  input  logic [CoordW-1:0]     target_h_i,
  input  logic [31:0]           clear_color_i,
  input  logic [ZW-1:0]         clear_depth_i,
  input  logic [7:0]            clear_stencil_i,
  input  logic                  color_load_i,
  input  logic                  store_en_i,

  input  logic                  pass_start_i,
  input  mdr_sig_pass_t         sig_pass_i,
  output mdr_sig_values_t       sig_o,
  output logic                  sig_busy_o,

  input  logic                  begin_valid_i,
  output logic                  begin_ready_o,
  input  logic [TileIdxW-1:0]   begin_index_i,
  input  logic [TileCoordW-1:0] begin_tx_i,
  input  logic [TileCoordW-1:0] begin_ty_i,
  input  logic                  begin_half_i,
  input  logic                  begin_load_i,
  output logic [1:0]            half_ready_o,
  output logic [1:0]            half_free_o,

  input  logic                  zb_rd_valid_i,
  input  logic [8:0]            zb_rd_addr_i,
  output logic                  zb_rd_ready_o,
  output logic                  zb_rd_data_valid_o,
  output logic [QuadBits-1:0]   zb_rd_data_o,
  input  logic                  zb_wr_valid_i,
  input  logic [8:0]            zb_wr_addr_i,
  input  logic [QuadBits-1:0]   zb_wr_data_i,
  input  logic [QuadBits/8-1:0] zb_wr_be_i,
  output logic                  zb_wr_ready_o,

  input  logic                  cb_rd_valid_i,
  input  logic [8:0]            cb_rd_addr_i,
  output logic                  cb_rd_ready_o,
  output logic                  cb_rd_data_valid_o,
  output logic [QuadBits-1:0]   cb_rd_data_o,
  input  logic                  cb_wr_valid_i,
  input  logic [8:0]            cb_wr_addr_i,
  input  logic [QuadBits-1:0]   cb_wr_data_i,
  input  logic [QuadBits/8-1:0] cb_wr_be_i,
  output logic                  cb_wr_ready_o,

  input  logic                  tile_end_valid_i,
  output logic                  tile_end_ready_o,
  input  logic [TileIdxW-1:0]   tile_end_index_i,
  input  logic                  tile_end_half_i,

  output logic [AddrW-1:0]      ar_addr_o,
  output logic [3:0]            ar_len_o,
  output logic                  ar_valid_o,
  input  logic                  ar_ready_i,
  input  logic [DataW-1:0]      r_data_i,
  input  logic                  r_last_i,
  input  logic                  r_valid_i,

  output logic [AddrW-1:0]      aw_addr_o,
  output logic [3:0]            aw_len_o,
  output logic                  aw_valid_o,
  input  logic                  aw_ready_i,
  output logic [DataW-1:0]      w_data_o,
  output logic [StrbW-1:0]      w_strb_o,
  output logic                  w_last_o,
  output logic                  w_valid_o,
  input  logic                  w_ready_i,
  input  logic                  b_valid_i,

  output logic                  tile_stored_o,
  output logic [TileIdxW-1:0]   tile_stored_idx_o,
  output logic                  store_idle_o,
  output logic                  idle_o
);

  mdr_pass_t      pass;
  mdr_tb_begin_t  begin_req;
  mdr_tile_info_t tile_end;
  mdr_tb_rd_req_t [NumDepthLanes-1:0] zb_rd_req;
  mdr_tb_rd_rsp_t [NumDepthLanes-1:0] zb_rd_rsp;
  mdr_tb_wr_req_t [NumDepthLanes-1:0] zb_wr_req;
  mdr_tb_wr_rsp_t [NumDepthLanes-1:0] zb_wr_rsp;
  mdr_tb_rd_req_t cb_rd_req;
  mdr_tb_rd_rsp_t cb_rd_rsp;
  mdr_tb_wr_req_t cb_wr_req;
  mdr_tb_wr_rsp_t cb_wr_rsp;
  mdr_rd_req_t    rd_req;
  mdr_rd_rsp_t    rd_rsp;
  mdr_wr_req_t    wr_req;
  mdr_wr_rsp_t    wr_rsp;

  // PASS AND CONTROL
  always_comb begin
    pass               = '0;
    pass.target_base   = target_base_i;
    pass.target_stride = target_stride_i;
    pass.target_w      = target_w_i;
    pass.target_h      = target_h_i;
    pass.clear_color   = clear_color_i;
    pass.clear_depth   = clear_depth_i;
    pass.clear_stencil = clear_stencil_i;
    pass.color_load    = color_load_i;
    pass.store_en      = store_en_i;

    begin_req            = '0;
    begin_req.tile.index = begin_index_i;
    begin_req.tile.tx    = begin_tx_i;
    begin_req.tile.ty    = begin_ty_i;
    begin_req.tile.half  = begin_half_i;
    begin_req.load       = begin_load_i;

    tile_end       = '0;
    tile_end.index = tile_end_index_i;
    tile_end.half  = tile_end_half_i;
  end

  // PLANE PORTS, address {half, qx, qy}
  // The depth plane is driven through its early lane, the late lane stays idle
  always_comb begin
    zb_rd_req                  = '0;
    zb_wr_req                  = '0;
    zb_rd_req[LaneEarly].valid = zb_rd_valid_i;
    zb_rd_req[LaneEarly].addr  = zb_rd_addr_i;
    zb_wr_req[LaneEarly].valid = zb_wr_valid_i;
    zb_wr_req[LaneEarly].addr  = zb_wr_addr_i;
    zb_wr_req[LaneEarly].data  = zb_wr_data_i;
    zb_wr_req[LaneEarly].be    = zb_wr_be_i;
  end
  assign cb_rd_req.valid = cb_rd_valid_i;
  assign cb_rd_req.addr  = cb_rd_addr_i;
  assign cb_wr_req.valid = cb_wr_valid_i;
  assign cb_wr_req.addr  = cb_wr_addr_i;
  assign cb_wr_req.data  = cb_wr_data_i;
  assign cb_wr_req.be    = cb_wr_be_i;

  assign zb_rd_ready_o      = zb_rd_rsp[LaneEarly].ready;
  assign zb_rd_data_valid_o = zb_rd_rsp[LaneEarly].data_valid;
  assign zb_rd_data_o       = zb_rd_rsp[LaneEarly].data;
  assign zb_wr_ready_o      = zb_wr_rsp[LaneEarly].ready;
  assign cb_rd_ready_o      = cb_rd_rsp.ready;
  assign cb_rd_data_valid_o = cb_rd_rsp.data_valid;
  assign cb_rd_data_o       = cb_rd_rsp.data;
  assign cb_wr_ready_o      = cb_wr_rsp.ready;

  // MEMORY CLIENTS
  assign ar_addr_o       = rd_req.ar_addr;
  assign ar_len_o        = rd_req.ar_len;
  assign ar_valid_o      = rd_req.ar_valid;
  assign rd_rsp.ar_ready = ar_ready_i;
  assign rd_rsp.r_data   = r_data_i;
  assign rd_rsp.r_err    = 1'b0;
  assign rd_rsp.r_last   = r_last_i;
  assign rd_rsp.r_valid  = r_valid_i;

  assign aw_addr_o       = wr_req.aw_addr;
  assign aw_len_o        = wr_req.aw_len;
  assign aw_valid_o      = wr_req.aw_valid;
  assign w_data_o        = wr_req.w_data;
  assign w_strb_o        = wr_req.w_strb;
  assign w_last_o        = wr_req.w_last;
  assign w_valid_o       = wr_req.w_valid;
  assign wr_rsp.aw_ready = aw_ready_i;
  assign wr_rsp.w_ready  = w_ready_i;
  assign wr_rsp.b_err    = 1'b0;
  assign wr_rsp.b_valid  = b_valid_i;

  mdr_tile_buf u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .pass_i           (pass),
    .pass_start_i     (pass_start_i),
    .sig_pass_i       (sig_pass_i),
    .sig_o            (sig_o),
    .sig_busy_o       (sig_busy_o),
    .begin_valid_i    (begin_valid_i),
    .begin_ready_o    (begin_ready_o),
    .begin_i          (begin_req),
    .half_ready_o     (half_ready_o),
    .half_free_o      (half_free_o),
    .zb_rd_req_i      (zb_rd_req),
    .zb_rd_rsp_o      (zb_rd_rsp),
    .zb_wr_req_i      (zb_wr_req),
    .zb_wr_rsp_o      (zb_wr_rsp),
    .cb_rd_req_i      (cb_rd_req),
    .cb_rd_rsp_o      (cb_rd_rsp),
    .cb_wr_req_i      (cb_wr_req),
    .cb_wr_rsp_o      (cb_wr_rsp),
    .tile_end_valid_i (tile_end_valid_i),
    .tile_end_ready_o (tile_end_ready_o),
    .tile_end_i       (tile_end),
    .load_rd_req_o    (rd_req),
    .load_rd_rsp_i    (rd_rsp),
    .store_wr_req_o   (wr_req),
    .store_wr_rsp_i   (wr_rsp),
    .tile_stored_o    (tile_stored_o),
    .tile_stored_idx_o(tile_stored_idx_o),
    .store_idle_o     (store_idle_o),
    .idle_o           (idle_o)
  );

endmodule
