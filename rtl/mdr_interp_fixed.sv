// Per-sample depth and per-pixel Gouraud color of each quad, in two stages behind the interpolator's head.
module mdr_interp_fixed
  import mdr_pkg::*;
(
  input  logic                    clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic                    rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Token taken at the head, with the tile it belongs to
  input  logic                    take_i,
  input  mdr_rtok_t               tok_i,
  input  logic [TileCoordW-1:0]   tile_x_i,
  input  logic [TileCoordW-1:0]   tile_y_i,
  input  logic                    ext_i,           // external shading of the token's draw
  input  logic [DataW-1:0]        depth_beat_i,    // depth plane of a primitive, zero without one
  input  mdr_color_planes_t       color_planes_i,  // zero unless Gouraud with a varying color

  // Draw state as of the token in stage 1
  input  logic                    msaa4_i,
  input  logic                    centroid_i,
  input  logic [3:0][7:0]         sample_pos_i,

  // Token leaving stage 2
  output logic                    out_valid_o,
  output mdr_ftok_t               out_o
);

  localparam int unsigned PosW      = 21;    // tile origin minus (X0, Y0)
  localparam int unsigned ZProdW    = 64;
  localparam int unsigned ZBaseW    = 54;    // saturated depth base and per-sample sums
  localparam int unsigned ZOffW     = 48;
  localparam int unsigned CProdW    = 52;
  localparam int unsigned CBaseW    = 42;
  localparam int unsigned COffW     = 36;
  localparam int unsigned NumPoints = 5;     // centre, then samples 0 to 3

  // A base beyond these limits clamps every sample of the tile the same way,
  // because the in-tile offsets stay below 2^49 (depth) and 2^37 (color).
  localparam logic signed [ZBaseW-1:0] ZSatMax = ZBaseW'(64'sd1 <<< 50);
  localparam logic signed [ZBaseW-1:0] ZSatMin = -ZSatMax;
  localparam logic signed [CBaseW-1:0] CSatMax = CBaseW'(64'sd1 <<< 38);
  localparam logic signed [CBaseW-1:0] CSatMin = -CSatMax;

  // HELPERS
  // Evaluation point 0 is the pixel centre, point 1 + s is sample s
  function automatic logic [7:0] point_yx(input logic [3:0][7:0] sample_pos,
                                          input int unsigned point_idx);
    unique case (point_idx)
      0:       return 8'h88;
      1:       return sample_pos[0];
      2:       return sample_pos[1];
      3:       return sample_pos[2];
      default: return sample_pos[3];
    endcase
  endfunction

  function automatic logic [3:0] point_x(input logic [3:0][7:0] sample_pos,
                                         input int unsigned point_idx);
    return 4'(point_yx(sample_pos, point_idx));
  endfunction

  function automatic logic [3:0] point_y(input logic [3:0][7:0] sample_pos,
                                         input int unsigned point_idx);
    return 4'(point_yx(sample_pos, point_idx) >> 4);
  endfunction

  // Signed products at the width of their result
  function automatic logic signed [ZProdW-1:0] zmul(input logic signed [ZGradW-1:0] grad,
                                                    input logic signed [PosW-1:0] offset);
    logic signed [ZProdW-1:0] result;
    result = grad * offset;
    return result;
  endfunction

  function automatic logic signed [CProdW-1:0] cmul(input logic signed [CGradW-1:0] grad,
                                                    input logic signed [PosW-1:0] offset);
    logic signed [CProdW-1:0] result;
    result = grad * offset;
    return result;
  endfunction

  function automatic logic signed [ZOffW-1:0] zpoint(input logic signed [ZGradW-1:0] gx,
                                                     input logic signed [ZGradW-1:0] gy,
                                                     input logic [3:0] px, input logic [3:0] py);
    logic signed [ZOffW-1:0] total;
    total = gx * $signed({1'b0, px}) + gy * $signed({1'b0, py});
    return total;
  endfunction

  function automatic logic signed [COffW-1:0] cpoint(input logic signed [CGradW-1:0] gx,
                                                     input logic signed [CGradW-1:0] gy,
                                                     input logic [3:0] px, input logic [3:0] py);
    logic signed [COffW-1:0] total;
    total = gx * $signed({1'b0, px}) + gy * $signed({1'b0, py});
    return total;
  endfunction

  // STAGE 0: PRIMITIVE PLANES AT THE HEAD
  // Taken with the primitive token. The products at the tile origin are the
  // long paths here, so they are registered before the sums of stage 1.
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits of the depth beat and of the header
  mdr_rec_hdr_t   hdr;
  mdr_z_plane_t   zplane;
  // verilator lint_on UNUSEDSIGNAL
  mdr_prim_data_t prim;
  mdr_prim_info_t info;
  logic           take_prim;
  logic           has_beats;
  logic           gouraud;
  logic signed [PosW-1:0] tile_dx;
  logic signed [PosW-1:0] tile_dy;

  assign prim      = mdr_prim_data_t'(tok_i.data[$bits(mdr_prim_data_t)-1:0]);
  assign hdr       = mdr_rec_hdr_t'(prim.hdr);
  assign zplane    = mdr_z_plane_t'(depth_beat_i);
  assign take_prim = take_i && (tok_i.kind == TokPrim);
  assign has_beats = hdr.len > RecLenW'(2);
  assign gouraud   = (hdr.nplanes == '0) && !hdr.color_flat && has_beats;
  assign tile_dx   = $signed(PosW'({tile_x_i, 9'd0})) - PosW'($signed(prim.geom[SubW-1:0]));
  assign tile_dy   = $signed(PosW'({tile_y_i, 9'd0})) - PosW'($signed(prim.geom[2*SubW-1:SubW]));

  assign info = '{
    rec_kind: hdr.kind,
    front:    hdr.front,
    draw_idx: hdr.draw_idx,
    seq:      hdr.seq
  };

  logic signed [ZGradW-1:0]           z_gx_q;
  logic signed [ZGradW-1:0]           z_gy_q;
  logic [ZW-1:0]                      z_z0_q;
  logic signed [ZProdW-1:0]           z_x_q;
  logic signed [ZProdW-1:0]           z_y_q;
  logic [3:0][CGradW-1:0]             c_gx_q;
  logic [3:0][CGradW-1:0]             c_gy_q;
  logic [3:0][7:0]                    c_c0_q;
  logic [3:0][CProdW-1:0]             c_x_q;
  logic [3:0][CProdW-1:0]             c_y_q;
  logic                               flat_next_q;
  logic [31:0]                        flat_color_next_q;

  always_ff @(posedge clk_i) begin
    if (take_prim) begin
      z_gx_q <= zplane.gx;
      z_gy_q <= zplane.gy;
      z_z0_q <= zplane.z0;
      z_x_q  <= zmul(zplane.gx, tile_dx);
      z_y_q  <= zmul(zplane.gy, tile_dy);
      for (int c = 0; c < 4; c++) begin
        c_gx_q[c] <= color_planes_i[c].gx;
        c_gy_q[c] <= color_planes_i[c].gy;
        c_c0_q[c] <= color_planes_i[c].c0;
        c_x_q[c]  <= cmul(color_planes_i[c].gx, tile_dx);
        c_y_q[c]  <= cmul(color_planes_i[c].gy, tile_dy);
      end
      flat_next_q       <= !gouraud;
      flat_color_next_q <= (hdr.nplanes != '0) ? 32'd0 :
                           (hdr.kind == RecTri) ? hdr.aux[31:0] : prim.geom[127:96];
    end
  end

  // STAGE 1 REGISTERS
  logic                    s1_valid_q;
  logic [2:0]              s1_kind_q;
  logic [RastPayloadW-1:0] s1_data_q;
  logic                    s1_ext_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      s1_kind_q <= tok_i.kind;
      s1_data_q <= (tok_i.kind == TokPrim) ? RastPayloadW'(info) : tok_i.data;
      s1_ext_q  <= ext_i;
    end
  end

  // STAGE 1: PRIMITIVE SUMS, QUAD STEPS
  // A primitive in stage 1 loads the sums that quads read in stage 2, and a
  // quad in stage 1 reads the gradients that its primitive loaded at the head.
  logic s1_prim;
  logic s1_quad;

  assign s1_prim = s1_valid_q && (s1_kind_q == TokPrim);
  assign s1_quad = s1_kind_q == TokQuad;

  logic signed [ZBaseW-1:0]             z_base_q;
  logic [15:0][ZOffW-1:0]               z_off_q;
  logic [3:0][CBaseW-1:0]               c_base_q;
  logic [3:0][NumPoints-1:0][COffW-1:0] c_point_q;
  logic [3:0][3:0][COffW-1:0]           c_pix_q;
  logic                                 flat_q;
  logic [31:0]                          flat_color_q;

  logic signed [ZBaseW-1:0]             z_base_next;
  logic [15:0][ZOffW-1:0]               z_off_next;
  logic [3:0][CBaseW-1:0]               c_base_next;
  logic [3:0][NumPoints-1:0][COffW-1:0] c_point_next;
  logic [3:0][3:0][COffW-1:0]           c_pix_next;

  always_comb begin
    logic signed [ZProdW-1:0] z_base_full;
    logic signed [ZOffW-1:0]  zgx16;
    logic signed [ZOffW-1:0]  zgy16;
    logic [3:0][ZOffW-1:0]    z_samp;
    logic signed [ZOffW-1:0]  z_pix [4]; // x step in bit 0, y step in bit 1

    // Plane values at the tile origin, with the rounding half folded in
    z_base_full = $signed({23'd0, z_z0_q, 1'b1, 15'd0}) + z_x_q + z_y_q;
    if (z_base_full > ZProdW'(ZSatMax)) begin
      z_base_next = ZSatMax;
    end else if (z_base_full < ZProdW'(ZSatMin)) begin
      z_base_next = ZSatMin;
    end else begin
      z_base_next = ZBaseW'(z_base_full);
    end

    // The pixel steps are summed beside the sample products, to keep one adder on the path
    zgx16     = ZOffW'(z_gx_q) <<< 4;
    zgy16     = ZOffW'(z_gy_q) <<< 4;
    z_pix[0]  = '0;
    z_pix[1]  = zgx16;
    z_pix[2]  = zgy16;
    z_pix[3]  = zgx16 + zgy16;
    for (int s = 0; s < 4; s++) begin
      z_samp[s] = zpoint(z_gx_q, z_gy_q, point_x(sample_pos_i, s + 1),
                         point_y(sample_pos_i, s + 1));
    end
    for (int k = 0; k < 16; k++) begin
      z_off_next[k] = $signed(z_samp[msaa4_i ? k % 4 : 0]) + z_pix[k / 4];
    end

    for (int c = 0; c < 4; c++) begin
      logic signed [CProdW-1:0] c_base_full;
      logic signed [COffW-1:0]  cgx16;
      logic signed [COffW-1:0]  cgy16;
      c_base_full = $signed({27'd0, c_c0_q[c], 1'b1, 15'd0}) + $signed(c_x_q[c]) +
                    $signed(c_y_q[c]);
      if (c_base_full > CProdW'(CSatMax)) begin
        c_base_next[c] = CSatMax;
      end else if (c_base_full < CProdW'(CSatMin)) begin
        c_base_next[c] = CSatMin;
      end else begin
        c_base_next[c] = CBaseW'(c_base_full);
      end
      cgx16 = COffW'($signed(c_gx_q[c])) <<< 4;
      cgy16 = COffW'($signed(c_gy_q[c])) <<< 4;
      c_pix_next[c][0] = '0;
      c_pix_next[c][1] = cgx16;
      c_pix_next[c][2] = cgy16;
      c_pix_next[c][3] = cgx16 + cgy16;
      for (int j = 0; j < NumPoints; j++) begin
        c_point_next[c][j] = cpoint(c_gx_q[c], c_gy_q[c], point_x(sample_pos_i, j),
                                    point_y(sample_pos_i, j));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_prim) begin
      z_base_q     <= z_base_next;
      z_off_q      <= z_off_next;
      c_base_q     <= c_base_next;
      c_point_q    <= c_point_next;
      c_pix_q      <= c_pix_next;
      flat_q       <= flat_next_q;
      flat_color_q <= flat_color_next_q;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Anti-aliased coverage is passed on, not read
  mdr_quad_t                  s1_quad_data;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ZBaseW-1:0]   z_step_x;
  logic signed [ZBaseW-1:0]   z_step_y;
  logic [3:0][CBaseW-1:0]     c_step;
  logic [3:0][2:0]            point;

  assign s1_quad_data = mdr_quad_t'(s1_data_q[$bits(mdr_quad_t)-1:0]);

  always_comb begin
    // The two depth steps are added in stage 2, whose sum has room for a third term
    z_step_x = z_gx_q * $signed({1'b0, s1_quad_data.qx});
    z_step_y = z_gy_q * $signed({1'b0, s1_quad_data.qy});
    for (int c = 0; c < 4; c++) begin
      logic signed [CBaseW-1:0] step;
      step = $signed(c_gx_q[c]) * $signed({1'b0, s1_quad_data.qx}) +
             $signed(c_gy_q[c]) * $signed({1'b0, s1_quad_data.qy});
      c_step[c] = step;
    end
    for (int p = 0; p < 4; p++) begin
      logic [3:0] pix_cov;
      pix_cov  = s1_quad_data.cov[4*p +: 4];
      point[p] = 3'd0;
      if (centroid_i && msaa4_i && (pix_cov != 4'h0) && (pix_cov != 4'hf)) begin
        for (int s = 3; s >= 0; s--) begin
          if (pix_cov[s]) begin
            point[p] = 3'(s + 1);
          end
        end
      end
    end
  end

  // STAGE 2 REGISTERS
  logic                     s2_valid_q;
  logic [2:0]               s2_kind_q;
  logic [RastPayloadW-1:0]  s2_data_q;
  logic                     s2_ext_q;
  logic signed [ZBaseW-1:0] s2_z_step_x_q;
  logic signed [ZBaseW-1:0] s2_z_step_y_q;
  logic [3:0][CBaseW-1:0]   s2_c_step_q;
  logic [3:0][2:0]          s2_point_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_kind_q <= s1_kind_q;
      s2_data_q <= s1_data_q;
      s2_ext_q  <= s1_ext_q;
    end
    if (s1_valid_q && s1_quad) begin
      s2_z_step_x_q <= z_step_x;
      s2_z_step_y_q <= z_step_y;
      s2_c_step_q <= c_step;
      s2_point_q  <= point;
    end
  end

  // STAGE 2: SAMPLE DEPTH AND PIXEL COLOR
  mdr_frag_quad_t frag;

  function automatic logic [COffW-1:0] point_off(input logic [NumPoints-1:0][COffW-1:0] offsets,
                                                 input logic [2:0] point_sel);
    unique case (point_sel)
      3'd0:    return offsets[0];
      3'd1:    return offsets[1];
      3'd2:    return offsets[2];
      3'd3:    return offsets[3];
      default: return offsets[4];
    endcase
  endfunction

  always_comb begin
    logic signed [ZBaseW-1:0] qz;
    qz         = z_base_q + (s2_z_step_x_q <<< 5) + (s2_z_step_y_q <<< 5);
    frag.ext   = s2_ext_q;
    frag.quad  = mdr_quad_t'(s2_data_q[$bits(mdr_quad_t)-1:0]);
    for (int k = 0; k < 16; k++) begin
      logic signed [ZBaseW-1:0] zsum;
      zsum = qz + ZBaseW'($signed(z_off_q[k]));
      if (zsum < 0) begin
        frag.z[k] = '0;
      end else if (zsum[ZBaseW-2:40] != '0) begin
        frag.z[k] = '1;
      end else begin
        frag.z[k] = zsum[39:16];
      end
    end
    for (int c = 0; c < 4; c++) begin
      logic signed [CBaseW-1:0] qc;
      qc = $signed(c_base_q[c]) + ($signed(s2_c_step_q[c]) <<< 5);
      for (int p = 0; p < 4; p++) begin
        logic signed [CBaseW-1:0] csum;
        csum = qc + CBaseW'($signed(c_pix_q[c][p])) +
               CBaseW'($signed(point_off(c_point_q[c], s2_point_q[p])));
        if (flat_q) begin
          frag.color[p][8*c +: 8] = flat_color_q[8*c +: 8];
        end else if (csum < 0) begin
          frag.color[p][8*c +: 8] = 8'h00;
        end else if (csum[CBaseW-2:24] != '0) begin
          frag.color[p][8*c +: 8] = 8'hff;
        end else begin
          frag.color[p][8*c +: 8] = csum[23:16];
        end
      end
    end
  end

  assign out_valid_o = s2_valid_q;
  assign out_o.kind  = s2_kind_q;
  assign out_o.data  = (s2_kind_q == TokQuad) ? FragPayloadW'(frag) : FragPayloadW'(s2_data_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_kind_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_i |-> (tok_i.kind <= TokTileEnd));
  a_out_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (out_o.kind == TokQuad) |-> !$isunknown(out_o.data));
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_reset_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !out_valid_o);
`endif

endmodule
