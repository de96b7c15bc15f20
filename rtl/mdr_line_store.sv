// Line setup record store: both halves of each record in RAM by tag, and the record output.
module mdr_line_store
  import mdr_pkg::*;
#(
  parameter int unsigned  Tags   = 8,   // a power of two
  localparam int unsigned TagW   = $clog2(Tags),
  localparam int unsigned Lanes  = 3,
  localparam int unsigned Planes = 9,
  localparam int unsigned PairW  = 64,   // gy and gx of one plane
  localparam int unsigned InvW   = 24    // shift and mantissa of the inverse length
) (
  input  logic                     clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // Credits of the front end
  input  logic                     admit_i,
  output logic                     credit_o,

  // Early half, from stage 2
  input  logic                     early_valid_i,
  input  logic                     early_first_i,
  input  logic [1:0]               early_group_i,
  input  logic [TagW-1:0]          early_tag_i,
  input  logic [Lanes-1:0]         early_lane_en_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Constant fields and those known later are not stored from here
  input  mdr_rec_hdr_t             early_hdr_i,
  input  mdr_line_geom_t           early_geom_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [ZW-1:0]            early_z0_i,
  input  logic [Lanes-1:0][31:0]   early_value_i,
  input  mdr_edge_t [3:0]          early_edges_i,
  input  logic                     early_neg_i,       // the major-axis difference is negative
  input  logic                     early_present_i,
  input  logic                     early_prim_last_i,
  input  logic                     early_shade_ext_i,

  // Late half, from the gradient stages
  input  logic                     late_valid_i,
  input  logic                     late_full_i,
  input  logic                     late_last_i,
  input  logic [TagW-1:0]          late_tag_i,
  input  logic signed [ZGradW-1:0] late_zgx_i,
  input  logic signed [ZGradW-1:0] late_zgy_i,
  input  logic [Planes-1:0][PairW-1:0] late_grad_i,
  input  logic [Planes-1:0]        late_grad_en_i,
  input  logic [InvW-1:0]          late_inv_i,

  output logic                     rec_valid_o,
  input  logic                     rec_ready_i,
  output mdr_setup_rec_t           rec_o,
  output logic                     idle_o
);

  localparam int unsigned CPlaneW = 2 * CGradW;
  localparam int unsigned GradW   = Planes * PairW;

  typedef struct packed {
    logic signed [47:0] c;
    logic signed [21:0] b;
    logic signed [21:0] a;
  } edge_store_t;

  // Fields kept in flops: those that the merge and the binner read for their
  // handshakes, and the flags that select the layout of the record
  typedef struct packed {
    logic                    present;
    logic                    prim_last;
    logic [RecLenW-1:0]      len;
    logic                    shade_ext;   // layout of beats 3 on
    logic                    ref1;        // perspective planes from the second end
    logic                    color_flat;
    logic                    point;
    logic                    x_major;
    logic                    neg;
  } control_t;

  // Fields known at stage 2. Values hold q0 of each plane, or the RGBA8 of
  // Gouraud bypass in word 0. The caps take their a and b from the flags.
  typedef struct packed {
    logic [1:0]               kind;
    logic [3:0]               nplanes;
    logic [DrawIdxW-1:0]      draw_idx;
    logic [CoordW-2:0]        xmin;
    logic [CoordW-2:0]        xmax;
    logic [CoordW-2:0]        ymin;
    logic [CoordW-2:0]        ymax;
    logic [15:0]              s0;
    logic [11:0]              half;
    logic signed [SubW-1:0]   y1;
    logic signed [SubW-1:0]   x1;
    logic signed [SubW-1:0]   y0;
    logic signed [SubW-1:0]   x0;
    logic [ZW-1:0]            z0;
    logic [Planes-1:0][31:0]  value;
    edge_store_t [1:0]        sides;
    logic signed [1:0][47:0]  cap_c;
  } early_t;

  // Fields known behind the reciprocal. Gradients hold gy, gx of each plane,
  // or gy, gx of the four color channels from bit 0.
  typedef struct packed {
    logic [InvW-1:0]          inv;
    logic signed [ZGradW-1:0] zgy;
    logic signed [ZGradW-1:0] zgx;
    logic [Planes-1:0][PairW-1:0] grad;
  } late_t;

  // WRITE DATA
  // The first write of each half covers the whole entry, so that unused planes
  // read as zero. A later write covers only its own planes.
  early_t early_wdata;
  early_t early_wmask;
  late_t  late_wdata;
  late_t  late_wmask;

  always_comb begin
    early_wdata            = '0;
    early_wdata.kind       = early_hdr_i.kind;
    early_wdata.nplanes    = early_hdr_i.nplanes;
    early_wdata.draw_idx   = early_hdr_i.draw_idx;
    early_wdata.xmin       = early_hdr_i.xmin;
    early_wdata.xmax       = early_hdr_i.xmax;
    early_wdata.ymin       = early_hdr_i.ymin;
    early_wdata.ymax       = early_hdr_i.ymax;
    early_wdata.s0         = early_hdr_i.aux[15:0];
    early_wdata.half       = early_geom_i.half_width;
    early_wdata.x0         = early_geom_i.x0;
    early_wdata.y0         = early_geom_i.y0;
    early_wdata.x1         = early_geom_i.x1;
    early_wdata.y1         = early_geom_i.y1;
    early_wdata.z0         = early_z0_i;
    for (int unsigned k = 0; k < 2; k++) begin
      early_wdata.sides[k].a = early_edges_i[k].a;
      early_wdata.sides[k].b = early_edges_i[k].b;
      early_wdata.sides[k].c = early_edges_i[k].c;
      early_wdata.cap_c[k]   = early_edges_i[k+2].c;
    end

    early_wmask = early_first_i ? '1 : '0;
    for (int unsigned g = 0; g < 3; g++) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (early_group_i == 2'(g)) begin
          early_wdata.value[3*g+j] = early_value_i[j];
          if (early_lane_en_i[j]) begin
            early_wmask.value[3*g+j] = '1;
          end
        end
      end
    end
  end

  always_comb begin
    late_wdata      = '0;
    late_wdata.inv  = late_inv_i;
    late_wdata.zgx  = late_zgx_i;
    late_wdata.zgy  = late_zgy_i;
    late_wdata.grad = late_grad_i;
    late_wmask      = late_full_i ? '1 : '0;
    for (int unsigned p = 0; p < Planes; p++) begin
      if (late_grad_en_i[p]) begin
        late_wmask.grad[p] = '1;
      end
    end
  end

  // READ CONTROL
  // Each half of the record at the output is read from its RAM in a cycle
  // without a write there, and lands in the output registers a cycle later, so
  // the RAM macros never drive the port. A half may be read for the next record
  // in the cycle that the output record is taken.
  logic [TagW:0]   alloc_q;      // records admitted and not yet taken
  logic [TagW:0]   complete_q;   // records with both halves written and not yet taken
  logic [TagW-1:0] rd_tag_q;     // record at the output
  logic            early_got_q;  // read for the record at the output
  logic            late_got_q;
  logic            early_ret_q;  // read data lands now
  logic            late_ret_q;
  logic            early_have_q; // output registers hold the record
  logic            late_have_q;
  control_t        control_q [Tags];
  control_t        out_control_q;
  logic            early_read;
  logic            late_read;
  logic [TagW-1:0] early_addr;
  logic [TagW-1:0] late_addr;
  logic            take;

  assign credit_o    = (alloc_q != (TagW + 1)'(Tags));
  assign rec_valid_o = early_have_q && late_have_q;
  assign take        = rec_valid_o && rec_ready_i;
  assign early_read  = (complete_q > (TagW + 1)'(early_got_q)) && (!early_got_q || take) &&
                       !early_valid_i;
  assign late_read   = (complete_q > (TagW + 1)'(late_got_q)) && (!late_got_q || take) &&
                       !late_valid_i;
  assign early_addr  = rd_tag_q + TagW'(early_got_q);
  assign late_addr   = rd_tag_q + TagW'(late_got_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= '0;
      complete_q   <= '0;
      rd_tag_q     <= '0;
      early_got_q  <= 1'b0;
      late_got_q   <= 1'b0;
      early_ret_q  <= 1'b0;
      late_ret_q   <= 1'b0;
      early_have_q <= 1'b0;
      late_have_q  <= 1'b0;
    end else begin
      alloc_q     <= alloc_q + (TagW + 1)'(admit_i) - (TagW + 1)'(take);
      complete_q  <= complete_q + (TagW + 1)'(late_valid_i && late_last_i) - (TagW + 1)'(take);
      early_ret_q <= early_read;
      late_ret_q  <= late_read;
      if (take) begin
        rd_tag_q     <= rd_tag_q + 1'b1;
        early_got_q  <= early_read;
        late_got_q   <= late_read;
        early_have_q <= 1'b0;
        late_have_q  <= 1'b0;
      end else begin
        early_got_q  <= early_got_q || early_read;
        late_got_q   <= late_got_q || late_read;
        early_have_q <= early_have_q || early_ret_q;
        late_have_q  <= late_have_q || late_ret_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (early_valid_i && early_first_i) begin
      control_q[early_tag_i].present    <= early_present_i;
      control_q[early_tag_i].prim_last  <= early_prim_last_i;
      control_q[early_tag_i].len        <= early_hdr_i.len;
      control_q[early_tag_i].shade_ext  <= early_shade_ext_i;
      control_q[early_tag_i].ref1       <= early_hdr_i.persp_ref[0];
      control_q[early_tag_i].color_flat <= early_hdr_i.color_flat;
      control_q[early_tag_i].point      <= early_geom_i.point;
      control_q[early_tag_i].x_major    <= early_geom_i.x_major;
      control_q[early_tag_i].neg        <= early_neg_i;
    end
    if (early_read) begin
      out_control_q <= control_q[early_addr];
    end
  end

  // RAMS
  logic [$bits(early_t)-1:0] early_rdata;
  logic [$bits(late_t)-1:0]  late_rdata;
  early_t                    out_early_q;
  late_t                     out_late_q;

  mdr_ram_sp #(
    .Words(Tags),
    .Width($bits(early_t))
  ) u_early (
    .clk_i  (clk_i),
    .req_i  (early_valid_i || early_read),
    .we_i   (early_valid_i),
    .addr_i (early_valid_i ? early_tag_i : early_addr),
    .wdata_i(early_wdata),
    .wmask_i(early_wmask),
    .rdata_o(early_rdata)
  );

  mdr_ram_sp #(
    .Words(Tags),
    .Width($bits(late_t))
  ) u_late (
    .clk_i  (clk_i),
    .req_i  (late_valid_i || late_read),
    .we_i   (late_valid_i),
    .addr_i (late_valid_i ? late_tag_i : late_addr),
    .wdata_i(late_wdata),
    .wmask_i(late_wmask),
    .rdata_o(late_rdata)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    if (early_ret_q) begin
      out_early_q <= early_t'(early_rdata);
    end
    if (late_ret_q) begin
      out_late_q <= late_t'(late_rdata);
    end
  end

  // RECORD
  early_t            early;
  late_t             late;
  mdr_rec_hdr_t      hdr;
  mdr_line_geom_t    geom;
  mdr_z_plane_t      zplane;
  mdr_color_planes_t cplanes;
  mdr_persp_plane_t [Planes-1:0] pplanes;
  mdr_edge_t [3:0]   edges;
  logic signed [21:0] cap_sign;
  logic [GradW-1:0]  grad_bits;

  assign early     = out_early_q;
  assign late      = out_late_q;
  assign grad_bits = late.grad;

  always_comb begin
    hdr            = '0;
    hdr.kind       = early.kind;
    hdr.front      = 1'b1;
    hdr.color_flat = out_control_q.color_flat;
    hdr.persp_ref  = {1'b0, out_control_q.ref1};
    hdr.nplanes    = early.nplanes;
    hdr.len        = out_control_q.len;
    hdr.draw_idx   = early.draw_idx;
    hdr.xmin       = early.xmin;
    hdr.xmax       = early.xmax;
    hdr.ymin       = early.ymin;
    hdr.ymax       = early.ymax;
    hdr.aux        = {late.inv, early.s0};

    geom            = '0;
    geom.x0         = early.x0;
    geom.y0         = early.y0;
    geom.x1         = early.x1;
    geom.y1         = early.y1;
    geom.half_width = early.half;
    geom.point      = out_control_q.point;
    geom.x_major    = out_control_q.x_major;
    geom.color      = out_control_q.color_flat ? early.value[0] : '0;

    zplane    = '0;
    zplane.z0 = early.z0;
    zplane.gx = late.zgx;
    zplane.gy = late.zgy;

    for (int unsigned c = 0; c < 4; c++) begin
      cplanes[c].c0 = early.value[0][8*c+:8];
      {cplanes[c].gy, cplanes[c].gx} = grad_bits[CPlaneW*c+:CPlaneW];
    end

    // Sides as stored, the caps along the major axis, or the four sides of a point
    for (int unsigned k = 0; k < 2; k++) begin
      edges[k].a         = early.sides[k].a;
      edges[k].b         = early.sides[k].b;
      edges[k].c         = early.sides[k].c;
      edges[k].incl_zero = (k == 0);
      edges[k+2].c       = early.cap_c[k];
      edges[k+2].incl_zero = (k == 0);
    end
    cap_sign = (out_control_q.neg && !out_control_q.point) ? -22'sd1 : 22'sd1;
    if (out_control_q.point || !out_control_q.x_major) begin
      edges[2].a = '0;
      edges[2].b = cap_sign;
    end else begin
      edges[2].a = cap_sign;
      edges[2].b = '0;
    end
    edges[3].a = -edges[2].a;
    edges[3].b = -edges[2].b;
    for (int unsigned p = 0; p < Planes; p++) begin
      pplanes[p].v0 = early.value[p];
      pplanes[p].gx = late.grad[p][31:0];
      pplanes[p].gy = late.grad[p][63:32];
    end
  end

  always_comb begin
    rec_o         = '0;
    rec_o.beat[0] = hdr;
    rec_o.beat[1] = geom;
    rec_o.beat[2] = zplane;
    if (out_control_q.shade_ext) begin
      rec_o.beat[MaxRecBeats-1:3] = (DataW*(MaxRecBeats-3))'(pplanes);
    end else if (!out_control_q.color_flat) begin
      rec_o.beat[4:3] = cplanes;
    end
    rec_o.edges     = edges;
    rec_o.edge_en   = out_control_q.point ? 4'b0000 : 4'b1111;
    // A record stays present through an abort, because the merge and the
    // binner hold a record once offered. The binner drops it while aborting.
    rec_o.present   = out_control_q.present;
    rec_o.prim_last = out_control_q.prim_last;
  end

  assign idle_o = (alloc_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o));
  a_no_land_on_take : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> !early_ret_q && !late_ret_q);
  a_alloc_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_q <= (TagW + 1)'(Tags));
  a_admit_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit_i |-> credit_o);
  a_complete_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_q <= alloc_q);
  a_rec_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_o.present |-> !rec_o.eop);
  a_len_fits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o |-> hdr.len <= 4'(MaxRecBeats));
`endif

endmodule
