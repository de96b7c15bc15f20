// Binding of one 64-bit wide IHP SG13G2 single-port SRAM macro.
module mdr_sram_macro #(
  parameter int unsigned Words = 64,
  localparam int unsigned AddrW = $clog2(Words)
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [63:0]      wdata_i,
  input  logic [63:0]      wmask_i,
  output logic [63:0]      rdata_o
);

  logic write;
  logic read;

  assign write = req_i && we_i;
  assign read  = req_i && !we_i;

  // The BIST port is tied off because test access lies outside this block
  case (Words)
    64: begin : g_64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (write),
        .A_REN      (read),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       (wmask_i),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(6'd0),
        .A_BIST_DIN (64'd0),
        .A_BIST_BM  (64'd0)
      );
    end
    256: begin : g_256
      RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (write),
        .A_REN      (read),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       (wmask_i),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(8'd0),
        .A_BIST_DIN (64'd0),
        .A_BIST_BM  (64'd0)
      );
    end
    512: begin : g_512
      RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (write),
        .A_REN      (read),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       (wmask_i),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(9'd0),
        .A_BIST_DIN (64'd0),
        .A_BIST_BM  (64'd0)
      );
    end
    1024: begin : g_1024
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (write),
        .A_REN      (read),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       (wmask_i),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(10'd0),
        .A_BIST_DIN (64'd0),
        .A_BIST_BM  (64'd0)
      );
    end
    default: begin : g_2048
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (write),
        .A_REN      (read),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       (wmask_i),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(11'd0),
        .A_BIST_DIN (64'd0),
        .A_BIST_BM  (64'd0)
      );
    end
  endcase

endmodule
