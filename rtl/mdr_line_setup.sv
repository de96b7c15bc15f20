// Line setup: lines, points and outline triangles into setup records with edges for binning.
module mdr_line_setup
  import mdr_pkg::*;
  import mdr_fp_pkg::*;
#(
  parameter mdr_cfg_t    Cfg       = MdrDefaultCfg,
  parameter int unsigned WaitDepth = 16   // slots waiting for their reciprocal, a power of two
) (
  input  logic           clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic           abort_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the target size is used here
  input  mdr_pass_t      pass_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic           prim_valid_i,
  output logic           prim_ready_o,
  input  mdr_prim_t      prim_i,

  output logic           rec_valid_o,
  input  logic           rec_ready_i,
  output mdr_setup_rec_t rec_o,

  output logic           reject_o,
  output logic           cull_o,
  output logic           idle_o
);

  localparam int unsigned PlanesPerSlot = 3;
  localparam int unsigned RecipDepth    = WaitDepth + 4;   // four more wait in flops
  localparam int unsigned LW            = 43;          // DX*DX + DY*DY
  localparam int unsigned CountW        = 16;
  localparam int signed   GuardMax      = GuardBand * 256;

  // SLOT
  // A line is carried as one to three slots, each with three perspective planes.
  typedef struct packed {
    logic                       first;     // first slot of the line: header, geometry, z, color
    logic                       last;      // last slot of the line
    logic [1:0]                 group;     // planes 3*group to 3*group+2
    logic                       prim_last;
    logic                       emit;      // a record, else an empty token
    logic                       cont;      // stipple continues from the line before
    logic                       point;
    logic                       smooth;
    logic                       shade_ext;
    logic [3:0]                 attr_count;
    logic [DrawIdxW-1:0]        draw_idx;
    logic signed [SubW-1:0]     x0;
    logic signed [SubW-1:0]     y0;
    logic signed [SubW-1:0]     x1;
    logic signed [SubW-1:0]     y1;
    logic [11:0]                half;      // half width or half size
    logic [ZW-1:0]              z0;
    logic [ZW-1:0]              z1;
    logic [3:0][31:0]           color0;
    logic [3:0][31:0]           color1;
    logic [PlanesPerSlot-1:0][31:0] value0;
    logic [PlanesPerSlot-1:0][31:0] value1;
    logic [31:0]                rhw0;
    logic [31:0]                rhw1;
  } slot_t;

  // Slot after the first stages, waiting for the reciprocal
  typedef struct packed {
    logic                       first;
    logic                       last;
    logic [1:0]                 group;
    logic                       prim_last;
    logic                       emit;
    logic                       point;
    logic                       smooth;
    logic                       shade_ext;
    logic [3:0]                 attr_count;
    logic [DrawIdxW-1:0]        draw_idx;
    logic signed [SubW-1:0]     x0;
    logic signed [SubW-1:0]     y0;
    logic signed [SubW-1:0]     x1;
    logic signed [SubW-1:0]     y1;
    logic signed [SubW:0]       dx;
    logic signed [SubW:0]       dy;
    logic                       x_major;
    logic [11:0]                half;
    logic [CountW-1:0]          s0;
    logic [ZW-1:0]              z0;
    logic signed [ZW:0]         dz;
    logic                       flat;
    logic [3:0][7:0]            c0;
    logic [3:0][8:0]            dc;
    logic [LW-1:0]              len2;
    logic [PlanesPerSlot-1:0][31:0] q0;
    logic [PlanesPerSlot-1:0][31:0] dq;
  } wait_t;

  // Gouraud channel from binary32: floor(f * 255 + 1/2), clamped to 0..255
  function automatic logic [7:0] unorm8(input logic [31:0] f);
    logic [7:0]  expo;
    logic [31:0] scaled;
    logic [7:0]  shift;
    expo   = f[30:23];
    scaled = ({8'd0, 1'b1, f[22:0]} << 8) - {8'd0, 1'b1, f[22:0]};
    shift  = 8'd150 - expo;
    if ((expo == 8'hff && f[22:0] != '0) || f[31] || expo == 8'd0) begin
      return 8'd0;
    end
    if (expo >= 8'd127) begin
      return 8'd255;
    end
    if (shift > 8'd32) begin
      return 8'd0;
    end
    return 8'(({1'b0, scaled} + (33'd1 << (shift - 8'd1))) >> shift);
  endfunction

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

  // Difference widened to the product width, so that the product keeps every bit
  function automatic logic signed [2*SubW+1:0] tri_d(input logic signed [SubW-1:0] a,
                                                      input logic signed [SubW-1:0] b);
    return (2*SubW+2)'(a) - (2*SubW+2)'(b);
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

  // FRONT END
  typedef enum logic [1:0] {
    FrIdle,
    FrArea,
    FrCull,
    FrIssue
  } front_e;

  front_e      front_q;
  logic [2:0]  cull_pending_q;
  logic        back_cull;
  logic        back_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  // End-of-pass markers never come here
  mdr_prim_t   cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        cur_abort_q;    // taken during an abort, answered with an empty token
  logic        front_stall;
  logic        issue;          // a slot leaves the front end
  logic        take_prim;

  assign prim_ready_o = live_q && (front_q == FrIdle);
  assign take_prim    = prim_valid_i && prim_ready_o;

  // Snapped triangle vertices and guard band
  logic signed [SubW-1:0] tri_x [3];
  logic signed [SubW-1:0] tri_y [3];
  logic [2:0]             tri_inside;

  always_comb begin
    for (int unsigned v = 0; v < 3; v++) begin
      tri_x[v]      = snap(cur_q.v[v].x);
      tri_y[v]      = snap(cur_q.v[v].y);
      tri_inside[v] = in_guard(cur_q.v[v].x) && in_guard(cur_q.v[v].y);
    end
  end

  // Outline triangle: area products, then sign, cull and edge selection
  logic signed [2*SubW+1:0] area_p1_q;
  logic signed [2*SubW+1:0] area_p2_q;
  logic                     tri_inside_q;
  logic signed [2*SubW+2:0] area2;
  logic                     area_front;
  logic                     area_culled;
  logic                     swap_q;
  logic [2:0]               edge_todo_q;   // edges still to issue, in edge order
  logic                     edge_any_q;    // an edge was issued for this triangle
  logic                     none_job_q;    // one empty token only
  logic                     tri_mode;

  assign tri_mode    = (cur_q.kind == PrimTri);
  assign area2       = (2*SubW+3)'(area_p1_q) - (2*SubW+3)'(area_p2_q);
  assign area_front  = cur_q.state.front_cw ? (area2 < 0) : (area2 > 0);
  assign area_culled = ((cur_q.state.cull == CullBack) && !area_front) ||
                       ((cur_q.state.cull == CullFront) && area_front);

  always_ff @(posedge clk_i) begin
    if (front_q == FrArea) begin
      area_p1_q    <= tri_d(tri_x[1], tri_x[0]) * tri_d(tri_y[2], tri_y[0]);
      area_p2_q    <= tri_d(tri_x[2], tri_x[0]) * tri_d(tri_y[1], tri_y[0]);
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
  logic        line_inside;
  logic        line_zero;
  logic        job_point;
  logic        job_emit;

  always_comb begin
    edge_sel = edge_todo_q[0] ? 2'd0 : edge_todo_q[1] ? 2'd1 : 2'd2;
    if (!tri_mode) begin
      vert_a = 2'd0;
      vert_b = (cur_q.kind == PrimPoint) ? 2'd0 : 2'd1;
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
    va = cur_q.v[vert_a];
    vb = cur_q.v[vert_b];
  end

  assign job_point   = (cur_q.kind == PrimPoint);
  assign line_inside = in_guard(va.x) && in_guard(va.y) && in_guard(vb.x) && in_guard(vb.y);
  assign line_zero   = !job_point && (snap(va.x) == snap(vb.x)) && (snap(va.y) == snap(vb.y));
  assign job_emit    = !none_job_q && !cur_abort_q && (tri_mode || (line_inside && !line_zero));

  // Slots of the current job
  logic [1:0] group_q;
  logic [1:0] groups;
  logic       slot_last;
  logic       job_last;
  logic [3:0] planes;

  assign planes    = 4'd1 + cur_q.state.attr_count;
  assign groups    = !cur_q.state.shade_ext ? 2'd1 :
                     (planes <= 4'd3) ? 2'd1 : (planes <= 4'd6) ? 2'd2 : 2'd3;
  assign slot_last = (group_q == groups - 2'd1);
  assign job_last  = !tri_mode || none_job_q || ((edge_todo_q & ~(3'b001 << edge_sel)) == '0);
  assign issue     = (front_q == FrIssue) && !front_stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= FrIdle;
      group_q <= '0;
    end else begin
      unique case (front_q)
        FrIdle: begin
          group_q <= '0;
          if (take_prim) begin
            front_q <= (prim_i.kind == PrimTri && !abort_i) ? FrArea : FrIssue;
          end
        end
        FrArea: begin
          front_q <= FrCull;
        end
        FrCull: begin
          front_q <= FrIssue;
        end
        FrIssue: begin
          if (issue) begin
            group_q <= slot_last ? 2'd0 : group_q + 1'b1;
            if (slot_last && job_last) begin
              front_q <= FrIdle;
            end
          end
        end
        default: begin
          front_q <= FrIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_prim) begin
      cur_q       <= prim_i;
      cur_abort_q <= abort_i;
      none_job_q  <= abort_i;
      edge_todo_q <= 3'b000;
      edge_any_q  <= 1'b0;
    end else if (front_q == FrCull) begin
      swap_q      <= area2 < 0;
      edge_todo_q <= {cur_q.v[area2 < 0 ? 1 : 2].edge_flag,
                      cur_q.v[area2 < 0 ? 2 : 1].edge_flag,
                      cur_q.v[0].edge_flag};
      none_job_q  <= !tri_inside_q || (area2 == 0) || area_culled ||
                     !(cur_q.v[0].edge_flag || cur_q.v[1].edge_flag || cur_q.v[2].edge_flag);
    end else if (issue && slot_last && tri_mode) begin
      edge_todo_q[edge_sel] <= 1'b0;
      edge_any_q            <= 1'b1;
    end
  end

  // A front-end drop and a back-end drop can fall in one cycle, so drops are
  // counted here and sent out one pulse a cycle.
  logic       front_cull;
  logic [2:0] cull_total;

  assign front_cull = !abort_i && !cur_abort_q &&
                      (((front_q == FrCull) && tri_inside_q && ((area2 == 0) || area_culled)) ||
                       (issue && group_q == '0 && !tri_mode && line_inside && line_zero));
  assign cull_total = cull_pending_q + {2'b00, front_cull} + {2'b00, back_cull};

  // Drop counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_o       <= 1'b0;
      cull_o         <= 1'b0;
      cull_pending_q <= '0;
    end else begin
      reject_o <= !abort_i && !cur_abort_q &&
                  (((front_q == FrCull) && !tri_inside_q) ||
                   (issue && group_q == '0 && !tri_mode && !line_inside));
      cull_o   <= (cull_total != '0);
      cull_pending_q <= (cull_total != '0) ? cull_total - 1'b1 : '0;
    end
  end

  // Slot contents
  slot_t slot_new;

  // Plane 0 is rhw with the value one, plane p > 0 is attribute p - 1. The
  // planes are padded to every value of 3*group + j so that no index leaves them.
  localparam int unsigned PlaneW = 4;

  typedef logic [2**PlaneW-1:0][31:0] plane_values_t;

  function automatic plane_values_t plane_values(input logic [MaxAttrs-1:0][31:0] attr);
    plane_values_t values;
    values    = '0;
    values[0] = FpOne;
    for (int unsigned p = 1; p <= MaxAttrs; p++) begin
      values[p] = attr[p-1];
    end
    return values;
  endfunction

  plane_values_t va_planes;
  plane_values_t vb_planes;

  assign va_planes = plane_values(va.attr);
  assign vb_planes = plane_values(vb.attr);

  always_comb begin
    slot_new            = '0;
    slot_new.first      = (group_q == '0);
    slot_new.last       = slot_last;
    slot_new.group      = group_q;
    slot_new.prim_last  = job_last;
    slot_new.emit       = job_emit;
    slot_new.cont       = tri_mode ? edge_any_q : cur_q.strip_cont;
    slot_new.point      = job_point;
    slot_new.smooth     = !job_point && (cur_q.state.line_mode == LineSmooth);
    slot_new.shade_ext  = cur_q.state.shade_ext;
    slot_new.attr_count = cur_q.state.attr_count;
    slot_new.draw_idx   = cur_q.draw_idx;
    slot_new.x0         = snap(va.x);
    slot_new.y0         = snap(va.y);
    slot_new.x1         = snap(vb.x);
    slot_new.y1         = snap(vb.y);
    slot_new.z0         = va.z;
    slot_new.z1         = vb.z;
    slot_new.rhw0       = va.rhw;
    slot_new.rhw1       = vb.rhw;
    for (int unsigned c = 0; c < 4; c++) begin
      slot_new.color0[c] = va.attr[c];
      slot_new.color1[c] = vb.attr[c];
    end
    for (int unsigned j = 0; j < PlanesPerSlot; j++) begin
      slot_new.value0[j] = va_planes[PlaneW'(3 * group_q) + PlaneW'(j)];
      slot_new.value1[j] = vb_planes[PlaneW'(3 * group_q) + PlaneW'(j)];
    end
    if (job_point) begin
      slot_new.half = half_size(cur_q.state.point_size);
    end else if (cur_q.state.line_mode == LineAliased) begin
      slot_new.half = 12'd8;
    end else begin
      slot_new.half = half_size(cur_q.state.line_width);
    end
  end

  // FIRST STAGES
  // s1: differences, channels and plane values; s2: squares and plane deltas;
  // s3: squared length, then into the wait queue with a reciprocal request.
  logic  s1_valid_q;
  slot_t s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (!front_stall) begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q <= slot_new;
    end
  end

  // Stage 1
  logic signed [SubW:0]    s1_dx;
  logic signed [SubW:0]    s1_dy;
  logic [SubW:0]           s1_adx;
  logic [SubW:0]           s1_ady;
  logic                    s1_x_major;
  logic [CountW-1:0]       s1_count;
  logic signed [SubW-4:0]  s1_pix0;
  logic signed [SubW-4:0]  s1_pix1;

  assign s1_dx      = (SubW+1)'(s1_q.x1) - (SubW+1)'(s1_q.x0);
  assign s1_dy      = (SubW+1)'(s1_q.y1) - (SubW+1)'(s1_q.y0);
  assign s1_adx     = s1_dx[SubW] ? -s1_dx : s1_dx;
  assign s1_ady     = s1_dy[SubW] ? -s1_dy : s1_dy;
  assign s1_x_major = (s1_adx >= s1_ady);
  assign s1_pix0    = s1_x_major ? (SubW-3)'(s1_q.x0 >>> 4) : (SubW-3)'(s1_q.y0 >>> 4);
  assign s1_pix1    = s1_x_major ? (SubW-3)'(s1_q.x1 >>> 4) : (SubW-3)'(s1_q.y1 >>> 4);

  always_comb begin
    logic signed [SubW-3:0] diff;
    diff     = (SubW-2)'(s1_pix1) - (SubW-2)'(s1_pix0);
    s1_count = CountW'(diff[SubW-3] ? -diff : diff);
  end

  logic                           s2_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The plane inputs are used up in stage 1, so synthesis drops their copies here
  slot_t                          s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SubW:0]           s2_dx;
  logic signed [SubW:0]           s2_dy;
  logic                           s2_x_major;
  logic [CountW-1:0]              s2_count;
  logic [3:0][7:0]                s2_c0;
  logic [3:0][7:0]                s2_c1;
  logic [PlanesPerSlot-1:0][31:0] s2_q0;
  logic [PlanesPerSlot-1:0][31:0] s2_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (!front_stall) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!front_stall && s1_valid_q) begin
      s2_q       <= s1_q;
      s2_dx      <= s1_dx;
      s2_dy      <= s1_dy;
      s2_x_major <= s1_x_major;
      s2_count   <= (s1_q.emit || s1_q.point) ? s1_count : '0;
      for (int unsigned c = 0; c < 4; c++) begin
        s2_c0[c] <= unorm8(s1_q.color0[c]);
        s2_c1[c] <= unorm8(s1_q.color1[c]);
      end
      for (int unsigned j = 0; j < PlanesPerSlot; j++) begin
        s2_q0[j] <= fp_mul(s1_q.value0[j], s1_q.rhw0);
        s2_q1[j] <= fp_mul(s1_q.value1[j], s1_q.rhw1);
      end
    end
  end

  // Stage 2, with the stipple start carried along strips and outline edges
  logic [CountW-1:0] stipple_next_q;
  logic [CountW-1:0] s2_s0;

  assign s2_s0 = s2_q.cont ? stipple_next_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stipple_next_q <= '0;
    end else if (!front_stall && s2_valid_q && s2_q.first) begin
      stipple_next_q <= s2_s0 + s2_count;
    end
  end

  logic             s3_valid_q;
  wait_t            s3_q;
  logic [2*SubW+1:0] s3_dx2;
  logic [2*SubW+1:0] s3_dy2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (!front_stall) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!front_stall && s2_valid_q) begin
      s3_q.first      <= s2_q.first;
      s3_q.last       <= s2_q.last;
      s3_q.group      <= s2_q.group;
      s3_q.prim_last  <= s2_q.prim_last;
      s3_q.emit       <= s2_q.emit;
      s3_q.point      <= s2_q.point;
      s3_q.smooth     <= s2_q.smooth;
      s3_q.shade_ext  <= s2_q.shade_ext;
      s3_q.attr_count <= s2_q.attr_count;
      s3_q.draw_idx   <= s2_q.draw_idx;
      s3_q.x0         <= s2_q.x0;
      s3_q.y0         <= s2_q.y0;
      s3_q.x1         <= s2_q.point ? s2_q.x0 : s2_q.x1;
      s3_q.y1         <= s2_q.point ? s2_q.y0 : s2_q.y1;
      s3_q.dx         <= s2_q.point ? '0 : s2_dx;
      s3_q.dy         <= s2_q.point ? '0 : s2_dy;
      s3_q.x_major    <= s2_x_major;
      s3_q.half       <= s2_q.half;
      s3_q.s0         <= s2_s0;
      s3_q.z0         <= s2_q.z0;
      s3_q.dz         <= s2_q.point ? '0 : (ZW+1)'(s2_q.z1) - (ZW+1)'(s2_q.z0);
      s3_q.flat       <= s2_q.point || (s2_c0 == s2_c1);
      s3_q.c0         <= s2_c0;
      s3_q.len2       <= '0;
      for (int unsigned c = 0; c < 4; c++) begin
        s3_q.dc[c] <= s2_q.point ? '0 : 9'(s2_c1[c]) - 9'(s2_c0[c]);
      end
      for (int unsigned j = 0; j < PlanesPerSlot; j++) begin
        s3_q.q0[j] <= s2_q0[j];
        s3_q.dq[j] <= s2_q.point ? '0 : fp_sub(s2_q1[j], s2_q0[j]);
      end
      s3_dx2 <= (2*SubW+2)'(s2_dx) * (2*SubW+2)'(s2_dx);
      s3_dy2 <= (2*SubW+2)'(s2_dy) * (2*SubW+2)'(s2_dy);
    end
  end

  // Stage 3: squared length, at least 1 for points and dropped lines
  wait_t            wait_in;
  logic [LW-1:0]    s3_len2;
  logic             wait_in_ready;
  logic             wait_push;

  assign s3_len2     = LW'(s3_dx2) + LW'(s3_dy2);
  always_comb begin
    wait_in      = s3_q;
    wait_in.len2 = (s3_q.point || s3_len2 == '0) ? LW'(1) : s3_len2;
  end

  assign front_stall = s3_valid_q && !wait_in_ready;
  assign wait_push   = s3_valid_q && wait_in_ready;

  // RECIPROCAL AND WAIT QUEUE
  // Every queued slot has its reciprocal on the way or in the result queue, so
  // neither queue can overflow and the reciprocal never stalls.
  logic        recip_valid;
  logic [31:0] recip_r;
  logic [5:0]  recip_e;
  logic        wait_valid;
  wait_t       wait_head;
  logic [$bits(wait_t)-1:0] wait_head_bits;
  logic        rr_valid;
  logic [37:0] rr_head;
  logic        back_pop;
  logic        rr_in_ready;
  logic [$clog2(WaitDepth + 4)-1:0]  wait_count;
  logic [$clog2(RecipDepth + 1)-1:0] rr_count;

  mdr_recip u_recip (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .stall_i(1'b0),
    .valid_i(wait_push),
    .a_i    (48'(wait_in.len2)),
    .valid_o(recip_valid),
    .r_o    (recip_r),
    .e_o    (recip_e)
  );

  mdr_beat_buf #(
    .Width($bits(wait_t)),
    .Depth(WaitDepth)
  ) u_wait (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (wait_push),
    .in_ready_o (wait_in_ready),
    .in_data_i  (wait_in),
    .out_valid_o(wait_valid),
    .out_ready_i(back_pop),
    .out_data_o (wait_head_bits),
    .count_o    (wait_count)
  );

  mdr_fifo #(
    .data_t(logic [37:0]),
    .Depth (RecipDepth)
  ) u_recip_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (recip_valid),
    .in_ready_o (rr_in_ready),
    .in_data_i  ({recip_e, recip_r}),
    .out_valid_o(rr_valid),
    .out_ready_i(back_pop),
    .out_data_o (rr_head),
    .count_o    (rr_count)
  );

  assign wait_head = wait_t'(wait_head_bits);

  // BACK END
  logic back_stall;

  mdr_line_back #(
    .Cfg(Cfg)
  ) u_back (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .abort_i     (abort_i),
    .target_w_i  (pass_i.target_w),
    .target_h_i  (pass_i.target_h),
    .in_valid_i  (wait_valid && rr_valid),
    .in_pop_o    (back_pop),
    .in_first_i  (wait_head.first),
    .in_last_i   (wait_head.last),
    .in_group_i  (wait_head.group),
    .in_prim_last_i(wait_head.prim_last),
    .in_emit_i   (wait_head.emit),
    .in_point_i  (wait_head.point),
    .in_smooth_i (wait_head.smooth),
    .in_shade_ext_i(wait_head.shade_ext),
    .in_attr_count_i(wait_head.attr_count),
    .in_draw_idx_i(wait_head.draw_idx),
    .in_x0_i     (wait_head.x0),
    .in_y0_i     (wait_head.y0),
    .in_x1_i     (wait_head.x1),
    .in_y1_i     (wait_head.y1),
    .in_dx_i     (wait_head.dx),
    .in_dy_i     (wait_head.dy),
    .in_x_major_i(wait_head.x_major),
    .in_half_i   (wait_head.half),
    .in_s0_i     (wait_head.s0),
    .in_z0_i     (wait_head.z0),
    .in_dz_i     (wait_head.dz),
    .in_flat_i   (wait_head.flat),
    .in_c0_i     (wait_head.c0),
    .in_dc_i     (wait_head.dc),
    .in_len2_i   (wait_head.len2),
    .in_q0_i     (wait_head.q0),
    .in_dq_i     (wait_head.dq),
    .in_r_i      (rr_head[31:0]),
    .in_e_i      (rr_head[37:32]),
    .stall_o     (back_stall),
    .cull_o      (back_cull),
    .rec_valid_o (rec_valid_o),
    .rec_ready_i (rec_ready_i),
    .rec_o       (rec_o),
    .idle_o      (back_idle)
  );

  assign idle_o = (front_q == FrIdle) && !s1_valid_q && !s2_valid_q && !s3_valid_q &&
                  (wait_count == '0) && back_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_prim_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prim_valid_i |-> !prim_i.eop);
  a_rr_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recip_valid |-> rr_in_ready);
  a_rr_behind_wait : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $bits(wait_count)'(rr_count) <= wait_count);
  a_cull_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cull_pending_q != 3'd7);
  a_back_unused : assert property (@(posedge clk_i) disable iff (!rst_ni)
    back_stall |-> rec_valid_o);
  // Slots read planes 3*group to 3*group + 2, which stay within rhw and the eight attributes
  a_group_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> group_q < groups);
`endif

endmodule
