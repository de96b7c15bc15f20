// Sequential miter of the line setup's gradient stage against its mutant of row 32.
module m32_check
  import mdr_pkg::*;
#(
  localparam int unsigned Tags    = 8,
  localparam int unsigned TagW    = $clog2(Tags),
  localparam int unsigned DqSlots = 12,
  localparam int unsigned Planes  = 9,
  localparam int unsigned AgeW    = 5,
  localparam logic [AgeW-1:0] Old = '1     // admitted long ago, or never since the reset
) (
  input logic              clk_i,
  input logic              reset_i,        // a later reset, at any cycle
  input logic              abort_i,
  input logic [CoordW-1:0] target_w_i,
  input logic [CoordW-1:0] target_h_i,
  input logic              offer_i,
  input mdr_prim_t         prim_i,
  input logic              rec_ready_i
);

  localparam logic [2:0] FrIdle  = 3'd0;   // state encoding of the front end
  localparam logic [2:0] FrIssue = 3'd3;
  localparam logic [2:0] FrAck   = 3'd4;
  localparam int unsigned RecipDelay = 10;

  // RESET
  // The first cycle is a reset, so every run starts from the reset state.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  // PRIMITIVE SOURCE
  // An offer stays up with the same primitive until the line setup takes it.
  logic      prim_valid;
  logic      prim_ready;
  mdr_prim_t prim;
  logic      hold_q;
  mdr_prim_t hold_prim_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= prim_valid && !prim_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_prim_q <= prim;
  end

  assign prim_valid = hold_q || offer_i;

  always_comb begin
    prim     = hold_q ? hold_prim_q : prim_i;
    prim.eop = 1'b0;
  end

  // ORIGINAL LINE SETUP
  mdr_pass_t      pass;
  logic           rec_valid;
  mdr_setup_rec_t rec;
  logic           reject;
  logic           cull;
  logic           idle;

  always_comb begin
    pass          = '0;
    pass.target_w = target_w_i;
    pass.target_h = target_h_i;
  end

  mdr_line_setup #(
    .Tags(Tags)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .abort_i     (abort_i),
    .pass_i      (pass),
    .prim_valid_i(prim_valid),
    .prim_ready_o(prim_ready),
    .prim_i      (prim),
    .rec_valid_o (rec_valid),
    .rec_ready_i (rec_ready_i),
    .rec_o       (rec),
    .reject_o    (reject),
    .cull_o      (cull),
    .idle_o      (idle)
  );

  // MUTATED GRADIENT STAGE
  // It takes the same inputs as the original one inside the line setup. The
  // rest of the line setup sees the stage only through its outputs, so while
  // these agree the mutated line setup runs exactly as the original.
  logic                         mut_valid;
  logic                         mut_full;
  logic                         mut_last;
  logic [TagW-1:0]              mut_tag;
  logic signed [ZGradW-1:0]     mut_zgx;
  logic signed [ZGradW-1:0]     mut_zgy;
  logic [Planes-1:0][63:0]      mut_grad;
  logic [Planes-1:0]            mut_grad_en;
  logic [23:0]                  mut_inv;
  logic                         mut_idle;

  mdr_line_back_mutant #(
    .Tags   (Tags),
    .DqSlots(DqSlots)
  ) u_mutant (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .in_valid_i    (u_dut.u_back.in_valid_i),
    .in_first_i    (u_dut.u_back.in_first_i),
    .in_last_i     (u_dut.u_back.in_last_i),
    .in_group_i    (u_dut.u_back.in_group_i),
    .in_tag_i      (u_dut.u_back.in_tag_i),
    .in_dq_idx_i   (u_dut.u_back.in_dq_idx_i),
    .in_len2_i     (u_dut.u_back.in_len2_i),
    .in_dx_i       (u_dut.u_back.in_dx_i),
    .in_dy_i       (u_dut.u_back.in_dy_i),
    .in_dz_i       (u_dut.u_back.in_dz_i),
    .in_dc_i       (u_dut.u_back.in_dc_i),
    .in_dq_i       (u_dut.u_back.in_dq_i),
    .in_shade_ext_i(u_dut.u_back.in_shade_ext_i),
    .in_smooth_i   (u_dut.u_back.in_smooth_i),
    .in_nplanes_i  (u_dut.u_back.in_nplanes_i),
    .out_valid_o   (mut_valid),
    .out_full_o    (mut_full),
    .out_last_o    (mut_last),
    .out_tag_o     (mut_tag),
    .out_zgx_o     (mut_zgx),
    .out_zgy_o     (mut_zgy),
    .out_grad_o    (mut_grad),
    .out_grad_en_o (mut_grad_en),
    .out_inv_o     (mut_inv),
    .idle_o        (mut_idle)
  );

  // OUTPUTS AS THE RECORD STORE SEES THEM
  // The store writes the late half only with its valid, the whole entry when
  // full and otherwise the enabled planes, so nothing else is compared.
  logic same_out;

  always_comb begin
    same_out = (u_dut.u_back.out_valid_o == mut_valid) && (u_dut.u_back.idle_o == mut_idle);
    if (mut_valid) begin
      same_out = same_out && (u_dut.u_back.out_full_o == mut_full) &&
                 (u_dut.u_back.out_last_o == mut_last) && (u_dut.u_back.out_tag_o == mut_tag) &&
                 (u_dut.u_back.out_grad_en_o == mut_grad_en);
      if (mut_full) begin
        same_out = same_out && (u_dut.u_back.out_zgx_o == mut_zgx) && (u_dut.u_back.out_zgy_o == mut_zgy) &&
                   (u_dut.u_back.out_inv_o == mut_inv) && (u_dut.u_back.out_grad_o == mut_grad);
      end
      for (int unsigned p = 0; p < Planes; p++) begin
        if (mut_grad_en[p]) begin
          same_out = same_out && (u_dut.u_back.out_grad_o[p] == mut_grad[p]);
        end
      end
    end
  end

  // ADMISSION AGES
  // Cycles since each tag was last admitted, saturating at Old. A slot of group
  // g admitted at age 0 is at stage 1 at age 1 + g, at stage 2 at 2 + g, in
  // control stage k at 3 + k + g and in the product stage at 13 + g. The
  // per-line registers of a tag are written at age 2 and read up to age 15.
  logic [AgeW-1:0] age_q [Tags];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        age_q[t] <= Old;
      end
    end else begin
      for (int unsigned t = 0; t < Tags; t++) begin
        if (u_dut.admit && (u_dut.u_front.next_tag_q == TagW'(t))) begin
          age_q[t] <= AgeW'(1);
        end else if (age_q[t] != Old) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
      end
    end
  end

  // Shading mode of the line whose color differences stage 1 holds
  logic dc_shade_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dc_shade_q <= 1'b1;
    end else if (u_dut.u_back.r_ctrl.valid && u_dut.u_back.r_ctrl.first) begin
      dc_shade_q <= u_dut.u_back.line_shade_q[u_dut.u_back.r_ctrl.tag];
    end
  end

  // INVARIANTS
  logic [TagW-1:0] next_tag;
  logic            chain_ok;
  logic            carry_ok;
  logic            ages_ok;
  logic            order_ok;
  logic            junk_ok;
  logic            front_ok;
  logic            entries_ok;
  logic            slot_ok;
  logic            reads_ok;
  logic            dc_ok;

  assign next_tag = u_dut.u_front.next_tag_q;

  // Slots in flight from the youngest place to the oldest
  localparam int unsigned Places = RecipDelay + 4;

  typedef struct packed {
    logic            valid;
    logic            first;
    logic            last;
    logic [1:0]      group;
    logic [TagW-1:0] tag;
  } place_t;

  place_t place [Places];

  always_comb begin
    place[0].valid = u_dut.s1_valid_q;
    place[0].first = u_dut.s1_q.first;
    place[0].last  = u_dut.s1_q.last;
    place[0].group = u_dut.s1_q.group;
    place[0].tag   = u_dut.s1_q.tag;
    place[1].valid = u_dut.s2_valid_q;
    place[1].first = u_dut.s2_q.first;
    place[1].last  = u_dut.s2_q.last;
    place[1].group = u_dut.s2_q.group;
    place[1].tag   = u_dut.s2_q.tag;
    for (int unsigned k = 0; k < RecipDelay; k++) begin
      place[2+k].valid = u_dut.u_back.ctrl_q[k].valid;
      place[2+k].first = u_dut.u_back.ctrl_q[k].first;
      place[2+k].last  = u_dut.u_back.ctrl_q[k].last;
      place[2+k].group = u_dut.u_back.ctrl_q[k].group;
      place[2+k].tag   = u_dut.u_back.ctrl_q[k].tag;
    end
    place[Places-2].valid = u_dut.u_back.b1_ctrl_q.valid;
    place[Places-2].first = u_dut.u_back.b1_ctrl_q.first;
    place[Places-2].last  = u_dut.u_back.b1_ctrl_q.last;
    place[Places-2].group = u_dut.u_back.b1_ctrl_q.group;
    place[Places-2].tag   = u_dut.u_back.b1_ctrl_q.tag;
    place[Places-1].valid = u_dut.u_back.b2_ctrl_q.valid;
    place[Places-1].first = u_dut.u_back.b2_ctrl_q.first;
    place[Places-1].last  = u_dut.u_back.b2_ctrl_q.last;
    place[Places-1].group = u_dut.u_back.b2_ctrl_q.group;
    place[Places-1].tag   = u_dut.u_back.b2_ctrl_q.tag;
  end

  always_comb begin
    // A later slot follows the slot before it of the same line, one place ahead
    chain_ok = (u_dut.u_front.group_q < u_dut.u_front.groups);
    if (u_dut.u_front.group_q != '0) begin
      chain_ok = chain_ok && place[0].valid && !place[0].last && (place[0].tag == u_dut.u_front.tag_q) &&
                 (place[0].group == u_dut.u_front.group_q - 1'b1);
    end
    for (int unsigned p = 0; p < Places; p++) begin
      if (place[p].valid) begin
        chain_ok = chain_ok && (place[p].group != 2'd3) && (place[p].first == (place[p].group == '0));
      end
      if ((p + 1 < Places) && place[p].valid && !place[p].first) begin
        chain_ok = chain_ok && place[p+1].valid && !place[p+1].last && (place[p+1].tag == place[p].tag) &&
                   (place[p+1].group == place[p].group - 1'b1);
      end
    end

    // A later slot carries the geometry, flags and Gouraud colors of the slot before it
    carry_ok = (u_dut.s2_q.dx == (SubW+1)'(u_dut.s2_q.x1) - (SubW+1)'(u_dut.s2_q.x0)) &&
               (u_dut.s2_q.dy == (SubW+1)'(u_dut.s2_q.y1) - (SubW+1)'(u_dut.s2_q.y0));
    if (u_dut.u_front.group_q != '0) begin
      carry_ok = carry_ok && (u_dut.slot_new.x0 == u_dut.s1_q.x0) && (u_dut.slot_new.y0 == u_dut.s1_q.y0) &&
                 (u_dut.slot_new.x1 == u_dut.s1_q.x1) && (u_dut.slot_new.y1 == u_dut.s1_q.y1) &&
                 (u_dut.slot_new.z0 == u_dut.s1_q.z0) && (u_dut.slot_new.z1 == u_dut.s1_q.z1) &&
                 (u_dut.slot_new.point == u_dut.s1_q.point) && (u_dut.slot_new.smooth == u_dut.s1_q.smooth) &&
                 (u_dut.slot_new.shade_ext == u_dut.s1_q.shade_ext) &&
                 (u_dut.slot_new.nplanes == u_dut.s1_q.nplanes) &&
                 (u_dut.s1_q.shade_ext ||
                  ((u_dut.slot_new.value0 == u_dut.s1_q.value0) && (u_dut.slot_new.value1 == u_dut.s1_q.value1)));
    end
    if (u_dut.s1_valid_q && !u_dut.s1_q.first) begin
      carry_ok = carry_ok &&
                 (u_dut.s1_q.x0 == u_dut.s2_q.x0) && (u_dut.s1_q.y0 == u_dut.s2_q.y0) &&
                 (u_dut.s1_q.x1 == u_dut.s2_q.x1) && (u_dut.s1_q.y1 == u_dut.s2_q.y1) &&
                 (u_dut.s1_q.z0 == u_dut.s2_q.z0) &&
                 ((ZW+1)'(u_dut.s1_q.z1) - (ZW+1)'(u_dut.s1_q.z0) == u_dut.s2_q.dz) &&
                 (u_dut.s1_q.point == u_dut.s2_q.point) && (u_dut.s1_q.smooth == u_dut.s2_q.smooth) &&
                 (u_dut.s1_q.shade_ext == u_dut.s2_q.shade_ext) && (u_dut.s1_q.nplanes == u_dut.s2_q.nplanes) &&
                 (u_dut.s1_q.shade_ext ||
                  ((u_dut.s1_q0[0] == u_dut.s2_q.q0[0]) && (u_dut.s1_q1[0] == u_dut.s2_q.q1[0])));
    end
  end

  always_comb begin
    // Every slot in flight sits at the age of its place
    ages_ok = 1'b1;
    for (int unsigned t = 0; t < Tags; t++) begin
      ages_ok = ages_ok && (age_q[t] != '0);
      if (age_q[t] == AgeW'(1)) begin
        ages_ok = ages_ok && u_dut.s1_valid_q && u_dut.s1_q.first && (u_dut.s1_q.tag == TagW'(t));
      end
      if (age_q[t] == AgeW'(2)) begin
        ages_ok = ages_ok && u_dut.s2_valid_q && u_dut.s2_q.first && (u_dut.s2_q.tag == TagW'(t));
      end
    end
    if (u_dut.u_front.group_q != '0) begin
      ages_ok = ages_ok && (age_q[u_dut.u_front.tag_q] == AgeW'(u_dut.u_front.group_q));
    end
    if (u_dut.s1_valid_q) begin
      ages_ok = ages_ok && (age_q[u_dut.s1_q.tag] == AgeW'(1) + AgeW'(u_dut.s1_q.group));
    end
    if (u_dut.s2_valid_q) begin
      ages_ok = ages_ok && (age_q[u_dut.s2_q.tag] == AgeW'(2) + AgeW'(u_dut.s2_q.group));
    end
    for (int unsigned k = 0; k < RecipDelay; k++) begin
      if (u_dut.u_back.ctrl_q[k].valid) begin
        ages_ok = ages_ok && (age_q[u_dut.u_back.ctrl_q[k].tag] ==
                              AgeW'(3 + k) + AgeW'(u_dut.u_back.ctrl_q[k].group));
      end
    end
    if (u_dut.u_back.b1_ctrl_q.valid) begin
      ages_ok = ages_ok && (age_q[u_dut.u_back.b1_ctrl_q.tag] == AgeW'(13) + AgeW'(u_dut.u_back.b1_ctrl_q.group));
    end

    // Tags are admitted in order, at least two cycles apart
    order_ok = 1'b1;
    for (int unsigned d = 1; d < Tags; d++) begin
      order_ok = order_ok &&
                 ((age_q[next_tag - TagW'(d + 1)] == Old) ||
                  (32'(age_q[next_tag - TagW'(d + 1)]) >= 32'(age_q[next_tag - TagW'(d)]) + 2));
    end

    // A first slot that is not valid names a tag that is not read before it is written again
    junk_ok = 1'b1;
    if (u_dut.s1_q.first && !u_dut.s1_valid_q) begin
      junk_ok = junk_ok && (age_q[u_dut.s1_q.tag] >= AgeW'(16));
    end
    if (u_dut.s2_q.first && !u_dut.s2_valid_q) begin
      junk_ok = junk_ok && ((age_q[u_dut.s2_q.tag] == AgeW'(1)) || (age_q[u_dut.s2_q.tag] >= AgeW'(17)));
    end

    // The primitive stays at the port while the front end works on it, and only
    // the slot before the last of a two-slot line raises the early ready
    front_ok = (u_dut.u_front.front_q == FrIdle) || hold_q;
    if (u_dut.u_front.ack_q) begin
      front_ok = front_ok && (u_dut.u_front.front_q == FrIssue) && (u_dut.u_front.group_q == 2'd1) &&
                 u_dut.u_front.slot_last && u_dut.u_front.job_last && (u_dut.u_front.plane_groups == 2'd1);
    end
    if (u_dut.u_front.group_q != '0) begin
      front_ok = front_ok && (u_dut.u_front.front_q == FrIssue);
    end
    if ((u_dut.u_front.group_q == '0) && (u_dut.u_front.front_q != FrIdle) && (u_dut.u_front.front_q != FrAck)) begin
      front_ok = front_ok && u_dut.u_front.tri_mode;
    end
    if (age_q[next_tag - 1'b1] == AgeW'(1)) begin
      front_ok = front_ok && ((u_dut.u_front.group_q != '0) || (u_dut.u_front.front_q == FrAck));
    end

    // Entries that can still be read agree, color differences only for Gouraud bypass
    entries_ok = 1'b1;
    for (int unsigned t = 0; t < Tags; t++) begin
      if ((age_q[t] >= AgeW'(3)) && (age_q[t] <= AgeW'(15))) begin
        entries_ok = entries_ok &&
                     (u_dut.u_back.line_dx_q[t] == u_mutant.line_dx_q[t]) &&
                     (u_dut.u_back.line_dy_q[t] == u_mutant.line_dy_q[t]) &&
                     (u_dut.u_back.line_dz_q[t] == u_mutant.line_dz_q[t]) &&
                     (u_dut.u_back.line_shade_q[t] == u_mutant.line_shade_q[t]) &&
                     (u_dut.u_back.line_smooth_q[t] == u_mutant.line_smooth_q[t]) &&
                     (u_dut.u_back.line_nplanes_q[t] == u_mutant.line_nplanes_q[t]) &&
                     (u_dut.u_back.line_shade_q[t] || (u_dut.u_back.line_dc_q[t] == u_mutant.line_dc_q[t]));
      end
    end

    // A later slot of a line carries what its first slot wrote
    slot_ok = 1'b1;
    if (u_dut.u_back.in_valid_i && !u_dut.u_back.in_first_i) begin
      slot_ok = (u_dut.u_back.in_dx_i == u_dut.u_back.line_dx_q[u_dut.u_back.in_tag_i]) &&
                (u_dut.u_back.in_dy_i == u_dut.u_back.line_dy_q[u_dut.u_back.in_tag_i]) &&
                (u_dut.u_back.in_dz_i == u_dut.u_back.line_dz_q[u_dut.u_back.in_tag_i]) &&
                (u_dut.u_back.in_shade_ext_i == u_dut.u_back.line_shade_q[u_dut.u_back.in_tag_i]) &&
                (u_dut.u_back.in_smooth_i == u_dut.u_back.line_smooth_q[u_dut.u_back.in_tag_i]) &&
                (u_dut.u_back.in_nplanes_i == u_dut.u_back.line_nplanes_q[u_dut.u_back.in_tag_i]) &&
                (u_dut.u_back.in_shade_ext_i ||
                 (u_dut.u_back.in_dc_i == u_dut.u_back.line_dc_q[u_dut.u_back.in_tag_i]));
    end

    // Every read of the per-line registers finds the same values in both
    reads_ok = 1'b1;
    if (u_dut.u_back.r_ctrl.valid && u_dut.u_back.r_ctrl.first) begin
      reads_ok = (u_dut.u_back.line_dx_q[u_dut.u_back.r_ctrl.tag] == u_mutant.line_dx_q[u_dut.u_back.r_ctrl.tag]) &&
                 (u_dut.u_back.line_dy_q[u_dut.u_back.r_ctrl.tag] == u_mutant.line_dy_q[u_dut.u_back.r_ctrl.tag]) &&
                 (u_dut.u_back.line_dz_q[u_dut.u_back.r_ctrl.tag] == u_mutant.line_dz_q[u_dut.u_back.r_ctrl.tag]) &&
                 (u_dut.u_back.line_shade_q[u_dut.u_back.r_ctrl.tag] ||
                  (u_dut.u_back.line_dc_q[u_dut.u_back.r_ctrl.tag] == u_mutant.line_dc_q[u_dut.u_back.r_ctrl.tag]));
    end
    if (u_dut.u_back.b1_ctrl_q.valid) begin
      reads_ok = reads_ok &&
                 (u_dut.u_back.line_shade_q[u_dut.u_back.b1_ctrl_q.tag] ==
                  u_mutant.line_shade_q[u_dut.u_back.b1_ctrl_q.tag]) &&
                 (u_dut.u_back.line_smooth_q[u_dut.u_back.b1_ctrl_q.tag] ==
                  u_mutant.line_smooth_q[u_dut.u_back.b1_ctrl_q.tag]) &&
                 (u_dut.u_back.line_nplanes_q[u_dut.u_back.b1_ctrl_q.tag] ==
                  u_mutant.line_nplanes_q[u_dut.u_back.b1_ctrl_q.tag]);
    end

    // Stage 1 holds the color differences of its own line
    dc_ok = dc_shade_q || (u_dut.u_back.b1_dc_q == u_mutant.b1_dc_q);
    if (u_dut.u_back.b1_ctrl_q.valid) begin
      dc_ok = dc_ok && (dc_shade_q == u_dut.u_back.line_shade_q[u_dut.u_back.b1_ctrl_q.tag]);
    end
    if (u_dut.u_back.r_ctrl.valid && !u_dut.u_back.r_ctrl.first) begin
      dc_ok = dc_ok && (dc_shade_q == u_dut.u_back.line_shade_q[u_dut.u_back.r_ctrl.tag]);
    end
  end

  // The gradient stages of both hold the same values for every slot they carry
  logic stage1_ok;
  logic stage2_ok;

  always_comb begin
    stage1_ok = 1'b1;
    if (u_dut.u_back.b1_ctrl_q.valid) begin
      stage1_ok = (u_dut.u_back.b1_t_q == u_mutant.b1_t_q) && (u_dut.u_back.b1_ty_q == u_mutant.b1_ty_q) &&
                  (u_dut.u_back.b1_e_q == u_mutant.b1_e_q) && (u_dut.u_back.b1_round_q == u_mutant.b1_round_q) &&
                  (u_dut.u_back.b1_dz_q == u_mutant.b1_dz_q);
    end

    stage2_ok = 1'b1;
    if (u_dut.u_back.b2_ctrl_q.valid) begin
      stage2_ok = (u_dut.u_back.b2_z_q == u_mutant.b2_z_q) && (u_dut.u_back.b2_sum_q == u_mutant.b2_sum_q) &&
                  (u_dut.u_back.b2_dxl_q == u_mutant.b2_dxl_q) && (u_dut.u_back.b2_dyl_q == u_mutant.b2_dyl_q) &&
                  (u_dut.u_back.b2_e_q == u_mutant.b2_e_q) && (u_dut.u_back.b2_shade_q == u_mutant.b2_shade_q) &&
                  (u_dut.u_back.b2_smooth_q == u_mutant.b2_smooth_q) &&
                  (u_dut.u_back.b2_nplanes_q == u_mutant.b2_nplanes_q) && (u_dut.u_back.b2_inv_q == u_mutant.b2_inv_q);
    end
    if (u_dut.u_back.b2_ctrl_q.valid && !u_dut.u_back.b2_ctrl_q.first) begin
      stage2_ok = stage2_ok && (u_dut.u_back.hold_zg_q == u_mutant.hold_zg_q) &&
                  (u_dut.u_back.hold_lanes_q == u_mutant.hold_lanes_q);
    end
  end

  // PROPERTIES
  // The proof runs in steps: the slot order, the per-line values, the product
  // stage, the output stage and last the outputs. Each step assumes what the
  // steps before it proved, which holds in every state reached from the reset.
  localparam int unsigned Step = `M32_STEP;

  always_comb begin
    if (rst_n) begin
      if (Step == 1) begin
        a_chain : assert (chain_ok);
        a_ages  : assert (ages_ok);
        a_order : assert (order_ok);
        a_junk  : assert (junk_ok);
        a_front : assert (front_ok);
      end else begin
        m_chain : assume (chain_ok);
        m_ages  : assume (ages_ok);
        m_order : assume (order_ok);
        m_junk  : assume (junk_ok);
        m_front : assume (front_ok);
      end
      if (Step == 2) begin
        a_carry   : assert (carry_ok);
        a_entries : assert (entries_ok);
        a_slot    : assert (slot_ok);
        a_dc      : assert (dc_ok);
        a_reads   : assert (reads_ok);
      end else if (Step > 2) begin
        m_carry   : assume (carry_ok);
        m_entries : assume (entries_ok);
        m_slot    : assume (slot_ok);
        m_dc      : assume (dc_ok);
        m_reads   : assume (reads_ok);
      end
      if (Step == 3) begin
        a_stage1 : assert (stage1_ok);
      end else if (Step > 3) begin
        m_stage1 : assume (stage1_ok);
      end
      if (Step == 4) begin
        a_stage2 : assert (stage2_ok);
      end else if (Step > 4) begin
        m_stage2 : assume (stage2_ok);
      end
      if (Step == 5) begin
        a_same_out : assert (same_out);
      end
    end
  end

endmodule
