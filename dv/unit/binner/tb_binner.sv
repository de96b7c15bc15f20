// Binner testbench top with flat ports and a reduced table size.
module tb_binner
  import mdr_pkg::*;
#(
  localparam mdr_cfg_t Cfg = '{
    TargetMax:     512,
    TileSize:      32,
    Attrs:         8,
    ClipRects:     8,
    DrawStates:    16,
    RdOutstanding: 4,
    WrOutstanding: 16,
    ShadeInFlight: 8,
    TileStates:    256,
    BinCacheLines: 4,
    VertexCache:   4
  },
  localparam int unsigned RecW = $bits(mdr_setup_rec_t)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                abort_i,
  input  logic [CoordW-1:0]   target_w_i,
  input  logic [CoordW-1:0]   target_h_i,
  input  logic [AddrW-1:0]    bin_base_i,
  input  logic [AddrW-1:0]    pool_base_i,
  input  logic [AddrW-1:0]    pool_end_i,
  input  logic                pass_start_i,
  input  logic                rec_valid_i,
  output logic                rec_ready_o,
  input  logic [RecW-1:0]     rec_i,
  output logic [AddrW-1:0]    aw_addr_o,
  output logic [3:0]          aw_len_o,
  output logic                aw_valid_o,
  output logic [DataW-1:0]    w_data_o,
  output logic [StrbW-1:0]    w_strb_o,
  output logic                w_last_o,
  output logic                w_valid_o,
  input  logic                aw_ready_i,
  input  logic                w_ready_i,
  input  logic                b_err_i,
  input  logic                b_valid_i,
  input  logic [AddrW-1:0]    pool_ext_base_i,
  input  logic [AddrW-1:0]    pool_ext_end_i,
  input  logic                pool_arm_i,
  output logic                pool_stall_o,
  output logic                geom_done_o,
  input  logic                ts_re_i,
  input  logic [TileIdxW-1:0] ts_idx_i,
  output logic [30:0]         ts_rdata_o,
  input  logic                ts_clr_i,
  input  logic [TileIdxW-1:0] ts_clr_idx_i,
  output logic                idle_o
);

  mdr_pass_t       pass;
  mdr_wr_req_t     wr_req;
  mdr_wr_rsp_t     wr_rsp;
  mdr_tile_state_t ts_rdata;

  always_comb begin
    pass           = '0;
    pass.target_w  = target_w_i;
    pass.target_h  = target_h_i;
    pass.bin_base  = bin_base_i;
    pass.pool_base = pool_base_i;
    pass.pool_end  = pool_end_i;
  end

  assign wr_rsp.aw_ready = aw_ready_i;
  assign wr_rsp.w_ready  = w_ready_i;
  assign wr_rsp.b_err    = b_err_i;
  assign wr_rsp.b_valid  = b_valid_i;
  assign aw_addr_o       = wr_req.aw_addr;
  assign aw_len_o        = wr_req.aw_len;
  assign aw_valid_o      = wr_req.aw_valid;
  assign w_data_o        = wr_req.w_data;
  assign w_strb_o        = wr_req.w_strb;
  assign w_last_o        = wr_req.w_last;
  assign w_valid_o       = wr_req.w_valid;
  assign ts_rdata_o      = ts_rdata;

  mdr_binner #(
    .Cfg     (Cfg),
    .wr_req_t(mdr_wr_req_t),
    .wr_rsp_t(mdr_wr_rsp_t)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_i        (abort_i),
    .pass_i         (pass),
    .pass_start_i   (pass_start_i),
    .rec_valid_i    (rec_valid_i),
    .rec_ready_o    (rec_ready_o),
    .rec_i          (mdr_setup_rec_t'(rec_i)),
    .wr_req_o       (wr_req),
    .wr_rsp_i       (wr_rsp),
    .pool_ext_base_i(pool_ext_base_i),
    .pool_ext_end_i (pool_ext_end_i),
    .pool_arm_i     (pool_arm_i),
    .pool_stall_o   (pool_stall_o),
    .geom_done_o    (geom_done_o),
    .ts_re_i        (ts_re_i),
    .ts_idx_i       (ts_idx_i),
    .ts_rdata_o     (ts_rdata),
    .ts_clr_i       (ts_clr_i),
    .ts_clr_idx_i   (ts_clr_idx_i),
    .idle_o         (idle_o)
  );

endmodule
