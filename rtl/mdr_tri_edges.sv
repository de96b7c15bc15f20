// Edge functions of a set-up triangle, one edge a cycle.
module mdr_tri_edges
  import mdr_pkg::*;
#(
  localparam int unsigned TOut = 25
) (
  input  logic                       clk_i,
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

  always_ff @(posedge clk_i) begin
    if (run_i && edge_in_valid) begin
      logic signed [SubW-1:0] xa;
      logic signed [SubW-1:0] ya;
      logic signed [SubW-1:0] xb;
      logic signed [SubW-1:0] yb;
      xa = x_i[edge_in];
      ya = y_i[edge_in];
      xb = x_i[(edge_in == 2'd2) ? 2'd0 : edge_in + 2'd1];
      yb = y_i[(edge_in == 2'd2) ? 2'd0 : edge_in + 2'd1];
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

endmodule
