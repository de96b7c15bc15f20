// Line setup front end: reads the held primitive slot by slot, with the cull and edge order of an outline triangle.
module mdr_line_front
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  parameter int unsigned  Tags    = 8,    // a power of two
  parameter int unsigned  DqSlots = 12,
  localparam int unsigned TagW    = $clog2(Tags),
  localparam int unsigned DqW     = $clog2(DqSlots),
  localparam int unsigned Lanes   = 3,    // perspective planes of one slot
  localparam int unsigned AreaW   = 2 * SubW + 2
) (
  input  logic                     clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                     abort_i,

  input  logic                     prim_valid_i,
  output logic                     prim_ready_o,
  input  mdr_prim_t                prim_i,

  // Record credits
  input  logic                     credit_i,
  output logic                     admit_o,

  // Area products of a triangle, formed by stage 1 from these differences
  output logic                     area_cycle_o,
  output logic signed [SubW:0]     d1x_o,
  output logic signed [SubW:0]     d1y_o,
  output logic signed [SubW:0]     d2x_o,
  output logic signed [SubW:0]     d2y_o,
  input  logic signed [AreaW-1:0]  area_p1_i,
  input  logic signed [AreaW-1:0]  area_p2_i,

  // Slot toward stage 1
  output logic                     issue_o,
  output logic                     first_o,
  output logic                     last_o,
  output logic                     reject_o,    // a line outside the guard band
  output logic                     zero_o,      // a line of zero length
  output logic [1:0]               group_o,
  output logic                     prim_last_o,
  output logic                     emit_o,
  output logic                     cont_o,
  output logic                     point_o,
  output logic                     smooth_o,
  output logic                     shade_ext_o,
  output logic [3:0]               nplanes_o,
  output logic [DrawIdxW-1:0]      draw_idx_o,
  output logic [TagW-1:0]          tag_o,
  output logic [DqW-1:0]           dq_idx_o,
  output logic signed [SubW-1:0]   x0_o,
  output logic signed [SubW-1:0]   y0_o,
  output logic signed [SubW-1:0]   x1_o,
  output logic signed [SubW-1:0]   y1_o,
  output logic [11:0]              half_o,
  output logic [ZW-1:0]            z0_o,
  output logic [ZW-1:0]            z1_o,
  output logic [3:0][31:0]         value0_o,    // four colors, or three plane values and rhw
  output logic [3:0][31:0]         value1_o,
  output logic signed [8:0]        persp_shift_o,   // rhw of the line times 2^persp_shift_o

  // Triangle drops, decided in the cull cycle
  output logic                     tri_reject_o,
  output logic                     tri_cull_o,
  output logic                     idle_o
);

  localparam int signed GuardMax = GuardBand * 256;

  // Half of a width or size, at least 1. The field holds 12 bits, so wider values saturate.
  function automatic logic [11:0] half_size(input logic [15:0] size);
    if (size < 16'd2) begin
      return 12'd1;
    end
    if (size >= 16'h2000) begin
      return 12'hfff;
    end
    return 12'(size >> 1);
  endfunction

  function automatic logic in_guard(input logic [31:0] coord);
    return ($signed(coord) >= -GuardMax) && ($signed(coord) <= GuardMax);
  endfunction

  function automatic logic signed [SubW-1:0] snap(input logic [31:0] coord);
    logic [31:0] sum;
    sum = coord + 32'd8;
    return SubW'($signed(sum) >>> 4);
  endfunction

  function automatic mdr_vertex_t vertex_of(input mdr_vertex_t [2:0] verts, input logic [1:0] index);
    return (index == 2'd2) ? verts[2] : (index == 2'd1) ? verts[1] : verts[0];
  endfunction

  // Plane 0 is rhw, plane p > 0 is attribute p - 1
  function automatic logic [31:0] plane_value(input logic [MaxAttrs-1:0][31:0] attr,
                                               input logic [3:0]               plane);
    logic [31:0] value;
    value = FpOne;
    for (int unsigned a = 0; a < MaxAttrs; a++) begin
      if (plane == 4'(a + 1)) begin
        value = attr[a];
      end
    end
    return value;
  endfunction

  // Out of reset only after the first clock, so that no ready is high in reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // STATE
  // The primitive stays at the port until its last slot has left, and is held
  // once, by primitive assembly. The ready comes from a register set a slot
  // ahead. A primitive whose later slots carry planes, and a point of one slot,
  // take one more cycle after the last slot to give the record store a cycle
  // without writes, in which it reads.
  typedef enum logic [2:0] {
    FrIdle,
    FrArea,
    FrCull,
    FrIssue,
    FrAck
  } front_e;

  front_e          front_q;
  logic [1:0]      group_q;
  logic            ack_q;          // the last slot leaves now, with the ready
  logic            abort_q;        // taken during an abort, answered with an empty token
  logic            none_job_q;     // one empty token only
  logic            swap_q;
  logic [2:0]      edge_todo_q;    // edges still to issue, in edge order
  logic            edge_any_q;     // an edge was issued for this triangle
  logic [TagW-1:0] tag_q;          // record of the line being issued
  logic [TagW-1:0] next_tag_q;
  logic [DqW-1:0]  dq_ptr_q;
  logic            start;
  logic            issue_state;
  logic            issue;
  logic            admit;
  logic            tri_mode;
  logic            cur_abort;

  assign prim_ready_o = live_q && ((front_q == FrAck) || ack_q);
  assign start        = live_q && prim_valid_i && (front_q == FrIdle);
  assign tri_mode     = (prim_i.kind == PrimTri);
  assign cur_abort    = (front_q == FrIdle) ? abort_i : abort_q;
  assign issue_state  = (front_q == FrIssue) || (start && !tri_mode);
  assign issue        = issue_state && ((group_q != '0) || credit_i);
  assign admit        = issue && (group_q == '0);

  // Outline triangle: snapped differences, area products, then sign, cull and edges.
  // The products are formed by the multipliers of stage 1, which no slot uses
  // in the area cycle.
  logic signed [SubW-1:0]   tri_x [3];
  logic signed [SubW-1:0]   tri_y [3];
  logic [2:0]               tri_inside;
  logic signed [SubW:0]     d1x_q;
  logic signed [SubW:0]     d1y_q;
  logic signed [SubW:0]     d2x_q;
  logic signed [SubW:0]     d2y_q;
  logic                     tri_inside_q;
  logic signed [2*SubW+2:0] area2;
  logic                     area_front;
  logic                     area_culled;

  always_comb begin
    for (int unsigned v = 0; v < 3; v++) begin
      tri_x[v]      = snap(prim_i.v[v].x);
      tri_y[v]      = snap(prim_i.v[v].y);
      tri_inside[v] = in_guard(prim_i.v[v].x) && in_guard(prim_i.v[v].y);
    end
  end

  assign area2       = (AreaW+1)'(area_p1_i) - (AreaW+1)'(area_p2_i);
  assign area_front  = prim_i.state.front_cw ? (area2 < 0) : (area2 > 0);
  assign area_culled = ((prim_i.state.cull == CullBack) && !area_front) ||
                       ((prim_i.state.cull == CullFront) && area_front);

  always_ff @(posedge clk_i) begin
    if (start && tri_mode) begin
      d1x_q        <= (SubW+1)'(tri_x[1]) - (SubW+1)'(tri_x[0]);
      d1y_q        <= (SubW+1)'(tri_y[1]) - (SubW+1)'(tri_y[0]);
      d2x_q        <= (SubW+1)'(tri_x[2]) - (SubW+1)'(tri_x[0]);
      d2y_q        <= (SubW+1)'(tri_y[2]) - (SubW+1)'(tri_y[0]);
      tri_inside_q <= &tri_inside;
    end
  end

  // Current edge, or the line itself
  logic [1:0]  edge_sel;
  logic [1:0]  vert_a;
  logic [1:0]  vert_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // Edge flags are read from the triangle directly
  mdr_vertex_t va;
  mdr_vertex_t vb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        job_point;
  logic        line_inside;
  logic        line_zero;
  logic        job_emit;

  always_comb begin
    edge_sel = edge_todo_q[0] ? 2'd0 : edge_todo_q[1] ? 2'd1 : 2'd2;
    if (!tri_mode) begin
      vert_a = 2'd0;
      vert_b = (prim_i.kind == PrimPoint) ? 2'd0 : 2'd1;
    end else begin
      // After the swap the edges are (v0, v2), (v2, v1), (v1, v0)
      unique case (edge_sel)
        2'd0: begin
          vert_a = 2'd0;
          vert_b = swap_q ? 2'd2 : 2'd1;
        end
        2'd1: begin
          vert_a = swap_q ? 2'd2 : 2'd1;
          vert_b = swap_q ? 2'd1 : 2'd2;
        end
        default: begin
          vert_a = swap_q ? 2'd1 : 2'd2;
          vert_b = 2'd0;
        end
      endcase
    end
    va = vertex_of(prim_i.v, vert_a);
    vb = vertex_of(prim_i.v, vert_b);
  end

  assign job_point   = (prim_i.kind == PrimPoint);
  assign line_inside = in_guard(va.x) && in_guard(va.y) && in_guard(vb.x) && in_guard(vb.y);
  assign line_zero   = !job_point && (snap(va.x) == snap(vb.x)) && (snap(va.y) == snap(vb.y));
  assign job_emit    = !(tri_mode && none_job_q) && !cur_abort &&
                       (tri_mode || (line_inside && !line_zero));

  // Slots of the current line. A line takes at least two, one for each axis of
  // its gradients, and a point only those its planes need. The count ignores the
  // drop tests, whose compares are too slow for the state update.
  logic [1:0] groups;
  logic [1:0] plane_groups;
  logic       slot_last;
  logic       job_last;
  logic [3:0] planes;

  assign planes       = 4'd1 + prim_i.state.attr_count;
  assign plane_groups = !prim_i.state.shade_ext ? 2'd1 :
                        (planes <= 4'd3) ? 2'd1 : (planes <= 4'd6) ? 2'd2 : 2'd3;
  assign groups       = job_point ? plane_groups :
                        (plane_groups == 2'd1) ? 2'd2 : plane_groups;
  assign slot_last    = (group_q == groups - 2'd1);
  assign job_last     = !tri_mode || none_job_q || ((edge_todo_q & ~(3'b001 << edge_sel)) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q     <= FrIdle;
      group_q     <= '0;
      ack_q       <= 1'b0;
      abort_q     <= 1'b0;
      none_job_q  <= 1'b0;
      swap_q      <= 1'b0;
      edge_todo_q <= '0;
      edge_any_q  <= 1'b0;
      tag_q       <= '0;
      next_tag_q  <= '0;
      dq_ptr_q    <= '0;
    end else begin
      if (admit) begin
        tag_q      <= next_tag_q;
        next_tag_q <= next_tag_q + 1'b1;
      end
      if (issue) begin
        dq_ptr_q <= (dq_ptr_q == DqW'(DqSlots - 1)) ? '0 : dq_ptr_q + 1'b1;
      end
      ack_q <= issue && !slot_last && (group_q + 2'd1 == groups - 2'd1) && job_last &&
               (plane_groups == 2'd1);

      unique case (front_q)
        FrIdle: begin
          group_q <= '0;
          if (start && tri_mode) begin
            abort_q     <= abort_i;
            none_job_q  <= abort_i;
            edge_todo_q <= '0;
            edge_any_q  <= 1'b0;
            front_q     <= abort_i ? FrIssue : FrArea;
          end else if (issue) begin
            abort_q <= abort_i;
            group_q <= slot_last ? 2'd0 : 2'd1;
            front_q <= slot_last ? FrAck : FrIssue;
          end
        end
        FrArea: begin
          front_q <= FrCull;
        end
        FrCull: begin
          swap_q      <= area2 < 0;
          edge_todo_q <= {prim_i.v[area2 < 0 ? 1 : 2].edge_flag,
                          prim_i.v[area2 < 0 ? 2 : 1].edge_flag,
                          prim_i.v[0].edge_flag};
          none_job_q  <= !tri_inside_q || (area2 == 0) || area_culled ||
                         !(prim_i.v[0].edge_flag || prim_i.v[1].edge_flag || prim_i.v[2].edge_flag);
          front_q     <= FrIssue;
        end
        FrIssue: begin
          if (issue) begin
            group_q <= slot_last ? 2'd0 : group_q + 1'b1;
            if (slot_last && tri_mode) begin
              edge_todo_q[edge_sel] <= 1'b0;
              edge_any_q            <= 1'b1;
            end
            if (slot_last && job_last) begin
              front_q <= ack_q ? FrIdle : FrAck;
            end
          end
        end
        FrAck: begin
          front_q <= FrIdle;
        end
        default: begin
          front_q <= FrIdle;
        end
      endcase
    end
  end


  // TRIANGLE DROPS
  assign tri_reject_o = !abort_i && !abort_q && (front_q == FrCull) && !tri_inside_q;
  assign tri_cull_o   = !abort_i && !abort_q &&
                        (front_q == FrCull) && tri_inside_q && ((area2 == 0) || area_culled);

  // SLOT
  assign issue_o      = issue;
  assign admit_o      = admit;
  assign area_cycle_o = (front_q == FrArea);
  assign d1x_o        = d1x_q;
  assign d1y_o        = d1y_q;
  assign d2x_o        = d2x_q;
  assign d2y_o        = d2y_q;
  assign idle_o       = (front_q == FrIdle);

  assign first_o     = (group_q == '0);
  assign last_o      = slot_last;
  assign reject_o    = !tri_mode && !abort_i && !cur_abort && !line_inside;
  assign zero_o      = !tri_mode && !abort_i && !cur_abort && line_inside && line_zero;
  assign group_o     = group_q;
  assign prim_last_o = job_last;
  assign emit_o      = job_emit;
  assign cont_o      = prim_i.strip_cont || (tri_mode && edge_any_q);
  assign point_o     = job_point;
  assign smooth_o    = !job_point && (prim_i.state.line_mode == LineSmooth);
  assign shade_ext_o = prim_i.state.shade_ext;
  assign nplanes_o   = prim_i.state.shade_ext ? planes : 4'd0;
  assign draw_idx_o  = prim_i.draw_idx;
  assign tag_o       = (group_q == '0) ? next_tag_q : tag_q;
  assign dq_idx_o    = dq_ptr_q;
  assign x0_o        = snap(va.x);
  assign y0_o        = snap(va.y);
  assign x1_o        = snap(vb.x);
  assign y1_o        = snap(vb.y);
  assign z0_o        = va.z;
  assign z1_o        = vb.z;

  // Perspective scale from the rhw of the two ends, which are one vertex for a point
  logic       rhw_b_top;
  logic [7:0] rhw_top;
  logic [7:0] rhw_bottom;

  assign rhw_b_top     = vb.rhw[30:23] > va.rhw[30:23];
  assign rhw_top       = rhw_b_top ? vb.rhw[30:23] : va.rhw[30:23];
  assign rhw_bottom    = rhw_b_top ? va.rhw[30:23] : vb.rhw[30:23];
  assign persp_shift_o = fp_persp_shift(rhw_top, rhw_bottom);

  always_comb begin
    if (prim_i.state.shade_ext) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        value0_o[j] = plane_value(va.attr, 4'(3 * group_q + 2'(j)));
        value1_o[j] = plane_value(vb.attr, 4'(3 * group_q + 2'(j)));
      end
      value0_o[3] = va.rhw;
      value1_o[3] = vb.rhw;
    end else begin
      for (int unsigned c = 0; c < 4; c++) begin
        value0_o[c] = va.attr[c];
        value1_o[c] = vb.attr[c];
      end
    end
    if (job_point) begin
      half_o = half_size(prim_i.state.point_size);
    end else if (prim_i.state.line_mode == LineAliased) begin
      half_o = 12'd8;
    end else begin
      half_o = half_size(prim_i.state.line_width);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_prim_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_i |-> !prim_i.eop);
  a_prim_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (front_q != FrIdle) |-> prim_valid_i && $stable(prim_i));
  a_admit_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit |-> credit_i);
  a_ack_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_q |-> issue && slot_last && job_last);
  a_group_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> group_q < groups);
`endif

endmodule

