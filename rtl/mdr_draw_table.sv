// Draw-state snapshots of the current pass, written by the command processor.
module mdr_draw_table
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            we_i,
  input  logic [7:0]      waddr_i,
  input  mdr_draw_state_t wdata_i,
  input  logic            re_i,
  input  logic [7:0]      raddr_i,
  output mdr_draw_state_t rdata_o
);

  localparam int unsigned Words  = Cfg.DrawStates;
  localparam int unsigned Width  = $bits(mdr_draw_state_t);
  localparam int unsigned SlotW  = (Words > 1) ? $clog2(Words) : 1;

  logic             ram_req;
  logic [SlotW-1:0] ram_addr;
  logic [Width-1:0] ram_rdata;

  // Writes win, although the geometry and render phases never overlap
  assign ram_req  = we_i || re_i;
  assign ram_addr = we_i ? SlotW'(waddr_i) : SlotW'(raddr_i);

  mdr_ram_sp #(
    .Words(Words),
    .Width(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (we_i),
    .addr_i (ram_addr),
    .wdata_i(wdata_i),
    .wmask_i({Width{1'b1}}),
    .rdata_o(ram_rdata)
  );

  assign rdata_o = mdr_draw_state_t'(ram_rdata);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_collision : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(we_i && re_i));
  a_waddr_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    we_i |-> (32'(waddr_i) < Words));
  a_raddr_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    re_i |-> (32'(raddr_i) < Words));
`endif

endmodule
