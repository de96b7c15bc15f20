// Binary32 planes of rhw and of each attribute times rhw for a triangle.
module mdr_tri_persp
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  localparam int unsigned TOut   = 25,
  localparam int unsigned DiffW  = SubW + 1,
  localparam int unsigned Planes = MaxAttrs + 1
) (
  input  logic                          clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset only to disable themselves
  input  logic                          rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                          run_i,
  input  logic [TOut:0]                 tok_i,
  input  mdr_vertex_t [2:0]             vtx_i,
  input  logic                          swap_i,
  input  logic signed [DiffW-1:0]       dx1_i,
  input  logic signed [DiffW-1:0]       dy1_i,
  input  logic signed [DiffW-1:0]       dx2_i,
  input  logic signed [DiffW-1:0]       dy2_i,
  input  logic [31:0]                   r_i,
  input  logic [5:0]                    e_i,
  output mdr_persp_plane_t [Planes-1:0] plane_o
);

  // Offsets after the triangle was taken, as in mdr_tri_setup. The vertex
  // input is read at 0 to 2, the swap flag at 6, the differences at 15 and
  // the reciprocal at 14.
  localparam int unsigned TProd     = 0;   // q = a * rhw, one vertex a cycle
  localparam int unsigned TDiff     = 3;   // q1 - q0, then q2 - q0
  localparam int unsigned TSwap     = 6;
  localparam int unsigned TRecipOut = 14;
  localparam int unsigned TScale    = 15;
  localparam int unsigned TEngine   = 18;  // three planes per engine
  localparam int unsigned Engines   = 3;
  localparam int unsigned TResult   = TEngine + 3;

  typedef logic [Planes-1:0][31:0] plane_word_t;

  typedef struct packed {
    plane_word_t q0;
    plane_word_t dq1;
    plane_word_t dq2;
  } persp_hold_t;

  // VERTEX PRODUCTS
  // One multiplier per attribute plane, vertex k at offset k; the rhw plane
  // takes rhw itself.
  fp_raw_t [Planes-1:0]      qraw_q;
  plane_word_t               q_q [3];
  logic [1:0]                vtx_sel;
  logic [MaxAttrs-1:0][31:0] vtx_attr;
  logic [31:0]               vtx_rhw;

  always_comb begin
    vtx_sel = 2'd0;
    for (int vtx = 0; vtx < 3; vtx++) begin
      if (tok_i[TProd+vtx]) begin
        vtx_sel = 2'(vtx);
      end
    end
  end

  // Selected by case, so that no vertex index leaves the three
  always_comb begin
    unique case (vtx_sel)
      2'd1: begin
        vtx_attr = vtx_i[1].attr;
        vtx_rhw  = vtx_i[1].rhw;
      end
      2'd2: begin
        vtx_attr = vtx_i[2].attr;
        vtx_rhw  = vtx_i[2].rhw;
      end
      default: begin
        vtx_attr = vtx_i[0].attr;
        vtx_rhw  = vtx_i[0].rhw;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      for (int plane = 1; plane < Planes; plane++) begin
        qraw_q[plane] <= fp_mul_raw(vtx_attr[plane-1], vtx_rhw);
      end
      qraw_q[0] <= '0;
      for (int vtx = 0; vtx < 3; vtx++) begin
        if (tok_i[TProd+1+vtx]) begin
          q_q[vtx][0] <= vtx_i[vtx].rhw;
          for (int plane = 1; plane < Planes; plane++) begin
            q_q[vtx][plane] <= fp_round(qraw_q[plane]);
          end
        end
      end
    end
  end

  // DIFFERENCES
  fp_raw_t [Planes-1:0] draw_q;
  plane_word_t          dq1_q;
  plane_word_t          dq2_q;
  plane_word_t          q0_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      for (int plane = 0; plane < Planes; plane++) begin
        draw_q[plane] <= fp_sub_raw(tok_i[TDiff] ? q_q[1][plane] : q_q[2][plane], q_q[0][plane]);
      end
      if (tok_i[TDiff+1]) begin
        q0_q <= q_q[0];
        for (int plane = 0; plane < Planes; plane++) begin
          dq1_q[plane] <= fp_round(draw_q[plane]);
        end
      end
      if (tok_i[TDiff+2]) begin
        for (int plane = 0; plane < Planes; plane++) begin
          dq2_q[plane] <= fp_round(draw_q[plane]);
        end
      end
    end
  end

  // RELAYS
  // Swapped at 6, copied at 10, 14, 17 for the engines and 21 for the record
  persp_hold_t hold_a_q;
  persp_hold_t hold_b_q;
  persp_hold_t hold_c_q;
  persp_hold_t hold_d_q;
  plane_word_t q0_out_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (tok_i[TSwap]) begin
        hold_a_q.q0  <= q0_q;
        hold_a_q.dq1 <= swap_i ? dq2_q : dq1_q;
        hold_a_q.dq2 <= swap_i ? dq1_q : dq2_q;
      end
      if (tok_i[TSwap+4]) begin
        hold_b_q <= hold_a_q;
      end
      if (tok_i[TSwap+8]) begin
        hold_c_q <= hold_b_q;
      end
      if (tok_i[TEngine-1]) begin
        hold_d_q <= hold_c_q;
      end
      if (tok_i[TResult]) begin
        q0_out_q <= hold_d_q.q0;
      end
    end
  end

  // PLANE SCALE
  // 1/area2 = r * 2^(-31-e). The four products with the vertex differences
  // turn the value differences into gradients:
  // gx = dq1*dy2/area2 - dq2*dy1/area2, gy = dq2*dx1/area2 - dq1*dx2/area2.
  logic [31:0]   inv_q;
  fp_raw_t [3:0] scale_raw_q;
  logic [3:0][31:0] scale_q;

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      if (tok_i[TRecipOut]) begin
        fp_raw_t raw;
        raw      = '0;
        raw.exp  = FpExpW'(15) - FpExpW'(signed'({1'b0, e_i}));
        raw.mant = FpRawW'(r_i);
        inv_q <= fp_round(raw);
      end
      if (tok_i[TScale]) begin
        scale_raw_q[0] <= fp_mul_int_raw(inv_q, 24'(dy2_i));
        scale_raw_q[1] <= fp_mul_int_raw(inv_q, -24'(dy1_i));
        scale_raw_q[2] <= fp_mul_int_raw(inv_q, -24'(dx2_i));
        scale_raw_q[3] <= fp_mul_int_raw(inv_q, 24'(dx1_i));
      end
      if (tok_i[TScale+1]) begin
        for (int term = 0; term < 4; term++) begin
          scale_q[term] <= fp_round(scale_raw_q[term]);
        end
      end
    end
  end

  // ENGINES
  // Engine j takes plane 3j + p at offset TEngine + p: four products, their
  // rounding, two sums and their rounding.
  logic [1:0]  eng_phase;

  always_comb begin
    eng_phase = 2'd0;
    for (int phase = 0; phase < 3; phase++) begin
      if (tok_i[TEngine+phase]) begin
        eng_phase = 2'(phase);
      end
    end
  end

  logic [Planes-1:0][31:0] grad_x_q;
  logic [Planes-1:0][31:0] grad_y_q;

  for (genvar eng = 0; eng < Engines; eng++) begin : g_engine
    fp_raw_t [3:0]    prod_raw_q;
    logic [3:0][31:0] prod_q;
    fp_raw_t [1:0]    sum_raw_q;
    logic [31:0]      dq1;
    logic [31:0]      dq2;

    // Selected by case, so that every plane index stays within the nine
    always_comb begin
      unique case (eng_phase)
        2'd1: begin
          dq1 = hold_d_q.dq1[3*eng+1];
          dq2 = hold_d_q.dq2[3*eng+1];
        end
        2'd2: begin
          dq1 = hold_d_q.dq1[3*eng+2];
          dq2 = hold_d_q.dq2[3*eng+2];
        end
        default: begin
          dq1 = hold_d_q.dq1[3*eng];
          dq2 = hold_d_q.dq2[3*eng];
        end
      endcase
    end

    always_ff @(posedge clk_i) begin
      if (run_i) begin
        prod_raw_q[0] <= fp_mul_raw(dq1, scale_q[0]);
        prod_raw_q[1] <= fp_mul_raw(dq2, scale_q[1]);
        prod_raw_q[2] <= fp_mul_raw(dq2, scale_q[3]);
        prod_raw_q[3] <= fp_mul_raw(dq1, scale_q[2]);
        for (int term = 0; term < 4; term++) begin
          prod_q[term] <= fp_round(prod_raw_q[term]);
        end
        sum_raw_q[0] <= fp_add_raw(prod_q[0], prod_q[1]);
        sum_raw_q[1] <= fp_add_raw(prod_q[2], prod_q[3]);
        for (int phase = 0; phase < 3; phase++) begin
          if (tok_i[TResult+phase]) begin
            grad_x_q[3*eng+phase] <= fp_round(sum_raw_q[0]);
            grad_y_q[3*eng+phase] <= fp_round(sum_raw_q[1]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int plane = 0; plane < Planes; plane++) begin
      plane_o[plane].v0 = q0_out_q[plane];
      plane_o[plane].gx = grad_x_q[plane];
      plane_o[plane].gy = grad_y_q[plane];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A plane whose value is the same at the three vertices enters an engine with zero differences
  // and leaves it with zero gradients. The flags follow the engine's three stages.
  function automatic logic fp_zero(input logic [31:0] value);
    return (value & 32'h7FFF_FFFF) == '0;
  endfunction

  logic [Engines-1:0] flat_in;
  logic [Engines-1:0] flat1_q;
  logic [Engines-1:0] flat2_q;
  logic [Engines-1:0] flat3_q;
  logic [Engines-1:0] flat_ok;

  for (genvar eng = 0; eng < Engines; eng++) begin : g_check
    assign flat_in[eng] = fp_zero(g_engine[eng].dq1) && fp_zero(g_engine[eng].dq2);
    assign flat_ok[eng] = !flat3_q[eng] ||
                          (fp_zero(fp_round(g_engine[eng].sum_raw_q[0])) &&
                           fp_zero(fp_round(g_engine[eng].sum_raw_q[1])));
  end

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      flat1_q <= flat_in;
      flat2_q <= flat1_q;
      flat3_q <= flat2_q;
    end
  end

  logic grad_out;

  assign grad_out = run_i && (tok_i[TResult+:3] != '0);

  a_one_vertex : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TProd+:3]) && $onehot0(tok_i[TProd+1+:3]));
  a_one_phase : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(tok_i[TEngine+:3]) && $onehot0(tok_i[TResult+:3]));
  a_one_diff : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tok_i[TDiff+1] && tok_i[TDiff+2]));
  a_flat_plane : assert property (@(posedge clk_i) disable iff (!rst_ni)
    grad_out |-> &flat_ok);
  a_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !run_i |=> $stable(plane_o));
`endif

endmodule
