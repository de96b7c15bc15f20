// Quad banks of both tile-buffer halves with their fast-clear bits.
module mdr_plane_bank
  import mdr_pkg::*;
#(
  parameter int unsigned NumBanks  = 4,
  parameter int unsigned BankWords = 64,
  parameter int unsigned NumRows   = 16,     // quad rows of a tile, cleared one by one
  localparam int unsigned WordW    = $clog2(BankWords),
  localparam int unsigned ByteW    = QuadBits / 8,
  localparam int unsigned RowWords = BankWords / NumRows
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic [31:0]                            clear_value_i,
  input  logic [1:0][NumRows-1:0]                clear_rows_i,   // quad rows to clear, per half

  input  logic [1:0][NumBanks-1:0]               rd_i,
  input  logic [1:0][NumBanks-1:0][WordW-1:0]    rd_word_i,
  input  logic [1:0][NumBanks-1:0]               wr_i,
  input  logic [1:0][NumBanks-1:0][WordW-1:0]    wr_word_i,
  input  logic [1:0][NumBanks-1:0][QuadBits-1:0]    wdata_i,
  input  logic [1:0][NumBanks-1:0][ByteW-1:0]    be_i,

  output logic [1:0][NumBanks-1:0][QuadBits-1:0]    rdata_o         // one cycle after a read
);

  typedef logic [QuadBits-1:0] word_t;
  typedef logic [ByteW-1:0] be_t;

  function automatic word_t expand_be(input be_t be);
    word_t mask;
    for (int i = 0; i < ByteW; i++) begin
      mask[8*i+:8] = {8{be[i]}};
    end
    return mask;
  endfunction

  // CLEAR VALUE
  // The clear value is taken through a register, so that no path runs from the
  // port to the macro data pins. It changes only between passes.
  logic [31:0] clear_value_q;
  word_t       clear_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_value_q <= '0;
    end else begin
      clear_value_q <= clear_value_i;
    end
  end

  assign clear_word = {(QuadBits / 32){clear_value_q}};

  // FAST-CLEAR BITS
  // A word whose bit is low reads as the clear value. A write sets the bit.
  logic [1:0][NumBanks-1:0][BankWords-1:0] valid_q;
  logic [1:0][NumBanks-1:0][BankWords-1:0] valid_d;

  logic  [1:0][NumBanks-1:0] ram_req;
  logic  [1:0][NumBanks-1:0][WordW-1:0] ram_word;
  word_t [1:0][NumBanks-1:0] ram_wdata;
  word_t [1:0][NumBanks-1:0] ram_wmask;
  word_t [1:0][NumBanks-1:0] ram_rdata;

  always_comb begin
    valid_d = valid_q;
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int w = 0; w < BankWords; w++) begin
          if (clear_rows_i[h][w/RowWords]) begin
            valid_d[h][b][w] = 1'b0;
          end
        end
      end
    end

    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumBanks; b++) begin
        // A write to a cleared quad carries the clear value in its other bytes.
        // The merge sees only the write's own word, so that the read port does
        // not reach the data pins.
        if (valid_q[h][b][wr_word_i[h][b]]) begin
          ram_wdata[h][b] = wdata_i[h][b];
          ram_wmask[h][b] = expand_be(be_i[h][b]);
        end else begin
          ram_wdata[h][b] = merge_quad_bytes(clear_word, wdata_i[h][b], be_i[h][b]);
          ram_wmask[h][b] = '1;
        end

        if (wr_i[h][b]) begin
          valid_d[h][b][wr_word_i[h][b]] = 1'b1;
        end

        ram_req[h][b]  = rd_i[h][b] || wr_i[h][b];
        ram_word[h][b] = wr_i[h][b] ? wr_word_i[h][b] : rd_word_i[h][b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // BANKS
  logic [1:0][NumBanks-1:0] base_valid_q;

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      mdr_ram_sp #(
        .Words(BankWords),
        .Width(QuadBits)
      ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[h][b]),
        .we_i   (wr_i[h][b]),
        .addr_i (ram_word[h][b]),
        .wdata_i(ram_wdata[h][b]),
        .wmask_i(ram_wmask[h][b]),
        .rdata_o(ram_rdata[h][b])
      );

      always_ff @(posedge clk_i) begin
        if (rd_i[h][b]) begin
          base_valid_q[h][b] <= valid_q[h][b][rd_word_i[h][b]];
        end
      end

      assign rdata_o[h][b] = base_valid_q[h][b] ? ram_rdata[h][b] : clear_word;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar h = 0; h < 2; h++) begin : g_assert_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_assert_bank
      a_one_access : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(rd_i[h][b] && wr_i[h][b]));
      a_read_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_i[h][b] |-> !$isunknown(rd_word_i[h][b]));
      a_write_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_i[h][b] |-> !$isunknown({wr_word_i[h][b], be_i[h][b]}));
    end
  end
`endif

endmodule
