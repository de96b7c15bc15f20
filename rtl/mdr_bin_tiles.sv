// Tile walk of the binner: corner tests on four candidate tiles a cycle, one append out a cycle.
module mdr_bin_tiles
  import mdr_pkg::*;
#(
  localparam int unsigned Edges  = 4,
  localparam int unsigned TilesW = TileCoordW + 1
) (
  input  logic                  clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset synchronously in their disable condition.
  input  logic                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                  abort_i,
  input  logic [TilesW-1:0]     tiles_x_i,

  // Walk jobs
  input  logic                  job_valid_i,
  output logic                  job_ready_o,
  input  logic [TileCoordW-1:0] job_tx0_i,
  input  logic [TileCoordW-1:0] job_tx1_i,
  input  logic [TileCoordW-1:0] job_ty0_i,
  input  logic [TileCoordW-1:0] job_ty1_i,
  input  mdr_edge_t [Edges-1:0] job_edges_i,
  input  logic [Edges-1:0]      job_edge_en_i,
  input  mdr_bin_entry_t        job_entry_i,
  input  logic                  job_eop_i,

  // Appends
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output logic [TileIdxW-1:0]   out_tile_o,
  output mdr_bin_entry_t        out_entry_o,
  output logic                  out_eop_o,

  output logic                  idle_o
);

  localparam int unsigned Group  = 4;
  localparam int unsigned GroupW = $clog2(Group);
  localparam int unsigned StepW  = 22;
  localparam int unsigned MulW   = StepW + TilesW;
  localparam int unsigned EW     = 50;  // 48-bit c plus the corner terms
  localparam int unsigned TileShift = 9;  // 512 subpixels a tile

  // CORNER PRODUCTS
  // Stage 2 holds a*(tx0 + (a > 0)) and b*(ty0 + (b > 0)) for the first tile.
  logic                     live_q;
  logic                     s2_valid_q;
  logic                     s2_take;
  logic                     s2_load;
  logic signed [MulW-1:0]   s2_prod_a_q [Edges];
  logic signed [MulW-1:0]   s2_prod_b_q [Edges];
  logic signed [47:0]       s2_c_q      [Edges];
  logic signed [StepW+1:0]  s2_a_q      [Edges];
  logic signed [StepW+1:0]  s2_a3_q     [Edges];
  logic signed [StepW+1:0]  s2_b_q      [Edges];
  logic [Edges-1:0]         s2_en_q;
  logic [TileCoordW-1:0]    s2_tx0_q;
  logic [TileCoordW-1:0]    s2_tx1_q;
  logic [TileCoordW-1:0]    s2_ty0_q;
  logic [TileCoordW-1:0]    s2_ty1_q;
  logic [TileIdxW-1:0]      s2_row_q;
  mdr_bin_entry_t           s2_entry_q;
  logic                     s2_eop_q;

  assign s2_load     = job_valid_i && (!s2_valid_q || s2_take);
  assign job_ready_o = live_q && (abort_i || !s2_valid_q || s2_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (abort_i) begin
      s2_valid_q <= 1'b0;
    end else if (s2_load) begin
      s2_valid_q <= 1'b1;
    end else if (s2_take) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      for (int unsigned e = 0; e < Edges; e++) begin
        logic signed [StepW+1:0] a;
        logic signed [StepW+1:0] b;
        logic signed [TilesW:0]  mx;
        logic signed [TilesW:0]  my;
        a  = (StepW + 2)'(job_edges_i[e].a);
        b  = (StepW + 2)'(job_edges_i[e].b);
        mx = $signed({2'b0, job_tx0_i}) + $signed({{TilesW{1'b0}}, a > 0});
        my = $signed({2'b0, job_ty0_i}) + $signed({{TilesW{1'b0}}, b > 0});
        s2_prod_a_q[e] <= MulW'(a) * MulW'(mx);
        s2_prod_b_q[e] <= MulW'(b) * MulW'(my);
        s2_a3_q[e]     <= a + (a <<< 1);
        s2_a_q[e]      <= a;
        s2_b_q[e]      <= b;
        s2_c_q[e]      <= job_edges_i[e].c;
      end
      s2_en_q    <= job_edge_en_i;
      s2_tx0_q   <= job_tx0_i;
      s2_tx1_q   <= job_tx1_i;
      s2_ty0_q   <= job_ty0_i;
      s2_ty1_q   <= job_ty1_i;
      s2_row_q   <= TileIdxW'(job_ty0_i) * TileIdxW'(tiles_x_i);
      s2_entry_q <= job_entry_i;
      s2_eop_q   <= job_eop_i;
    end
  end

  // WALKER
  logic                     busy_q;
  logic signed [EW-1:0]     e_row_q [Edges];  // first candidate of the row
  logic signed [EW-1:0]     e_grp_q [Edges];  // first tile of the group
  logic signed [StepW+1:0]  a_q     [Edges];
  logic signed [StepW+1:0]  a3_q    [Edges];
  logic signed [StepW+1:0]  b_q     [Edges];
  logic [Edges-1:0]         en_q;
  logic [TilesW-1:0]        tx_q;
  logic [TileCoordW-1:0]    ty_q;
  logic [TileCoordW-1:0]    tx0_q;
  logic [TileCoordW-1:0]    tx1_q;
  logic [TileCoordW-1:0]    ty1_q;
  logic [TileIdxW-1:0]      row_q;
  mdr_bin_entry_t           entry_q;
  logic                     eop_q;

  logic [Group-1:0] grp_mask;
  logic             grp_go;
  logic             row_last;
  logic             job_last;
  logic             em_free;

  // CORNER TESTS
  // Tile j of the group adds j steps of 512*a to the group's first corner.
  always_comb begin
    for (int unsigned j = 0; j < Group; j++) begin
      grp_mask[j] = ((tx_q + TilesW'(j)) <= {1'b0, tx1_q});
      for (int unsigned e = 0; e < Edges; e++) begin
        logic signed [EW-1:0] offset;
        logic signed [EW-1:0] value;
        case (j)
          0:       offset = '0;
          1:       offset = EW'(a_q[e]) <<< TileShift;
          2:       offset = EW'(a_q[e]) <<< (TileShift + 1);
          default: offset = EW'(a3_q[e]) <<< TileShift;
        endcase
        value = e_grp_q[e] + offset;
        if (en_q[e] && (value < 0)) begin
          grp_mask[j] = 1'b0;
        end
      end
    end
  end

  assign row_last = ((tx_q + TilesW'(Group)) > {1'b0, tx1_q});
  assign job_last = eop_q || (row_last && (ty_q == ty1_q));
  assign grp_go   = busy_q && !abort_i && (em_free || ((grp_mask == '0) && !eop_q));
  assign s2_take  = s2_valid_q && (!busy_q || (grp_go && job_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (s2_take) begin
        busy_q <= 1'b1;
      end else if (grp_go && job_last) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_take) begin
      for (int unsigned e = 0; e < Edges; e++) begin
        logic signed [EW-1:0] start;
        start = EW'(s2_c_q[e]) + (EW'(s2_prod_a_q[e]) <<< TileShift) +
                (EW'(s2_prod_b_q[e]) <<< TileShift);
        e_row_q[e] <= start;
        e_grp_q[e] <= start;
        a_q[e]     <= s2_a_q[e];
        a3_q[e]    <= s2_a3_q[e];
        b_q[e]     <= s2_b_q[e];
      end
      en_q    <= s2_en_q;
      tx_q    <= {1'b0, s2_tx0_q};
      ty_q    <= s2_ty0_q;
      tx0_q   <= s2_tx0_q;
      tx1_q   <= s2_tx1_q;
      ty1_q   <= s2_ty1_q;
      row_q   <= s2_row_q;
      entry_q <= s2_entry_q;
      eop_q   <= s2_eop_q;
    end else if (grp_go) begin
      if (row_last) begin
        for (int unsigned e = 0; e < Edges; e++) begin
          logic signed [EW-1:0] next_row;
          next_row = e_row_q[e] + (EW'(b_q[e]) <<< TileShift);
          e_row_q[e] <= next_row;
          e_grp_q[e] <= next_row;
        end
        tx_q  <= {1'b0, tx0_q};
        ty_q  <= ty_q + 1'b1;
        row_q <= row_q + TileIdxW'(tiles_x_i);
      end else begin
        for (int unsigned e = 0; e < Edges; e++) begin
          e_grp_q[e] <= e_grp_q[e] + (EW'(a_q[e]) <<< (TileShift + GroupW));
        end
        tx_q <= tx_q + TilesW'(Group);
      end
    end
  end

  // EMITTER
  // Holds the taken tiles of one group and sends the lowest one each cycle.
  logic                 em_valid_q;
  logic [Group-1:0]     em_mask_q;
  logic [TilesW-1:0]    em_tx_q;
  logic [TileIdxW-1:0]  em_row_q;
  mdr_bin_entry_t       em_entry_q;
  logic                 em_eop_q;
  logic [GroupW-1:0]    em_pick;
  logic [Group-1:0]     em_rest;
  logic                 em_fire;
  logic                 em_load;

  always_comb begin
    em_pick = '0;
    for (int unsigned j = Group; j > 0; j--) begin
      if (em_mask_q[j-1]) begin
        em_pick = GroupW'(j - 1);
      end
    end
  end

  assign em_rest  = em_mask_q & ~(Group'(1'b1) << em_pick);
  assign em_fire  = em_valid_q && out_ready_i;
  assign em_free  = !em_valid_q || (em_fire && (em_eop_q || (em_rest == '0)));
  assign em_load  = grp_go && ((grp_mask != '0) || eop_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      em_valid_q <= 1'b0;
    end else if (abort_i) begin
      em_valid_q <= 1'b0;
    end else if (em_load) begin
      em_valid_q <= 1'b1;
    end else if (em_fire && (em_eop_q || (em_rest == '0))) begin
      em_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (em_load) begin
      em_mask_q  <= grp_mask;
      em_tx_q    <= tx_q;
      em_row_q   <= row_q;
      em_entry_q <= entry_q;
      em_eop_q   <= eop_q;
    end else if (em_fire) begin
      em_mask_q <= em_rest;
    end
  end

  assign out_valid_o = em_valid_q;
  assign out_tile_o  = em_row_q + TileIdxW'(em_tx_q) + TileIdxW'(em_pick);
  assign out_entry_o = em_entry_q;
  assign out_eop_o   = em_eop_q;
  assign idle_o      = !s2_valid_q && !busy_q && !em_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_stable : assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    out_valid_o && !out_ready_i |=>
      out_valid_o && $stable(out_tile_o) && $stable(out_entry_o) && $stable(out_eop_o));
  a_em_mask : assert property (@(posedge clk_i) disable iff (!rst_ni)
    em_valid_q && !em_eop_q |-> em_mask_q != '0);
  a_box_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && !job_eop_i |-> (job_tx0_i <= job_tx1_i) && (job_ty0_i <= job_ty1_i));
  a_load_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    em_load |-> em_free);
`endif

endmodule
