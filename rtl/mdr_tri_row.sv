// Rows of the triangle record slots in one single-port RAM, written in parts and read whole.
module mdr_tri_row #(
  parameter int unsigned  Slots = 8,
  parameter int unsigned  Width = 64,
  localparam int unsigned SlotW = $clog2(Slots)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             write_i,
  input  logic [SlotW-1:0] write_slot_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [Width-1:0] wmask_i,
  input  logic             claim_i,      // the record in read_slot_i is wanted at the output
  input  logic [SlotW-1:0] read_slot_i,
  output logic             wait_o,       // the claimed row is not read by the end of this cycle
  output logic             wait_q_o,     // the claimed row is not in the read register yet
  output logic [Width-1:0] rdata_o
);

  // The writes of a triangle have fixed offsets and win the port. A claimed
  // record is read in the first cycle without a write.
  logic wait_q;
  logic want;
  logic read;

  assign want   = claim_i || wait_q;
  assign read   = want && !write_i;
  assign wait_o = want && write_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= wait_o;
    end
  end

  assign wait_q_o = wait_q;

  mdr_ram_sp #(
    .Words(Slots),
    .Width(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (write_i || read),
    .we_i   (write_i),
    .addr_i (write_i ? write_slot_i : read_slot_i),
    .wdata_i(wdata_i),
    .wmask_i(wmask_i),
    .rdata_o(rdata_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  a_claim_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    claim_i |-> !wait_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
