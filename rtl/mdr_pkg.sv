// Configuration, memory formats and inter-unit types of the rasterizer.
package mdr_pkg;

  // CONFIGURATION
  // Depths and table sizes only. Type widths below are fixed at the product size.
  typedef struct packed {
    int unsigned TargetMax;      // pixels per axis
    int unsigned TileSize;       // pixels per tile edge
    int unsigned Attrs;          // external attributes per vertex
    int unsigned ClipRects;
    int unsigned DrawStates;     // draw-state table entries per pass
    int unsigned RdOutstanding;  // AXI read bursts in flight
    int unsigned WrOutstanding;  // AXI write bursts in flight
    int unsigned ShadeInFlight;  // quads between sh_out and sh_ret
    int unsigned TileStates;     // tile-state table entries
    int unsigned BinCacheLines;  // open tail blocks held by the binner
    int unsigned VertexCache;    // post-fetch vertex cache entries
  } mdr_cfg_t;

  localparam mdr_cfg_t MdrDefaultCfg = '{
    TargetMax:     4096,
    TileSize:      32,
    Attrs:         8,
    ClipRects:     8,
    DrawStates:    256,
    RdOutstanding: 16,
    WrOutstanding: 16,
    ShadeInFlight: 64,
    TileStates:    16384,
    BinCacheLines: 8,
    VertexCache:   8
  };

  // FIXED WIDTHS
  localparam int unsigned DataW       = 128;  // AXI4 manager data
  localparam int unsigned StrbW       = DataW / 8;
  localparam int unsigned AddrW       = 32;
  localparam int unsigned AxiIdW      = 4;
  localparam int unsigned LiteDataW   = 32;
  localparam int unsigned LiteAddrW   = 12;
  localparam int unsigned CoordW      = 13;   // pixel coordinate, 0..4096
  localparam int unsigned TileCoordW  = 7;    // tile coordinate, 0..127
  localparam int unsigned TileIdxW    = 14;   // row-major tile index
  localparam int unsigned QuadCoordW  = 4;    // quad coordinate inside a tile
  localparam int unsigned SubW        = 20;   // snapped vertex, signed, 1/16 pixel
  localparam int unsigned ZW          = 24;
  localparam int unsigned ZGradW      = 40;   // signed, 16 fraction bits
  localparam int unsigned CGradW      = 28;   // signed, 16 fraction bits
  localparam int unsigned DrawIdxW    = 8;
  localparam int unsigned SeqW        = 16;
  localparam int unsigned MaxAttrs    = 8;
  localparam int unsigned MaxRecBeats = 14;
  localparam int unsigned RecLenW     = 4;
  localparam int unsigned SamplesPerQuad = 16;
  localparam int unsigned QuadBits    = 512;  // 16 samples of 32 bits
  localparam int unsigned GuardBand   = 16384;

  // AXI4-LITE SUBORDINATE
  typedef struct packed {
    logic [LiteAddrW-1:0]   aw_addr;
    logic                   aw_valid;
    logic [LiteDataW-1:0]   w_data;
    logic [LiteDataW/8-1:0] w_strb;
    logic                   w_valid;
    logic                   b_ready;
    logic [LiteAddrW-1:0]   ar_addr;
    logic                   ar_valid;
    logic                   r_ready;
  } mdr_lite_req_t;

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic [1:0]           b_resp;
    logic                 b_valid;
    logic                 ar_ready;
    logic [LiteDataW-1:0] r_data;
    logic [1:0]           r_resp;
    logic                 r_valid;
  } mdr_lite_rsp_t;

  // AXI4 MANAGER
  typedef struct packed {
    logic [AxiIdW-1:0] aw_id;
    logic [AddrW-1:0]  aw_addr;
    logic [7:0]        aw_len;
    logic              aw_valid;
    logic [DataW-1:0]  w_data;
    logic [StrbW-1:0]  w_strb;
    logic              w_last;
    logic              w_valid;
    logic              b_ready;
    logic [AxiIdW-1:0] ar_id;
    logic [AddrW-1:0]  ar_addr;
    logic [7:0]        ar_len;
    logic              ar_valid;
    logic              r_ready;
  } mdr_axi_req_t;

  typedef struct packed {
    logic              aw_ready;
    logic              w_ready;
    logic [AxiIdW-1:0] b_id;
    logic [1:0]        b_resp;
    logic              b_valid;
    logic              ar_ready;
    logic [AxiIdW-1:0] r_id;
    logic [DataW-1:0]  r_data;
    logic [1:0]        r_resp;
    logic              r_last;
    logic              r_valid;
  } mdr_axi_rsp_t;

  // MEMORY CLIENT PORTS
  // A read client raises ar_valid only with room for the whole burst, so it
  // takes every r beat in the cycle it is offered and has no r_ready.
  typedef struct packed {
    logic [AddrW-1:0] ar_addr;
    logic [3:0]       ar_len;    // beats - 1
    logic             ar_valid;
  } mdr_rd_req_t;

  typedef struct packed {
    logic             ar_ready;
    logic [DataW-1:0] r_data;
    logic             r_err;     // SLVERR or DECERR on this beat
    logic             r_last;
    logic             r_valid;
  } mdr_rd_rsp_t;

  // A write client raises aw_valid only when every beat of the burst can
  // follow without a gap.
  typedef struct packed {
    logic [AddrW-1:0] aw_addr;
    logic [3:0]       aw_len;    // beats - 1
    logic             aw_valid;
    logic [DataW-1:0] w_data;
    logic [StrbW-1:0] w_strb;
    logic             w_last;
    logic             w_valid;
  } mdr_wr_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_err;
    logic b_valid;
  } mdr_wr_rsp_t;

  // Read clients, also the AXI ID
  typedef enum logic [2:0] {
    RdRing   = 3'd0,
    RdIndex  = 3'd1,
    RdVertex = 3'd2,
    RdBin    = 3'd3,
    RdRecord = 3'd4,
    RdLoad   = 3'd5
  } mdr_rd_client_e;
  localparam int unsigned NumRdClients = 6;

  // Write clients, also the AXI ID
  typedef enum logic [2:0] {
    WrBinner = 3'd0,
    WrFence  = 3'd1,
    WrStore  = 3'd2
  } mdr_wr_client_e;
  localparam int unsigned NumWrClients = 3;

  // RING COMMANDS
  typedef enum logic [7:0] {
    OpNop       = 8'h00,
    OpSetState  = 8'h01,
    OpBeginPass = 8'h02,
    OpDraw      = 8'h03,
    OpEndPass   = 8'h04,
    OpFence     = 8'h05,
    OpSignature = 8'h06
  } mdr_opcode_e;

  typedef enum logic [2:0] {
    TopoPointList = 3'd0,
    TopoLineList  = 3'd1,
    TopoLineStrip = 3'd2,
    TopoTriList   = 3'd3,
    TopoTriStrip  = 3'd4,
    TopoTriFan    = 3'd5
  } mdr_topology_e;

  typedef enum logic [1:0] {
    IdxNone = 2'd0,
    Idx16   = 2'd1,
    Idx32   = 2'd2
  } mdr_index_type_e;

  // Pass status as written by a fence
  typedef enum logic [2:0] {
    PassDone      = 3'd0,
    PassCmdError  = 3'd1,
    PassBusError  = 3'd2,
    PassHostAbort = 3'd3,
    PassTimeLimit = 3'd4,
    PassRingError = 3'd5
  } mdr_pass_status_e;

  // DRAW STATE
  typedef enum logic [1:0] {
    FillSolid        = 2'd0,
    FillConservative = 2'd1,
    FillOutline      = 2'd2
  } mdr_fill_e;

  typedef enum logic [1:0] {
    CullNone  = 2'd0,
    CullBack  = 2'd1,
    CullFront = 2'd2
  } mdr_cull_e;

  typedef enum logic [1:0] {
    LineAliased = 2'd0,
    LineWide    = 2'd1,
    LineSmooth  = 2'd2
  } mdr_line_e;

  typedef enum logic [2:0] {
    CmpNever    = 3'd0,
    CmpLess     = 3'd1,
    CmpEqual    = 3'd2,
    CmpLequal   = 3'd3,
    CmpGreater  = 3'd4,
    CmpNotequal = 3'd5,
    CmpGequal   = 3'd6,
    CmpAlways   = 3'd7
  } mdr_cmp_e;

  typedef enum logic [2:0] {
    StKeep     = 3'd0,
    StZero     = 3'd1,
    StReplace  = 3'd2,
    StIncrSat  = 3'd3,
    StDecrSat  = 3'd4,
    StInvert   = 3'd5,
    StIncrWrap = 3'd6,
    StDecrWrap = 3'd7
  } mdr_stencil_op_e;

  typedef enum logic [3:0] {
    BfZero           = 4'd0,
    BfOne            = 4'd1,
    BfSrcColor       = 4'd2,
    BfOneMinusSrc    = 4'd3,
    BfDstColor       = 4'd4,
    BfOneMinusDst    = 4'd5,
    BfSrcAlpha       = 4'd6,
    BfOneMinusSrcA   = 4'd7,
    BfDstAlpha       = 4'd8,
    BfOneMinusDstA   = 4'd9,
    BfConst          = 4'd10,
    BfOneMinusConst  = 4'd11,
    BfSrcAlphaSat    = 4'd12
  } mdr_blend_factor_e;

  typedef enum logic [2:0] {
    BeAdd    = 3'd0,
    BeSub    = 3'd1,
    BeRevSub = 3'd2,
    BeMin    = 3'd3,
    BeMax    = 3'd4
  } mdr_blend_eq_e;

  // Eight 32-bit words, word 0 in the low bits, as in the SET_STATE command
  typedef struct packed {
    // word 7
    logic [31:0]       blend_const;          // RGBA8
    // word 6
    logic [8:0]        rsvd6;
    logic [2:0]        blend_eq_a;
    logic [2:0]        blend_eq_rgb;
    logic [3:0]        blend_dst_a;
    logic [3:0]        blend_src_a;
    logic [3:0]        blend_dst_rgb;
    logic [3:0]        blend_src_rgb;
    logic              blend_en;
    // word 5
    logic [6:0]        rsvd5;
    logic [3:0]        logic_op;
    logic              logic_en;
    logic [3:0]        color_mask;           // bit 0 R, bit 3 A
    logic [7:0]        stencil_write_mask;
    logic [7:0]        stencil_read_mask;
    // word 4
    logic [5:0]        rsvd4;
    logic [7:0]        stencil_ref;
    logic [2:0]        stencil_zpass;
    logic [2:0]        stencil_zfail;
    logic [2:0]        stencil_sfail;
    logic [2:0]        stencil_func;
    logic              stencil_en;
    logic              depth_write;
    logic [2:0]        depth_func;
    logic              depth_en;
    // word 3: sample s at bits 8s+7:8s, y in the high nibble, 1/16 pixel
    logic [3:0][7:0]   sample_pos;
    // word 2
    logic [7:0]        rsvd2;
    logic [7:0]        clip_excl;
    logic [7:0]        clip_en;
    logic [7:0]        stipple_factor;       // repeat count - 1
    // word 1
    logic [15:0]       point_size;           // 1/16 pixel
    logic [15:0]       line_width;           // 1/16 pixel
    // word 0
    logic [15:0]       stipple_pattern;
    logic              stipple_en;
    logic [3:0]        attr_count;           // 0..8
    logic [1:0]        line_mode;
    logic              late_z;
    logic              centroid;
    logic              shade_ext;            // 1 external shading, 0 Gouraud bypass
    logic              msaa4;
    logic              front_cw;
    logic [1:0]        cull;
    logic [1:0]        fill;
  } mdr_draw_state_t;

  // PASS LAYOUT, taken from BEGIN_PASS
  typedef struct packed {
    logic [CoordW-1:0] x0;  // inclusive
    logic [CoordW-1:0] y0;
    logic [CoordW-1:0] x1;  // exclusive
    logic [CoordW-1:0] y1;
  } mdr_rect_t;

  typedef struct packed {
    logic [AddrW-1:0]  target_base;
    logic [15:0]       target_stride;
    logic [CoordW-1:0] target_w;
    logic [CoordW-1:0] target_h;
    logic [AddrW-1:0]  bin_base;
    logic [AddrW-1:0]  pool_base;
    logic [AddrW-1:0]  pool_end;
    logic [31:0]       clear_color;
    logic [ZW-1:0]     clear_depth;
    logic [7:0]        clear_stencil;
    logic              color_load;
    logic              store_en;
    logic              hiz_en;      // hierarchical depth
    mdr_rect_t [7:0]   clip;
  } mdr_pass_t;

  // REGION SIGNATURES
  // The regions of a pass, copied with its layout at BEGIN_PASS
  localparam int unsigned SigRegions = 8;

  typedef struct packed {
    logic [SigRegions-1:0]      enable;
    mdr_rect_t [SigRegions-1:0] rect;    // pixels, clipped to the target by their users
  } mdr_sig_pass_t;

  typedef logic [SigRegions-1:0][31:0] mdr_sig_values_t;

  // One beat of a tile store at its write handshake
  typedef struct packed {
    logic [TileCoordW-1:0] tx;
    logic [TileCoordW-1:0] ty;
    logic [4:0]            row;    // pixel row in the tile
    logic [2:0]            beat;   // four pixels each, left to right
    logic [DataW-1:0]      data;
  } mdr_sig_beat_t;

  // DRAW COMMAND, command processor to primitive assembly
  typedef struct packed {
    logic [2:0]          topology;
    logic [1:0]          index_type;
    logic                restart_en;
    logic [31:0]         restart_index;
    logic [AddrW-1:0]    vertex_base;
    logic [11:0]         vertex_stride;  // bytes, multiple of 4
    logic [AddrW-1:0]    index_base;
    logic [31:0]         first;
    logic [31:0]         count;
    logic [DrawIdxW-1:0] draw_idx;
    mdr_draw_state_t     state;
    logic                eop;   // end of pass marker, no draw
  } mdr_draw_cmd_t;

  // VERTEX as fetched
  typedef struct packed {
    logic [MaxAttrs-1:0][31:0] attr;  // binary32
    logic [31:0]               rhw;   // binary32, 1/w
    logic                      edge_flag;  // outline flag of the edge leaving this vertex
    logic [ZW-1:0]             z;
    logic [31:0]               y;     // signed 1/256 pixel
    logic [31:0]               x;
  } mdr_vertex_t;

  typedef enum logic [1:0] {
    PrimPoint = 2'd0,
    PrimLine  = 2'd1,
    PrimTri   = 2'd2
  } mdr_prim_kind_e;

  // Assembled primitive, primitive assembly to setup
  typedef struct packed {
    logic [1:0]          kind;
    mdr_vertex_t [2:0]   v;
    logic                strip_cont;  // stipple count continues from the primitive before
    logic [DrawIdxW-1:0] draw_idx;
    mdr_draw_state_t     state;
    logic                eop;   // end of pass marker, no primitive
  } mdr_prim_t;

  // SETUP RECORD
  typedef enum logic [1:0] {
    RecTri    = 2'd0,
    RecQuad   = 2'd1,  // four edges: aliased or wide line, point
    RecSmooth = 2'd2   // anti-aliased line
  } mdr_rec_kind_e;

  // Beat 0
  typedef struct packed {
    logic [39:0]         aux;       // triangle: constant RGBA8 in 31:0; line: stipple start in 15:0, smooth line 1/length in 39:16
    logic                rsvd;
    logic [1:0]          persp_ref; // vertex the perspective planes are relative to
    logic [CoordW-2:0]   ymax;      // inclusive pixel bounding box, clipped to the target
    logic [CoordW-2:0]   ymin;
    logic [CoordW-2:0]   xmax;
    logic [CoordW-2:0]   xmin;
    logic [SeqW-1:0]     seq;
    logic [DrawIdxW-1:0] draw_idx;
    logic [RecLenW-1:0]  len;       // beats
    logic [3:0]          nplanes;   // perspective planes, 1/w first; 0 in Gouraud bypass
    logic                color_flat;
    logic                ranges;    // attribute ranges follow the perspective planes
    logic                front;
    logic [1:0]          kind;
  } mdr_rec_hdr_t;

  // Beat 1 of a triangle
  typedef struct packed {
    logic [7:0]                 rsvd;
    logic signed [SubW-1:0]     y2;
    logic signed [SubW-1:0]     x2;
    logic signed [SubW-1:0]     y1;
    logic signed [SubW-1:0]     x1;
    logic signed [SubW-1:0]     y0;
    logic signed [SubW-1:0]     x0;
  } mdr_tri_geom_t;

  // Beat 1 of a line or point
  typedef struct packed {
    logic [31:0]            color;      // constant RGBA8 when color_flat
    logic [1:0]             rsvd;
    logic                   x_major;
    logic                   point;
    logic [11:0]            half_width; // 1/16 pixel
    logic signed [SubW-1:0] y1;
    logic signed [SubW-1:0] x1;
    logic signed [SubW-1:0] y0;
    logic signed [SubW-1:0] x0;
  } mdr_line_geom_t;

  // Beat 2
  typedef struct packed {
    logic [23:0]              rsvd;
    logic signed [ZGradW-1:0] gy;
    logic signed [ZGradW-1:0] gx;
    logic [ZW-1:0]            z0;
  } mdr_z_plane_t;

  typedef struct packed {
    logic signed [CGradW-1:0] gy;
    logic signed [CGradW-1:0] gx;
    logic [7:0]               c0;
  } mdr_color_plane_t;

  // Beats 3 and 4 in Gouraud bypass with a varying color, R in the low bits
  typedef mdr_color_plane_t [3:0] mdr_color_planes_t;

  // Perspective plane, 96 bits, packed back to back from beat 3
  typedef struct packed {
    logic [31:0] gy;   // binary32, per 1/16 pixel
    logic [31:0] gx;
    logic [31:0] v0;
  } mdr_persp_plane_t;

  // Setup output toward the binner: the record and the edges for tile tests
  typedef struct packed {
    logic signed [47:0] c;   // E(X, Y) = a*X + b*Y + c, absolute 1/16 pixel
    logic signed [21:0] b;
    logic signed [21:0] a;
    logic               incl_zero;  // E == 0 counts as inside
  } mdr_edge_t;

  typedef struct packed {
    logic [MaxRecBeats-1:0][DataW-1:0] beat;   // beat 0 is the header
    mdr_edge_t [3:0]                   edges;
    logic [3:0]                        edge_en;
    logic                              conservative;
    logic                              present;    // a record; clear for a drop
    logic                              prim_last;  // last output for this input primitive
    logic                              eop;        // end of pass marker
  } mdr_setup_rec_t;

  // Bin entry: record address in 16-byte units and its length
  typedef struct packed {
    logic [RecLenW-1:0] len;
    logic [27:0]        addr16;
  } mdr_bin_entry_t;

  localparam int unsigned BinEntriesPerBlock = 15;

  // Tile-state table entry
  typedef struct packed {
    logic [25:0] tail64;   // tail block address in 64-byte units
    logic [3:0]  count;    // entries used in the tail block
    logic        nonempty;
  } mdr_tile_state_t;

  // RENDER TOKENS
  typedef enum logic [2:0] {
    TokTileBegin = 3'd0,
    TokDraw      = 3'd1,
    TokPrim      = 3'd2,
    TokQuad      = 3'd3,
    TokTileEnd   = 3'd4
  } mdr_tok_kind_e;

  typedef struct packed {
    logic [TileIdxW-1:0]   index;
    logic [TileCoordW-1:0] tx;
    logic [TileCoordW-1:0] ty;
    logic                  half;
    logic                  last;   // last tile of the pass
  } mdr_tile_info_t;

  // Scheduler to rasterizer. Plane beats go by the side stream in record order.
  typedef struct packed {
    logic [2:0]       kind;
    mdr_tile_info_t   tile;
    mdr_draw_state_t  draw;
    logic [DataW-1:0] hdr;    // mdr_rec_hdr_t
    logic [DataW-1:0] geom;   // mdr_tri_geom_t or mdr_line_geom_t
    logic [DataW-1:0] zplane; // mdr_z_plane_t, beat 2 of the record
  } mdr_sched_tok_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic             last;   // last plane beat of the record
  } mdr_plane_beat_t;

  // Quad as the rasterizer emits it
  typedef struct packed {
    logic [3:0][7:0]         smooth;  // anti-aliased line coverage per pixel, 255 full
    logic [15:0]             cov;     // bit 4*pixel + sample, pixel 2*dy + dx
    logic [QuadCoordW-1:0]   qx;
    logic [QuadCoordW-1:0]   qy;
  } mdr_quad_t;

  // RENDER STREAMS
  // A stream between two render units carries one token kind at a time in a
  // payload sized to the largest kind at that boundary, low-aligned. Draw
  // state and primitive data pass once as their own tokens, and each unit
  // keeps what it uses in its own registers. Quads carry per-quad data only.
  localparam int unsigned RastPayloadW = 256;

  typedef struct packed {
    logic [DataW-1:0] geom;   // mdr_tri_geom_t or mdr_line_geom_t
    logic [DataW-1:0] hdr;    // mdr_rec_hdr_t
  } mdr_prim_data_t;

  // Rasterizer to interpolator: tile info, draw state, primitive data or quad
  typedef struct packed {
    logic [2:0]              kind;
    logic [RastPayloadW-1:0] data;
  } mdr_rtok_t;

  // What the back end keeps of a primitive
  typedef struct packed {
    logic [1:0]          rec_kind;
    logic                front;
    logic [DrawIdxW-1:0] draw_idx;
    logic [SeqW-1:0]     seq;
  } mdr_prim_info_t;

  // Quad after interpolation. Attributes leave by their own stream.
  typedef struct packed {
    logic                ext;    // external shading, one attribute entry per quad
    logic [3:0][31:0]    color;  // Gouraud RGBA8 per pixel
    logic [15:0][ZW-1:0] z;      // per sample
    mdr_quad_t           quad;
  } mdr_frag_quad_t;

  localparam int unsigned FragPayloadW = $bits(mdr_frag_quad_t);

  // Interpolator to depth: tile info, draw state, primitive info or quad
  typedef struct packed {
    logic [2:0]              kind;
    logic [FragPayloadW-1:0] data;
  } mdr_ftok_t;

  // Quad after the early depth access. A late quad keeps its depth in the
  // depth unit, which takes it up again on the late request.
  typedef struct packed {
    logic             ext;
    logic             late;   // depth and stencil wait for the shading return
    logic [3:0][31:0] color;
    mdr_quad_t        quad;
  } mdr_depth_quad_t;

  localparam int unsigned DepthPayloadW = $bits(mdr_draw_state_t);

  // Depth to color: tile info, draw state, primitive info or quad
  typedef struct packed {
    logic [2:0]               kind;
    logic [DepthPayloadW-1:0] data;
  } mdr_dtok_t;

  // Per-pixel binary32 attributes of one quad, interpolator to shading dispatch
  typedef logic [3:0][MaxAttrs-1:0][31:0] mdr_attr_quad_t;

  // Late depth lanes of the depth plane
  localparam int unsigned LaneEarly = 0;
  localparam int unsigned LaneLate  = 1;
  localparam int unsigned NumDepthLanes = 2;

  // Shading stage payloads
  typedef struct packed {
    logic [3:0][MaxAttrs-1:0][31:0] attr;
    logic                           front;
    logic [SeqW-1:0]                seq;
    logic [DrawIdxW-1:0]            draw_idx;
    logic [15:0]                    cov;
    logic [CoordW-1:0]              y;      // pixel coordinates of the top-left pixel
    logic [CoordW-1:0]              x;
  } mdr_sh_out_t;

  typedef struct packed {
    logic [15:0]      kill;
    logic [3:0][31:0] color;
  } mdr_sh_ret_t;

  // TILE BUFFER PORTS
  // One quad of one plane. Sample k in bits 32k+31:32k.
  typedef struct packed {
    logic                  half;
    logic [QuadCoordW-1:0] qx;
    logic [QuadCoordW-1:0] qy;
  } mdr_quad_addr_t;

  typedef struct packed {
    mdr_quad_addr_t  addr;
    logic            valid;
  } mdr_tb_rd_req_t;

  typedef struct packed {
    logic                 ready;
    logic [QuadBits-1:0]  data;
    logic                 data_valid;
  } mdr_tb_rd_rsp_t;

  typedef struct packed {
    mdr_quad_addr_t        addr;
    logic [QuadBits-1:0]   data;
    logic [QuadBits/8-1:0] be;     // byte enables
    logic                  valid;
  } mdr_tb_wr_req_t;

  typedef struct packed {
    logic ready;
  } mdr_tb_wr_rsp_t;

  // Tile begin request, scheduler to tile buffer
  typedef struct packed {
    mdr_tile_info_t tile;
    logic           load;    // load the tile from the target instead of clearing it
  } mdr_tb_begin_t;

  // COLOR BACK END ITEMS
  // A quad as the color unit holds it behind the shading dispatch
  typedef struct packed {
    logic             late;   // waits for the late depth response
    logic [3:0][31:0] color;  // RGBA8 per pixel
    logic [15:0]      cov;
    mdr_quad_addr_t   addr;
  } mdr_color_quad_t;

  // In-order item: a quad, draw-state words 5 to 7 or the tile info of a tile end, low-aligned
  typedef struct packed {
    logic [2:0]                         kind;
    logic [$bits(mdr_color_quad_t)-1:0] data;
  } mdr_color_item_t;

  // Entry of the color unit's in-order queue. A shaded quad takes its color
  // from the return and holds its anti-aliased coverage in place of pixel 0's
  // color until then.
  typedef struct packed {
    logic            shaded;  // waits for its shading return
    logic            scale;   // anti-aliased line: alpha scales by the pixel coverage
    mdr_color_item_t item;
  } mdr_color_entry_t;

  // HELPERS
  // Bank of a quad: (qx + 2*qy) mod 4
  function automatic logic [1:0] quad_bank(input logic [1:0] qx_low, input logic qy_low);
    return qx_low + {qy_low, 1'b0};
  endfunction

  // Bytes of data whose select is set, laid over base
  function automatic logic [QuadBits-1:0] merge_quad_bytes(input logic [QuadBits-1:0]   base,
                                                           input logic [QuadBits-1:0]   data,
                                                           input logic [QuadBits/8-1:0] be);
    logic [QuadBits-1:0] result;
    for (int i = 0; i < QuadBits / 8; i++) begin
      result[8*i+:8] = be[i] ? data[8*i+:8] : base[8*i+:8];
    end
    return result;
  endfunction

endpackage
