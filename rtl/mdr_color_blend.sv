// Blend, logic op and channel select of one sample.
module mdr_color_blend
  import mdr_pkg::*;
(
  // verilator lint_off UNUSEDSIGNAL
  // Only the blend and logic fields are read
  input  mdr_draw_state_t draw_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [31:0]     src_i,
  input  logic [31:0]     dst_i,
  output logic [31:0]     color_o
);

  localparam int unsigned Channels = 4;
  localparam int unsigned AlphaIdx = 3;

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

  // BLEND
  logic [31:0] blended;
  logic [31:0] logic_result;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    localparam bit IsAlpha = (c == AlphaIdx);
    logic [7:0] s;
    logic [7:0] d;
    logic [7:0] fs;
    logic [7:0] fd;
    logic [3:0] src_code;
    logic [3:0] dst_code;
    logic [2:0] eq;

    assign s        = src_i[8*c +: 8];
    assign d        = dst_i[8*c +: 8];
    assign src_code = IsAlpha ? draw_i.blend_src_a : draw_i.blend_src_rgb;
    assign dst_code = IsAlpha ? draw_i.blend_dst_a : draw_i.blend_dst_rgb;
    assign eq       = IsAlpha ? draw_i.blend_eq_a : draw_i.blend_eq_rgb;
    assign fs       = factor(src_code, IsAlpha, s, d, src_i[31:24], dst_i[31:24],
                             draw_i.blend_const[8*c +: 8]);
    assign fd       = factor(dst_code, IsAlpha, s, d, src_i[31:24], dst_i[31:24],
                             draw_i.blend_const[8*c +: 8]);

    assign blended[8*c +: 8] = equation(eq, s, d, mul255(s, fs), mul255(d, fd));
  end

  // LOGIC OP
  for (genvar i = 0; i < 32; i++) begin : g_bit
    assign logic_result[i] = draw_i.logic_op[{src_i[i], dst_i[i]}];
  end

  always_comb begin
    if (draw_i.logic_en) begin
      color_o = logic_result;
    end else if (draw_i.blend_en) begin
      color_o = blended;
    end else begin
      color_o = src_i;
    end
  end

endmodule
