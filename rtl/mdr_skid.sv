// Register slice of two entries at full rate, with a registered ready and entry enables free of the output side.
module mdr_skid #(
  parameter type data_t      = logic [7:0],
  parameter bit  FallThrough = 1'b0  // an empty slice passes its input on in the same cycle
) (
  input  logic  clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic  in_valid_i,
  output logic  in_ready_o,
  input  data_t in_data_i,
  output logic  out_valid_o,
  input  logic  out_ready_i,
  output data_t out_data_o
);

  data_t      entry_q [2];
  logic       wr_ptr_q;
  logic       rd_ptr_q;
  logic [1:0] count_q;
  logic       valid_q;
  logic       ready_q;
  logic       take;
  logic       give;
  logic [1:0] count_next;

  assign take       = in_valid_i && ready_q;
  assign give       = out_valid_o && out_ready_i;
  assign in_ready_o = ready_q;

  // An entry taken and given in the same cycle while the slice is empty is
  // still written, and both pointers step over it.
  if (FallThrough) begin : g_fall_through
    assign out_valid_o = valid_q || take;
    assign out_data_o  = valid_q ? entry_q[rd_ptr_q] : in_data_i;
  end else begin : g_registered
    assign out_valid_o = valid_q;
    assign out_data_o  = entry_q[rd_ptr_q];
  end

  always_comb begin
    count_next = count_q;
    if (take && !give) begin
      count_next = count_q + 1'b1;
    end else if (give && !take) begin
      count_next = count_q - 1'b1;
    end
  end

  // CONTROL
  // The output ready moves only the read pointer and the counters. The entry
  // enables follow the write pointer and the input, so a late ready from the
  // next unit never reaches the wide registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= '0;
      valid_q  <= 1'b0;
      ready_q  <= 1'b0;
    end else begin
      if (take) begin
        wr_ptr_q <= !wr_ptr_q;
      end
      if (give) begin
        rd_ptr_q <= !rd_ptr_q;
      end
      count_q <= count_next;
      valid_q <= count_next != '0;
      ready_q <= count_next != 2'd2;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (take && !wr_ptr_q) begin
      entry_q[0] <= in_data_i;
    end
    if (take && wr_ptr_q) begin
      entry_q[1] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= 2'd2);
  a_valid_match : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q == (count_q != '0));
  a_no_take_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q == 2'd2) |-> !in_ready_o);
`endif

endmodule
