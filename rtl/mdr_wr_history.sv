// History of the last tile-plane writes, merged byte by byte over data read from the plane.
module mdr_wr_history
  import mdr_pkg::*;
#(
  parameter int unsigned  Depth  = 4,
  parameter int unsigned  QuadAddrW = 1 + 2 * QuadCoordW,
  localparam int unsigned ByteW  = QuadBits / 8
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // Forget every write, once the plane's data is final for a tile
  input  logic                clear_i,

  // Write entering the plane's queue
  input  logic                push_i,
  input  logic [QuadAddrW-1:0]    push_addr_i,
  input  logic [QuadBits-1:0] push_data_i,
  input  logic [ByteW-1:0]    push_be_i,

  // Read data of a quad and the same data with every recorded write applied
  input  logic [QuadAddrW-1:0]    rd_addr_i,
  input  logic [QuadBits-1:0] rd_data_i,
  output logic [QuadBits-1:0] merged_o
);

  typedef struct packed {
    logic [QuadAddrW-1:0]    addr;
    logic [QuadBits-1:0] data;
    logic [ByteW-1:0]    be;
  } entry_t;

  entry_t [Depth-1:0] hist_q;
  logic   [Depth-1:0] valid_q;
  entry_t             push_entry;

  assign push_entry = '{addr: push_addr_i, data: push_data_i, be: push_be_i};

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

  // MERGE
  // Oldest first, so the youngest write of each byte wins. The write pushed
  // in this cycle is the youngest of all.
  always_comb begin
    merged_o = rd_data_i;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (valid_q[i] && (hist_q[i].addr == rd_addr_i)) begin
        for (int b = 0; b < ByteW; b++) begin
          if (hist_q[i].be[b]) begin
            merged_o[8*b +: 8] = hist_q[i].data[8*b +: 8];
          end
        end
      end
    end
    if (push_i && (push_addr_i == rd_addr_i)) begin
      for (int b = 0; b < ByteW; b++) begin
        if (push_be_i[b]) begin
          merged_o[8*b +: 8] = push_data_i[8*b +: 8];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> !$isunknown({push_addr_i, push_be_i}));
  a_clear_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> !push_i);
`endif

endmodule
