// Depth and stencil unit: early accesses in stream order, late ones after shading, on two plane lanes.
module mdr_depth
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t Cfg = MdrDefaultCfg
) (
  input  logic                               clk_i,
  // verilator lint_off SYNCASYNCNET
  // The reset-quiet assertion samples the reset as data
  input  logic                               rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                               abort_i,
  // verilator lint_off UNUSEDSIGNAL
  // The tile buffer clears the plane, so the pass layout is not read here
  input  mdr_pass_t                          pass_i,
  // verilator lint_on UNUSEDSIGNAL

  input  logic                               tok_valid_i,
  output logic                               tok_ready_o,
  input  mdr_ftok_t                          tok_i,
  output logic                               out_valid_o,
  input  logic                               out_ready_i,
  output mdr_dtok_t                          out_o,

  input  logic                               late_valid_i,
  output logic                               late_ready_o,
  input  logic [SamplesPerQuad-1:0]          late_kill_i,
  output logic                               late_out_valid_o,
  input  logic                               late_out_ready_i,
  output logic [SamplesPerQuad-1:0]          late_out_cov_o,

  output mdr_tb_rd_req_t [NumDepthLanes-1:0] tb_rd_req_o,
  input  mdr_tb_rd_rsp_t [NumDepthLanes-1:0] tb_rd_rsp_i,
  output mdr_tb_wr_req_t [NumDepthLanes-1:0] tb_wr_req_o,
  input  mdr_tb_wr_rsp_t [NumDepthLanes-1:0] tb_wr_rsp_i,

  output logic                               idle_o
);

  localparam int unsigned QuadAddrW = $bits(mdr_quad_addr_t);
  localparam int unsigned NumQuads  = 1 << QuadAddrW;
  localparam int unsigned OutDepth  = 4;   // head and two stages, and one entry to run at full rate
  localparam int unsigned RespDepth = 4;
  localparam int unsigned LateDepth = 2 * Cfg.ShadeInFlight;  // at shading, and as many in the queues
  localparam int unsigned LateCntW  = 4;   // late accesses held per quad, saturating
  localparam int unsigned HistDepth = 2;
  localparam int unsigned OutCntW   = $clog2(OutDepth + 1);
  localparam int unsigned RespCntW  = $clog2(RespDepth + 1);
  localparam int unsigned LateQCntW = $clog2(LateDepth + 1);
  localparam int unsigned ByteW     = QuadBits / 8;

  // Depth and stencil fields of the draw state
  typedef struct packed {
    logic       depth_en;
    logic [2:0] depth_func;
    logic       depth_write;
    logic       stencil_en;
    logic [2:0] stencil_func;
    logic [2:0] stencil_sfail;
    logic [2:0] stencil_zfail;
    logic [2:0] stencil_zpass;
    logic [7:0] stencil_ref;
    logic [7:0] stencil_read_mask;
    logic [7:0] stencil_write_mask;
  } ds_state_t;

  typedef logic [SamplesPerQuad-1:0][ZW-1:0] quad_z_t;

  // A late quad waiting for its kill mask
  typedef struct packed {
    ds_state_t                 state;
    quad_z_t                   z;
    logic [SamplesPerQuad-1:0] cov;
    mdr_quad_addr_t            addr;
  } late_entry_t;

  // Early lane stage
  typedef struct packed {
    logic [2:0]               kind;
    logic [DepthPayloadW-1:0] data;   // the outgoing payload, coverage set after the test
    mdr_quad_addr_t           addr;
    logic                     test;
    logic                     late;
  } early_op_t;

  // Late lane stage
  typedef struct packed {
    ds_state_t                 state;
    logic [SamplesPerQuad-1:0] cov;
    mdr_quad_addr_t            addr;
    logic                      test;
  } late_op_t;

  // verilator lint_off UNUSEDSIGNAL
  // Only the depth and stencil fields are taken
  function automatic ds_state_t ds_of(input mdr_draw_state_t draw);
    return '{depth_en:           draw.depth_en,
             depth_func:         draw.depth_func,
             depth_write:        draw.depth_write,
             stencil_en:         draw.stencil_en,
             stencil_func:       draw.stencil_func,
             stencil_sfail:      draw.stencil_sfail,
             stencil_zfail:      draw.stencil_zfail,
             stencil_zpass:      draw.stencil_zpass,
             stencil_ref:        draw.stencil_ref,
             stencil_read_mask:  draw.stencil_read_mask,
             stencil_write_mask: draw.stencil_write_mask};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic mdr_draw_state_t draw_of(input ds_state_t state);
    mdr_draw_state_t draw;
    draw                    = '0;
    draw.depth_en           = state.depth_en;
    draw.depth_func         = state.depth_func;
    draw.depth_write        = state.depth_write;
    draw.stencil_en         = state.stencil_en;
    draw.stencil_func       = state.stencil_func;
    draw.stencil_sfail      = state.stencil_sfail;
    draw.stencil_zfail      = state.stencil_zfail;
    draw.stencil_zpass      = state.stencil_zpass;
    draw.stencil_ref        = state.stencil_ref;
    draw.stencil_read_mask  = state.stencil_read_mask;
    draw.stencil_write_mask = state.stencil_write_mask;
    return draw;
  endfunction

  function automatic logic same_bank(input mdr_quad_addr_t a, input mdr_quad_addr_t b);
    return (a.half == b.half) &&
           (quad_bank(a.qx[1:0], a.qy[0]) == quad_bank(b.qx[1:0], b.qy[0]));
  endfunction

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // STAGE REGISTERS
  // Data registers load every cycle and only the valid bits follow the
  // admission, so no ready reaches a wide enable.
  logic         early_b_valid_q;
  logic         early_c_valid_q;
  early_op_t    early_b_q;
  early_op_t    early_c_q;
  quad_z_t      early_b_z_q;
  quad_z_t      early_c_z_q;
  logic         late_b_valid_q;
  logic         late_c_valid_q;
  late_op_t     late_b_q;
  late_op_t     late_c_q;
  quad_z_t      late_b_z_q;
  quad_z_t      late_c_z_q;
  logic [NumDepthLanes-1:0]                write_valid_q;
  mdr_quad_addr_t [NumDepthLanes-1:0]      write_addr_q;
  logic [NumDepthLanes-1:0][QuadBits-1:0]  write_data_q;
  logic [NumDepthLanes-1:0][ByteW-1:0]     write_be_q;
  logic [NumDepthLanes-1:0]                slide_valid_q;
  mdr_quad_addr_t [NumDepthLanes-1:0]      slide_addr_q;
  logic [NumDepthLanes-1:0][QuadBits-1:0]  slide_data_q;
  logic [NumDepthLanes-1:0][ByteW-1:0]     slide_be_q;
  logic [NumDepthLanes-1:0]                write_fire;

  // Bank taken in this cycle by a write that slid from the cycle before
  function automatic logic slide_busy(input logic [NumDepthLanes-1:0] valid,
                                      input mdr_quad_addr_t [NumDepthLanes-1:0] slide_addr,
                                      input mdr_quad_addr_t addr);
    return (valid[LaneEarly] && same_bank(slide_addr[LaneEarly], addr)) ||
           (valid[LaneLate] && same_bank(slide_addr[LaneLate], addr));
  endfunction

  // Quad written by a lane and not yet in the plane
  function automatic logic write_pending(input logic write_valid, input mdr_quad_addr_t write_addr,
                                         input logic slide_valid, input mdr_quad_addr_t slide_addr,
                                         input mdr_quad_addr_t addr);
    return (write_valid && (write_addr == addr)) || (slide_valid && (slide_addr == addr));
  endfunction

  // QUEUE COUNTS
  logic [OutCntW-1:0]   out_count;
  logic [RespCntW-1:0]  resp_count;
  logic [LateQCntW-1:0] late_count;

  // EARLY HEAD
  // Tile half and the draw's late and test modes for the quads at the head
  logic           half_q;
  logic           late_z_q;
  logic           ds_en_q;
  mdr_frag_quad_t  head_quad;
  // verilator lint_off UNUSEDSIGNAL
  // The head reads only the half, the late mode and the test enables
  mdr_draw_state_t head_draw;
  mdr_tile_info_t  head_tile;
  // verilator lint_on UNUSEDSIGNAL
  mdr_quad_addr_t head_addr;
  logic           head_is_quad;
  logic           head_has_cov;
  logic           head_late;
  logic           head_test;
  mdr_depth_quad_t head_out_quad;
  early_op_t      head_op;

  assign head_quad    = mdr_frag_quad_t'(tok_i.data);
  assign head_draw    = mdr_draw_state_t'(tok_i.data[$bits(mdr_draw_state_t)-1:0]);
  assign head_tile    = mdr_tile_info_t'(tok_i.data[$bits(mdr_tile_info_t)-1:0]);
  assign head_addr    = '{half: half_q, qx: head_quad.quad.qx, qy: head_quad.quad.qy};
  assign head_is_quad = tok_i.kind == TokQuad;
  assign head_has_cov = head_quad.quad.cov != '0;
  assign head_late    = head_is_quad && head_has_cov && !abort_i && late_z_q;
  assign head_test    = head_is_quad && head_has_cov && !abort_i && !late_z_q && ds_en_q;

  // An aborted quad goes on with its coverage cleared
  always_comb begin
    head_out_quad          = '{ext:   head_quad.ext,
                               late:  head_late,
                               color: head_quad.color,
                               quad:  head_quad.quad};
    if (abort_i) begin
      head_out_quad.quad.cov = '0;
    end
    head_op = '{kind: tok_i.kind,
                data: tok_i.data[DepthPayloadW-1:0],
                addr: head_addr,
                test: head_test,
                late: head_late};
    if (head_is_quad) begin
      head_op.data = DepthPayloadW'(head_out_quad);
    end
  end

  // LATE COUNTS
  // Late accesses not yet issued, per quad. An early test of a quad waits
  // while its count is not zero, so every sample is written in primitive
  // order. A count saturates, and a further late quad of that quad waits at
  // the head until one of them is issued.
  logic [NumQuads-1:0][LateCntW-1:0] late_cnt_q;
  logic [NumQuads-1:0]               cnt_up;
  logic [NumQuads-1:0]               cnt_down;
  logic [LateCntW-1:0]               head_cnt;

  assign head_cnt = late_cnt_q[QuadAddrW'(head_addr)];

  // LATE HEAD
  logic                      lq_valid;
  late_entry_t               lq_head;
  logic [SamplesPerQuad-1:0] late_cov;
  logic                      late_test;
  logic                      late_may_test;
  logic                      late_fire;
  logic                      late_issue;
  logic                      resp_credit;
  late_op_t                  late_head_op;

  // The admission does not wait for the kill mask, so a quad whose samples
  // are all killed still waits for its bank as if it were tested.
  assign late_may_test = !abort_i && (lq_head.cov != '0) &&
                         (lq_head.state.depth_en || lq_head.state.stencil_en);
  assign late_cov      = abort_i ? '0 : (lq_head.cov & ~late_kill_i);
  assign late_test     = late_may_test && (late_cov != '0);

  assign resp_credit = (32'(resp_count) + 32'(late_b_valid_q) + 32'(late_c_valid_q)) < RespDepth;

  // A late read never waits for an early write of its quad. The late entry
  // reaches the head at least three cycles after the quad left stage C, and
  // by then every older early write is in the plane.
  assign late_ready_o = active_q && lq_valid && resp_credit &&
                        (!late_may_test || !slide_busy(slide_valid_q, slide_addr_q, lq_head.addr));
  assign late_fire    = late_valid_i && late_ready_o;
  assign late_issue   = late_fire && late_test;

  assign late_head_op = '{state: lq_head.state,
                          cov:   late_cov,
                          addr:  lq_head.addr,
                          test:  late_test};

  // EARLY ADMISSION
  // The head takes a token only against a credit of the output queue, and a
  // late quad also against room in the late queue. A test also needs its
  // quad clear of late accesses and of the late lane's tests and writes in
  // flight, and its bank free of slid writes and of the late lane's read.
  logic out_credit;
  logic late_credit;
  logic early_cross;
  logic early_bank_busy;
  logic early_fire;
  logic late_in_b;
  logic late_in_c;

  assign late_in_b   = early_b_valid_q && early_b_q.late;
  assign late_in_c   = early_c_valid_q && early_c_q.late;
  assign out_credit  = (32'(out_count) + 32'(early_b_valid_q) + 32'(early_c_valid_q)) < OutDepth;
  assign late_credit = ((32'(late_count) + 32'(late_in_b) + 32'(late_in_c)) < LateDepth) &&
                       (head_cnt != '1);
  assign early_cross = (late_b_valid_q && late_b_q.test && (late_b_q.addr == head_addr)) ||
                       (late_c_valid_q && late_c_q.test && (late_c_q.addr == head_addr)) ||
                       write_pending(write_valid_q[LaneLate], write_addr_q[LaneLate],
                                     slide_valid_q[LaneLate], slide_addr_q[LaneLate], head_addr);
  assign early_bank_busy = slide_busy(slide_valid_q, slide_addr_q, head_addr) ||
                           (late_issue && same_bank(lq_head.addr, head_addr));

  assign tok_ready_o = active_q && out_credit && (!head_late || late_credit) &&
                       (!head_test || ((head_cnt == '0) && !early_cross && !early_bank_busy));
  assign early_fire  = tok_valid_i && tok_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q   <= 1'b0;
      late_z_q <= 1'b0;
      ds_en_q  <= 1'b0;
    end else if (early_fire) begin
      if (tok_i.kind == TokTileBegin) begin
        half_q <= head_tile.half;
      end
      if (tok_i.kind == TokDraw) begin
        late_z_q <= head_draw.late_z;
        ds_en_q  <= head_draw.depth_en || head_draw.stencil_en;
      end
    end
  end

  always_comb begin
    cnt_up   = '0;
    cnt_down = '0;
    cnt_up[QuadAddrW'(head_addr)]      = early_fire && head_late;
    cnt_down[QuadAddrW'(lq_head.addr)] = late_fire;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_cnt_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQuads; q++) begin
        if (cnt_up[q] && !cnt_down[q]) begin
          late_cnt_q[q] <= late_cnt_q[q] + 1'b1;
        end else if (cnt_down[q] && !cnt_up[q]) begin
          late_cnt_q[q] <= late_cnt_q[q] - 1'b1;
        end
      end
    end
  end

  // PLANE READS
  // The plane holds a read off while a write takes its bank. The admission
  // keeps reads off those banks itself, so the plane's ready is only checked.
  assign tb_rd_req_o[LaneEarly] = '{addr: head_addr, valid: early_fire && head_test};
  assign tb_rd_req_o[LaneLate]  = '{addr: lq_head.addr, valid: late_issue};

  // PIPELINES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_b_valid_q <= 1'b0;
      early_c_valid_q <= 1'b0;
      late_b_valid_q  <= 1'b0;
      late_c_valid_q  <= 1'b0;
    end else begin
      early_b_valid_q <= early_fire;
      early_c_valid_q <= early_b_valid_q;
      late_b_valid_q  <= late_fire;
      late_c_valid_q  <= late_b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    early_b_q   <= head_op;
    early_b_z_q <= head_quad.z;
    early_c_q   <= early_b_q;
    early_c_z_q <= early_b_z_q;
    late_b_q    <= late_head_op;
    late_b_z_q  <= lq_head.z;
    late_c_q    <= late_b_q;
    late_c_z_q  <= late_b_z_q;
  end

  // TEST
  // The draw's depth and stencil state changes when its token passes stage C
  ds_state_t ds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_q <= '0;
    end else if (early_c_valid_q && (early_c_q.kind == TokDraw)) begin
      ds_q <= ds_of(mdr_draw_state_t'(early_c_q.data[$bits(mdr_draw_state_t)-1:0]));
    end
  end

  logic [NumDepthLanes-1:0][QuadBits-1:0]       stored;
  logic [NumDepthLanes-1:0][QuadBits-1:0]       test_new;
  logic [NumDepthLanes-1:0][ByteW-1:0]          test_be;
  logic [NumDepthLanes-1:0][SamplesPerQuad-1:0] test_pass;
  logic [NumDepthLanes-1:0]                     c_test;
  mdr_quad_addr_t [NumDepthLanes-1:0]           b_addr;
  mdr_quad_addr_t [NumDepthLanes-1:0]           c_addr;
  mdr_draw_state_t [NumDepthLanes-1:0]          c_draw;
  quad_z_t [NumDepthLanes-1:0]                  c_z;
  logic [NumDepthLanes-1:0][SamplesPerQuad-1:0] c_cov;
  mdr_depth_quad_t                              early_c_quad;

  assign early_c_quad = mdr_depth_quad_t'(early_c_q.data[$bits(mdr_depth_quad_t)-1:0]);

  assign b_addr[LaneEarly] = early_b_q.addr;
  assign b_addr[LaneLate]  = late_b_q.addr;
  assign c_test[LaneEarly] = early_c_valid_q && early_c_q.test;
  assign c_addr[LaneEarly] = early_c_q.addr;
  assign c_draw[LaneEarly] = draw_of(ds_q);
  assign c_z[LaneEarly]    = early_c_z_q;
  assign c_cov[LaneEarly]  = early_c_quad.quad.cov;
  assign c_test[LaneLate]  = late_c_valid_q && late_c_q.test;
  assign c_addr[LaneLate]  = late_c_q.addr;
  assign c_draw[LaneLate]  = draw_of(late_c_q.state);
  assign c_z[LaneLate]     = late_c_z_q;
  assign c_cov[LaneLate]   = late_c_q.cov;

  // WRITE HISTORY
  // Each lane pushes its write register every cycle, empty or not, so the
  // history holds exactly the results of the lane's last two tests. Those
  // and the write register in this cycle are the lane's own writes that its
  // read two cycles ago could not see, whether they left at once or slid.
  // The other lane's writes of that window are kept out by the admission,
  // so they are never needed here. The history is given the addresses of the
  // next cycle, the read's from stage B and the push's from the input of the
  // write register, so that its byte selects come from registers.
  for (genvar l = 0; l < NumDepthLanes; l++) begin : g_lane
    logic [ByteW-1:0] push_be;
    mdr_quad_addr_t   write_addr_next;

    assign push_be         = write_valid_q[l] ? write_be_q[l] : '0;
    assign write_addr_next = c_test[l] ? c_addr[l] : write_addr_q[l];

    mdr_wr_history #(
      .Depth    (HistDepth),
      .QuadAddrW(QuadAddrW),
      .Ahead    (1'b1)
    ) u_history (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .push_i     (1'b1),
      .push_addr_i(write_addr_next),
      .push_data_i(write_data_q[l]),
      .push_be_i  (push_be),
      .rd_addr_i  (b_addr[l]),
      .rd_data_i  (tb_rd_rsp_i[l].data),
      .merged_o   (stored[l])
    );

    mdr_depth_test u_test (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .draw_i(c_draw[l]),
      .z_i   (c_z[l]),
      .cov_i (c_cov[l]),
      .old_i (stored[l]),
      .new_o (test_new[l]),
      .be_o  (test_be[l]),
      .pass_o(test_pass[l])
    );

    // WRITE
    // A write leaves in the cycle after its test, unless a read at a head
    // wants its bank or a slid write holds it. It then slides one cycle and
    // goes first. The slide register empties every cycle, so it always has
    // room, and a lane sends one write a cycle. The wish of a head is taken
    // before its admission, which keeps the admission out of the bank
    // enables. The address is reset and held between writes, because the
    // history takes it in every cycle.
    logic write_blocked;

    assign write_blocked = slide_valid_q[l] ||
                           (tok_valid_i && head_test && same_bank(head_addr, write_addr_q[l])) ||
                           (late_valid_i && lq_valid && late_may_test &&
                            same_bank(lq_head.addr, write_addr_q[l])) ||
                           (slide_valid_q[NumDepthLanes-1-l] &&
                            same_bank(slide_addr_q[NumDepthLanes-1-l], write_addr_q[l]));
    assign write_fire[l] = write_valid_q[l] && !write_blocked;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_valid_q[l] <= 1'b0;
        write_addr_q[l]  <= '0;
        slide_valid_q[l] <= 1'b0;
      end else begin
        write_valid_q[l] <= c_test[l] && (test_be[l] != '0);
        write_addr_q[l]  <= write_addr_next;
        slide_valid_q[l] <= write_valid_q[l] && !write_fire[l];
      end
    end

    always_ff @(posedge clk_i) begin
      write_data_q[l] <= test_new[l];
      write_be_q[l]   <= test_be[l];
      slide_addr_q[l] <= write_addr_q[l];
      slide_data_q[l] <= write_data_q[l];
      slide_be_q[l]   <= write_be_q[l];
    end

    assign tb_wr_req_o[l] = slide_valid_q[l] ?
                            '{addr:  slide_addr_q[l],
                              data:  slide_data_q[l],
                              be:    slide_be_q[l],
                              valid: 1'b1} :
                            '{addr:  write_addr_q[l],
                              data:  write_data_q[l],
                              be:    write_be_q[l],
                              valid: write_fire[l]};
  end

  // OUTPUT QUEUE
  mdr_dtok_t out_push_tok;
  logic      out_push;
  logic      out_room;

  always_comb begin
    mdr_depth_quad_t quad;
    quad = early_c_quad;
    if (early_c_q.test) begin
      quad.quad.cov = test_pass[LaneEarly];
    end
    out_push_tok = '{kind: early_c_q.kind, data: early_c_q.data};
    if (early_c_q.kind == TokQuad) begin
      out_push_tok.data = DepthPayloadW'(quad);
    end
  end

  assign out_push = early_c_valid_q;

  mdr_fifo #(
    .data_t(mdr_dtok_t),
    .Depth (OutDepth)
  ) u_out_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (out_push),
    .in_ready_o (out_room),
    .in_data_i  (out_push_tok),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o),
    .count_o    (out_count)
  );

  // LATE QUEUE
  logic        late_push;
  late_entry_t late_push_entry;

  assign late_push       = early_c_valid_q && early_c_q.late;
  assign late_push_entry = '{state: ds_q,
                             z:     early_c_z_q,
                             cov:   early_c_quad.quad.cov,
                             addr:  early_c_q.addr};

  mdr_ahead_queue #(
    .data_t    (late_entry_t),
    .Depth     (LateDepth),
    .AheadDepth(3)
  ) u_late_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (late_push),
    .in_data_i  (late_push_entry),
    .out_valid_o(lq_valid),
    .out_ready_i(late_fire),
    .out_data_o (lq_head),
    .count_o    (late_count)
  );

  // LATE RESPONSE QUEUE
  logic                      resp_push;
  logic                      resp_room;
  logic [SamplesPerQuad-1:0] resp_cov;

  assign resp_push = late_c_valid_q;
  assign resp_cov  = late_c_q.test ? test_pass[LaneLate] : late_c_q.cov;

  mdr_fifo #(
    .data_t(logic [SamplesPerQuad-1:0]),
    .Depth (RespDepth)
  ) u_resp_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (resp_push),
    .in_ready_o (resp_room),
    .in_data_i  (resp_cov),
    .out_valid_o(late_out_valid_o),
    .out_ready_i(late_out_ready_i),
    .out_data_o (late_out_cov_o),
    .count_o    (resp_count)
  );

  assign idle_o = !early_b_valid_q && !early_c_valid_q && !late_b_valid_q && !late_c_valid_q &&
                  (write_valid_q == '0) && (slide_valid_q == '0) && (out_count == '0) &&
                  (resp_count == '0) &&
                  (late_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // From the second edge in reset, since a random start without a reset edge clears at the first clock
  a_rst_quiet : assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |->
    !tok_ready_o && !late_ready_o && !out_valid_o && !late_out_valid_o &&
    !tb_rd_req_o[LaneEarly].valid && !tb_rd_req_o[LaneLate].valid &&
    !tb_wr_req_o[LaneEarly].valid && !tb_wr_req_o[LaneLate].valid);
  a_out_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> out_room);
  a_resp_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_push |-> resp_room);
  a_late_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_push |-> (32'(late_count) < LateDepth));
  a_late_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_fire |-> lq_valid && (late_cnt_q[QuadAddrW'(lq_head.addr)] != '0));
  a_late_after_early : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_issue |-> !(early_b_valid_q && early_b_q.test && (early_b_q.addr == lq_head.addr)) &&
                   !(early_c_valid_q && early_c_q.test && (early_c_q.addr == lq_head.addr)) &&
                   !write_pending(write_valid_q[LaneEarly], write_addr_q[LaneEarly],
                                  slide_valid_q[LaneEarly], slide_addr_q[LaneEarly],
                                  lq_head.addr));
  a_early_after_late : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (early_fire && head_test) |-> (head_cnt == '0));
  a_reads_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tb_rd_req_o[LaneEarly].valid && tb_rd_req_o[LaneLate].valid) |->
      !same_bank(tb_rd_req_o[LaneEarly].addr, tb_rd_req_o[LaneLate].addr));
  a_late_kill_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_valid_i |-> !$isunknown(late_kill_i));
  a_tok_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_valid_i |-> !$isunknown(tok_i.kind));
  for (genvar l = 0; l < NumDepthLanes; l++) begin : g_assert_lane
    a_read_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
      c_test[l] == tb_rd_rsp_i[l].data_valid);
    a_read_taken : assert property (@(posedge clk_i) disable iff (!rst_ni)
      tb_rd_req_o[l].valid |-> tb_rd_rsp_i[l].ready);
    a_write_taken : assert property (@(posedge clk_i) disable iff (!rst_ni)
      tb_wr_req_o[l].valid |-> tb_wr_rsp_i[l].ready);
    a_read_off_writes : assert property (@(posedge clk_i) disable iff (!rst_ni)
      tb_rd_req_o[l].valid |->
        !(tb_wr_req_o[LaneEarly].valid &&
          same_bank(tb_wr_req_o[LaneEarly].addr, tb_rd_req_o[l].addr)) &&
        !(tb_wr_req_o[LaneLate].valid &&
          same_bank(tb_wr_req_o[LaneLate].addr, tb_rd_req_o[l].addr)));
    a_write_slides_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
      slide_valid_q[l] |-> tb_wr_req_o[l].valid);
  end
`endif

endmodule
