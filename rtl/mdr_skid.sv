// Register slice with a skid entry: full rate, registered valid, ready and data.
module mdr_skid #(
  parameter type data_t = logic [7:0]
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

  logic  main_valid_q;
  logic  skid_valid_q;
  logic  ready_q;
  data_t main_q;
  data_t skid_q;
  logic  take;
  logic  give;

  assign take        = in_valid_i && in_ready_o;
  assign give        = main_valid_q && out_ready_i;
  assign in_ready_o  = ready_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_q;

  // CONTROL
  // The input is ready whenever the skid entry is empty, so ready never depends
  // on the output side in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      if (skid_valid_q) begin
        if (out_ready_i) begin
          skid_valid_q <= 1'b0;
        end
      end else if (take && main_valid_q && !out_ready_i) begin
        skid_valid_q <= 1'b1;
      end

      if (skid_valid_q) begin
        main_valid_q <= 1'b1;
      end else if (take) begin
        main_valid_q <= 1'b1;
      end else if (give) begin
        main_valid_q <= 1'b0;
      end

      ready_q <= !(skid_valid_q ? !out_ready_i : (take && main_valid_q && !out_ready_i));
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (skid_valid_q) begin
      if (out_ready_i) begin
        main_q <= skid_q;
      end
    end else if (take && (!main_valid_q || out_ready_i)) begin
      main_q <= in_data_i;
    end
    if (take && main_valid_q && !out_ready_i && !skid_valid_q) begin
      skid_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_no_take_when_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q |-> !in_ready_o);
  a_skid_needs_main : assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q |-> main_valid_q);
`endif

endmodule
