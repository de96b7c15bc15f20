// Depth and Gouraud color gradients of a triangle through the reciprocal of area2.
module mdr_tri_planes
  import mdr_pkg::*;
#(
  localparam int unsigned TOut  = 25,
  localparam int unsigned DiffW = SubW + 1,
  localparam int unsigned DzW   = ZW + 1
) (
  input  logic                            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                            rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                            run_i,
  input  logic [TOut:0]                   tok_i,
  input  logic signed [DiffW-1:0]         dx1_i,
  input  logic signed [DiffW-1:0]         dy1_i,
  input  logic signed [DiffW-1:0]         dx2_i,
  input  logic signed [DiffW-1:0]         dy2_i,
  input  logic signed [DzW-1:0]           dz1_i,
  input  logic signed [DzW-1:0]           dz2_i,
  input  logic [2:0][3:0][7:0]            color_i,
  input  logic [31:0]                     r_i,
  input  logic [5:0]                      e_i,
  output logic signed [ZGradW-1:0]        zgx_o,
  output logic signed [ZGradW-1:0]        zgy_o,
  output logic [3:0][CGradW-1:0]          cgx_o,
  output logic [3:0][CGradW-1:0]          cgy_o
);

  // Offsets after the triangle was taken, as in mdr_tri_setup
  localparam int unsigned TRecipOut = 14;
  localparam int unsigned TNumer    = 15;  // products, then differences a cycle later
  localparam int unsigned TRelay    = 18;
  localparam int unsigned TGrad     = 19;  // gradient units start

  localparam int unsigned ZNumW  = DzW + DiffW + 1;   // 47
  localparam int unsigned CDiffW = 9;
  localparam int unsigned CNumW  = CDiffW + DiffW + 1; // 31
  localparam int unsigned SumW   = 80;
  localparam int unsigned LowW   = 24;

  // RECIPROCAL
  logic [31:0] r_q;
  logic [5:0]  e_q;
  logic [31:0] r2_q;
  logic [5:0]  e2_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (tok_i[TRecipOut]) begin
        r_q <= r_i;
        e_q <= e_i;
      end
      if (tok_i[TRelay]) begin
        r2_q <= r_q;
        e2_q <= e_q;
      end
    end
  end

  // DEPTH NUMERATORS
  logic signed [ZNumW-1:0] zprod_q [4];
  logic signed [ZNumW-1:0] znx_q;
  logic signed [ZNumW-1:0] zny_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (tok_i[TNumer]) begin
        zprod_q[0] <= ZNumW'(dz1_i) * ZNumW'(dy2_i);
        zprod_q[1] <= ZNumW'(dz2_i) * ZNumW'(dy1_i);
        zprod_q[2] <= ZNumW'(dz2_i) * ZNumW'(dx1_i);
        zprod_q[3] <= ZNumW'(dz1_i) * ZNumW'(dx2_i);
      end
      if (tok_i[TNumer+1]) begin
        znx_q <= zprod_q[0] - zprod_q[1];
        zny_q <= zprod_q[2] - zprod_q[3];
      end
    end
  end

  // COLOR NUMERATORS
  // One channel a cycle over four cycles
  logic [1:0]              chan_in;
  logic                    chan_in_valid;
  logic signed [CNumW-1:0] cprod_q [4];
  logic signed [CNumW-1:0] cnx_q [4];
  logic signed [CNumW-1:0] cny_q [4];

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
    if (run_i) begin
      if (chan_in_valid) begin
        logic signed [CDiffW-1:0] dc1;
        logic signed [CDiffW-1:0] dc2;
        dc1 = CDiffW'({1'b0, color_i[1][chan_in]}) - CDiffW'({1'b0, color_i[0][chan_in]});
        dc2 = CDiffW'({1'b0, color_i[2][chan_in]}) - CDiffW'({1'b0, color_i[0][chan_in]});
        cprod_q[0]   <= CNumW'(dc1) * CNumW'(dy2_i);
        cprod_q[1]   <= CNumW'(dc2) * CNumW'(dy1_i);
        cprod_q[2]   <= CNumW'(dc2) * CNumW'(dx1_i);
        cprod_q[3]   <= CNumW'(dc1) * CNumW'(dx2_i);
      end
      for (int chan = 0; chan < 4; chan++) begin
        if (tok_i[TNumer+1+chan]) begin
          cnx_q[chan] <= cprod_q[0] - cprod_q[1];
          cny_q[chan] <= cprod_q[2] - cprod_q[3];
        end
      end
    end
  end

  // GRADIENT UNITS
  // g = (n*r + 2^(14+e)) >> (15+e), clamped. Stage 1 multiplies, stage 2
  // adds the rounding term, stage 3 shifts and clamps.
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
  // 24 by 32 bits.
  logic signed [ZNumW-1:0]    znum;
  logic                       zgrad_in;
  logic signed [SumW-1:0]     zhigh_q;
  logic signed [SumW-1:0]     zlow_q;
  logic signed [SumW-1:0]     zsum_q;
  logic [5:0]                 ze1_q;
  logic [5:0]                 ze2_q;
  logic signed [ZGradW-1:0]   zgx_q;
  logic signed [ZGradW-1:0]   zgy_q;

  assign zgrad_in = tok_i[TGrad] || tok_i[TGrad+1];
  assign znum     = tok_i[TGrad] ? znx_q : zny_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (zgrad_in) begin
        zhigh_q <= (SumW'($signed(znum[ZNumW-1:LowW])) * SumW'($signed({1'b0, r2_q}))) <<< LowW;
        zlow_q  <= SumW'($signed({1'b0, znum[LowW-1:0]})) * SumW'($signed({1'b0, r2_q}));
        ze1_q   <= e2_q;
      end
      zsum_q <= zhigh_q + zlow_q + round_term(ze1_q);
      ze2_q  <= ze1_q;
      if (tok_i[TGrad+2]) begin
        zgx_q <= clamp_z(grad_shift(zsum_q, ze2_q));
      end
      if (tok_i[TGrad+3]) begin
        zgy_q <= clamp_z(grad_shift(zsum_q, ze2_q));
      end
    end
  end

  // Color: one unit for gx and one for gy, a channel a cycle
  logic [1:0]              cgrad_chan;
  logic                    cgrad_in;
  logic signed [SumW-1:0]  cxprod_q;
  logic signed [SumW-1:0]  cyprod_q;
  logic signed [SumW-1:0]  cxsum_q;
  logic signed [SumW-1:0]  cysum_q;
  logic [5:0]              ce1_q;
  logic [5:0]              ce2_q;
  logic [3:0][CGradW-1:0]  cgx_q;
  logic [3:0][CGradW-1:0]  cgy_q;

  always_comb begin
    cgrad_chan = 2'd0;
    cgrad_in   = 1'b0;
    for (int chan = 0; chan < 4; chan++) begin
      if (tok_i[TGrad+chan]) begin
        cgrad_chan = 2'(chan);
        cgrad_in   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (cgrad_in) begin
        cxprod_q <= SumW'(cnx_q[cgrad_chan]) * SumW'($signed({1'b0, r2_q}));
        cyprod_q <= SumW'(cny_q[cgrad_chan]) * SumW'($signed({1'b0, r2_q}));
        ce1_q    <= e2_q;
      end
      cxsum_q <= cxprod_q + round_term(ce1_q);
      cysum_q <= cyprod_q + round_term(ce1_q);
      ce2_q   <= ce1_q;
      for (int chan = 0; chan < 4; chan++) begin
        if (tok_i[TGrad+2+chan]) begin
          cgx_q[chan] <= clamp_c(grad_shift(cxsum_q, ce2_q));
          cgy_q[chan] <= clamp_c(grad_shift(cysum_q, ce2_q));
        end
      end
    end
  end

  assign zgx_o = zgx_q;
  assign zgy_o = zgy_q;
  assign cgx_o = cgx_q;
  assign cgy_o = cgy_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Zero numerators follow their gradient through the two stages behind the products
  logic       zzero1_q;
  logic       zzero2_q;
  logic [1:0] czero1_q;
  logic [1:0] czero2_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (zgrad_in) begin
        zzero1_q <= (znum == '0);
      end
      zzero2_q <= zzero1_q;
      if (cgrad_in) begin
        czero1_q <= {cny_q[cgrad_chan] == '0, cnx_q[cgrad_chan] == '0};
      end
      czero2_q <= czero1_q;
    end
  end

  logic                      zgrad_out;
  logic                      cgrad_out;
  logic signed [ZGradW-1:0]  zgrad;
  logic [CGradW-1:0]         cgx_new;
  logic [CGradW-1:0]         cgy_new;

  assign zgrad_out = run_i && (tok_i[TGrad+2] || tok_i[TGrad+3]);
  assign cgrad_out = run_i && (tok_i[TGrad+2+:4] != '0);
  assign zgrad     = clamp_z(grad_shift(zsum_q, ze2_q));
  assign cgx_new   = clamp_c(grad_shift(cxsum_q, ce2_q));
  assign cgy_new   = clamp_c(grad_shift(cysum_q, ce2_q));

  a_one_numer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TNumer+:4]) && $onehot0(tok_i[TNumer+1+:4]));
  a_one_grad : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TGrad+:4]) && $onehot0(tok_i[TGrad+2+:4]));
  // The rounding term alone never reaches the result, so a constant plane has zero gradients
  a_zero_depth : assert property (@(posedge clk_i) disable iff (!rst_ni)
    zgrad_out && zzero2_q |-> zgrad == '0);
  a_zero_color : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cgrad_out |-> (!czero2_q[0] || (cgx_new == '0)) && (!czero2_q[1] || (cgy_new == '0)));
  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !run_i |=> $stable(zgx_o) && $stable(zgy_o) && $stable(cgx_o) && $stable(cgy_o));
`endif

endmodule
