// Late-access queue of the depth unit: two single-port RAMs of alternate entries, read ahead.
module mdr_depth_late #(
  parameter type          entry_t = logic [7:0],
  parameter int unsigned  Depth   = 128,  // entries, even
  localparam int unsigned CountW  = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  logic              push_i,
  input  entry_t            push_data_i,

  output logic              out_valid_o,
  input  logic              pop_i,
  output entry_t            out_data_o,

  output logic [CountW-1:0] count_o   // entries held, read-ahead included
);

  localparam int unsigned Words      = Depth / 2;
  localparam int unsigned PtrW       = $clog2(Depth);
  localparam int unsigned WordW      = PtrW - 1;
  localparam int unsigned AheadDepth = 3;
  localparam int unsigned AheadCntW  = $clog2(AheadDepth + 1);

  // Entry n is in RAM n mod 2, so pushes and reads each alternate between
  // the two RAMs. A read never gives way to a push, because a lost read
  // would cost the read-ahead an entry that it cannot win back while the
  // lane pops every cycle. A push that meets a read in its RAM is held for
  // one cycle and written then, when the read and the next push have both
  // moved to the other RAM. The read decision takes no pop, so the RAM
  // controls come from registers and the push alone.
  logic [PtrW-1:0]      wr_ptr_q;
  logic [PtrW-1:0]      rd_ptr_q;
  logic [CountW-1:0]    count_q;
  logic [CountW-1:0]    stored_q;    // written and not yet read
  logic                 rd_busy_q;
  logic                 rd_ram_q;
  logic                 read;
  logic                 ahead_room;
  logic [AheadCntW-1:0] ahead_count;
  logic                 ahead_ready;
  entry_t [1:0]         ram_rdata;
  logic                 clash;
  logic                 held_q;      // a push waits a cycle behind a read of its RAM
  logic [PtrW-1:0]      held_ptr_q;
  entry_t               held_data_q;

  assign ahead_room = (32'(ahead_count) + 32'(rd_busy_q)) < AheadDepth;
  assign read       = (stored_q != '0) && ahead_room;
  assign clash      = push_i && read && (wr_ptr_q[0] == rd_ptr_q[0]);

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      stored_q   <= '0;
      rd_busy_q  <= 1'b0;
      rd_ram_q   <= 1'b0;
      held_q     <= 1'b0;
      held_ptr_q <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
      stored_q   <= stored_q + CountW'(held_q) + CountW'(push_i && !clash) - CountW'(read);
      rd_busy_q  <= read;
      rd_ram_q   <= rd_ptr_q[0];
      held_q     <= clash;
      held_ptr_q <= wr_ptr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= push_data_i;
  end

  // RAMS
  for (genvar r = 0; r < 2; r++) begin : g_ram
    logic             from_held;
    logic             from_push;
    logic             fetch;
    logic [WordW-1:0] word;
    entry_t           wdata;

    assign from_held = held_q && (held_ptr_q[0] == r[0]);
    assign from_push = push_i && !clash && (wr_ptr_q[0] == r[0]);
    assign fetch     = read && (rd_ptr_q[0] == r[0]);
    assign word      = from_held ? held_ptr_q[PtrW-1:1] :
                       from_push ? wr_ptr_q[PtrW-1:1] : rd_ptr_q[PtrW-1:1];
    assign wdata     = from_held ? held_data_q : push_data_i;

    mdr_ram_sp #(
      .Words(Words),
      .Width($bits(entry_t))
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (from_held || from_push || fetch),
      .we_i   (from_held || from_push),
      .addr_i (word),
      .wdata_i(wdata),
      .wmask_i('1),
      .rdata_o(ram_rdata[r])
    );
  end

  // READ AHEAD
  mdr_fifo #(
    .data_t(entry_t),
    .Depth (AheadDepth)
  ) u_ahead (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (rd_busy_q),
    .in_ready_o (ahead_ready),
    .in_data_i  (ram_rdata[rd_ram_q]),
    .out_valid_o(out_valid_o),
    .out_ready_i(pop_i),
    .out_data_o (out_data_o),
    .count_o    (ahead_count)
  );

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((Depth & (Depth - 1)) != 0 || Depth < 4) begin : g_depth_check
    $error("late queue depth must be a power of two of at least 4");
  end
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> (stored_q != CountW'(Depth)) && (count_q != CountW'(Depth)));
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_i |-> out_valid_o);
  a_ahead_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_busy_q |-> ahead_ready);
  a_count_split : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) == 32'(stored_q) + 32'(held_q) + 32'(rd_busy_q) + 32'(ahead_count));
  a_held_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q |-> !(read && (rd_ptr_q[0] == held_ptr_q[0])) &&
               !(push_i && (wr_ptr_q[0] == held_ptr_q[0])));
  a_push_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({push_i, pop_i}));
`endif

endmodule
