// Blend, logic op and channel select of one quad, registered.
module mdr_color_blend
  import mdr_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  input  logic                  valid_i,
  // verilator lint_off UNUSEDSIGNAL
  // Only the blend, logic op and mask fields are read
  input  mdr_draw_state_t       draw_i,
  // verilator lint_on UNUSEDSIGNAL
  input  mdr_quad_addr_t        addr_i,
  input  logic [3:0][31:0]      src_i,   // per pixel
  input  logic [QuadBits-1:0]   dst_i,   // per sample
  input  logic [15:0]           cov_i,

  output logic                  valid_o,
  output mdr_quad_addr_t        addr_o,
  output logic [QuadBits-1:0]   data_o,
  output logic [QuadBits/8-1:0] be_o
);

  localparam int unsigned Channels = 4;
  localparam int unsigned AlphaIdx = 3;
  localparam int unsigned SampleW  = 32;

  function automatic logic [7:0] mul255(input logic [7:0] a, input logic [7:0] b);
    logic [15:0] t;
    logic [16:0] rounded;
    logic [16:0] total;
    t       = a * b;
    rounded = 17'(t) + 17'd128;
    total   = rounded + 17'(rounded[16:8]);
    return 8'(total >> 8);
  endfunction

  function automatic logic [7:0] factor(input logic [3:0] code, input logic alpha,
                                        input logic [7:0] s, input logic [7:0] d,
                                        input logic [7:0] sa, input logic [7:0] da,
                                        input logic [7:0] k);
    unique case (code)
      BfZero:          return 8'd0;
      BfOne:           return 8'hff;
      BfSrcColor:      return s;
      BfOneMinusSrc:   return ~s;
      BfDstColor:      return d;
      BfOneMinusDst:   return ~d;
      BfSrcAlpha:      return sa;
      BfOneMinusSrcA:  return ~sa;
      BfDstAlpha:      return da;
      BfOneMinusDstA:  return ~da;
      BfConst:         return k;
      BfOneMinusConst: return ~k;
      BfSrcAlphaSat:   return alpha ? 8'hff : ((sa < ~da) ? sa : ~da);
      default:         return 8'd0;
    endcase
  endfunction

  function automatic logic [7:0] equation(input logic [2:0] eq, input logic [7:0] s,
                                          input logic [7:0] d, input logic [7:0] x,
                                          input logic [7:0] y);
    logic [8:0] add;
    add = 9'(x) + 9'(y);
    unique case (eq)
      BeSub:    return (x > y) ? x - y : 8'd0;
      BeRevSub: return (y > x) ? y - x : 8'd0;
      BeMin:    return (s < d) ? s : d;
      BeMax:    return (s > d) ? s : d;
      default:  return add[8] ? 8'hff : add[7:0];
    endcase
  endfunction

  // SAMPLES
  logic [QuadBits-1:0]   result;
  logic [QuadBits/8-1:0] result_be;

  for (genvar k = 0; k < SamplesPerQuad; k++) begin : g_sample
    logic [31:0] src;
    logic [31:0] dst;
    logic [31:0] blended;
    logic [31:0] logic_result;

    assign src = src_i[k/4];
    assign dst = dst_i[SampleW*k +: SampleW];

    for (genvar c = 0; c < Channels; c++) begin : g_channel
      localparam bit IsAlpha = (c == AlphaIdx);
      logic [7:0] s;
      logic [7:0] d;
      logic [7:0] fs;
      logic [7:0] fd;
      logic [3:0] src_code;
      logic [3:0] dst_code;
      logic [2:0] eq;

      assign s        = src[8*c +: 8];
      assign d        = dst[8*c +: 8];
      assign src_code = IsAlpha ? draw_i.blend_src_a : draw_i.blend_src_rgb;
      assign dst_code = IsAlpha ? draw_i.blend_dst_a : draw_i.blend_dst_rgb;
      assign eq       = IsAlpha ? draw_i.blend_eq_a : draw_i.blend_eq_rgb;
      assign fs       = factor(src_code, IsAlpha, s, d, src[31:24], dst[31:24],
                               draw_i.blend_const[8*c +: 8]);
      assign fd       = factor(dst_code, IsAlpha, s, d, src[31:24], dst[31:24],
                               draw_i.blend_const[8*c +: 8]);

      assign blended[8*c +: 8] = equation(eq, s, d, mul255(s, fs), mul255(d, fd));
    end

    for (genvar i = 0; i < SampleW; i++) begin : g_bit
      assign logic_result[i] = draw_i.logic_op[{src[i], dst[i]}];
    end

    always_comb begin
      if (draw_i.logic_en) begin
        result[SampleW*k +: SampleW] = logic_result;
      end else if (draw_i.blend_en) begin
        result[SampleW*k +: SampleW] = blended;
      end else begin
        result[SampleW*k +: SampleW] = src;
      end
    end

    assign result_be[4*k +: 4] = cov_i[k] ? draw_i.color_mask : 4'h0;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_o <= addr_i;
    data_o <= result;
    be_o   <= result_be;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [QuadBits-1:0]   src_wide;
  logic [QuadBits/8-1:0] cov_bytes;

  assign src_wide = {{4{src_i[3]}}, {4{src_i[2]}}, {4{src_i[1]}}, {4{src_i[0]}}};

  for (genvar k = 0; k < SamplesPerQuad; k++) begin : g_cov_bytes
    assign cov_bytes[4*k +: 4] = {4{cov_i[k]}};
  end

  a_be_in_cov : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |=> (be_o & ~$past(cov_bytes)) == '0);
  a_be_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown(be_o) && !$isunknown(addr_o));
  a_plain_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !draw_i.blend_en && !draw_i.logic_en |=> data_o == $past(src_wide));
  a_logic_copy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && draw_i.logic_en && (draw_i.logic_op == 4'hc) |=> data_o == $past(src_wide));
  a_logic_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && draw_i.logic_en && (draw_i.logic_op == 4'h0) |=> data_o == '0);
  a_mask_off : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && (draw_i.color_mask == '0) |=> be_o == '0);
`endif

endmodule
