// Pool allocator of the binner: records upward, overflow blocks downward.
module mdr_bin_alloc
  import mdr_pkg::*;
(
  input  logic               clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions sample the reset synchronously in their disable condition.
  input  logic               rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic               abort_i,
  input  logic               pass_start_i,
  input  logic [AddrW-1:0]   pool_base_i,
  input  logic [AddrW-1:0]   pool_end_i,

  // Record allocation
  input  logic               rec_req_i,
  input  logic [RecLenW-1:0] rec_len_i,
  output logic               rec_gnt_o,
  input  logic               rec_take_i,
  output logic [AddrW-1:0]   rec_addr_o,

  // Block allocation
  input  logic               blk_req_i,
  output logic               blk_gnt_o,
  output logic [AddrW-7:0]   blk_addr_o,  // 64-byte units

  // Extension
  input  logic [AddrW-1:0]   pool_ext_base_i,
  input  logic [AddrW-1:0]   pool_ext_end_i,
  input  logic               pool_arm_i,
  output logic               pool_stall_o
);

  localparam int unsigned PageW     = 12;
  localparam int unsigned BeatOffW  = PageW - 4;
  localparam logic [AddrW-1:0] BlockBytes = 64;

  logic [AddrW-1:0] rec_ptr_q;
  logic [AddrW-1:0] blk_ptr_q;
  logic             stall_q;

  logic [BeatOffW:0] page_fill;
  logic              fits_page;
  logic [AddrW-1:0]  next_page;
  logic [AddrW-1:0]  rec_addr;
  logic [AddrW-1:0]  rec_end;
  logic [AddrW-1:0]  blk_new;
  logic [AddrW:0]    blk_room;
  logic              blk_ok;
  logic              rec_ok;

  // RECORD PLACEMENT
  // A grant only offers the address. The pointer moves when the first beat is
  // taken in the same cycle.
  // A record that would straddle a page starts at the next page.
  assign page_fill = {1'b0, rec_ptr_q[PageW-1:4]} + (BeatOffW + 1)'(rec_len_i);
  assign fits_page = (page_fill <= {1'b1, {BeatOffW{1'b0}}});
  assign next_page = {rec_ptr_q[AddrW-1:PageW] + 1'b1, {PageW{1'b0}}};
  assign rec_addr  = fits_page ? rec_ptr_q : next_page;
  assign rec_end   = rec_addr + AddrW'({rec_len_i, 4'b0});

  // POOL CHECK
  // Both regions may grow in one cycle, so the record is checked against the
  // new block boundary when a block is granted too.
  assign blk_new   = blk_ptr_q - BlockBytes;
  assign blk_room  = {1'b0, blk_ptr_q} - {1'b0, rec_ptr_q};
  assign blk_ok    = !blk_room[AddrW] && (blk_room[AddrW-1:0] >= BlockBytes);
  assign blk_gnt_o = blk_req_i && blk_ok && !stall_q && !abort_i;
  assign rec_ok    = (rec_end >= rec_addr) &&
                     (blk_gnt_o ? (rec_end <= blk_new) : (rec_end <= blk_ptr_q));
  assign rec_gnt_o = rec_req_i && rec_ok && !stall_q && !abort_i;

  assign rec_addr_o   = rec_addr;
  assign blk_addr_o   = blk_new[AddrW-1:6];
  assign pool_stall_o = stall_q;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_ptr_q <= '0;
      blk_ptr_q <= '0;
      stall_q   <= 1'b0;
    end else if (pass_start_i) begin
      rec_ptr_q <= pool_base_i;
      blk_ptr_q <= pool_end_i;
      stall_q   <= 1'b0;
    end else if (abort_i) begin
      stall_q <= 1'b0;
    end else if (stall_q) begin
      if (pool_arm_i) begin
        rec_ptr_q <= pool_ext_base_i;
        blk_ptr_q <= pool_ext_end_i;
        stall_q   <= 1'b0;
      end
    end else begin
      if (rec_gnt_o && rec_take_i) begin
        rec_ptr_q <= rec_end;
      end
      if (blk_gnt_o) begin
        blk_ptr_q <= blk_new;
      end
      if ((rec_req_i && !rec_ok) || (blk_req_i && !blk_ok)) begin
        stall_q <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [AddrW-1:0] rec_last;
  assign rec_last = rec_end - 1'b1;

  a_rec_len : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_req_i |-> rec_len_i != '0);
  a_rec_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_gnt_o |-> ((rec_addr_o ^ rec_last) >> PageW) == '0);
  a_regions_apart : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stall_q |-> rec_ptr_q <= blk_ptr_q);
  a_blk_aligned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    blk_gnt_o |-> blk_new[5:0] == '0);
`endif

endmodule
