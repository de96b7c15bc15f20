// Two read-ahead queues with flat ports, at the color unit's read-ahead and at the depth unit's.
module tb_ahead_queue #(
  parameter int unsigned Width  = 24,
  parameter int unsigned DepthA = 8,
  parameter int unsigned AheadA = 4,
  parameter int unsigned DepthB = 16,
  parameter int unsigned AheadB = 3
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  input  logic                        a_in_valid_i,
  input  logic [Width-1:0]            a_in_data_i,
  output logic                        a_out_valid_o,
  input  logic                        a_out_ready_i,
  output logic [Width-1:0]            a_out_data_o,
  output logic [$clog2(DepthA+1)-1:0] a_count_o,
  output logic                        a_held_o,

  input  logic                        b_in_valid_i,
  input  logic [Width-1:0]            b_in_data_i,
  output logic                        b_out_valid_o,
  input  logic                        b_out_ready_i,
  output logic [Width-1:0]            b_out_data_o,
  output logic [$clog2(DepthB+1)-1:0] b_count_o,
  output logic                        b_held_o
);

  mdr_ahead_queue #(
    .data_t    (logic [Width-1:0]),
    .Depth     (DepthA),
    .AheadDepth(AheadA)
  ) u_queue_a (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (a_in_valid_i),
    .in_data_i  (a_in_data_i),
    .out_valid_o(a_out_valid_o),
    .out_ready_i(a_out_ready_i),
    .out_data_o (a_out_data_o),
    .count_o    (a_count_o)
  );

  mdr_ahead_queue #(
    .data_t    (logic [Width-1:0]),
    .Depth     (DepthB),
    .AheadDepth(AheadB)
  ) u_queue_b (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (b_in_valid_i),
    .in_data_i  (b_in_data_i),
    .out_valid_o(b_out_valid_o),
    .out_ready_i(b_out_ready_i),
    .out_data_o (b_out_data_o),
    .count_o    (b_count_o)
  );

  // Held pushes, for the bench's coverage
  assign a_held_o = u_queue_a.held_q;
  assign b_held_o = u_queue_b.held_q;

endmodule
