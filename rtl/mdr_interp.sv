// Interpolator: per-sample depth, Gouraud color and perspective attributes of each quad.
module mdr_interp
  import mdr_pkg::*;
#(
  // verilator lint_off UNUSEDPARAM
  // Kept for a uniform instantiation, no size here depends on it
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
  // verilator lint_on UNUSEDPARAM
) (
  input  logic            clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic            rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  logic            tok_valid_i,
  output logic            tok_ready_o,
  input  mdr_raster_tok_t tok_i,

  input  logic            plane_valid_i,
  output logic            plane_ready_o,
  input  mdr_plane_beat_t plane_i,

  output logic            out_valid_o,
  input  logic            out_ready_i,
  output mdr_frag_tok_t   out_o,

  output logic            idle_o
);

  localparam bit          PerspPresent = 1'b1;  // mdr_interp_persp hooked up
  localparam int unsigned DelaySteps   = PerspLatency - 1;
  localparam int unsigned PerspPlanes  = MaxAttrs + 1;
  localparam int unsigned PosW         = 21;
  localparam int unsigned OffW         = 21;    // tile origin minus (X0, Y0)
  localparam int unsigned BufBeats     = MaxRecBeats - 3;
  localparam int unsigned BeatIdxW     = $clog2(MaxRecBeats);
  localparam int unsigned ZProdW       = 64;
  localparam int unsigned ZBaseW       = 54;    // saturated depth base and per-sample sums
  localparam int unsigned ZOffW        = 48;
  localparam int unsigned CProdW       = 52;
  localparam int unsigned CBaseW       = 42;
  localparam int unsigned COffW        = 36;
  localparam int unsigned NumPoints    = 5;     // centre, then samples 0 to 3

  // A base beyond these limits clamps every sample of the tile the same way,
  // because the in-tile offsets stay below 2^49 (depth) and 2^37 (color).
  localparam logic signed [ZBaseW-1:0] ZSatMax = ZBaseW'(64'sd1 <<< 50);
  localparam logic signed [ZBaseW-1:0] ZSatMin = -ZSatMax;
  localparam logic signed [CBaseW-1:0] CSatMax = CBaseW'(64'sd1 <<< 38);
  localparam logic signed [CBaseW-1:0] CSatMin = -CSatMax;

  typedef enum logic {
    SetIdle,
    SetSum
  } set_state_e;

  typedef struct packed {
    logic [2:0]       kind;
    mdr_tile_info_t   tile;
    mdr_draw_state_t  draw;
    logic [DataW-1:0] hdr;
    mdr_quad_t        quad;
  } tok_info_t;

  typedef struct packed {
    tok_info_t                          info;
    logic signed [ZBaseW-1:0]           qz;
    logic [3:0][CBaseW-1:0]             qc;
    logic [3:0][2:0]                    point;  // 0 centre, 1 + s for sample s
  } s1_t;

  typedef struct packed {
    logic [2:0]          kind;
    mdr_tile_info_t      tile;
    mdr_draw_state_t     draw;
    logic [DataW-1:0]    hdr;
    logic [3:0][31:0]    color;
    logic [15:0][ZW-1:0] z;
    mdr_quad_t           quad;
  } s2_t;

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // PIPELINE CONTROL
  logic            adv;
  logic            r0_valid_q;
  mdr_raster_tok_t r0_q;
  logic            r0_is_prim;
  logic            r0_move;
  logic            r0_quad;
  logic            r1_valid_q;
  s1_t             r1_q;
  logic            load_done;

  logic [DelaySteps-1:0]          dl_valid_q;
  s2_t                            dl_out;
  logic                           rout_valid_q;
  mdr_frag_tok_t                  rout_q;

  assign adv         = !rout_valid_q || out_ready_i;
  assign r0_is_prim  = r0_q.kind == TokPrim;
  assign r0_move     = adv && r0_valid_q && !r0_is_prim;
  assign r0_quad     = r0_q.kind == TokQuad;
  assign tok_ready_o = active_q && (!r0_valid_q || r0_move || load_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
    end else if (tok_ready_o) begin
      r0_valid_q <= tok_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tok_ready_o && tok_valid_i) begin
      r0_q <= tok_i;
    end
  end

  // PLANE BEATS
  // Two record slots, filled and used in turn, so the beats of the next
  // records are taken while the current primitive loads and its quads flow.
  // A primitive without beats leaves a record already taken in place.
  set_state_e                 set_state_q;
  logic [BeatIdxW-1:0]        beat_idx_q;
  logic [1:0]                 rec_ready_q;    // per slot
  logic                       fill_slot_q;    // slot taking beats
  logic                       use_slot_q;     // record of the oldest unloaded primitive
  logic                       rec_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved bits of the depth beat and of the header
  mdr_z_plane_t               beat_z;
  logic [1:0][DataW-1:0]      zbeat_q;
  logic [1:0][BufBeats-1:0][DataW-1:0] slot_buf_q;
  logic [BufBeats-1:0][DataW-1:0] buf_q;
  logic                       beat_take;
  logic                       prim_go;
  logic                       early_go;
  logic                       late_go;
  logic                       has_beats;
  logic                       go_has_beats;
  logic                       in_has_beats;
  mdr_rec_hdr_t               r0_hdr;
  mdr_rec_hdr_t               in_hdr;
  mdr_rec_hdr_t               go_hdr;
  mdr_raster_tok_t            go_tok;
  // verilator lint_on UNUSEDSIGNAL

  assign r0_hdr        = mdr_rec_hdr_t'(r0_q.hdr);
  assign has_beats     = r0_hdr.len > RecLenW'(2);
  assign in_hdr        = mdr_rec_hdr_t'(tok_i.hdr);
  assign in_has_beats  = in_hdr.len > RecLenW'(2);

  // A primitive whose record is in starts its setup products as it enters
  // stage 0, so it holds stage 0 for a single cycle. Only a primitive that
  // follows no other unloaded primitive may do so, because the buffered
  // record belongs to the oldest one.
  assign early_go      = tok_valid_i && tok_ready_o && (tok_i.kind == TokPrim) &&
                         !(r0_valid_q && r0_is_prim) &&
                         (rec_ready || !in_has_beats);
  assign late_go       = (set_state_q == SetIdle) && r0_valid_q && r0_is_prim &&
                         (rec_ready || !has_beats);
  assign prim_go       = early_go || late_go;
  // Selected by registered state only, to keep the output ready out of the
  // setup multipliers
  assign go_tok        = late_go ? r0_q : tok_i;
  assign go_hdr        = mdr_rec_hdr_t'(go_tok.hdr);
  assign go_has_beats  = go_hdr.len > RecLenW'(2);
  assign rec_ready     = rec_ready_q[use_slot_q];
  assign plane_ready_o = active_q && !rec_ready_q[fill_slot_q];
  assign beat_take     = plane_ready_o && plane_valid_i;

  // A slot is filled only while not ready and used only while ready, so the
  // two updates below never meet in one slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_ready_q <= '0;
      fill_slot_q <= 1'b0;
      use_slot_q  <= 1'b0;
      beat_idx_q  <= '0;
    end else begin
      if (load_done && has_beats) begin
        rec_ready_q[use_slot_q] <= 1'b0;
        use_slot_q              <= !use_slot_q;
      end
      if (beat_take) begin
        beat_idx_q <= plane_i.last ? '0 : beat_idx_q + 1'b1;
        if (plane_i.last) begin
          rec_ready_q[fill_slot_q] <= 1'b1;
          fill_slot_q              <= !fill_slot_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      if (beat_idx_q == '0) begin
        zbeat_q[fill_slot_q]    <= plane_i.data;
        slot_buf_q[fill_slot_q] <= '0;
      end else if (32'(beat_idx_q) <= BufBeats) begin
        slot_buf_q[fill_slot_q][beat_idx_q-1'b1] <= plane_i.data;
      end
    end
  end

  // SETUP PRODUCTS
  // Values at the tile origin, and the offsets of the evaluation points
  // inside a pixel.
  logic signed [OffW-1:0]   tile_dx;
  logic signed [OffW-1:0]   tile_dy;
  logic signed [OffW-1:0]   go_dx;
  logic signed [OffW-1:0]   go_dy;
  mdr_color_planes_t        cplanes;
  logic                     gouraud;
  logic                     go_gouraud;

  logic signed [ZGradW-1:0]             pz_gx_q;
  logic signed [ZGradW-1:0]             pz_gy_q;
  logic [ZW-1:0]                        pz_z0_q;
  logic signed [ZProdW-1:0]             pz_x_q;
  logic signed [ZProdW-1:0]             pz_y_q;
  logic [3:0][ZOffW-1:0]                pz_samp_q;
  logic [3:0][CGradW-1:0]               pc_gx_q;
  logic [3:0][CGradW-1:0]               pc_gy_q;
  logic [3:0][7:0]                      pc_c0_q;
  logic [3:0][CProdW-1:0]               pc_x_q;
  logic [3:0][CProdW-1:0]               pc_y_q;
  logic [3:0][NumPoints-1:0][COffW-1:0] pc_point_q;

  assign tile_dx    = $signed(OffW'({r0_q.tile.tx, 9'd0})) -
                      OffW'($signed(r0_q.geom[SubW-1:0]));
  assign tile_dy    = $signed(OffW'({r0_q.tile.ty, 9'd0})) -
                      OffW'($signed(r0_q.geom[2*SubW-1:SubW]));
  assign gouraud    = (r0_hdr.nplanes == '0) && !r0_hdr.color_flat && has_beats;

  // Setup products of the primitive that goes
  assign go_dx      = $signed(OffW'({go_tok.tile.tx, 9'd0})) -
                      OffW'($signed(go_tok.geom[SubW-1:0]));
  assign go_dy      = $signed(OffW'({go_tok.tile.ty, 9'd0})) -
                      OffW'($signed(go_tok.geom[2*SubW-1:SubW]));
  assign go_gouraud = (go_hdr.nplanes == '0) && !go_hdr.color_flat && go_has_beats;
  assign buf_q      = slot_buf_q[use_slot_q];
  assign beat_z     = go_has_beats ? mdr_z_plane_t'(zbeat_q[use_slot_q]) : '0;
  assign cplanes    = go_gouraud ? mdr_color_planes_t'({buf_q[1], buf_q[0]}) : '0;

  // Evaluation point 0 is the pixel centre, point 1 + s is sample s
  function automatic logic [7:0] point_yx(input logic [3:0][7:0] sample_pos,
                                          input int unsigned point);
    unique case (point)
      0:       return 8'h88;
      1:       return sample_pos[0];
      2:       return sample_pos[1];
      3:       return sample_pos[2];
      default: return sample_pos[3];
    endcase
  endfunction

  function automatic logic [3:0] point_x(input logic [3:0][7:0] sample_pos,
                                         input int unsigned point);
    return 4'(point_yx(sample_pos, point));
  endfunction

  function automatic logic [3:0] point_y(input logic [3:0][7:0] sample_pos,
                                         input int unsigned point);
    return 4'(point_yx(sample_pos, point) >> 4);
  endfunction

  function automatic logic [COffW-1:0] point_off(input logic [NumPoints-1:0][COffW-1:0] offsets,
                                                 input logic [2:0] point);
    unique case (point)
      3'd0:    return offsets[0];
      3'd1:    return offsets[1];
      3'd2:    return offsets[2];
      3'd3:    return offsets[3];
      default: return offsets[4];
    endcase
  endfunction

  // Signed products at the width of their result
  function automatic logic signed [ZProdW-1:0] zmul(input logic signed [ZGradW-1:0] grad,
                                                    input logic signed [OffW-1:0] offset);
    logic signed [ZProdW-1:0] result;
    result = grad * offset;
    return result;
  endfunction

  function automatic logic signed [CProdW-1:0] cmul(input logic signed [CGradW-1:0] grad,
                                                    input logic signed [OffW-1:0] offset);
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

  // The products load on every idle cycle, not only on a go. They are read
  // only in SetSum, which a go always enters, so the wide enable stays off the
  // output ready that early_go depends on.
  always_ff @(posedge clk_i) begin
    if (set_state_q == SetIdle) begin
      pz_gx_q <= beat_z.gx;
      pz_gy_q <= beat_z.gy;
      pz_z0_q <= beat_z.z0;
      pz_x_q  <= zmul(beat_z.gx, go_dx);
      pz_y_q  <= zmul(beat_z.gy, go_dy);
      for (int s = 0; s < 4; s++) begin
        pz_samp_q[s] <= zpoint(beat_z.gx, beat_z.gy, point_x(go_tok.draw.sample_pos, s + 1),
                               point_y(go_tok.draw.sample_pos, s + 1));
      end
      for (int c = 0; c < 4; c++) begin
        pc_gx_q[c] <= cplanes[c].gx;
        pc_gy_q[c] <= cplanes[c].gy;
        pc_c0_q[c] <= cplanes[c].c0;
        pc_x_q[c]  <= cmul(cplanes[c].gx, go_dx);
        pc_y_q[c]  <= cmul(cplanes[c].gy, go_dy);
        for (int j = 0; j < NumPoints; j++) begin
          pc_point_q[c][j] <= cpoint(cplanes[c].gx, cplanes[c].gy,
                                     point_x(go_tok.draw.sample_pos, j),
                                     point_y(go_tok.draw.sample_pos, j));
        end
      end
    end
  end

  // SETUP SEQUENCE
  assign load_done = (set_state_q == SetSum) && adv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_state_q <= SetIdle;
    end else if (prim_go) begin
      set_state_q <= SetSum;
    end else if (load_done) begin
      set_state_q <= SetIdle;
    end
  end

  // PRIMITIVE PLANES
  // Written only on an advancing edge, the edge on which the last quad of the
  // previous primitive leaves stage 2, so no quad sees them change.
  logic signed [ZGradW-1:0]             z_gx_q;
  logic signed [ZGradW-1:0]             z_gy_q;
  logic signed [ZBaseW-1:0]             z_base_q;
  logic [15:0][ZOffW-1:0]               z_off_q;
  logic [3:0][CGradW-1:0]               c_gx_q;
  logic [3:0][CGradW-1:0]               c_gy_q;
  logic [3:0][CBaseW-1:0]               c_base_q;
  logic [3:0][NumPoints-1:0][COffW-1:0] c_point_q;
  logic [3:0][3:0][COffW-1:0]           c_pix_q;
  logic signed [OffW-1:0]               tile_dx_q;
  logic signed [OffW-1:0]               tile_dy_q;
  logic                                 flat_q;
  logic [31:0]                          flat_color_q;

  logic [15:0][ZOffW-1:0]     z_off_next;
  logic [3:0][3:0][COffW-1:0] c_pix_next;
  logic signed [ZBaseW-1:0]   z_base_next;
  logic [3:0][CBaseW-1:0]     c_base_next;

  // Plane values at the tile origin, with the rounding half folded in
  logic signed [ZProdW-1:0]        pz_base;
  logic signed [3:0][CProdW-1:0]   pc_base;

  always_comb begin
    pz_base = $signed({23'd0, pz_z0_q, 1'b1, 15'd0}) + pz_x_q + pz_y_q;
    for (int c = 0; c < 4; c++) begin
      pc_base[c] = $signed({27'd0, pc_c0_q[c], 1'b1, 15'd0}) + $signed(pc_x_q[c]) +
                   $signed(pc_y_q[c]);
    end
  end

  always_comb begin
    logic signed [ZOffW-1:0] zgx16;
    logic signed [ZOffW-1:0] zgy16;
    zgx16 = ZOffW'(pz_gx_q) <<< 4;
    zgy16 = ZOffW'(pz_gy_q) <<< 4;
    for (int k = 0; k < 16; k++) begin
      logic signed [ZOffW-1:0] off;
      off = $signed(pz_samp_q[r0_q.draw.msaa4 ? k % 4 : 0]);
      if ((k / 4) % 2 == 1) begin
        off = off + zgx16;
      end
      if (k / 8 == 1) begin
        off = off + zgy16;
      end
      z_off_next[k] = off;
    end
    if (pz_base > ZProdW'(ZSatMax)) begin
      z_base_next = ZSatMax;
    end else if (pz_base < ZProdW'(ZSatMin)) begin
      z_base_next = ZSatMin;
    end else begin
      z_base_next = ZBaseW'(pz_base);
    end
    for (int c = 0; c < 4; c++) begin
      logic signed [COffW-1:0] cgx16;
      logic signed [COffW-1:0] cgy16;
      cgx16 = COffW'($signed(pc_gx_q[c])) <<< 4;
      cgy16 = COffW'($signed(pc_gy_q[c])) <<< 4;
      c_pix_next[c][0] = '0;
      c_pix_next[c][1] = cgx16;
      c_pix_next[c][2] = cgy16;
      c_pix_next[c][3] = cgx16 + cgy16;
      if ($signed(pc_base[c]) > CProdW'(CSatMax)) begin
        c_base_next[c] = CSatMax;
      end else if ($signed(pc_base[c]) < CProdW'(CSatMin)) begin
        c_base_next[c] = CSatMin;
      end else begin
        c_base_next[c] = CBaseW'(pc_base[c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_done) begin
      z_gx_q       <= pz_gx_q;
      z_gy_q       <= pz_gy_q;
      z_base_q     <= z_base_next;
      z_off_q      <= z_off_next;
      c_gx_q       <= pc_gx_q;
      c_gy_q       <= pc_gy_q;
      c_base_q     <= c_base_next;
      c_point_q    <= pc_point_q;
      c_pix_q      <= c_pix_next;
      tile_dx_q    <= tile_dx;
      tile_dy_q    <= tile_dy;
      flat_q       <= !gouraud;
      flat_color_q <= (r0_hdr.nplanes != '0) ? 32'd0 :
                      (r0_hdr.kind == RecTri) ? r0_hdr.aux[31:0] : r0_q.geom[127:96];
    end
  end

  // STAGE 1: QUAD BASE AND EVALUATION POINTS
  s1_t                 s1_next;
  logic [3:0][41:0]    persp_pos;

  always_comb begin
    logic signed [ZBaseW-1:0] zstep;
    s1_next.info.kind = r0_q.kind;
    s1_next.info.tile = r0_q.tile;
    s1_next.info.draw = r0_q.draw;
    s1_next.info.hdr  = r0_q.hdr;
    s1_next.info.quad = r0_q.quad;
    zstep      = z_gx_q * $signed({1'b0, r0_q.quad.qx}) + z_gy_q * $signed({1'b0, r0_q.quad.qy});
    s1_next.qz = z_base_q + (zstep <<< 5);
    for (int c = 0; c < 4; c++) begin
      logic signed [CBaseW-1:0] step;
      step = $signed(c_gx_q[c]) * $signed({1'b0, r0_q.quad.qx}) +
             $signed(c_gy_q[c]) * $signed({1'b0, r0_q.quad.qy});
      s1_next.qc[c] = $signed(c_base_q[c]) + (step <<< 5);
    end
    for (int p = 0; p < 4; p++) begin
      logic [3:0] pix_cov;
      pix_cov = r0_q.quad.cov[4*p +: 4];
      s1_next.point[p] = 3'd0;
      if (r0_q.draw.centroid && r0_q.draw.msaa4 && (pix_cov != 4'h0) && (pix_cov != 4'hf)) begin
        for (int s = 3; s >= 0; s--) begin
          if (pix_cov[s]) begin
            s1_next.point[p] = 3'(s + 1);
          end
        end
      end
    end
  end

  // Evaluation point of each pixel relative to (X0, Y0)
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      logic signed [PosW-1:0] pos_x;
      logic signed [PosW-1:0] pos_y;
      pos_x = PosW'(tile_dx_q) + PosW'({r0_q.quad.qx, 1'(p % 2), 4'd0}) +
              PosW'(point_x(r0_q.draw.sample_pos, 32'(s1_next.point[p])));
      pos_y = PosW'(tile_dy_q) + PosW'({r0_q.quad.qy, 1'(p / 2), 4'd0}) +
              PosW'(point_y(r0_q.draw.sample_pos, 32'(s1_next.point[p])));
      persp_pos[p] = {pos_y, pos_x};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else if (adv) begin
      r1_valid_q <= r0_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && r0_move) begin
      r1_q <= s1_next;
    end
  end

  // STAGE 2: SAMPLE DEPTH AND PIXEL COLOR
  s2_t s2_next;

  always_comb begin
    s2_next.kind = r1_q.info.kind;
    s2_next.tile = r1_q.info.tile;
    s2_next.draw = r1_q.info.draw;
    s2_next.hdr  = r1_q.info.hdr;
    s2_next.quad = r1_q.info.quad;
    for (int k = 0; k < 16; k++) begin
      logic signed [ZBaseW-1:0] zsum;
      zsum = r1_q.qz + ZBaseW'($signed(z_off_q[k]));
      if (zsum < 0) begin
        s2_next.z[k] = '0;
      end else if (zsum[ZBaseW-2:40] != '0) begin
        s2_next.z[k] = '1;
      end else begin
        s2_next.z[k] = zsum[39:16];
      end
    end
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic signed [CBaseW-1:0] csum;
        csum = $signed(r1_q.qc[c]) + CBaseW'($signed(c_pix_q[c][p])) +
               CBaseW'($signed(point_off(c_point_q[c], r1_q.point[p])));
        if (flat_q) begin
          s2_next.color[p][8*c +: 8] = flat_color_q[8*c +: 8];
        end else if (csum < 0) begin
          s2_next.color[p][8*c +: 8] = 8'h00;
        end else if (csum[CBaseW-2:24] != '0) begin
          s2_next.color[p][8*c +: 8] = 8'hff;
        end else begin
          s2_next.color[p][8*c +: 8] = csum[23:16];
        end
      end
    end
  end

  // DELAY TO THE ATTRIBUTE PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_valid_q <= '0;
    end else if (adv) begin
      dl_valid_q <= {dl_valid_q[DelaySteps-2:0], r1_valid_q};
    end
  end

  mdr_interp_delay #(
    .data_t(s2_t),
    .Delay (DelaySteps)
  ) u_delay (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .adv_i (adv),
    .in_i  (s2_next),
    .out_o (dl_out)
  );

  // PERSPECTIVE ATTRIBUTES
  logic                              persp_in_valid;
  logic                              persp_out_valid;
  logic [3:0][MaxAttrs-1:0][31:0]    persp_attr;

  mdr_persp_plane_t [PerspPlanes-1:0] persp_planes;
  // verilator lint_off UNUSEDSIGNAL
  // Nine planes fill 864 of the 896 buffered bits
  logic [BufBeats*DataW-1:0]          buf_flat;
  // verilator lint_on UNUSEDSIGNAL

  assign persp_in_valid = r0_move && r0_quad && r0_q.draw.shade_ext;
  assign buf_flat       = buf_q;
  assign persp_planes   = buf_flat[PerspPlanes*96-1:0];

  if (PerspPresent) begin : g_persp
    mdr_interp_persp u_persp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stall_i    (!adv),
      .prim_load_i(load_done),
      .planes_i   (persp_planes),
      .nplanes_i  (r0_hdr.nplanes),
      .geom_i     (r0_q.geom),
      .kind_i     (r0_hdr.kind),
      .in_valid_i (persp_in_valid),
      .pos_i      (persp_pos),
      .out_valid_o(persp_out_valid),
      .attr_o     (persp_attr)
    );
  end else begin : g_no_persp
    logic unused_persp;
    assign unused_persp    = ^{persp_in_valid, persp_pos, buf_q};
    assign persp_out_valid = 1'b0;
    assign persp_attr      = '0;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rout_valid_q <= 1'b0;
    end else if (adv) begin
      rout_valid_q <= dl_valid_q[DelaySteps-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      rout_q.kind       <= dl_out.kind;
      rout_q.tile       <= dl_out.tile;
      rout_q.draw       <= dl_out.draw;
      rout_q.hdr        <= dl_out.hdr;
      rout_q.frag.color <= dl_out.color;
      rout_q.frag.z     <= dl_out.z;
      rout_q.frag.quad  <= dl_out.quad;
      rout_q.frag.attr  <= persp_out_valid ? persp_attr : '0;
      rout_q.frag.kill  <= '0;
      rout_q.late       <= 1'b0;
    end
  end

  assign out_valid_o = rout_valid_q;
  assign out_o       = rout_q;
  assign idle_o      = !r0_valid_q && !r1_valid_q && (dl_valid_q == '0) && !rout_valid_q &&
                       (set_state_q == SetIdle) && (rec_ready_q == '0) && (beat_idx_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !plane_ready_o && !out_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
  a_no_prim_out : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_o.kind != TokPrim);
  a_slots_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && load_done && has_beats |-> fill_slot_q != use_slot_q);
  a_go_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    early_go |-> (set_state_q == SetIdle) && !late_go);
  a_persp_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    persp_out_valid |-> dl_valid_q[DelaySteps-1] && (dl_out.kind == TokQuad));
`endif

endmodule
