// Stencil and depth test of one quad against its stored samples.
module mdr_depth_test
  import mdr_pkg::*;
(
  // The clock and reset serve the assertions only
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  // Only the depth and stencil fields are read
  input  mdr_draw_state_t         draw_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [15:0][ZW-1:0]     z_i,
  input  logic [15:0]             cov_i,
  input  logic [QuadBits-1:0]     old_i,
  output logic [QuadBits-1:0]     new_o,
  output logic [QuadBits/8-1:0]   be_o,
  output logic [15:0]             pass_o
);

  localparam int unsigned SampleW = 32;

  // One less-than and one equality per comparison, shared by every function
  function automatic logic compare(input logic [2:0] func, input logic less, input logic equal);
    unique case (func)
      CmpNever:    return 1'b0;
      CmpLess:     return less;
      CmpEqual:    return equal;
      CmpLequal:   return less || equal;
      CmpGreater:  return !(less || equal);
      CmpNotequal: return !equal;
      CmpGequal:   return !less;
      default:     return 1'b1;
    endcase
  endfunction

  function automatic logic [7:0] stencil_op(input logic [2:0] op, input logic [7:0] value,
                                            input logic [7:0] ref_value);
    unique case (op)
      StKeep:     return value;
      StZero:     return 8'd0;
      StReplace:  return ref_value;
      StIncrSat:  return (value == 8'hff) ? value : value + 8'd1;
      StDecrSat:  return (value == 8'h00) ? value : value - 8'd1;
      StInvert:   return ~value;
      StIncrWrap: return value + 8'd1;
      default:    return value - 8'd1;
    endcase
  endfunction

  logic [7:0] ref_masked;

  assign ref_masked = draw_i.stencil_ref & draw_i.stencil_read_mask;

  // PER SAMPLE
  // Each stencil outcome, and whether it changes the stored byte, is formed beside the
  // comparisons, so the byte enables follow the test by a select and not by a compare
  // of the new word against the old.
  for (genvar k = 0; k < SamplesPerQuad; k++) begin : g_sample
    logic [ZW-1:0]      zd;
    logic [7:0]         sd;
    logic               stencil_pass;
    logic               depth_pass;
    logic               depth_equal;
    logic               depth_store;
    logic [2:0][7:0]    outcome;       // stencil fail, depth fail, both pass
    logic [2:0]         outcome_changes;
    logic [7:0]         stencil_sel;
    logic               stencil_changes;
    logic [7:0]         stencil_new;
    logic [ZW-1:0]      depth_new;
    logic               change;

    assign zd = old_i[SampleW*k +: ZW];
    assign sd = old_i[SampleW*k + ZW +: 8];

    assign depth_equal  = (z_i[k] == zd);
    assign stencil_pass = !draw_i.stencil_en ||
                          compare(draw_i.stencil_func,
                                  ref_masked < (sd & draw_i.stencil_read_mask),
                                  ref_masked == (sd & draw_i.stencil_read_mask));
    assign depth_pass   = !draw_i.depth_en ||
                          compare(draw_i.depth_func, z_i[k] < zd, depth_equal);
    assign depth_store  = draw_i.depth_en && draw_i.depth_write && stencil_pass && depth_pass;

    assign outcome[0] = stencil_op(draw_i.stencil_sfail, sd, draw_i.stencil_ref);
    assign outcome[1] = stencil_op(draw_i.stencil_zfail, sd, draw_i.stencil_ref);
    assign outcome[2] = stencil_op(draw_i.stencil_zpass, sd, draw_i.stencil_ref);

    for (genvar o = 0; o < 3; o++) begin : g_outcome
      assign outcome_changes[o] = ((outcome[o] ^ sd) & draw_i.stencil_write_mask) != '0;
    end

    always_comb begin
      if (!stencil_pass) begin
        stencil_sel   = outcome[0];
        stencil_changes = outcome_changes[0];
      end else if (!depth_pass) begin
        stencil_sel   = outcome[1];
        stencil_changes = outcome_changes[1];
      end else begin
        stencil_sel   = outcome[2];
        stencil_changes = outcome_changes[2];
      end
    end

    assign stencil_new = draw_i.stencil_en ?
        (sd & ~draw_i.stencil_write_mask) | (stencil_sel & draw_i.stencil_write_mask) : sd;
    assign depth_new   = depth_store ? z_i[k] : zd;

    // Uncovered samples keep their stored word
    assign change = cov_i[k] && ((depth_store && !depth_equal) ||
                                 (draw_i.stencil_en && stencil_changes));

    assign new_o[SampleW*k +: SampleW] = cov_i[k] ? {stencil_new, depth_new} :
                                                    old_i[SampleW*k +: SampleW];
    assign be_o[4*k +: 4]              = {4{change}};
    assign pass_o[k]                   = cov_i[k] && stencil_pass && depth_pass;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic known;

  assign known = !$isunknown({draw_i, z_i, cov_i, old_i});

  a_pass_covered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    known |-> (pass_o & ~cov_i) == '0);
  for (genvar k = 0; k < SamplesPerQuad; k++) begin : g_assert_sample
    logic [SampleW-1:0] old_word;
    logic [SampleW-1:0] new_word;

    assign old_word = old_i[SampleW*k +: SampleW];
    assign new_word = new_o[SampleW*k +: SampleW];

    a_uncovered_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (known && !cov_i[k]) |-> (be_o[4*k +: 4] == '0));
    a_enables_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
      known |-> ((be_o[4*k +: 4] == '0) == (new_word == old_word)));
    a_depth_off : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (known && !(draw_i.depth_en && draw_i.depth_write)) |->
        (new_word[ZW-1:0] == old_word[ZW-1:0]));
    a_stencil_off : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (known && !draw_i.stencil_en) |-> (new_word[SampleW-1:ZW] == old_word[SampleW-1:ZW]));
    a_depth_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (known && draw_i.depth_en && draw_i.depth_write && pass_o[k]) |->
        (new_word[ZW-1:0] == z_i[k]));
  end
`endif

endmodule
