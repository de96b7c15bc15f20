// Depth unit on its own depth plane, with flat ports and a testbench port into the plane.
module tb_depth
  import mdr_pkg::*;
#(
  parameter int unsigned ShadeInFlight = 64
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              abort_i,

  input  logic                              tok_valid_i,
  output logic                              tok_ready_o,
  input  logic [$bits(mdr_ftok_t)-1:0]      tok_i,
  output logic                              out_valid_o,
  input  logic                              out_ready_i,
  output logic [$bits(mdr_dtok_t)-1:0]      out_o,

  input  logic                              late_valid_i,
  output logic                              late_ready_o,
  input  logic [SamplesPerQuad-1:0]         late_kill_i,
  output logic                              late_out_valid_o,
  input  logic                              late_out_ready_i,
  output logic [SamplesPerQuad-1:0]         late_out_cov_o,

  // Plane clear and direct access, the latter only while the unit is idle
  input  logic [31:0]                       clear_value_i,
  input  logic [1:0][15:0]                  clear_rows_i,
  input  logic                              bench_en_i,
  input  logic                              bench_rd_valid_i,
  input  logic [$bits(mdr_quad_addr_t)-1:0] bench_rd_addr_i,
  output logic                              bench_rd_data_valid_o,
  output logic [QuadBits-1:0]               bench_rd_data_o,
  input  logic                              bench_wr_valid_i,
  input  logic [$bits(mdr_quad_addr_t)-1:0] bench_wr_addr_i,
  input  logic [QuadBits-1:0]               bench_wr_data_i,
  input  logic [QuadBits/8-1:0]             bench_wr_be_i,

  output logic [NumDepthLanes-1:0]          lane_read_o,
  output logic [NumDepthLanes-1:0]          lane_write_o,
  output logic                              depth_idle_o,
  output logic                              plane_idle_o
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

  mdr_tb_rd_req_t [NumDepthLanes-1:0] unit_rd_req;
  mdr_tb_rd_rsp_t [NumDepthLanes-1:0] plane_rd_rsp;
  mdr_tb_rd_rsp_t [NumDepthLanes-1:0] unit_rd_rsp;
  logic [1:0]                         bench_read_q;
  mdr_tb_wr_req_t [NumDepthLanes-1:0] unit_wr_req;
  mdr_tb_wr_rsp_t [NumDepthLanes-1:0] plane_wr_rsp;
  mdr_tb_rd_req_t [NumDepthLanes-1:0] plane_rd_req;
  mdr_tb_wr_req_t [NumDepthLanes-1:0] plane_wr_req;
  logic [1:0]                         plane_pending;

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
    .out_valid_o     (out_valid_o),
    .out_ready_i     (out_ready_i),
    .out_o           (out_o),
    .late_valid_i    (late_valid_i),
    .late_ready_o    (late_ready_o),
    .late_kill_i     (late_kill_i),
    .late_out_valid_o(late_out_valid_o),
    .late_out_ready_i(late_out_ready_i),
    .late_out_cov_o  (late_out_cov_o),
    .tb_rd_req_o     (unit_rd_req),
    .tb_rd_rsp_i     (unit_rd_rsp),
    .tb_wr_req_o     (unit_wr_req),
    .tb_wr_rsp_i     (plane_wr_rsp),
    .idle_o          (depth_idle_o)
  );

  // The testbench takes the early lane while the unit is idle
  always_comb begin
    plane_rd_req = unit_rd_req;
    plane_wr_req = unit_wr_req;
    if (bench_en_i) begin
      plane_rd_req[LaneEarly] = '{addr: bench_rd_addr_i, valid: bench_rd_valid_i};
      plane_wr_req[LaneEarly] = '{addr:  bench_wr_addr_i,
                                  data:  bench_wr_data_i,
                                  be:    bench_wr_be_i,
                                  valid: bench_wr_valid_i};
    end
  end

  mdr_depth_plane u_plane (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_value_i(clear_value_i),
    .clear_rows_i (clear_rows_i),
    .rd_req_i     (plane_rd_req),
    .rd_rsp_o     (plane_rd_rsp),
    .wr_req_i     (plane_wr_req),
    .wr_rsp_o     (plane_wr_rsp),
    .pending_o    (plane_pending),
    .idle_o       (plane_idle_o)
  );

  // Read data of the testbench's own reads does not reach the unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bench_read_q <= '0;
    end else begin
      bench_read_q <= {bench_read_q[0], bench_en_i && bench_rd_valid_i};
    end
  end

  always_comb begin
    unit_rd_rsp = plane_rd_rsp;
    if (bench_read_q[1]) begin
      unit_rd_rsp[LaneEarly].data_valid = 1'b0;
    end
  end

  assign bench_rd_data_valid_o = plane_rd_rsp[LaneEarly].data_valid;
  assign bench_rd_data_o       = plane_rd_rsp[LaneEarly].data;

  for (genvar l = 0; l < NumDepthLanes; l++) begin : g_lane
    assign lane_read_o[l]  = unit_rd_req[l].valid;
    assign lane_write_o[l] = unit_wr_req[l].valid;
  end

  logic unused;
  assign unused = ^plane_pending;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bench_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bench_en_i |-> !unit_rd_req[LaneEarly].valid && !unit_wr_req[LaneEarly].valid);
`endif

endmodule
