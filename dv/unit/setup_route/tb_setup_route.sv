// Setup router with a few fields of its structured ports brought out for the testbench.
module tb_setup_route
  import mdr_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        prim_valid_i,
  output logic        prim_ready_o,
  input  logic [1:0]  prim_kind_i,
  input  logic [1:0]  prim_fill_i,
  input  logic        prim_eop_i,
  input  logic [7:0]  prim_tag_i,
  output logic        tri_valid_o,
  input  logic        tri_ready_i,
  output logic [7:0]  tri_tag_o,
  output logic        line_valid_o,
  input  logic        line_ready_i,
  output logic [7:0]  line_tag_o,
  input  logic        tri_rec_valid_i,
  output logic        tri_rec_ready_o,
  input  logic [2:0]  tri_rec_flags_i,   // present, prim_last, eop
  input  logic [15:0] tri_rec_tag_i,
  input  logic        line_rec_valid_i,
  output logic        line_rec_ready_o,
  input  logic [2:0]  line_rec_flags_i,
  input  logic [15:0] line_rec_tag_i,
  output logic        rec_valid_o,
  input  logic        rec_ready_i,
  output logic [2:0]  rec_flags_o,
  output logic [15:0] rec_tag_o,
  output logic        idle_o
);

  mdr_prim_t      prim;
  mdr_prim_t      tri_prim;
  mdr_prim_t      line_prim;
  mdr_setup_rec_t tri_rec;
  mdr_setup_rec_t line_rec;
  mdr_setup_rec_t rec;

  always_comb begin
    prim            = '0;
    prim.kind       = prim_kind_i;
    prim.state.fill = prim_fill_i;
    prim.eop        = prim_eop_i;
    prim.draw_idx   = prim_tag_i;
    tri_rec         = '0;
    tri_rec.present   = tri_rec_flags_i[2];
    tri_rec.prim_last = tri_rec_flags_i[1];
    tri_rec.eop       = tri_rec_flags_i[0];
    tri_rec.beat[0]   = DataW'(tri_rec_tag_i);
    line_rec           = '0;
    line_rec.present   = line_rec_flags_i[2];
    line_rec.prim_last = line_rec_flags_i[1];
    line_rec.eop       = line_rec_flags_i[0];
    line_rec.beat[0]   = DataW'(line_rec_tag_i);
  end

  assign tri_tag_o   = tri_prim.draw_idx;
  assign line_tag_o  = line_prim.draw_idx;
  assign rec_flags_o = {rec.present, rec.prim_last, rec.eop};
  assign rec_tag_o   = rec.beat[0][15:0];

  mdr_setup_route #(
    .Cfg(MdrDefaultCfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .prim_valid_i    (prim_valid_i),
    .prim_ready_o    (prim_ready_o),
    .prim_i          (prim),
    .tri_valid_o     (tri_valid_o),
    .tri_ready_i     (tri_ready_i),
    .tri_o           (tri_prim),
    .line_valid_o    (line_valid_o),
    .line_ready_i    (line_ready_i),
    .line_o          (line_prim),
    .tri_rec_valid_i (tri_rec_valid_i),
    .tri_rec_ready_o (tri_rec_ready_o),
    .tri_rec_i       (tri_rec),
    .line_rec_valid_i(line_rec_valid_i),
    .line_rec_ready_o(line_rec_ready_o),
    .line_rec_i      (line_rec),
    .rec_valid_o     (rec_valid_o),
    .rec_ready_i     (rec_ready_i),
    .rec_o           (rec),
    .idle_o          (idle_o)
  );

endmodule
