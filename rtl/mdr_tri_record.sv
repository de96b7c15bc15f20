// Record slots of triangle setup: rows of single-port RAM written in place and read out whole.
module mdr_tri_record
  import mdr_pkg::*;
#(
  parameter int unsigned  Slots  = 8,
  localparam int unsigned SlotW  = $clog2(Slots),
  localparam int unsigned TLast  = 23,
  localparam int unsigned Groups = 3,
  localparam int unsigned BoxW   = CoordW - 1
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       abort_i,
  input  logic [TLast:0]             tok_i,
  input  logic [TLast:0][SlotW-1:0]  slot_i,     // slot of the triangle at each offset

  // Slot of a triangle that enters
  input  logic                       alloc_i,
  output logic [SlotW-1:0]           alloc_slot_o,
  output logic                       room_o,

  // Header rows: offset 3
  input  logic [BoxW-1:0]            xmin_i,
  input  logic [BoxW-1:0]            xmax_i,
  input  logic [BoxW-1:0]            ymin_i,
  input  logic [BoxW-1:0]            ymax_i,
  input  logic [ZW-1:0]              z0_i,
  input  logic [31:0]                color0_i,
  // Offset 4
  input  logic [6*SubW-1:0]          geom_i,    // x0, y0, x1, y1, x2, y2 from bit 0
  input  logic                       swap_i,
  input  mdr_edge_t                  edge_first_i,  // edge (v0, v1) before the swap
  // Offsets 4 and 5
  input  mdr_edge_t                  edge_next_i,   // edge (v1, v2), then (v2, v0)
  // Offsets 3 to 5
  input  logic [Groups-1:0][31:0]    v0_i,
  input  logic [Groups-1:0][63:0]    range_i,   // {largest, smallest} of the attributes of v0_i
  input  logic [1:0]                 persp_ref_i,   // offset 4

  // Kind of record and header flags: offset 4
  input  logic                       present_i,
  input  logic [DrawIdxW-1:0]        draw_idx_i,
  input  logic                       front_i,
  input  logic                       conservative_i,
  input  logic                       eop_i,
  input  logic                       shade_ext_i,
  input  logic                       flat_i,
  input  logic [3:0]                 attr_count_i,
  input  logic                       ranges_i,

  // Plane rows: offsets 19 to 21
  input  logic [Groups-1:0][63:0]    persp_grad_i,
  input  logic signed [ZGradW-1:0]   zgrad_i,
  input  logic [1:0][CGradW-1:0]     cgrad_i,
  input  logic [1:0][CGradW-1:0]     cfirst_i,

  output logic                       rec_valid_o,
  input  logic                       rec_ready_i,
  output mdr_setup_rec_t             rec_o,
  output logic                       empty_o
);

  // Each row of a record is written whole at one offset: the header rows at
  // offsets 3 to 5 and the plane rows at 19 to 21. Triangles enter at least
  // four cycles apart, so each RAM has a cycle without a write in every four,
  // and a claimed record is read in the first such cycle of each RAM.
  localparam int unsigned TKind  = 4;
  localparam int unsigned TDone  = 21;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned Rams   = 2;

  // A and B of an edge inside the guard band, where snapped positions are
  // within 2^18, fit 21 bits and C 39 bits. The rows keep those widths, and
  // the bounding box is spread over two rows, so that the header rows fill
  // twelve macro columns.
  localparam int unsigned EdgeAbW = 21;
  localparam int unsigned EdgeCW  = 40;

  typedef struct packed {
    logic signed [EdgeCW-1:0]  c;
    logic signed [EdgeAbW-1:0] b;
    logic signed [EdgeAbW-1:0] a;
    logic                      incl_zero;
  } edge_row_t;

  // Group g of the perspective planes holds planes g, g + 3 and g + 6. Plane
  // 0 is rhw, which has no range.
  typedef struct packed {
    logic [Groups-1:1][63:0]  range;
    logic [BoxW-1:0]          ymin;
    logic [BoxW-1:0]          xmax;
    logic [BoxW-1:0]          xmin;
    logic [31:0]              color0;
    logic [ZW-1:0]            z0;
    logic [Groups-1:0][31:0]  v0;
  } row3_t;

  typedef struct packed {
    logic [Groups-1:0][63:0]  range;
    logic [Groups-1:0][31:0]  v0;
    edge_row_t                edge_mid;    // (v1, v2), or (v2, v1) after the swap
    edge_row_t                edge_first;  // (v0, v1), or (v1, v0) after the swap
    logic [6*SubW-1:0]        geom;
  } row4_t;

  typedef struct packed {
    logic [Groups-1:0][63:0]  range;
    logic [BoxW-1:0]          ymax;
    logic [Groups-1:0][31:0]  v0;
    edge_row_t                edge_last;   // (v2, v0), or (v0, v2) after the swap
  } row5_t;

  typedef struct packed {
    logic signed [ZGradW-1:0] zgrad;
    logic [Groups-1:0][63:0]  grad;        // {gy, gx}
  } grad_row_t;

  typedef struct packed {
    logic [Groups-1:0][63:0]  grad;
  } last_row_t;

  typedef struct packed {
    logic                done;
    logic                present;
    logic                eop;
    logic                shade_ext;
    logic                flat;
    logic [3:0]          attr_count;
    logic                ranges;
    logic [1:0]          persp_ref;
    logic [DrawIdxW-1:0] draw_idx;
    logic                front;
    logic                conservative;
    logic                swap;
  } slot_ctrl_t;

  // SLOTS
  // Slots are taken and given back in order. A record is claimed for the
  // output as the one before moves into the output register, and its slot is
  // free again once all its rows are in the read registers.
  logic [SlotW-1:0]  alloc_slot_q;
  logic [SlotW-1:0]  read_slot_q;
  logic [SlotW-1:0]  out_slot_q;
  logic [CountW-1:0] used_q;
  slot_ctrl_t        ctrl_q [Slots];
  slot_ctrl_t        head_ctrl;
  slot_ctrl_t        out_ctrl_q;   // done marks a claimed record
  logic              claim;
  logic              claim_rows;
  logic              rows_busy_q;
  logic [Rams-1:0]   row_wait;
  logic [Rams-1:0]   row_wait_q;
  logic              release_slot;
  logic              pop;
  logic [SlotW-1:0]  row_read_slot;
  logic              rows_ready;   // the claimed record is complete at the row outputs
  logic              out_load;
  logic [1:0]        out_full_q;   // output registers holding a record
  logic              out_wr_q;     // output register loaded next
  logic              out_rd_q;     // output register offered

  // The next record is claimed in the cycle the one before moves into the
  // output register, so that it waits at the read registers while that one
  // is offered. The pop reaches only the valid of the output register.
  assign head_ctrl     = ctrl_q[read_slot_q];
  assign claim         = (!out_ctrl_q.done || out_load) && head_ctrl.done;
  assign claim_rows    = claim && head_ctrl.present;
  assign row_read_slot = rows_busy_q ? out_slot_q : read_slot_q;
  assign release_slot  = (claim || rows_busy_q) && (row_wait == '0);
  assign rows_busy_q   = row_wait_q != '0;

  assign rec_valid_o  = out_full_q[out_rd_q];
  assign pop          = rec_valid_o && rec_ready_i;
  assign rows_ready   = out_ctrl_q.done && !rows_busy_q;
  assign out_load     = rows_ready && !out_full_q[out_wr_q];
  assign room_o       = used_q != CountW'(Slots);
  assign alloc_slot_o = alloc_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
      read_slot_q  <= '0;
      out_slot_q   <= '0;
      used_q       <= '0;
      out_ctrl_q   <= '0;
      out_full_q   <= '0;
      out_wr_q     <= 1'b0;
      out_rd_q     <= 1'b0;
      for (int slot = 0; slot < Slots; slot++) begin
        ctrl_q[slot] <= '0;
      end
    end else begin
      if (alloc_i) begin
        alloc_slot_q <= alloc_slot_q + 1'b1;
      end
      if (alloc_i && !release_slot) begin
        used_q <= used_q + 1'b1;
      end else if (release_slot && !alloc_i) begin
        used_q <= used_q - 1'b1;
      end

      if (tok_i[TKind]) begin
        ctrl_q[slot_i[TKind]].present      <= present_i;
        ctrl_q[slot_i[TKind]].eop          <= eop_i;
        ctrl_q[slot_i[TKind]].shade_ext    <= shade_ext_i;
        ctrl_q[slot_i[TKind]].flat         <= flat_i;
        ctrl_q[slot_i[TKind]].attr_count   <= attr_count_i;
        ctrl_q[slot_i[TKind]].ranges       <= shade_ext_i && ranges_i;
        ctrl_q[slot_i[TKind]].persp_ref    <= shade_ext_i ? persp_ref_i : 2'd0;
        ctrl_q[slot_i[TKind]].draw_idx     <= draw_idx_i;
        ctrl_q[slot_i[TKind]].front        <= front_i;
        ctrl_q[slot_i[TKind]].conservative <= conservative_i;
        ctrl_q[slot_i[TKind]].swap         <= swap_i;
      end
      // Abort turns a record that is not yet complete into an empty token
      if (tok_i[TDone]) begin
        ctrl_q[slot_i[TDone]].done <= 1'b1;
        if (abort_i) begin
          ctrl_q[slot_i[TDone]].present <= 1'b0;
        end
      end

      if (out_load) begin
        out_full_q[out_wr_q] <= 1'b1;
        out_wr_q             <= !out_wr_q;
      end
      if (pop) begin
        out_full_q[out_rd_q] <= 1'b0;
        out_rd_q             <= !out_rd_q;
      end

      if (claim) begin
        ctrl_q[read_slot_q].done <= 1'b0;
        read_slot_q              <= read_slot_q + 1'b1;
        out_slot_q               <= read_slot_q;
        out_ctrl_q               <= head_ctrl;
      end else if (out_load) begin
        out_ctrl_q.done <= 1'b0;
      end
    end
  end

  assign empty_o = (used_q == '0) && !out_ctrl_q.done && (out_full_q == '0);

  // HEADER ROWS
  // The edges of a swapped triangle are those before the swap, reversed and
  // negated: (v0, v2) is -(v2, v0) and (v2, v1) is -(v1, v2). The output
  // puts the first and last edge in place.
  function automatic edge_row_t orient(input mdr_edge_t edge_fn, input logic negate);
    edge_row_t result;
    result.a = EdgeAbW'(negate ? -edge_fn.a : edge_fn.a);
    result.b = EdgeAbW'(negate ? -edge_fn.b : edge_fn.b);
    result.c = EdgeCW'(negate ? -edge_fn.c : edge_fn.c);
    result.incl_zero = negate ? ((edge_fn.a < 0) || ((edge_fn.a == 0) && (edge_fn.b < 0))) :
                                edge_fn.incl_zero;
    return result;
  endfunction

  function automatic mdr_edge_t widen(input edge_row_t edge_fn);
    mdr_edge_t result;
    result.a         = 22'(edge_fn.a);
    result.b         = 22'(edge_fn.b);
    result.c         = 48'(edge_fn.c);
    result.incl_zero = edge_fn.incl_zero;
    return result;
  endfunction

  row3_t     row3_data;
  row4_t     row4_data;
  row5_t     row5_data;
  row3_t     row3;
  row4_t     row4;
  row5_t     row5;

  always_comb begin
    row3_data.range  = range_i[Groups-1:1];
    row3_data.v0     = v0_i;
    row3_data.z0     = z0_i;
    row3_data.color0 = color0_i;
    row3_data.xmin   = xmin_i;
    row3_data.xmax   = xmax_i;
    row3_data.ymin   = ymin_i;

    row4_data.range      = range_i;
    row4_data.v0         = v0_i;
    row4_data.edge_first = orient(edge_first_i, swap_i);
    row4_data.edge_mid   = orient(edge_next_i, swap_i);
    row4_data.geom       = geom_i;

    row5_data.range     = range_i;
    row5_data.v0        = v0_i;
    row5_data.edge_last = orient(edge_next_i, swap_i);
    row5_data.ymax      = ymax_i;
  end

  // PLANE ROWS
  // Engine j writes plane g + 3j of group g at offset 19 + g. A Gouraud
  // triangle writes its color channels into the columns of planes 0 and 3
  // (channels 0 and 1), 1 (channel 2) and 2 (channel 3), channel 0 from its
  // holding register.
  logic      plane_shade_ext;
  grad_row_t row19_data;
  grad_row_t row20_data;
  last_row_t row21_data;
  grad_row_t row19;
  grad_row_t row20;
  last_row_t row21;

  assign plane_shade_ext = ctrl_q[tok_i[19] ? slot_i[19] : tok_i[20] ? slot_i[20] : slot_i[21]].shade_ext;

  always_comb begin
    row19_data.grad  = persp_grad_i;
    row19_data.zgrad = zgrad_i;
    row20_data.grad  = persp_grad_i;
    row20_data.zgrad = zgrad_i;
    row21_data.grad  = persp_grad_i;
    if (!plane_shade_ext) begin
      row19_data.grad[0] = {4'd0, cfirst_i[1], 4'd0, cfirst_i[0]};
      row19_data.grad[1] = {4'd0, cgrad_i[1], 4'd0, cgrad_i[0]};
      row20_data.grad[0] = {4'd0, cgrad_i[1], 4'd0, cgrad_i[0]};
      row21_data.grad[0] = {4'd0, cgrad_i[1], 4'd0, cgrad_i[0]};
    end
  end

  // ROW RAMS
  // The three header rows share one RAM and the three plane rows another,
  // each row written under its own mask.
  typedef struct packed {
    row5_t row5;
    row4_t row4;
    row3_t row3;
  } head_t;

  typedef struct packed {
    last_row_t row21;
    grad_row_t row20;
    grad_row_t row19;
  } plane_t;

  localparam int unsigned HeadW  = $bits(head_t);
  localparam int unsigned PlaneW = $bits(plane_t);

  head_t            head_data;
  head_t            head_mask;
  head_t            head;
  plane_t           plane_data;
  plane_t           plane_mask;
  plane_t           plane;
  logic             head_write;
  logic             plane_write;
  logic [SlotW-1:0] head_slot;
  logic [SlotW-1:0] plane_slot;

  assign head_write  = tok_i[3] || tok_i[4] || tok_i[5];
  assign plane_write = tok_i[19] || tok_i[20] || tok_i[21];
  assign head_slot   = tok_i[3] ? slot_i[3] : tok_i[4] ? slot_i[4] : slot_i[5];
  assign plane_slot  = tok_i[19] ? slot_i[19] : tok_i[20] ? slot_i[20] : slot_i[21];

  always_comb begin
    head_data.row3  = row3_data;
    head_data.row4  = row4_data;
    head_data.row5  = row5_data;
    head_mask.row3  = tok_i[3] ? '1 : '0;
    head_mask.row4  = tok_i[4] ? '1 : '0;
    head_mask.row5  = tok_i[5] ? '1 : '0;
    plane_data.row19 = row19_data;
    plane_data.row20 = row20_data;
    plane_data.row21 = row21_data;
    plane_mask.row19 = tok_i[19] ? '1 : '0;
    plane_mask.row20 = tok_i[20] ? '1 : '0;
    plane_mask.row21 = tok_i[21] ? '1 : '0;
  end

  mdr_tri_row #(
    .Slots(Slots),
    .Width(HeadW)
  ) u_head (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (head_write),
    .write_slot_i(head_slot),
    .wdata_i     (head_data),
    .wmask_i     (head_mask),
    .claim_i     (claim_rows),
    .read_slot_i (row_read_slot),
    .wait_o      (row_wait[0]),
    .wait_q_o    (row_wait_q[0]),
    .rdata_o     (head)
  );

  mdr_tri_row #(
    .Slots(Slots),
    .Width(PlaneW)
  ) u_plane (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (plane_write),
    .write_slot_i(plane_slot),
    .wdata_i     (plane_data),
    .wmask_i     (plane_mask),
    .claim_i     (claim_rows),
    .read_slot_i (row_read_slot),
    .wait_o      (row_wait[1]),
    .wait_q_o    (row_wait_q[1]),
    .rdata_o     (plane)
  );

  assign row3  = head.row3;
  assign row4  = head.row4;
  assign row5  = head.row5;
  assign row19 = plane.row19;
  assign row20 = plane.row20;
  assign row21 = plane.row21;

  // OUTPUT
  // The record is registered between the row RAMs and the port, because the
  // RAMs give their data late in the cycle. Each of the two registers loads
  // only while it is empty, so that no ready reaches its enable, and the
  // second one lets a record follow a pop in the next cycle.
  mdr_setup_rec_t       rec_next;
  mdr_setup_rec_t [1:0] rec_q;

  function automatic logic [RecLenW-1:0] record_len(input logic shade_ext, input logic flat,
                                                     input logic [3:0] attr_count,
                                                     input logic ranges);
    if (!shade_ext) begin
      return flat ? RecLenW'(3) : RecLenW'(5);
    end
    // 3 + ceil((5 * attr_count + 3) / 4) words with ranges, else 3 + ceil(3 * (attr_count + 1) / 4)
    if (ranges) begin
      return RecLenW'(3) + RecLenW'((5 * 32'(attr_count) + 3 + 3) >> 2);
    end
    return RecLenW'(3) + RecLenW'((3 * (32'(attr_count) + 1) + 3) >> 2);
  endfunction

  localparam int unsigned ExtW   = (MaxRecBeats - 3) * DataW;
  localparam int unsigned PerspW = 96;
  localparam int unsigned RangeW = 64;

  // A channel plane sits in the low bits of the gx and gy words of its column
  function automatic mdr_color_plane_t color_plane(input logic [CGradW-1:0] gx,
                                                   input logic [CGradW-1:0] gy,
                                                   input logic [7:0] c0);
    mdr_color_plane_t result;
    result.c0 = c0;
    result.gx = gx;
    result.gy = gy;
    return result;
  endfunction

  always_comb begin
    mdr_rec_hdr_t                     hdr;
    mdr_tri_geom_t                    geom;
    mdr_z_plane_t                     zplane;
    mdr_color_planes_t                cplanes;
    mdr_persp_plane_t [MaxAttrs:0]    persp;
    logic [MaxAttrs-1:0][RangeW-1:0]  attr_range;
    logic [ExtW-1:0]                  ext;
    logic                             color_flat;

    color_flat = !out_ctrl_q.shade_ext && out_ctrl_q.flat;

    hdr            = '0;
    hdr.kind       = RecTri;
    hdr.front      = out_ctrl_q.front;
    hdr.color_flat = color_flat;
    hdr.nplanes    = out_ctrl_q.shade_ext ? out_ctrl_q.attr_count + 4'd1 : 4'd0;
    hdr.ranges     = out_ctrl_q.ranges;
    hdr.persp_ref  = out_ctrl_q.persp_ref;
    hdr.len        = record_len(out_ctrl_q.shade_ext, out_ctrl_q.flat, out_ctrl_q.attr_count,
                                out_ctrl_q.ranges);
    hdr.draw_idx   = out_ctrl_q.draw_idx;
    hdr.seq        = '0;
    hdr.xmin       = row3.xmin;
    hdr.xmax       = row3.xmax;
    hdr.ymin       = row3.ymin;
    hdr.ymax       = row5.ymax;
    hdr.aux        = color_flat ? 40'(row3.color0) : 40'd0;

    geom             = '0;
    geom[6*SubW-1:0] = row4.geom;

    zplane    = '0;
    zplane.z0 = row3.z0;
    zplane.gx = row19.zgrad;
    zplane.gy = row20.zgrad;

    cplanes[0] = color_plane(row19.grad[0][CGradW-1:0], row19.grad[0][32+:CGradW],
                               row3.color0[7:0]);
    cplanes[1] = color_plane(row19.grad[1][CGradW-1:0], row19.grad[1][32+:CGradW],
                               row3.color0[15:8]);
    cplanes[2] = color_plane(row20.grad[0][CGradW-1:0], row20.grad[0][32+:CGradW],
                               row3.color0[23:16]);
    cplanes[3] = color_plane(row21.grad[0][CGradW-1:0], row21.grad[0][32+:CGradW],
                               row3.color0[31:24]);

    for (int pos = 0; pos < Groups; pos++) begin
      persp[3*pos]   = {row19.grad[pos], row3.v0[pos]};
      persp[3*pos+1] = {row20.grad[pos], row4.v0[pos]};
      persp[3*pos+2] = {row21.grad[pos], row5.v0[pos]};
    end
    for (int plane_idx = 0; plane_idx <= MaxAttrs; plane_idx++) begin
      if (plane_idx > 32'(out_ctrl_q.attr_count)) begin
        persp[plane_idx] = '0;
      end
    end

    // Range of attribute i, the plane i + 1 of group (i + 1) mod 3
    for (int unsigned attr = 0; attr < MaxAttrs; attr++) begin
      if ((attr + 1) % Groups == 0) begin
        attr_range[attr] = row3.range[(attr + 1) / Groups];
      end else if ((attr + 1) % Groups == 1) begin
        attr_range[attr] = row4.range[(attr + 1) / Groups];
      end else begin
        attr_range[attr] = row5.range[(attr + 1) / Groups];
      end
    end

    // Ranges follow the last plane word. The attribute count selects their
    // place, so every word is an OR of its plane word and one range word per count.
    ext = ExtW'(persp);
    if (out_ctrl_q.ranges) begin
      for (int unsigned count = 1; count <= MaxAttrs; count++) begin
        for (int unsigned attr = 0; attr < MaxAttrs; attr++) begin
          if ((attr < count) && (out_ctrl_q.attr_count == 4'(count))) begin
            ext[PerspW*(count+1)+RangeW*attr+:RangeW] =
              ext[PerspW*(count+1)+RangeW*attr+:RangeW] | attr_range[attr];
          end
        end
      end
    end

    rec_next           = '0;
    rec_next.prim_last = 1'b1;
    rec_next.eop       = out_ctrl_q.eop;
    rec_next.present   = out_ctrl_q.present;
    if (out_ctrl_q.present) begin
      rec_next.beat[0] = hdr;
      rec_next.beat[1] = geom;
      rec_next.beat[2] = zplane;
      if (out_ctrl_q.shade_ext) begin
        rec_next.beat[MaxRecBeats-1:3] = ext;
      end else if (!out_ctrl_q.flat) begin
        rec_next.beat[4:3] = cplanes;
      end
      rec_next.edges[0]     = widen(out_ctrl_q.swap ? row5.edge_last : row4.edge_first);
      rec_next.edges[1]     = widen(row4.edge_mid);
      rec_next.edges[2]     = widen(out_ctrl_q.swap ? row4.edge_first : row5.edge_last);
      rec_next.edge_en      = 4'b0111;
      rec_next.conservative = out_ctrl_q.conservative;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      if (out_load && (out_wr_q == 1'(entry))) begin
        rec_q[entry] <= rec_next;
      end
    end
  end

  assign rec_o = rec_q[out_rd_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> room_o);
  a_used_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_i[TDone] |-> !ctrl_q[slot_i[TDone]].done);
  // A slot is written only after the rows of its last record were read
  a_slot_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rows_busy_q |-> (!head_write || (head_slot != out_slot_q)) &&
                    (!plane_write || (plane_slot != out_slot_q)));
  a_out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o));
  a_used_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    used_q <= CountW'(Slots));
  // The output registers fill and empty in turn
  a_out_turns : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_full_q == 2'b00) || (out_full_q == 2'b11) |-> out_wr_q == out_rd_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
