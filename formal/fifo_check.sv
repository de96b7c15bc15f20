// Tracked-item check of the FIFO wrapper at one depth.
module fifo_track #(
  parameter int unsigned Depth = 4,
  localparam int unsigned CountW = $clog2(Depth + 1),
  localparam int unsigned DataW  = 4
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             flush_i,
  input logic             offer_i,   // raw valid, held by the harness until taken
  input logic [DataW-1:0] data_i,
  input logic             ready_i,
  input logic             pick_i     // track the item pushed in this cycle
);

  logic              in_valid;
  logic              in_ready;
  logic [DataW-1:0]  in_data;
  logic              out_valid;
  logic [DataW-1:0]  out_data;
  logic [CountW-1:0] count;
  logic              push;
  logic              pop;

  // STIMULUS
  // An offer stays up with the same data until the FIFO takes it.
  logic             hold_q;
  logic [DataW-1:0] hold_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      hold_data_q <= '0;
    end else begin
      hold_q      <= in_valid && !in_ready && !flush_i;
      hold_data_q <= in_data;
    end
  end

  assign in_valid = hold_q || offer_i;
  assign in_data  = hold_q ? hold_data_q : data_i;

  mdr_fifo #(
    .data_t(logic [DataW-1:0]),
    .Depth (Depth)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_data_i  (in_data),
    .out_valid_o(out_valid),
    .out_ready_i(ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  assign push = in_valid && in_ready && !flush_i;
  assign pop  = out_valid && ready_i && !flush_i;

  // TRACKED ITEM
  logic              armed_q;
  logic [CountW-1:0] ahead_q;    // items in front of the tracked one
  logic [DataW-1:0]  track_q;
  logic              flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      ahead_q   <= '0;
      track_q   <= '0;
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= flush_i;
      if (flush_i) begin
        armed_q <= 1'b0;
      end else if (armed_q) begin
        if (pop) begin
          if (ahead_q == '0) begin
            armed_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end else if (push && pick_i) begin
        armed_q <= 1'b1;
        ahead_q <= count - CountW'(pop);
        track_q <= in_data;
      end
    end
  end

  logic at_head;
  logic order_ok;
  logic held_ok;
  logic count_ok;
  logic flush_ok;

  assign at_head  = armed_q && (ahead_q == '0);
  assign order_ok = !at_head || (out_valid && (out_data == track_q));
  assign held_ok  = !armed_q || (ahead_q < count);
  assign count_ok = (count <= CountW'(Depth)) && (!in_ready || (count != CountW'(Depth))) &&
                    (out_valid == (count != '0));
  assign flush_ok = !flushed_q || (count == '0);

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_order : assert (order_ok);
      a_held  : assert (held_ok);
      a_count : assert (count_ok);
      a_flush : assert (flush_ok);
    end
  end
`else
  a_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_head |-> out_valid && (out_data == track_q));
  a_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    armed_q |-> ahead_q < count);
  a_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count <= CountW'(Depth) && (!in_ready || (count != CountW'(Depth))) &&
    (out_valid == (count != '0)));
  a_flush : assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i |=> count == '0);
  c_tracked : cover property (@(posedge clk_i) disable iff (!rst_ni)
    at_head && pop);
`endif

endmodule

// Every depth the design uses from one to four, with flush.
module fifo_check #(
  localparam int unsigned Sizes = 4
)
`ifdef FORMAL
(
  input logic                  clk_i,
  input logic [Sizes-1:0]      flush,
  input logic [Sizes-1:0]      offer,
  input logic [Sizes-1:0][3:0] data,
  input logic [Sizes-1:0]      ready,
  input logic [Sizes-1:0]      pick
)
`endif
;

`ifdef FORMAL
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end
`else
  localparam int unsigned Cycles = 20000;

  logic                 clk_i = 1'b0;
  logic                 rst_ni;
  logic [Sizes-1:0]      flush;
  logic [Sizes-1:0]      offer;
  logic [Sizes-1:0][3:0] data;
  logic [Sizes-1:0]      ready;
  logic [Sizes-1:0]      pick;
  int unsigned          cycle = 0;

  always #5 clk_i = ~clk_i;

  // The reset falls after time zero so that every flop sees its edge
  initial begin
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
  end

  // RANDOM STIMULUS
  // Driven on the falling edge so that no input changes at the sampling edge.
  // Flushes are rare so that the FIFOs fill up between them.
  always @(negedge clk_i) begin
    for (int i = 0; i < Sizes; i++) begin
      flush[i] = ($urandom_range(63) == 0);
      offer[i] = 1'($urandom_range(1));
      data[i]  = 4'($urandom);
      ready[i] = ($urandom_range(3) != 0) ^ (cycle[9:8] == 2'd2);
      pick[i]  = ($urandom_range(3) == 0);
    end
    cycle = cycle + 1;
    if (cycle == 4) begin
      rst_ni = 1'b1;
    end
    if (cycle == Cycles) begin
      $display("fifo_check: %0d cycles, no assertion failed", Cycles);
      $finish;
    end
  end
`endif

  for (genvar i = 0; i < Sizes; i++) begin : g_depth
    fifo_track #(
      .Depth(i + 1)
    ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush[i]),
      .offer_i(offer[i]),
      .data_i (data[i]),
      .ready_i(ready[i]),
      .pick_i (pick[i])
    );
  end

endmodule
