// Edge functions of a set-up triangle, one edge a cycle.
module mdr_tri_edges
  import mdr_pkg::*;
#(
  localparam int unsigned TOut = 25
) (
  input  logic                       clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                       run_i,
  input  logic [TOut:0]              tok_i,
  input  logic [2:0][SubW-1:0]       x_i,
  input  logic [2:0][SubW-1:0]       y_i,
  output mdr_edge_t [2:0]            edges_o
);

  // Offset of the first edge after the triangle was taken
  localparam int unsigned TEdge = 20;
  localparam int unsigned ProdW = 2 * SubW;
  localparam int unsigned CoefW = 22;

  // PRODUCTS
  // Edge k runs from vertex k to vertex (k + 1) mod 3. With E = A*X + B*Y + c,
  // c = -(A*Xa + B*Ya) reduces to Xa*Yb - Xb*Ya.
  logic [1:0]               edge_in;
  logic                     edge_in_valid;
  logic signed [ProdW-1:0]  prod_ab_q;
  logic signed [ProdW-1:0]  prod_ba_q;
  logic signed [CoefW-1:0]  coef_a_q;
  logic signed [CoefW-1:0]  coef_b_q;

  always_comb begin
    edge_in       = 2'd0;
    edge_in_valid = 1'b0;
    for (int edge_idx = 0; edge_idx < 3; edge_idx++) begin
      if (tok_i[TEdge+edge_idx]) begin
        edge_in       = 2'(edge_idx);
        edge_in_valid = 1'b1;
      end
    end
  end

  // Edge k takes vertices k and k + 1, spelled out so that every index is in range
  logic signed [SubW-1:0] xa;
  logic signed [SubW-1:0] ya;
  logic signed [SubW-1:0] xb;
  logic signed [SubW-1:0] yb;

  always_comb begin
    unique case (edge_in)
      2'd1: begin
        xa = x_i[1];
        ya = y_i[1];
        xb = x_i[2];
        yb = y_i[2];
      end
      2'd2: begin
        xa = x_i[2];
        ya = y_i[2];
        xb = x_i[0];
        yb = y_i[0];
      end
      default: begin
        xa = x_i[0];
        ya = y_i[0];
        xb = x_i[1];
        yb = y_i[1];
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (run_i && edge_in_valid) begin
      prod_ab_q <= ProdW'(xa) * ProdW'(yb);
      prod_ba_q <= ProdW'(xb) * ProdW'(ya);
      coef_a_q  <= CoefW'(ya) - CoefW'(yb);
      coef_b_q  <= CoefW'(xb) - CoefW'(xa);
    end
  end

  // EDGE RECORDS
  mdr_edge_t [2:0] edges_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      for (int edge_idx = 0; edge_idx < 3; edge_idx++) begin
        if (tok_i[TEdge+1+edge_idx]) begin
          edges_q[edge_idx].a         <= coef_a_q;
          edges_q[edge_idx].b         <= coef_b_q;
          edges_q[edge_idx].c         <= 48'(prod_ab_q) - 48'(prod_ba_q);
          edges_q[edge_idx].incl_zero <= (coef_a_q > 0) || ((coef_a_q == 0) && (coef_b_q > 0));
        end
      end
    end
  end

  assign edges_o = edges_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The vertices of the edge in the products, to check the edge against them when it is written
  logic signed [SubW-1:0] check_xa_q;
  logic signed [SubW-1:0] check_ya_q;
  logic signed [SubW-1:0] check_xb_q;
  logic signed [SubW-1:0] check_yb_q;

  always_ff @(posedge clk_i) begin
    if (run_i && edge_in_valid) begin
      check_xa_q <= xa;
      check_ya_q <= ya;
      check_xb_q <= xb;
      check_yb_q <= yb;
    end
  end

  function automatic logic signed [63:0] edge_at(input logic signed [CoefW-1:0] a,
                                                 input logic signed [CoefW-1:0] b,
                                                 input logic signed [47:0] c,
                                                 input logic signed [SubW-1:0] x,
                                                 input logic signed [SubW-1:0] y);
    return 64'(a) * 64'(x) + 64'(b) * 64'(y) + 64'(c);
  endfunction

  logic               edge_out;
  logic signed [47:0] coef_c;

  assign edge_out = run_i && (tok_i[TEdge+1+:3] != '0);
  assign coef_c   = 48'(prod_ab_q) - 48'(prod_ba_q);

  a_one_edge_in : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TEdge+:3]));
  a_one_edge_out : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TEdge+1+:3]));
  // Each edge function is zero at both of its vertices
  a_through_vertices : assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_out |-> (edge_at(coef_a_q, coef_b_q, coef_c, check_xa_q, check_ya_q) == 64'sd0) &&
                 (edge_at(coef_a_q, coef_b_q, coef_c, check_xb_q, check_yb_q) == 64'sd0));
  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !run_i |=> $stable(edges_o));
`endif

endmodule
