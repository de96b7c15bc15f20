// History of the last tile-plane writes, merged byte by byte over data read from the plane.
module mdr_wr_history
  import mdr_pkg::*;
#(
  parameter int unsigned  Depth     = 4,
  parameter int unsigned  QuadAddrW = 1 + 2 * QuadCoordW,
  // With Ahead set, rd_addr_i and push_addr_i give the addresses of the next cycle's
  // read and push, and the byte selects of the merge come from registers.
  parameter bit           Ahead     = 1'b0,
  localparam int unsigned ByteW     = QuadBits / 8
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // Forget every write, once the plane's data is final for a tile
  input  logic                 clear_i,

  // Write entering the plane's queue
  input  logic                 push_i,
  input  logic [QuadAddrW-1:0] push_addr_i,
  input  logic [QuadBits-1:0]  push_data_i,
  input  logic [ByteW-1:0]     push_be_i,

  // Read data of a quad and the same data with every recorded write applied
  input  logic [QuadAddrW-1:0] rd_addr_i,
  input  logic [QuadBits-1:0]  rd_data_i,
  output logic [QuadBits-1:0]  merged_o
);

  typedef struct packed {
    logic [QuadAddrW-1:0] addr;
    logic [QuadBits-1:0]  data;
    logic [ByteW-1:0]     be;
  } entry_t;

  entry_t [Depth-1:0]            hist_q;
  logic   [Depth-1:0]            valid_q;
  entry_t                        push_entry;
  logic   [QuadAddrW-1:0]        push_addr;   // address of the push in this cycle
  logic   [Depth-1:0][ByteW-1:0] hist_sel;    // bytes of each entry that the read takes
  logic   [ByteW-1:0]            push_sel;

  assign push_entry = '{addr: push_addr, data: push_data_i, be: push_be_i};

  // HISTORY
  // Youngest in entry 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (push_i) begin
      valid_q <= {valid_q[Depth-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      hist_q <= {hist_q[Depth-2:0], push_entry};
    end
  end

  // BYTE SELECTS
  if (Ahead) begin : g_ahead
    // The entries of the next cycle are compared with the next read address here,
    // so only registered selects reach the merge.
    logic   [QuadAddrW-1:0]        push_addr_q;
    logic                          push_hit_q;
    logic   [Depth-1:0][ByteW-1:0] hist_sel_q;
    entry_t [Depth-1:0]            next_hist;
    logic   [Depth-1:0]            next_valid;

    assign next_hist  = push_i ? {hist_q[Depth-2:0], push_entry} : hist_q;
    assign next_valid = clear_i ? '0 : push_i ? {valid_q[Depth-2:0], 1'b1} : valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_addr_q <= '0;
        push_hit_q  <= 1'b0;
        hist_sel_q  <= '0;
      end else begin
        push_addr_q <= push_addr_i;
        push_hit_q  <= (push_addr_i == rd_addr_i);
        for (int i = 0; i < Depth; i++) begin
          hist_sel_q[i] <= (next_valid[i] && (next_hist[i].addr == rd_addr_i)) ?
                           next_hist[i].be : '0;
        end
      end
    end

    assign push_addr = push_addr_q;
    assign hist_sel  = hist_sel_q;
    assign push_sel  = (push_i && push_hit_q) ? push_be_i : '0;
  end else begin : g_direct
    assign push_addr = push_addr_i;
    always_comb begin
      for (int i = 0; i < Depth; i++) begin
        hist_sel[i] = (valid_q[i] && (hist_q[i].addr == rd_addr_i)) ? hist_q[i].be : '0;
      end
    end
    assign push_sel = (push_i && (push_addr_i == rd_addr_i)) ? push_be_i : '0;
  end

  // MERGE
  // Oldest first, so the youngest write of each byte wins. The write pushed
  // in this cycle is the youngest of all.
  always_comb begin
    merged_o = rd_data_i;
    for (int i = Depth - 1; i >= 0; i--) begin
      for (int b = 0; b < ByteW; b++) begin
        if (hist_sel[i][b]) begin
          merged_o[8*b +: 8] = hist_q[i].data[8*b +: 8];
        end
      end
    end
    for (int b = 0; b < ByteW; b++) begin
      if (push_sel[b]) begin
        merged_o[8*b +: 8] = push_data_i[8*b +: 8];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> !$isunknown({push_addr, push_be_i}));
  a_clear_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> !push_i);
`endif

endmodule
