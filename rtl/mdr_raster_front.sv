// Rasterizer front end: edge functions of a record rebased to the tile, queued for the coarse stage.
module mdr_raster_front
  import mdr_pkg::*;
#(
  parameter int unsigned EdgeW  = 36,  // tile-local edge value, saturated
  parameter int unsigned CoefW  = 22,  // edge coefficients A and B
  parameter int unsigned BoundW = 6,   // tile-local pixel bound, 0 to 32
  parameter int unsigned Depth  = 4,   // primitive queue entries
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned NumRects   = 8,
  localparam int unsigned TilePix    = 32
) (
  input  logic                                clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset on the clock, the flops use it asynchronously
  input  logic                                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                                in_valid_i,     // admitted against credit_o
  input  logic [2:0]                          in_kind_i,
  // verilator lint_off UNUSEDSIGNAL
  // The kind comes from admission, which turns a primitive into its draw-state token first
  input  mdr_sched_tok_t                      in_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                                credit_o,
  output logic                                out_valid_o,
  input  logic                                out_pop_i,
  output logic [2:0]                          out_kind_o,
  output logic [TileCoordW-1:0]               out_tx_o,
  output logic [TileCoordW-1:0]               out_ty_o,
  output logic [NumEdges-1:0]                 out_edge_en_o,
  output logic [NumEdges-1:0][CoefW-1:0]      out_a_o,
  output logic [NumEdges-1:0][CoefW-1:0]      out_b_o,
  output logic [NumEdges-1:0][EdgeW-1:0]      out_e0_o,
  output logic                                out_pixel_o,    // one corner test per pixel and edge
  output logic                                out_msaa4_o,
  output logic [NumSamples-1:0][7:0]          out_samples_o,
  output logic [BoundW-1:0]                   out_x0_o,       // box, tile-local pixels x0 <= p < x1
  output logic [BoundW-1:0]                   out_x1_o,
  output logic [BoundW-1:0]                   out_y0_o,
  output logic [BoundW-1:0]                   out_y1_o,
  output logic [NumRects-1:0]                 out_incl_o,
  output logic [NumRects-1:0]                 out_excl_o,
  output logic [TilePix-1:0]                  out_stip_bits_o,
  output logic [4:0]                          out_stip_base_o,
  output logic                                out_stip_reverse_o,
  output logic                                out_stip_columns_o,
  output logic                                out_stip_en_o,
  output logic                                idle_o
);

  localparam int unsigned ProdW  = 2 * CoefW;
  localparam int unsigned HalfW  = 16;   // line width of a smooth line, else half width
  localparam int unsigned SumW   = ProdW + 2;
  localparam int unsigned SatW   = EdgeW - 2;   // saturation range of the tile-origin value
  localparam int unsigned LocW   = 14;          // tile-local pixel coordinate, signed
  localparam int unsigned ExtW   = SubW + 4;
  localparam int unsigned PtrW   = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Stages = 3;           // register stages ahead of the queue

  typedef logic [NumEdges-1:0][CoefW-1:0] coef_vec_t;

  typedef struct packed {
    logic [2:0]                     kind;
    logic [TileCoordW-1:0]          tx;
    logic [TileCoordW-1:0]          ty;
    logic [NumEdges-1:0]            en;
    coef_vec_t                      a;
    coef_vec_t                      b;
    logic [NumEdges-1:0][EdgeW-1:0] e0;
    logic                           pixel;
    logic                           msaa4;
    logic [NumSamples-1:0][7:0]     samples;
    logic [BoundW-1:0]              x0;
    logic [BoundW-1:0]              x1;
    logic [BoundW-1:0]              y0;
    logic [BoundW-1:0]              y1;
    logic [NumRects-1:0]            incl;
    logic [NumRects-1:0]            excl;
  } edge_entry_t;

  typedef struct packed {
    logic [TilePix-1:0] bits;
    logic [4:0]         base;
    logic               reverse;
    logic               columns;
    logic               enable;
  } stip_entry_t;

  // TILE
  logic [TileCoordW-1:0] tile_tx_q;
  logic [TileCoordW-1:0] tile_ty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_tx_q <= '0;
      tile_ty_q <= '0;
    end else if (in_valid_i && (in_kind_i == TokTileBegin)) begin
      tile_tx_q <= in_i.tile.tx;
      tile_ty_q <= in_i.tile.ty;
    end
  end

  // EDGE DERIVATION
  // Every edge is E = A*(X - Xr) + B*(Y - Yr) + K, covered when E - bias >= 0.
  // verilator lint_off UNUSEDSIGNAL
  // Records and draw state are decoded whole, the front end needs only the box, geometry and some draw fields
  mdr_rec_hdr_t     hdr;
  mdr_tri_geom_t    tri_geom;
  mdr_line_geom_t   line_geom;
  mdr_draw_state_t  draw;
  // verilator lint_on UNUSEDSIGNAL
  logic             is_prim;
  logic             is_tri;
  logic             conservative;
  logic             smooth;
  logic             line_neg;
  logic [CoefW-1:0] line_dx;
  logic [CoefW-1:0] line_dy;
  logic [CoefW-1:0] major_mag;
  logic [CoefW-1:0] minor_signed;
  logic [CoefW-1:0] major_sign;
  logic [CoefW-1:0] origin_x;
  logic [CoefW-1:0] origin_y;

  coef_vec_t                      d_a;
  coef_vec_t                      d_b;
  coef_vec_t                      d_ref_x;
  coef_vec_t                      d_ref_y;
  logic [NumEdges-1:0][HalfW-1:0] d_k_half;
  coef_vec_t                      d_k_mag;
  logic [NumEdges-1:0]            d_bias;
  logic [NumEdges-1:0]            d_en;

  assign hdr          = mdr_rec_hdr_t'(in_i.hdr);
  assign tri_geom     = mdr_tri_geom_t'(in_i.geom);
  assign line_geom    = mdr_line_geom_t'(in_i.geom);
  assign draw         = in_i.draw;
  assign is_prim      = (in_kind_i == TokPrim);
  assign is_tri       = (hdr.kind == RecTri);
  assign conservative = is_tri && (draw.fill == FillConservative);
  assign smooth       = (hdr.kind == RecSmooth) && !line_geom.point;
  assign origin_x     = CoefW'({tile_tx_q, 9'd0});
  assign origin_y     = CoefW'({tile_ty_q, 9'd0});
  assign line_dx      = CoefW'(line_geom.x1) - CoefW'(line_geom.x0);
  assign line_dy      = CoefW'(line_geom.y1) - CoefW'(line_geom.y0);

  function automatic logic [CoefW-1:0] negate(input logic [CoefW-1:0] value, input logic neg);
    return neg ? (~value + 1'b1) : value;
  endfunction

  always_comb begin
    // Major-axis sign and magnitude of a line
    line_neg     = line_geom.x_major ? line_dx[CoefW-1] : line_dy[CoefW-1];
    major_mag    = negate(line_geom.x_major ? line_dx : line_dy, line_neg);
    minor_signed = negate(line_geom.x_major ? line_dy : line_dx, line_neg);
    major_sign   = line_neg ? '1 : CoefW'(1);

    d_a      = '0;
    d_b      = '0;
    d_ref_x  = '0;
    d_ref_y  = '0;
    d_k_half = '0;
    d_k_mag  = '0;
    d_bias   = '0;
    d_en     = '0;

    if (is_tri) begin
      // Triangle edges (v0, v1), (v1, v2), (v2, v0)
      d_a[0]     = CoefW'(tri_geom.y0) - CoefW'(tri_geom.y1);
      d_b[0]     = CoefW'(tri_geom.x1) - CoefW'(tri_geom.x0);
      d_ref_x[0] = CoefW'(tri_geom.x0);
      d_ref_y[0] = CoefW'(tri_geom.y0);
      d_a[1]     = CoefW'(tri_geom.y1) - CoefW'(tri_geom.y2);
      d_b[1]     = CoefW'(tri_geom.x2) - CoefW'(tri_geom.x1);
      d_ref_x[1] = CoefW'(tri_geom.x1);
      d_ref_y[1] = CoefW'(tri_geom.y1);
      d_a[2]     = CoefW'(tri_geom.y2) - CoefW'(tri_geom.y0);
      d_b[2]     = CoefW'(tri_geom.x0) - CoefW'(tri_geom.x2);
      d_ref_x[2] = CoefW'(tri_geom.x2);
      d_ref_y[2] = CoefW'(tri_geom.y2);
      d_en       = 4'b0111;
      for (int e = 0; e < 3; e++) begin
        // Top-left rule, dropped in conservative mode
        d_bias[e] = !conservative &&
                    !((!d_a[e][CoefW-1] && (d_a[e] != '0)) ||
                      ((d_a[e] == '0) && !d_b[e][CoefW-1] && (d_b[e] != '0)));
      end
    end else if (line_geom.point) begin
      // Point square: left, right, top, bottom
      d_a[0] = CoefW'(1);
      d_a[1] = '1;
      d_b[2] = CoefW'(1);
      d_b[3] = '1;
      for (int e = 0; e < 4; e++) begin
        d_ref_x[e]  = CoefW'(line_geom.x0);
        d_ref_y[e]  = CoefW'(line_geom.y0);
        d_k_half[e] = HalfW'(line_geom.half_width);
        d_k_mag[e]  = CoefW'(1);
      end
      d_bias = 4'b1010;
      d_en   = 4'b1111;
    end else begin
      // Line sides and caps, written for the x-major case and swapped for y-major
      for (int e = 0; e < 4; e++) begin
        d_ref_x[e] = CoefW'(line_geom.x0);
        d_ref_y[e] = CoefW'(line_geom.y0);
      end
      d_ref_x[3]  = CoefW'(line_geom.x1);
      d_ref_y[3]  = CoefW'(line_geom.y1);
      d_k_half[0] = HalfW'(line_geom.half_width);
      d_k_half[1] = HalfW'(line_geom.half_width);
      d_k_mag[0]  = major_mag;
      d_k_mag[1]  = major_mag;
      if (line_geom.x_major) begin
        d_a[0] = ~minor_signed + 1'b1;
        d_b[0] = major_mag;
        d_a[1] = minor_signed;
        d_b[1] = ~major_mag + 1'b1;
        d_a[2] = major_sign;
        d_a[3] = ~major_sign + 1'b1;
      end else begin
        d_a[0] = major_mag;
        d_b[0] = ~minor_signed + 1'b1;
        d_a[1] = ~major_mag + 1'b1;
        d_b[1] = minor_signed;
        d_b[2] = major_sign;
        d_b[3] = ~major_sign + 1'b1;
      end
      d_bias = 4'b1010;
      d_en   = 4'b1111;
      // A smooth line takes the pixels whose open square meets the open band of width
      // line_width, so its edges are doubled to keep the half width integral.
      if (smooth) begin
        for (int e = 0; e < 4; e++) begin
          d_a[e] = d_a[e] << 1;
          d_b[e] = d_b[e] << 1;
        end
        d_k_half[0] = draw.line_width;
        d_k_half[1] = draw.line_width;
        d_bias      = 4'b1111;
      end
    end
  end

  // Box in tile-local pixels, narrowed for a smooth line to the rows or columns that meet its band
  logic signed [ExtW-1:0] minor_lo;
  logic signed [ExtW-1:0] minor_hi;
  logic signed [ExtW-1:0] ext_lo;
  logic signed [ExtW-1:0] ext_hi;
  logic [LocW-1:0]        box_x0;
  logic [LocW-1:0]        box_x1;
  logic [LocW-1:0]        box_y0;
  logic [LocW-1:0]        box_y1;
  logic [LocW-1:0]        tile_px;
  logic [LocW-1:0]        tile_py;

  // A band edge of a line in the guard band reaches pixel 18,432, past the signed range
  // of LocW, so it is clamped to the target's far edge at 4096, which LocW holds.
  function automatic logic [LocW-1:0] to_pixel(input logic signed [ExtW-1:0] value);
    if (value < -ExtW'(1)) begin
      return '1;
    end
    if (value > ExtW'(1 << (CoordW - 1))) begin
      return LocW'(1 << (CoordW - 1));
    end
    return LocW'(value);
  endfunction

  function automatic logic [BoundW-1:0] to_bound(input logic [LocW-1:0] value);
    if ($signed(value) < 0) begin
      return '0;
    end
    if ($signed(value) > $signed(LocW'(TilePix))) begin
      return BoundW'(TilePix);
    end
    return BoundW'(value);
  endfunction

  always_comb begin
    logic signed [ExtW-1:0] v0;
    logic signed [ExtW-1:0] v1;
    v0 = line_geom.x_major ? ExtW'(line_geom.y0) : ExtW'(line_geom.x0);
    v1 = line_geom.x_major ? ExtW'(line_geom.y1) : ExtW'(line_geom.x1);
    minor_lo = (v0 < v1) ? v0 : v1;
    minor_hi = (v0 < v1) ? v1 : v0;
    // Every operand is signed, so the shifts stay arithmetic for an end above or left of the target
    ext_lo = (((minor_lo <<< 1) - $signed(ExtW'(draw.line_width)) - ExtW'(32)) >>> 5) + ExtW'(1);
    ext_hi = ((minor_hi <<< 1) + $signed(ExtW'(draw.line_width)) + ExtW'(31)) >>> 5;
    box_x0 = LocW'(hdr.xmin);
    box_x1 = LocW'(hdr.xmax) + 1'b1;
    box_y0 = LocW'(hdr.ymin);
    box_y1 = LocW'(hdr.ymax) + 1'b1;
    if (smooth && line_geom.x_major) begin
      if ($signed(to_pixel(ext_lo)) > $signed(box_y0)) begin
        box_y0 = to_pixel(ext_lo);
      end
      if ($signed(to_pixel(ext_hi)) < $signed(box_y1)) begin
        box_y1 = to_pixel(ext_hi);
      end
    end else if (smooth) begin
      if ($signed(to_pixel(ext_lo)) > $signed(box_x0)) begin
        box_x0 = to_pixel(ext_lo);
      end
      if ($signed(to_pixel(ext_hi)) < $signed(box_x1)) begin
        box_x1 = to_pixel(ext_hi);
      end
    end
  end

  assign tile_px = LocW'({tile_tx_q, 5'd0});
  assign tile_py = LocW'({tile_ty_q, 5'd0});

  // STAGE 1: COEFFICIENTS
  logic [Stages-1:0]              valid_q;
  logic [2:0]                     s1_kind;
  logic [TileCoordW-1:0]          s1_tx;
  logic [TileCoordW-1:0]          s1_ty;
  coef_vec_t                      s1_a;
  coef_vec_t                      s1_b;
  coef_vec_t                      s1_dx;
  coef_vec_t                      s1_dy;
  logic [NumEdges-1:0][HalfW-1:0] s1_k_half;
  coef_vec_t                      s1_k_mag;
  logic [NumEdges-1:0]            s1_bias;
  logic [NumEdges-1:0]            s1_en;
  logic                           s1_pixel;
  logic                           s1_msaa4;
  logic [NumSamples-1:0][7:0]     s1_samples;
  logic [BoundW-1:0]              s1_x0;
  logic [BoundW-1:0]              s1_x1;
  logic [BoundW-1:0]              s1_y0;
  logic [BoundW-1:0]              s1_y1;
  logic [NumRects-1:0]            s1_incl;
  logic [NumRects-1:0]            s1_excl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_kind <= in_kind_i;
      s1_tx   <= in_i.tile.tx;
      s1_ty   <= in_i.tile.ty;
      s1_a    <= d_a;
      s1_b    <= d_b;
      for (int e = 0; e < NumEdges; e++) begin
        s1_dx[e] <= origin_x - d_ref_x[e];
        s1_dy[e] <= origin_y - d_ref_y[e];
      end
      s1_k_half  <= d_k_half;
      s1_k_mag   <= d_k_mag;
      s1_bias    <= d_bias;
      s1_en      <= is_prim ? d_en : '0;
      s1_pixel   <= conservative || smooth;
      s1_msaa4   <= draw.msaa4;
      s1_samples <= draw.sample_pos;
      s1_x0      <= to_bound(box_x0 - tile_px);
      s1_x1      <= to_bound(box_x1 - tile_px);
      s1_y0      <= to_bound(box_y0 - tile_py);
      s1_y1      <= to_bound(box_y1 - tile_py);
      s1_incl    <= draw.clip_en & ~draw.clip_excl;
      s1_excl    <= draw.clip_en & draw.clip_excl;
    end
  end

  // TILE-ORIGIN VALUE, SATURATED
  // The value moves by less than 2^30 across a tile, so clamping it to SatW bits
  // keeps every sign inside the tile and lets the later adders stay narrow.
  logic [NumEdges-1:0][SumW-1:0]  e_full;
  logic [NumEdges-1:0][EdgeW-1:0] e0;

  function automatic logic [EdgeW-1:0] saturate(input logic [SumW-1:0] value);
    logic signed [SumW-1:0] hi;
    logic signed [SumW-1:0] lo;
    hi = SumW'((64'sd1 <<< SatW) - 1);
    lo = -SumW'(64'sd1 <<< SatW);
    if ($signed(value) > hi) begin
      return EdgeW'(hi);
    end
    if ($signed(value) < lo) begin
      return EdgeW'(lo);
    end
    return EdgeW'(value);
  endfunction

  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      e_full[e] = SumW'($signed(s1_a[e]) * $signed(s1_dx[e])) +
                  SumW'($signed(s1_b[e]) * $signed(s1_dy[e])) +
                  SumW'($signed({1'b0, s1_k_half[e]}) * $signed(s1_k_mag[e])) -
                  SumW'(s1_bias[e]);
      e0[e] = saturate(e_full[e]);
    end
  end

  // STIPPLE
  logic stip_valid;
  logic stip_enable;

  assign stip_enable = is_prim && !is_tri && !line_geom.point && draw.stipple_en;

  stip_entry_t stip_next;

  mdr_raster_stipple u_stipple (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (in_valid_i),
    .enable_i (stip_enable),
    .pattern_i(draw.stipple_pattern),
    .factor_i (draw.stipple_factor),
    .start_i  (hdr.aux[15:0]),
    .x_major_i(line_geom.x_major),
    .x0_i     (line_geom.x0),
    .y0_i     (line_geom.y0),
    .x1_i     (line_geom.x1),
    .y1_i     (line_geom.y1),
    .tx_i     (tile_tx_q),
    .ty_i     (tile_ty_q),
    .valid_o  (stip_valid),
    .bits_o   (stip_next.bits),
    .base_o   (stip_next.base),
    .reverse_o(stip_next.reverse),
    .columns_o(stip_next.columns),
    .enable_o (stip_next.enable)
  );

  // PRIMITIVE QUEUE
  // The edge half of an entry is written two cycles before its stipple half. An
  // entry counts for the coarse stage once both are in.
  edge_entry_t       edge_q [Depth];
  stip_entry_t       stip_q [Depth];
  edge_entry_t       edge_next;
  logic [PtrW-1:0]   edge_ptr_q;
  logic [PtrW-1:0]   stip_ptr_q;
  logic [PtrW-1:0]   rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              pop;
  logic [CountW:0]   reserved;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  assign edge_next.kind    = s1_kind;
  assign edge_next.tx      = s1_tx;
  assign edge_next.ty      = s1_ty;
  assign edge_next.en      = s1_en;
  assign edge_next.a       = s1_a;
  assign edge_next.b       = s1_b;
  assign edge_next.e0      = e0;
  assign edge_next.pixel   = s1_pixel;
  assign edge_next.msaa4   = s1_msaa4;
  assign edge_next.samples = s1_samples;
  assign edge_next.x0      = s1_x0;
  assign edge_next.x1      = s1_x1;
  assign edge_next.y0      = s1_y0;
  assign edge_next.y1      = s1_y1;
  assign edge_next.incl    = s1_incl;
  assign edge_next.excl    = s1_excl;

  assign pop         = out_pop_i && out_valid_o;
  assign reserved    = (CountW + 1)'(count_q) + (CountW + 1)'(valid_q[0]) +
                       (CountW + 1)'(valid_q[1]) + (CountW + 1)'(valid_q[2]);
  assign credit_o    = reserved < (CountW + 1)'(Depth);
  assign out_valid_o = (count_q != '0);
  assign idle_o      = (reserved == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_ptr_q <= '0;
      stip_ptr_q <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
    end else begin
      if (valid_q[0]) begin
        edge_ptr_q <= next_ptr(edge_ptr_q);
      end
      if (stip_valid) begin
        stip_ptr_q <= next_ptr(stip_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (stip_valid && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !stip_valid) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      edge_q[edge_ptr_q] <= edge_next;
    end
    if (stip_valid) begin
      stip_q[stip_ptr_q] <= stip_next;
    end
  end

  // QUEUE HEAD
  edge_entry_t head_edge;
  stip_entry_t head_stip;

  assign head_edge          = edge_q[rd_ptr_q];
  assign head_stip          = stip_q[rd_ptr_q];
  assign out_kind_o         = head_edge.kind;
  assign out_tx_o           = head_edge.tx;
  assign out_ty_o           = head_edge.ty;
  assign out_edge_en_o      = head_edge.en;
  assign out_a_o            = head_edge.a;
  assign out_b_o            = head_edge.b;
  assign out_e0_o           = head_edge.e0;
  assign out_pixel_o        = head_edge.pixel;
  assign out_msaa4_o        = head_edge.msaa4;
  assign out_samples_o      = head_edge.samples;
  assign out_x0_o           = head_edge.x0;
  assign out_x1_o           = head_edge.x1;
  assign out_y0_o           = head_edge.y0;
  assign out_y1_o           = head_edge.y1;
  assign out_incl_o         = head_edge.incl;
  assign out_excl_o         = head_edge.excl;
  assign out_stip_bits_o    = head_stip.bits;
  assign out_stip_base_o    = head_stip.base;
  assign out_stip_reverse_o = head_stip.reverse;
  assign out_stip_columns_o = head_stip.columns;
  assign out_stip_en_o      = head_stip.enable;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_in_credit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> credit_o);
  a_reserved_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved <= (CountW + 1)'(Depth));
  a_stipple_in_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stip_valid == valid_q[Stages-1]);
  a_halves_in_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(edge_ptr_q) == (int'(stip_ptr_q) + int'(valid_q[1]) + int'(valid_q[2])) % Depth);
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_pop_i |-> out_valid_o);
  a_head_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> !$isunknown({head_edge.kind, head_edge.en}));
`endif

endmodule
