// Outstanding-burst slots of one AXI direction, with the address of each burst per ID.
module mdr_mem_arb_track
  import mdr_pkg::*;
#(
  parameter int unsigned NumIds = 6,
  parameter int unsigned Slots  = 16,
  localparam int unsigned IdW   = (NumIds > 1) ? $clog2(NumIds) : 1,
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1,
  localparam int unsigned IdSpan = 1 << IdW
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             issue_i,
  input  logic [IdW-1:0]   issue_id_i,
  input  logic [AddrW-1:0] issue_addr_i,
  output logic             full_o,
  input  logic             done_i,       // last beat or response of the head burst
  input  logic [IdW-1:0]   head_id_i,
  output logic             head_valid_o,
  output logic [AddrW-1:0] head_addr_o,
  output logic             empty_o
);

  localparam int unsigned CountW = $clog2(Slots + 1);

  logic [Slots-1:0]               busy_q;
  logic [AddrW-1:0]               addr_q [Slots];
  logic [SlotW-1:0]               free_slot;
  logic [NumIds-1:0]              tag_push;
  logic [NumIds-1:0]              tag_pop;
  logic [NumIds-1:0]              tag_valid;
  logic [NumIds-1:0][SlotW-1:0]   tag_head;
  logic [SlotW-1:0]               head_slot;

  // FREE SLOT
  always_comb begin
    free_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!busy_q[s]) begin
        free_slot = SlotW'(s);
      end
    end
  end

  assign full_o  = &busy_q;
  assign empty_o = ~|busy_q;

  // ORDER PER ID
  for (genvar i = 0; i < NumIds; i++) begin : g_id
    logic [CountW-1:0] tag_count;
    logic              tag_ready;

    assign tag_push[i] = issue_i && (issue_id_i == IdW'(i));
    assign tag_pop[i]  = done_i && (head_id_i == IdW'(i));

    mdr_fifo #(
      .data_t(logic [SlotW-1:0]),
      .Depth (Slots)
    ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tag_push[i]),
      .in_ready_o (tag_ready),
      .in_data_i  (free_slot),
      .out_valid_o(tag_valid[i]),
      .out_ready_i(tag_pop[i]),
      .out_data_o (tag_head[i]),
      .count_o    (tag_count)
    );

    logic unused_count;
    assign unused_count = ^tag_count ^ tag_ready;
  end

  // Indices past the last ID read an empty queue, so every select stays in range
  logic [IdSpan-1:0]            valid_all;
  logic [IdSpan-1:0][SlotW-1:0] head_all;

  assign valid_all    = IdSpan'(tag_valid);
  assign head_all     = (IdSpan * SlotW)'(tag_head);
  assign head_slot    = head_all[head_id_i];
  assign head_valid_o = valid_all[head_id_i];
  assign head_addr_o  = addr_q[head_slot];

  // SLOT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (done_i) begin
        busy_q[head_slot] <= 1'b0;
      end
      if (issue_i) begin
        busy_q[free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      addr_q[free_slot] <= issue_addr_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_issue_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_i |-> !full_o);
  a_done_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_i |-> head_valid_o);
  a_id_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_i |-> 32'(issue_id_i) < NumIds) and (done_i |-> 32'(head_id_i) < NumIds));
`endif

endmodule
