// Single-port RAM with bit mask and one cycle of read latency.
module mdr_ram_sp #(
  parameter int unsigned Words = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic [Width-1:0] wmask_i,
  output logic [Width-1:0] rdata_o
);

`ifdef MDR_SRAM_MACROS
  // MACRO MAPPING
  // Arrays over 4096 bits map onto 64-bit wide single-port macros. Narrower or
  // smaller arrays stay in flops, because no macro fits them better.
  localparam int unsigned MacroW = 64;
  localparam int unsigned Cols   = (Width + MacroW - 1) / MacroW;
  localparam int unsigned MacroWords = (Words <= 64) ? 64 : (Words <= 256) ? 256 :
                                       (Words <= 512) ? 512 : (Words <= 1024) ? 1024 : 2048;
  localparam int unsigned Rows   = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned MacroAW = $clog2(MacroWords);
  localparam bit UseMacro = (Words * Width > 4096);

  if (UseMacro) begin : g_macro
    logic [Cols*MacroW-1:0]       wdata_pad;
    logic [Cols*MacroW-1:0]       wmask_pad;
    logic [Rows-1:0][Cols*MacroW-1:0] rdata_row;
    logic [(Rows > 1 ? $clog2(Rows) : 1)-1:0] row_sel;
    logic [(Rows > 1 ? $clog2(Rows) : 1)-1:0] row_q;

    assign wdata_pad = (Cols*MacroW)'(wdata_i);
    assign wmask_pad = (Cols*MacroW)'(wmask_i);
    if (Rows > 1) begin : g_row_sel
      assign row_sel = addr_i[AddrW-1:MacroAW];
    end else begin : g_row_one
      assign row_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        row_q <= row_sel;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic sel;
        assign sel = req_i && (row_sel == r);
        mdr_sram_macro #(
          .Words(MacroWords)
        ) u_macro (
          .clk_i  (clk_i),
          .req_i  (sel),
          .we_i   (we_i),
          .addr_i (MacroAW'(addr_i)),
          .wdata_i(wdata_pad[c*MacroW+:MacroW]),
          .wmask_i(wmask_pad[c*MacroW+:MacroW]),
          .rdata_o(rdata_row[r][c*MacroW+:MacroW])
        );
      end
    end

    // Rows are read through a view padded to every value of the row register,
    // so that one row, or any count that is not a power of two, leaves no
    // index past the end. The padding repeats the last row.
    localparam int unsigned RowViews = 2 ** $bits(row_q);

    logic [RowViews-1:0][Cols*MacroW-1:0] rdata_view;

    for (genvar r = 0; r < RowViews; r++) begin : g_view
      if (r < Rows) begin : g_row
        assign rdata_view[r] = rdata_row[r];
      end else begin : g_pad
        assign rdata_view[r] = rdata_row[Rows-1];
      end
    end

    assign rdata_o = rdata_view[row_q][Width-1:0];
  end else begin : g_flops
`endif
    // BEHAVIORAL ARRAY
    logic [Width-1:0] mem_q [Words];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
`ifdef MDR_SRAM_MACROS
  end
`endif

`ifndef SYNTHESIS
  if (Words < (1 << AddrW)) begin : g_addr_check
    a_addr_range : assert property (@(posedge clk_i) req_i |-> (addr_i < AddrW'(Words)));
  end
`endif

endmodule
