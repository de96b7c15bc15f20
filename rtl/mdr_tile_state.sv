// Tile-state table shared by the binner and the tile scheduler, with clear queue and sweep.
module mdr_tile_state
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg,
  localparam int unsigned IdxW = (Cfg.TileStates > 1) ? $clog2(Cfg.TileStates) : 1
) (
  input  logic                clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset synchronously in their disable condition.
  input  logic                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                abort_i,
  input  logic                pass_start_i,
  input  logic [TileIdxW:0]   pass_tiles_i,

  // Binner port, granted when the scheduler does not read
  input  logic                bin_req_i,
  input  logic                bin_we_i,
  input  logic [IdxW-1:0]     bin_idx_i,
  input  mdr_tile_state_t     bin_wdata_i,
  output logic                bin_gnt_o,
  output mdr_tile_state_t     bin_rdata_o,

  // Scheduler port
  // verilator lint_off UNUSEDSIGNAL
  // A table smaller than the largest target leaves the top index bits unused.
  input  logic                ts_re_i,
  input  logic [TileIdxW-1:0] ts_idx_i,
  output mdr_tile_state_t     ts_rdata_o,
  input  logic                ts_clr_i,
  input  logic [TileIdxW-1:0] ts_clr_idx_i,
  // verilator lint_on UNUSEDSIGNAL

  output logic                idle_o
);

  localparam int unsigned StateW     = $bits(mdr_tile_state_t);
  localparam int unsigned ClearDepth = 4;
  localparam int unsigned ClearCntW  = $clog2(ClearDepth + 1);

  logic                 clr_valid;
  logic                 clr_ready;
  logic [IdxW-1:0]      clr_idx;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the assertions only. The scheduler has no backpressure on clears.
  logic                 clr_in_ready;
  logic [ClearCntW-1:0] clr_count;
  // verilator lint_on UNUSEDSIGNAL

  logic                 sweep_q;
  logic                 swept_q;
  logic [IdxW-1:0]      sweep_idx_q;
  logic [IdxW:0]        sweep_end_q;
  logic [IdxW:0]        clean_q;      // entries below this are known to be zero
  logic [IdxW:0]        want_tiles;
  logic                 sweep_go;

  logic                 ram_req;
  logic                 ram_we;
  logic [IdxW-1:0]      ram_addr;
  logic [StateW-1:0]    ram_wdata;
  logic [StateW-1:0]    ram_rdata;

  logic                 ts_read_q;
  mdr_tile_state_t      ts_rdata_q;

  // CLEAR QUEUE
  // A clear loses the port to a read in the same cycle and waits here. The
  // scheduler never reads a tile after clearing it, so the delay is harmless.
  mdr_fifo #(
    .data_t(logic [IdxW-1:0]),
    .Depth (ClearDepth)
  ) u_clear_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ts_clr_i),
    .in_ready_o (clr_in_ready),
    .in_data_i  (ts_clr_idx_i[IdxW-1:0]),
    .out_valid_o(clr_valid),
    .out_ready_i(clr_ready),
    .out_data_o (clr_idx),
    .count_o    (clr_count)
  );

  // PORT PRIORITY
  assign bin_gnt_o = !ts_re_i;
  assign clr_ready = !ts_re_i && !bin_req_i;
  assign sweep_go  = sweep_q && !ts_re_i && !bin_req_i && !clr_valid;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (ts_re_i) begin
      ram_req  = 1'b1;
      ram_addr = ts_idx_i[IdxW-1:0];
    end else if (bin_req_i) begin
      ram_req   = 1'b1;
      ram_we    = bin_we_i;
      ram_addr  = bin_idx_i;
      ram_wdata = bin_wdata_i;
    end else if (clr_valid) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = clr_idx;
    end else if (sweep_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = sweep_idx_q;
    end
  end

  // SWEEP
  // The table contents are not trusted after reset. Rather than writing every
  // entry then, a pass start clears the entries its target needs beyond those
  // already known to be zero, and an abort clears every entry ever used. The
  // scheduler zeroes each entry it renders, so nothing else can be dirty.
  assign want_tiles = (pass_tiles_i > (TileIdxW + 1)'(Cfg.TileStates)) ?
                      (IdxW + 1)'(Cfg.TileStates) : (IdxW + 1)'(pass_tiles_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b0;
      swept_q     <= 1'b0;
      sweep_idx_q <= '0;
      sweep_end_q <= '0;
      clean_q     <= '0;
    end else if (sweep_q) begin
      if (sweep_go) begin
        sweep_idx_q <= sweep_idx_q + 1'b1;
        if ((IdxW + 1)'(sweep_idx_q) + 1'b1 == sweep_end_q) begin
          sweep_q     <= 1'b0;
          swept_q     <= abort_i;
          sweep_idx_q <= '0;
          if (sweep_end_q > clean_q) begin
            clean_q <= sweep_end_q;
          end
        end
      end
    end else if (abort_i && !swept_q) begin
      sweep_q     <= (clean_q != '0);
      swept_q     <= (clean_q == '0);
      sweep_idx_q <= '0;
      sweep_end_q <= clean_q;
    end else if (pass_start_i && (want_tiles > clean_q)) begin
      sweep_q     <= 1'b1;
      sweep_idx_q <= IdxW'(clean_q);
      sweep_end_q <= want_tiles;
    end else if (!abort_i) begin
      swept_q <= 1'b0;
    end
  end

  // TABLE
  mdr_ram_sp #(
    .Words(Cfg.TileStates),
    .Width(StateW)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .wmask_i({StateW{1'b1}}),
    .rdata_o(ram_rdata)
  );

  // SCHEDULER READ REGISTER
  // The scheduler's data is registered here, a cycle after the macro read,
  // because the row multiplexer of the macros leaves no time for the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_read_q <= 1'b0;
    end else begin
      ts_read_q <= ts_re_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ts_read_q) begin
      ts_rdata_q <= mdr_tile_state_t'(ram_rdata);
    end
  end

  assign ts_rdata_o  = ts_rdata_q;
  assign bin_rdata_o = mdr_tile_state_t'(ram_rdata);
  // Busy in every pass-start cycle, whether or not a sweep follows, to keep
  // the target size off the binner's record handshake.
  assign idle_o      = !sweep_q && !clr_valid && !pass_start_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_clear_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ts_clr_i |-> clr_in_ready);
  a_no_bin_in_sweep : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bin_req_i |-> !sweep_q);
  a_clear_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    clr_count <= ClearCntW'(ClearDepth));
`endif

endmodule
