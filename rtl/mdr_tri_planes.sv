// Depth and Gouraud color gradients of a triangle through the reciprocal of area2.
module mdr_tri_planes
  import mdr_pkg::*;
#(
  localparam int unsigned TLast  = 23,
  localparam int unsigned DiffW  = SubW + 1,
  localparam int unsigned DzW    = ZW + 1,
  localparam int unsigned CDiffW = 9
) (
  input  logic                             clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                             rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic [TLast:0]                   tok_i,
  input  logic signed [DiffW-1:0]          dx1_i,   // offsets 16 to 19, after the swap
  input  logic signed [DiffW-1:0]          dy1_i,
  input  logic signed [DiffW-1:0]          dx2_i,
  input  logic signed [DiffW-1:0]          dy2_i,
  input  logic signed [DzW-1:0]            dz1_i,
  input  logic signed [DzW-1:0]            dz2_i,
  input  logic [3:0][CDiffW-1:0]           dc1_i,   // channel differences, signed
  input  logic [3:0][CDiffW-1:0]           dc2_i,
  input  logic [31:0]                      r_i,     // offset 14
  input  logic [5:0]                       e_i,
  output logic signed [ZGradW-1:0]         zgrad_o,  // gx at offset 19, gy at 20
  output logic [1:0][CGradW-1:0]           cgrad_o,  // {gy, gx} of channel k at offset 18 + k
  output logic [1:0][CGradW-1:0]           cfirst_o  // channel 0, held at offset 19
);

  // Offsets after the triangle was taken, as in mdr_tri_setup
  localparam int unsigned TRecipOut = 14;
  localparam int unsigned TNumer    = 16;  // depth, and color channel k at 16 + k
  localparam int unsigned TColor    = 18;  // color channel k leaves at 18 + k
  localparam int unsigned TDepth    = 18;  // depth gx product, gy a cycle later

  localparam int unsigned ZNumW = DzW + DiffW + 1;     // 47
  localparam int unsigned CNumW = CDiffW + DiffW + 1;  // 31
  localparam int unsigned SumW  = 80;
  localparam int unsigned LowW  = 24;

  // RECIPROCAL
  // Copied at 14 and again at 16, so that the products at 17 to 20 find it
  logic [31:0] r_q;
  logic [5:0]  e_q;
  logic [31:0] r_grad_q;
  logic [5:0]  e_grad_q;

  always_ff @(posedge clk_i) begin
    if (tok_i[TRecipOut]) begin
      r_q <= r_i;
      e_q <= e_i;
    end
    if (tok_i[TNumer]) begin
      r_grad_q <= r_q;
      e_grad_q <= e_q;
    end
  end

  // NUMERATORS
  // nx = d1*(Y2 - Y0) - d2*(Y1 - Y0), ny = d2*(X1 - X0) - d1*(X2 - X0)
  logic [1:0]              chan_in;
  logic                    chan_in_valid;
  logic signed [ZNumW-1:0] znx_q;
  logic signed [ZNumW-1:0] zny_q;
  logic signed [CNumW-1:0] cnx_q;
  logic signed [CNumW-1:0] cny_q;

  always_comb begin
    chan_in       = 2'd0;
    chan_in_valid = 1'b0;
    for (int chan = 0; chan < 4; chan++) begin
      if (tok_i[TNumer+chan]) begin
        chan_in       = 2'(chan);
        chan_in_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_i[TNumer]) begin
      znx_q <= ZNumW'(dz1_i) * ZNumW'(dy2_i) - ZNumW'(dz2_i) * ZNumW'(dy1_i);
      zny_q <= ZNumW'(dz2_i) * ZNumW'(dx1_i) - ZNumW'(dz1_i) * ZNumW'(dx2_i);
    end
    if (chan_in_valid) begin
      logic signed [CDiffW-1:0] dc1;
      logic signed [CDiffW-1:0] dc2;
      dc1 = dc1_i[chan_in];
      dc2 = dc2_i[chan_in];
      cnx_q <= CNumW'(dc1) * CNumW'(dy2_i) - CNumW'(dc2) * CNumW'(dy1_i);
      cny_q <= CNumW'(dc2) * CNumW'(dx1_i) - CNumW'(dc1) * CNumW'(dx2_i);
    end
  end

  // GRADIENTS
  // g = (n*r + 2^(14+e)) >> (15+e), clamped: the products, then the rounding
  // term, shift and clamp on their way out.
  function automatic logic signed [SumW-1:0] round_term(input logic [5:0] e);
    return SumW'(1) << (14 + 32'(e));
  endfunction

  function automatic logic signed [SumW-1:0] grad_shift(input logic signed [SumW-1:0] sum,
                                                        input logic [5:0] e);
    return sum >>> (15 + 32'(e));
  endfunction

  function automatic logic signed [ZGradW-1:0] clamp_z(input logic signed [SumW-1:0] value);
    logic [SumW-ZGradW:0] upper;
    upper = value[SumW-1:ZGradW-1];
    if ((upper != '0) && (upper != '1)) begin
      return value[SumW-1] ? {1'b1, {(ZGradW-1){1'b0}}} : {1'b0, {(ZGradW-1){1'b1}}};
    end
    return value[ZGradW-1:0];
  endfunction

  function automatic logic [CGradW-1:0] clamp_c(input logic signed [SumW-1:0] value);
    logic [SumW-CGradW:0] upper;
    upper = value[SumW-1:CGradW-1];
    if ((upper != '0) && (upper != '1)) begin
      return value[SumW-1] ? {1'b1, {(CGradW-1){1'b0}}} : {1'b0, {(CGradW-1){1'b1}}};
    end
    return value[CGradW-1:0];
  endfunction

  // Depth: the 47-bit numerator is split so that each product stays within
  // 24 by 32 bits
  logic signed [ZNumW-1:0] znum;
  logic signed [SumW-1:0]  zhigh_q;
  logic signed [SumW-1:0]  zlow_q;
  logic [5:0]              ze_q;

  assign znum = tok_i[TDepth+1] ? zny_q : znx_q;

  always_ff @(posedge clk_i) begin
    zhigh_q <= (SumW'($signed(znum[ZNumW-1:LowW])) * SumW'($signed({1'b0, r_grad_q}))) <<< LowW;
    zlow_q  <= SumW'($signed({1'b0, znum[LowW-1:0]})) * SumW'($signed({1'b0, r_grad_q}));
    ze_q    <= e_grad_q;
  end

  assign zgrad_o = clamp_z(grad_shift(zhigh_q + zlow_q + round_term(ze_q), ze_q));

  // Color: one unit for gx and one for gy, a channel a cycle
  logic signed [SumW-1:0] cxprod_q;
  logic signed [SumW-1:0] cyprod_q;
  logic [5:0]             ce_q;
  logic [1:0][CGradW-1:0] cfirst_q;

  always_ff @(posedge clk_i) begin
    cxprod_q <= SumW'(cnx_q) * SumW'($signed({1'b0, r_grad_q}));
    cyprod_q <= SumW'(cny_q) * SumW'($signed({1'b0, r_grad_q}));
    ce_q     <= e_grad_q;
  end

  assign cgrad_o[0] = clamp_c(grad_shift(cxprod_q + round_term(ce_q), ce_q));
  assign cgrad_o[1] = clamp_c(grad_shift(cyprod_q + round_term(ce_q), ce_q));

  always_ff @(posedge clk_i) begin
    if (tok_i[TColor]) begin
      cfirst_q <= cgrad_o;
    end
  end

  assign cfirst_o = cfirst_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_numer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TNumer+:4]));
  // The rounding term alone never reaches the result, so a constant plane has zero gradients
  a_zero_depth : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_i[TNumer] && (dz1_i == '0) && (dz2_i == '0) |-> ##3 zgrad_o == '0 ##1 zgrad_o == '0);
  a_zero_color : assert property (@(posedge clk_i) disable iff (!rst_ni)
    chan_in_valid && (dc1_i[chan_in] == '0) && (dc2_i[chan_in] == '0) |-> ##2 cgrad_o == '0);
`endif

endmodule
