// Edge functions of a triangle before the winding swap, one edge a cycle.
module mdr_tri_edges
  import mdr_pkg::*;
#(
  localparam int unsigned TLast = 23
) (
  input  logic                 clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                 rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [TLast:0]       tok_i,
  input  logic [2:0][SubW-1:0] x_i,
  input  logic [2:0][SubW-1:0] y_i,
  output mdr_edge_t            first_o,  // edge (v0, v1), offsets 3 to 6
  output mdr_edge_t            next_o    // edge (v1, v2) at offset 4, (v2, v0) at 5
);

  // Offsets of the three edges, as in mdr_tri_setup
  localparam int unsigned TEdge = 2;
  localparam int unsigned CoefW = 22;
  localparam int unsigned ConstW = 48;

  // EDGE SELECT
  // Edge k runs from vertex k to vertex (k + 1) mod 3
  logic [1:0]             edge_in;
  logic                   edge_in_valid;
  logic signed [SubW-1:0] xa;
  logic signed [SubW-1:0] ya;
  logic signed [SubW-1:0] xb;
  logic signed [SubW-1:0] yb;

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

  // COEFFICIENTS
  // With E = A*X + B*Y + C, C = -(A*Xa + B*Ya) reduces to Xa*Yb - Xb*Ya
  mdr_edge_t edge_new;
  mdr_edge_t first_q;
  mdr_edge_t next_q;

  always_comb begin
    edge_new.a         = CoefW'(ya) - CoefW'(yb);
    edge_new.b         = CoefW'(xb) - CoefW'(xa);
    edge_new.c         = ConstW'(xa) * ConstW'(yb) - ConstW'(xb) * ConstW'(ya);
    edge_new.incl_zero = (edge_new.a > 0) || ((edge_new.a == 0) && (edge_new.b > 0));
  end

  always_ff @(posedge clk_i) begin
    if (tok_i[TEdge]) begin
      first_q <= edge_new;
    end
    if (tok_i[TEdge+1] || tok_i[TEdge+2]) begin
      next_q <= edge_new;
    end
  end

  assign first_o = first_q;
  assign next_o  = next_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic signed [63:0] edge_at(input logic signed [CoefW-1:0] a,
                                                 input logic signed [CoefW-1:0] b,
                                                 input logic signed [ConstW-1:0] c,
                                                 input logic signed [SubW-1:0] x,
                                                 input logic signed [SubW-1:0] y);
    return 64'(a) * 64'(x) + 64'(b) * 64'(y) + 64'(c);
  endfunction

  a_one_edge : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TEdge+:3]));
  // Each edge function is zero at both of its vertices
  a_through_vertices : assert property (@(posedge clk_i) disable iff (!rst_ni)
    edge_in_valid |-> (edge_at(edge_new.a, edge_new.b, edge_new.c, xa, ya) == 64'sd0) &&
                      (edge_at(edge_new.a, edge_new.b, edge_new.c, xb, yb) == 64'sd0));
  a_first_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_i[TEdge+1] || tok_i[TEdge+2] |=> $stable(first_o));
`endif

endmodule
