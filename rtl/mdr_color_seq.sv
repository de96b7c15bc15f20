// In-order sequencer: joins shaded quads with their return, applies kill and smoothing, and issues late depth requests.
module mdr_color_seq
  import mdr_pkg::*;
#(
  parameter int unsigned OrderDepth = 16  // covers the late depth round trip
) (
  input  logic                      clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic                      rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                      abort_i,

  input  logic                      queue_valid_i,
  output logic                      queue_ready_o,
  input  mdr_color_entry_t          queue_i,
  input  logic                      sh_ret_valid_i,
  output logic                      sh_ret_ready_o,
  input  mdr_sh_ret_t               sh_ret_i,

  output logic                      late_valid_o,
  input  logic                      late_ready_i,
  output logic [SamplesPerQuad-1:0] late_kill_o,
  input  logic                      late_in_valid_i,
  output logic                      late_in_ready_o,
  input  logic [SamplesPerQuad-1:0] late_in_cov_i,

  output logic                      out_valid_o,
  input  logic                      out_ready_i,
  output mdr_color_item_t           out_o,

  output logic                      idle_o
);

  localparam int unsigned OrdCntW  = $clog2(OrderDepth + 1);
  localparam int unsigned AlphaLsb = 24;

  function automatic logic [7:0] mul255(input logic [7:0] a, input logic [7:0] b);
    logic [15:0] t;
    logic [16:0] rounded;
    logic [16:0] total;
    t       = a * b;
    rounded = 17'(t) + 17'd128;
    total   = rounded + 17'(rounded[16:8]);
    return 8'(total >> 8);
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // POP IN ORDER
  // The head of the in-order queue leaves only against a free entry of the
  // order queue, counting the item in stage S, so stage S never waits. A
  // shaded quad leaves with its return, so no later item overtakes it.
  logic               s_valid_q;
  logic [OrdCntW-1:0] order_count;
  logic               credit;
  logic               take;

  assign credit = (32'(order_count) + 32'(s_valid_q)) < OrderDepth;
  assign take   = active_q && credit && queue_valid_i && (!queue_i.shaded || sh_ret_valid_i);

  assign queue_ready_o  = take;
  assign sh_ret_ready_o = take && queue_i.shaded;

  // JOIN
  // A shaded quad takes its color from the return. An early quad loses its
  // killed samples now. A late quad keeps them until the late response, and
  // its kill mask goes to the depth unit.
  mdr_color_quad_t head;
  mdr_color_quad_t shaded;
  mdr_color_item_t next;
  logic [15:0]     next_kill;
  logic            next_quad;
  logic            next_drop;

  assign head = mdr_color_quad_t'(queue_i.item.data);

  always_comb begin
    shaded.late  = head.late;
    shaded.color = sh_ret_i.color;
    shaded.cov   = head.cov & ~sh_ret_i.kill;
    shaded.addr  = head.addr;
    if (queue_i.scale) begin
      for (int p = 0; p < 4; p++) begin
        shaded.color[p][AlphaLsb +: 8] = mul255(sh_ret_i.color[p][AlphaLsb +: 8],
                                                head.color[0][8*p +: 8]);
      end
    end
  end

  always_comb begin
    if (queue_i.shaded) begin
      next      = '{kind: TokQuad, data: shaded};
      next_kill = sh_ret_i.kill;
    end else begin
      next      = queue_i.item;
      next_kill = '0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the late mark and the coverage decide a drop
  mdr_color_quad_t next_body;
  // verilator lint_on UNUSEDSIGNAL

  assign next_body = mdr_color_quad_t'(next.data);
  assign next_quad = next.kind == TokQuad;
  assign next_drop = next_quad && !next_body.late && ((next_body.cov == '0) || abort_i);

  // STAGE S
  mdr_color_item_t s_q;
  logic [15:0]     s_kill_q;
  logic            s_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= 1'b0;
      s_late_q  <= 1'b0;
    end else begin
      s_valid_q <= take && !next_drop;
      s_late_q  <= take && next_quad && next_body.late;
    end
  end

  always_ff @(posedge clk_i) begin
    s_q      <= next;
    s_kill_q <= next_kill;
  end

  // ORDER AND LATE QUEUES
  // Every item waits in order. A late quad's kill mask goes out at once and
  // its item waits at the head for the late response. The late queue never
  // holds more entries than the order queue, so it always has room.
  logic               order_room;
  logic               order_valid;
  logic               order_pop;
  mdr_color_item_t    order_head;
  logic               kill_room;
  logic [OrdCntW-1:0] kill_count;

  mdr_fifo #(
    .data_t(mdr_color_item_t),
    .Depth (OrderDepth)
  ) u_order_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (s_valid_q),
    .in_ready_o (order_room),
    .in_data_i  (s_q),
    .out_valid_o(order_valid),
    .out_ready_i(order_pop),
    .out_data_o (order_head),
    .count_o    (order_count)
  );

  mdr_fifo #(
    .data_t(logic [SamplesPerQuad-1:0]),
    .Depth (OrderDepth)
  ) u_kill_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (s_late_q),
    .in_ready_o (kill_room),
    .in_data_i  (s_kill_q),
    .out_valid_o(late_valid_o),
    .out_ready_i(late_ready_i),
    .out_data_o (late_kill_o),
    .count_o    (kill_count)
  );

  // MERGE IN ORDER
  // The late response is the coverage left by the late test, and the kill
  // mask is applied once more so that a killed sample never writes color.
  mdr_color_quad_t head_body;
  mdr_color_quad_t out_body;
  logic            head_late;

  assign head_body = mdr_color_quad_t'(order_head.data);
  assign head_late = (order_head.kind == TokQuad) && head_body.late;

  always_comb begin
    out_body     = head_body;
    out_body.cov = head_body.cov & late_in_cov_i;
    out_o        = order_head;
    if (head_late) begin
      out_o.data = out_body;
    end
  end

  assign out_valid_o     = active_q && order_valid && (!head_late || late_in_valid_i);
  assign order_pop       = out_valid_o && out_ready_i;
  assign late_in_ready_o = order_pop && head_late;

  assign idle_o = !s_valid_q && (order_count == '0) && (kill_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !queue_ready_o && !sh_ret_ready_o && !late_valid_o && !late_in_ready_o && !out_valid_o);
  a_ret_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_ret_ready_o |-> sh_ret_valid_i && queue_valid_i && queue_i.shaded);
  a_shaded_quad : assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_valid_i && queue_i.shaded |-> queue_i.item.kind == TokQuad);
  a_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_valid_q |-> order_room);
  a_kill_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_late_q |-> kill_room);
  a_kill_behind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_count <= order_count);
  a_late_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_valid_o && !late_ready_i |=> late_valid_o && $stable(late_kill_o));
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
  a_late_in_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_in_ready_o |-> late_in_valid_i && head_late);
`endif

endmodule
