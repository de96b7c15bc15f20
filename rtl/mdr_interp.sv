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
  input  mdr_rtok_t       tok_i,

  input  logic            plane_valid_i,
  output logic            plane_ready_o,
  input  mdr_plane_beat_t plane_i,

  output logic            out_valid_o,
  input  logic            out_ready_i,
  output mdr_ftok_t       out_o,

  output logic            attr_valid_o,
  input  logic            attr_ready_i,
  output mdr_attr_quad_t  attr_o,

  output logic            idle_o
);

  localparam int unsigned TokDepth   = 4;    // token queue, covers the two stages and the pop
  localparam int unsigned AttrDepth  = 64;   // attribute queue, covers the wait for the depth unit
  localparam int unsigned TokCredW   = $clog2(TokDepth + 1);
  localparam int unsigned AttrCredW  = $clog2(AttrDepth + 1);
  localparam int unsigned PerspPlanes = MaxAttrs + 1;
  localparam int unsigned BufBeats   = MaxRecBeats - 3;
  localparam int unsigned BeatIdxW   = $clog2(MaxRecBeats);
  localparam int unsigned RefW       = 22;   // offset from the reference vertex, 1/16 pixel
  localparam int unsigned ProbeGap   = 2;    // idle head cycles after a perspective primitive
  localparam int unsigned PlaneHold  = 3;    // slot hold until the attribute planes load
  localparam int unsigned RangeHold  = 8;    // slot hold until the first probe reaches the clamp

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // INPUT TOKEN
  // verilator lint_off UNUSEDSIGNAL
  // The header, geometry, draw and quad fields that the head does not read
  mdr_prim_data_t in_prim;
  mdr_rec_hdr_t   in_hdr;
  mdr_tri_geom_t  in_geom;
  mdr_line_geom_t in_line;
  mdr_draw_state_t in_draw;
  mdr_quad_t      in_quad;
  // verilator lint_on UNUSEDSIGNAL
  logic           in_has_beats;

  assign in_prim      = mdr_prim_data_t'(tok_i.data[$bits(mdr_prim_data_t)-1:0]);
  assign in_hdr       = mdr_rec_hdr_t'(in_prim.hdr);
  assign in_geom      = mdr_tri_geom_t'(in_prim.geom);
  assign in_line      = mdr_line_geom_t'(in_prim.geom);
  assign in_quad      = mdr_quad_t'(tok_i.data[$bits(mdr_quad_t)-1:0]);
  assign in_draw      = mdr_draw_state_t'(tok_i.data[$bits(mdr_draw_state_t)-1:0]);
  assign in_has_beats = in_hdr.len > RecLenW'(2);

  // PLANE BEATS
  // Two record slots, filled and used in turn, so the beats of the next
  // records are taken while the current primitive's quads flow. A primitive
  // without beats leaves a record already taken in place. The slot of a
  // perspective primitive stays held three cycles after it leaves, until the
  // attribute planes have loaded it. With ranges it stays held eight cycles,
  // until the clamp stage has loaded the range words straight from it, so the
  // range words need no register of their own.
  logic [BeatIdxW-1:0]                 beat_idx_q;
  logic [1:0]                          rec_ready_q;   // per slot
  logic [1:0]                          hold_q;        // per slot
  logic                                fill_slot_q;
  logic                                use_slot_q;
  logic [1:0][DataW-1:0]               zbeat_q;
  logic [1:0][BufBeats-1:0][DataW-1:0] slot_buf_q;
  logic                                beat_take;

  assign plane_ready_o = active_q && !rec_ready_q[fill_slot_q] && !hold_q[fill_slot_q];
  assign beat_take     = plane_ready_o && plane_valid_i;

  // HEAD
  // Every token takes a credit of the token queue, and every quad of an
  // external-shading draw one of the attribute queue as well. The queues'
  // read sides return them, so the pipelines behind the head never wait.
  logic [TokCredW-1:0]  tok_cred_q;
  logic [AttrCredW-1:0] attr_cred_q;
  logic [1:0]           gap_q;
  logic                 take;
  logic                 take_prim;
  logic                 take_ext_prim;
  logic                 take_ext_quad;
  logic                 rec_ok;
  logic                 need_attr;
  logic                 tok_pop;
  logic                 attr_pop;

  // Draw state of the current draw
  logic                 msaa4_q;
  logic                 centroid_q;
  logic                 ext_q;
  logic [3:0][7:0]      sample_pos_q;
  logic [TileCoordW-1:0] tile_x_q;
  logic [TileCoordW-1:0] tile_y_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the tile position is read here
  mdr_tile_info_t       in_tile;
  // verilator lint_on UNUSEDSIGNAL

  assign in_tile = mdr_tile_info_t'(tok_i.data[$bits(mdr_tile_info_t)-1:0]);

  assign rec_ok      = !in_has_beats || rec_ready_q[use_slot_q];
  assign need_attr   = (tok_i.kind == TokQuad) && ext_q;
  assign tok_ready_o = active_q && (gap_q == '0) && (tok_cred_q != '0) &&
                       (!need_attr || (attr_cred_q != '0)) &&
                       ((tok_i.kind != TokPrim) || rec_ok);
  assign take          = tok_valid_i && tok_ready_o;
  assign take_prim     = take && (tok_i.kind == TokPrim);
  assign take_ext_prim = take_prim && ext_q;
  assign take_ext_quad = take && need_attr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_cred_q  <= TokCredW'(TokDepth);
      attr_cred_q <= AttrCredW'(AttrDepth);
      gap_q       <= '0;
    end else begin
      tok_cred_q  <= tok_cred_q - TokCredW'(take) + TokCredW'(tok_pop);
      attr_cred_q <= attr_cred_q - AttrCredW'(take_ext_quad) + AttrCredW'(attr_pop);
      if (take_ext_prim) begin
        gap_q <= 2'(ProbeGap);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && (tok_i.kind == TokTileBegin)) begin
      tile_x_q <= in_tile.tx;
      tile_y_q <= in_tile.ty;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msaa4_q      <= 1'b0;
      centroid_q   <= 1'b0;
      ext_q        <= 1'b0;
      sample_pos_q <= '0;
    end else if (take && (tok_i.kind == TokDraw)) begin
      msaa4_q      <= in_draw.msaa4;
      centroid_q   <= in_draw.centroid;
      ext_q        <= in_draw.shade_ext;
      sample_pos_q <= in_draw.sample_pos;
    end
  end

  // RECORD SLOTS
  // A slot is filled only while neither ready nor held and used only while
  // ready, so the two updates below never meet in one slot.
  typedef struct packed {
    logic       valid;
    logic       ranges;
    logic [3:0] nplanes;
    logic       slot;
  } release_t;

  release_t release_q [RangeHold];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_ready_q <= '0;
      hold_q      <= '0;
      fill_slot_q <= 1'b0;
      use_slot_q  <= 1'b0;
      beat_idx_q  <= '0;
      for (int stage = 0; stage < RangeHold; stage++) begin
        release_q[stage] <= '0;
      end
    end else begin
      release_q[0] <= '{
        valid:   take_ext_prim && in_has_beats,
        ranges:  in_hdr.ranges,
        nplanes: in_hdr.nplanes,
        slot:    use_slot_q
      };
      for (int stage = 1; stage < RangeHold; stage++) begin
        release_q[stage] <= release_q[stage-1];
      end
      if (release_q[PlaneHold-1].valid && !release_q[PlaneHold-1].ranges) begin
        hold_q[release_q[PlaneHold-1].slot] <= 1'b0;
      end
      if (release_q[RangeHold-1].valid && release_q[RangeHold-1].ranges) begin
        hold_q[release_q[RangeHold-1].slot] <= 1'b0;
      end
      if (take_prim && in_has_beats) begin
        rec_ready_q[use_slot_q] <= 1'b0;
        use_slot_q              <= !use_slot_q;
        if (ext_q) begin
          hold_q[use_slot_q] <= 1'b1;
        end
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

  // DEPTH AND GOURAUD COLOR
  // verilator lint_off UNUSEDSIGNAL
  // Each read takes its own part of the buffer: colors, 1/w, attribute planes or ranges
  logic [BufBeats*DataW-1:0]  use_buf;
  logic [BufBeats*DataW-1:0]  rhw_buf;
  logic [BufBeats*DataW-1:0]  held_buf;
  logic [BufBeats*DataW-1:0]  range_buf;
  // verilator lint_on UNUSEDSIGNAL
  logic                       gouraud;
  logic [DataW-1:0]           depth_beat;
  mdr_color_planes_t          color_planes;
  logic                       fixed_valid;
  mdr_ftok_t                  fixed_tok;

  assign use_buf      = slot_buf_q[use_slot_q];
  assign rhw_buf      = slot_buf_q[release_q[0].slot];
  assign held_buf     = slot_buf_q[release_q[PlaneHold-1].slot];
  assign range_buf    = slot_buf_q[release_q[RangeHold-1].slot];
  assign gouraud      = (in_hdr.nplanes == '0) && !in_hdr.color_flat && in_has_beats;
  assign depth_beat   = in_has_beats ? zbeat_q[use_slot_q] : '0;
  assign color_planes = gouraud ? mdr_color_planes_t'(use_buf[2*DataW-1:0]) : '0;

  mdr_interp_fixed u_fixed (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take_i        (take),
    .tok_i         (tok_i),
    .tile_x_i      (tile_x_q),
    .tile_y_i      (tile_y_q),
    .ext_i         (ext_q),
    .depth_beat_i  (depth_beat),
    .color_planes_i(color_planes),
    .msaa4_i       (msaa4_q),
    .centroid_i    (centroid_q),
    .sample_pos_i  (sample_pos_q),
    .out_valid_o   (fixed_valid),
    .out_o         (fixed_tok)
  );

  // PERSPECTIVE SLOTS
  // The planes are relative to the reference vertex that the header names.
  // A perspective primitive probes the vertex after the reference and the
  // reference itself in its own slot, and the third vertex in the first idle
  // cycle behind it. A quad's reference point is its top-left pixel centre.
  logic signed [RefW-1:0] tile_dx_q;
  logic signed [RefW-1:0] tile_dy_q;
  logic signed [RefW-1:0] third_dx_q;
  logic signed [RefW-1:0] third_dy_q;
  logic                   second_probe_q;

  logic signed [SubW-1:0] anchor_x;      // reference vertex
  logic signed [SubW-1:0] anchor_y;
  logic signed [SubW-1:0] next_x;        // vertex of the first probe
  logic signed [SubW-1:0] next_y;
  logic signed [SubW-1:0] third_x;       // vertex of the second probe
  logic signed [SubW-1:0] third_y;

  logic signed [RefW-1:0] ref_x;
  logic signed [RefW-1:0] ref_y;
  logic [3:0][2:0]        point;
  logic                   is_tri;
  logic                   is_point;

  assign is_tri   = in_hdr.kind == RecTri;
  assign is_point = !is_tri && in_line.point;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_probe_q <= 1'b0;
    end else begin
      second_probe_q <= take_ext_prim && is_tri;
    end
  end

  // A line's geometry holds its two ends where a triangle holds v0 and v1
  always_comb begin
    unique case (in_hdr.persp_ref)
      2'd1: begin
        anchor_x = $signed(in_geom.x1);
        anchor_y = $signed(in_geom.y1);
        next_x   = is_tri ? $signed(in_geom.x2) : $signed(in_geom.x0);
        next_y   = is_tri ? $signed(in_geom.y2) : $signed(in_geom.y0);
        third_x  = $signed(in_geom.x0);
        third_y  = $signed(in_geom.y0);
      end
      2'd2: begin
        anchor_x = $signed(in_geom.x2);
        anchor_y = $signed(in_geom.y2);
        next_x   = $signed(in_geom.x0);
        next_y   = $signed(in_geom.y0);
        third_x  = $signed(in_geom.x1);
        third_y  = $signed(in_geom.y1);
      end
      default: begin
        anchor_x = $signed(in_geom.x0);
        anchor_y = $signed(in_geom.y0);
        next_x   = $signed(in_geom.x1);
        next_y   = $signed(in_geom.y1);
        third_x  = $signed(in_geom.x2);
        third_y  = $signed(in_geom.y2);
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (take_prim) begin
      tile_dx_q  <= $signed(RefW'({tile_x_q, 9'd0})) - RefW'(anchor_x);
      tile_dy_q  <= $signed(RefW'({tile_y_q, 9'd0})) - RefW'(anchor_y);
      third_dx_q <= RefW'(third_x) - RefW'(anchor_x);
      third_dy_q <= RefW'(third_y) - RefW'(anchor_y);
    end
  end

  always_comb begin
    if (second_probe_q) begin
      ref_x = third_dx_q;
      ref_y = third_dy_q;
    end else if (tok_i.kind == TokPrim) begin
      ref_x = is_point ? '0 : RefW'(next_x) - RefW'(anchor_x);
      ref_y = is_point ? '0 : RefW'(next_y) - RefW'(anchor_y);
    end else begin
      ref_x = tile_dx_q + RefW'({in_quad.qx, 5'd8});
      ref_y = tile_dy_q + RefW'({in_quad.qy, 5'd8});
    end
    for (int p = 0; p < 4; p++) begin
      logic [3:0] pix_cov;
      pix_cov  = in_quad.cov[4*p +: 4];
      point[p] = 3'd0;
      if (centroid_q && msaa4_q && (pix_cov != 4'h0) && (pix_cov != 4'hf)) begin
        for (int s = 3; s >= 0; s--) begin
          if (pix_cov[s]) begin
            point[p] = 3'(s + 1);
          end
        end
      end
    end
  end

  mdr_persp_plane_t [1:0][PerspPlanes-1:0] slot_planes;
  logic                                    persp_valid;
  mdr_attr_quad_t                          persp_attr;
  logic                                    persp_idle;

  assign slot_planes[0] = rhw_buf[PerspPlanes*96-1:0];
  assign slot_planes[1] = held_buf[PerspPlanes*96-1:0];

  // RANGE WORDS
  // They follow the last plane word, so their place depends on the plane count.
  logic [MaxAttrs-1:0][1:0][31:0] range_words;   // smallest, largest

  always_comb begin
    range_words = '0;
    for (int planes = 2; planes <= PerspPlanes; planes++) begin
      if (release_q[RangeHold-1].nplanes == 4'(planes)) begin
        range_words = range_buf[96*planes +: 64*MaxAttrs];
      end
    end
  end

  mdr_interp_persp u_persp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .quad_i        (take_ext_quad),
    .first_probe_i (take_ext_prim),
    .second_probe_i(second_probe_q),
    .ref_x_i       (ref_x),
    .ref_y_i       (ref_y),
    .point_i       (point),
    .nplanes_i     (in_hdr.nplanes),
    .ranges_i      (in_hdr.ranges),
    .sample_pos_i  (sample_pos_q),
    .rhw_plane_i   (slot_planes[0][0]),
    .attr_planes_i (slot_planes[1][PerspPlanes-1:1]),
    .range_i       (range_words),
    .attr_valid_o  (persp_valid),
    .attr_o        (persp_attr),
    .idle_o        (persp_idle)
  );

  // TOKEN QUEUE
  // Its read side is all that the output ready moves.
  logic                  tok_in_ready;
  logic [TokCredW-1:0]   tok_count;

  mdr_fifo #(
    .data_t(mdr_ftok_t),
    .Depth (TokDepth)
  ) u_tok_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (fixed_valid),
    .in_ready_o (tok_in_ready),
    .in_data_i  (fixed_tok),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o),
    .count_o    (tok_count)
  );

  // ATTRIBUTE QUEUE
  // Even and odd entries sit in two single-port RAMs, and read data lands in
  // an output queue of two flop entries, so no macro drives the port. A push
  // that meets a read in its RAM is held one cycle and written when both have
  // moved to the other RAM, because a lost read would cost the stream a cycle.
  // The read decision counts the pop so that two output entries keep up, and
  // the held entry loads on every push to keep the ready off its enable.
  localparam int unsigned AttrPtrW  = $clog2(AttrDepth);
  localparam int unsigned AttrRows  = AttrDepth / 2;
  localparam int unsigned OutDepth  = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [AttrPtrW-1:0]  attr_wr_q;
  logic [AttrPtrW-1:0]  attr_rd_q;
  logic [AttrPtrW:0]    attr_stored_q;     // written and not yet read
  logic                 attr_ret_q;        // read data arrives now
  logic                 attr_ret_bank_q;
  logic                 attr_held_q;       // a push waits a cycle behind a read of its RAM
  logic [AttrPtrW-2:0]  attr_push_row_q;   // last push
  mdr_attr_quad_t       attr_push_data_q;
  logic                 attr_read;
  logic                 attr_clash;
  logic                 attr_room;
  logic                 attr_room_pop;
  logic                 out_in_ready;
  logic [OutCountW-1:0] out_count;
  logic [1:0][$bits(mdr_attr_quad_t)-1:0] attr_rdata;
  mdr_attr_quad_t       attr_ret_data;

  // A read leaves room for its data, counting the entries on their way and the
  // pop. The ready joins last, so that its path to the RAM controls stays short.
  assign attr_room     = (OutCountW + 1)'(out_count) + (OutCountW + 1)'(attr_ret_q) <=
                         (OutCountW + 1)'(OutDepth - 1);
  assign attr_room_pop = ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(attr_ret_q) <=
                          (OutCountW + 1)'(OutDepth)) && attr_valid_o;
  assign attr_read     = (attr_stored_q != '0) && (attr_room || (attr_room_pop && attr_ready_i));
  assign attr_clash    = persp_valid && attr_read && (attr_wr_q[0] == attr_rd_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attr_wr_q       <= '0;
      attr_rd_q       <= '0;
      attr_stored_q   <= '0;
      attr_ret_q      <= 1'b0;
      attr_ret_bank_q <= 1'b0;
      attr_held_q     <= 1'b0;
    end else begin
      if (persp_valid) begin
        attr_wr_q <= attr_wr_q + 1'b1;
      end
      if (attr_read) begin
        attr_rd_q       <= attr_rd_q + 1'b1;
        attr_ret_bank_q <= attr_rd_q[0];
      end
      attr_ret_q    <= attr_read;
      attr_held_q   <= attr_clash;
      attr_stored_q <= attr_stored_q + (AttrPtrW + 1)'(attr_held_q) +
                       (AttrPtrW + 1)'(persp_valid && !attr_clash) - (AttrPtrW + 1)'(attr_read);
    end
  end

  // A held entry is the last push, in the RAM that the write pointer has left
  always_ff @(posedge clk_i) begin
    if (persp_valid) begin
      attr_push_row_q  <= attr_wr_q[AttrPtrW-1:1];
      attr_push_data_q <= persp_attr;
    end
  end

  // A read takes its RAM from a push there. The write side of each RAM is
  // settled from registers and the push, and the read alone selects late.
  for (genvar bank = 0; bank < 2; bank++) begin : g_attr_bank
    logic                bank_held;   // the RAM that a held entry goes to
    logic                bank_write;
    logic                bank_read;
    logic [AttrPtrW-2:0] write_row;
    logic [AttrPtrW-2:0] bank_row;
    mdr_attr_quad_t      bank_wdata;

    assign bank_held  = attr_wr_q[0] != bank[0];
    assign bank_write = bank_held ? attr_held_q : persp_valid;
    assign bank_read  = attr_read && (attr_rd_q[0] == bank[0]);
    assign write_row  = bank_held ? attr_push_row_q : attr_wr_q[AttrPtrW-1:1];
    assign bank_row   = bank_read ? attr_rd_q[AttrPtrW-1:1] : write_row;
    assign bank_wdata = bank_held ? attr_push_data_q : persp_attr;

    mdr_ram_sp #(
      .Words(AttrRows),
      .Width($bits(mdr_attr_quad_t))
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (bank_write || bank_read),
      .we_i   (bank_write && !bank_read),
      .addr_i (bank_row),
      .wdata_i(bank_wdata),
      .wmask_i('1),
      .rdata_o(attr_rdata[bank])
    );
  end

  assign attr_ret_data = mdr_attr_quad_t'(attr_rdata[attr_ret_bank_q]);

  mdr_fifo #(
    .data_t(mdr_attr_quad_t),
    .Depth (OutDepth)
  ) u_attr_out (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (attr_ret_q),
    .in_ready_o (out_in_ready),
    .in_data_i  (attr_ret_data),
    .out_valid_o(attr_valid_o),
    .out_ready_i(attr_ready_i),
    .out_data_o (attr_o),
    .count_o    (out_count)
  );

  assign tok_pop  = out_valid_o && out_ready_i;
  assign attr_pop = attr_valid_o && attr_ready_i;

  assign idle_o = (tok_cred_q == TokCredW'(TokDepth)) && (attr_cred_q == AttrCredW'(AttrDepth)) &&
                  (gap_q == '0) && persp_idle && (rec_ready_q == '0) && (hold_q == '0) &&
                  (beat_idx_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !plane_ready_o && !out_valid_o && !attr_valid_o);
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o));
  a_attr_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_valid_o && !attr_ready_i |=> attr_valid_o && $stable(attr_o));
  // The credits keep both queues from ever refusing an entry
  a_tok_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fixed_valid |-> tok_in_ready);
  a_attr_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    persp_valid |-> 32'(attr_stored_q) + 32'(attr_held_q) < AttrDepth);
  a_tok_credits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(tok_cred_q) + 32'(tok_count) <= TokDepth);
  a_attr_credits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(attr_cred_q) + 32'(attr_stored_q) + 32'(attr_held_q) + 32'(attr_ret_q) + 32'(out_count) <=
    AttrDepth);
  a_attr_out_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_ret_q |-> out_in_ready);
  // The held write finds its RAM free of the read
  a_attr_held_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_held_q |-> !attr_read || (attr_rd_q[0] == attr_wr_q[0]));
  a_slots_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && take_prim && in_has_beats |-> fill_slot_q != use_slot_q);
  a_held_untouched : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take |-> !hold_q[fill_slot_q]);
  a_prim_record : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_prim && in_has_beats |-> rec_ready_q[use_slot_q]);
  a_second_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    second_probe_q |-> !take);
  // The range words are read from a slot that no record refills
  a_persp_ref : assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_ext_prim |-> (in_hdr.persp_ref != 2'd3) && (is_tri || (in_hdr.persp_ref != 2'd2)));
  a_range_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_q[RangeHold-1].valid && release_q[RangeHold-1].ranges |->
    hold_q[release_q[RangeHold-1].slot]);
`endif

endmodule
