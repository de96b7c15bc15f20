// Queue of alternate entries in two single-port RAMs, read ahead into a small FIFO.
module mdr_ahead_queue #(
  parameter type          data_t     = logic [7:0],
  parameter int unsigned  Depth      = 64,  // entries, a power of two of at least 4
  parameter int unsigned  AheadDepth = 4,   // read-ahead entries
  localparam int unsigned CountW     = $clog2(Depth + 1)
) (
  input  logic              clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic              rst_ni,
  // verilator lint_on SYNCASYNCNET

  // No ready, so pushes are admitted against the count
  input  logic              in_valid_i,
  input  data_t             in_data_i,

  output logic              out_valid_o,
  input  logic              out_ready_i,
  output data_t             out_data_o,

  output logic [CountW-1:0] count_o   // entries held, read-ahead included
);

  localparam int unsigned Words     = Depth / 2;
  localparam int unsigned PtrW      = $clog2(Depth);
  localparam int unsigned WordW     = (Words > 1) ? $clog2(Words) : 1;
  localparam int unsigned AheadCntW = $clog2(AheadDepth + 1);

  // Entry n is in RAM n mod 2, so pushes and reads each alternate between
  // the two RAMs. A read never gives way to a push, because a lost read would
  // cost the read-ahead an entry that it cannot win back while the head
  // leaves every cycle. A push that meets a read in its RAM is held for one
  // cycle and written then, when the read and the next push have both moved
  // to the other RAM. The read decision takes no pop, so the RAM controls
  // come from registers and the push alone.
  logic [PtrW-1:0]      wr_ptr_q;
  logic [PtrW-1:0]      rd_ptr_q;
  logic [CountW-1:0]    count_q;
  logic [CountW-1:0]    stored_q;    // written and not yet read
  logic                 read_q;      // the RAM's read data lands in the read-ahead
  logic                 read_ram_q;
  logic                 read;
  logic                 pop;
  logic [AheadCntW-1:0] ahead_count;
  logic                 ahead_ready;
  data_t [1:0]          ram_rdata;
  logic                 clash;
  logic                 held_q;      // a push waits a cycle behind a read of its RAM
  logic [PtrW-1:0]      held_ptr_q;
  data_t                held_data_q;

  assign pop   = out_valid_o && out_ready_i;
  assign read  = (stored_q != '0) && ((32'(ahead_count) + 32'(read_q)) < AheadDepth);
  assign clash = in_valid_i && read && (wr_ptr_q[0] == rd_ptr_q[0]);

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      stored_q   <= '0;
      read_q     <= 1'b0;
      read_ram_q <= 1'b0;
      held_q     <= 1'b0;
      held_ptr_q <= '0;
    end else begin
      if (in_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (in_valid_i && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !in_valid_i) begin
        count_q <= count_q - 1'b1;
      end
      stored_q   <= stored_q + CountW'(held_q) + CountW'(in_valid_i && !clash) - CountW'(read);
      read_q     <= read;
      read_ram_q <= rd_ptr_q[0];
      held_q     <= clash;
      if (clash) begin
        held_ptr_q <= wr_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (clash) begin
      held_data_q <= in_data_i;
    end
  end

  // RAMS
  for (genvar r = 0; r < 2; r++) begin : g_ram
    logic             from_held;
    logic             from_push;
    logic             fetch;
    logic [WordW-1:0] word;
    data_t            wdata;

    assign from_held = held_q && (held_ptr_q[0] == r[0]);
    assign from_push = in_valid_i && !clash && (wr_ptr_q[0] == r[0]);
    assign fetch     = read && (rd_ptr_q[0] == r[0]);
    assign word      = from_held ? WordW'(held_ptr_q[PtrW-1:1]) :
                       from_push ? WordW'(wr_ptr_q[PtrW-1:1]) :
                                   WordW'(rd_ptr_q[PtrW-1:1]);
    assign wdata     = from_held ? held_data_q : in_data_i;

    mdr_ram_sp #(
      .Words(Words),
      .Width($bits(data_t))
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
    .data_t(data_t),
    .Depth (AheadDepth)
  ) u_ahead (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (read_q),
    .in_ready_o (ahead_ready),
    .in_data_i  (ram_rdata[read_ram_q]),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (ahead_count)
  );

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((Depth & (Depth - 1)) != 0 || Depth < 4) begin : g_depth_check
    $error("mdr_ahead_queue: Depth must be a power of two of at least 4");
  end
  // Two entries would let the head leave only every other cycle behind a read in flight
  if (AheadDepth < 3) begin : g_ahead_check
    $error("mdr_ahead_queue: AheadDepth must be at least 3 for one read a cycle");
  end
  a_no_overflow : assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> (count_q != CountW'(Depth)));
  a_ahead_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q |-> ahead_ready);
  a_count_split : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) == 32'(stored_q) + 32'(held_q) + 32'(read_q) + 32'(ahead_count));
  a_count_max : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= CountW'(Depth));
  a_held_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q |-> !(read && (rd_ptr_q[0] == held_ptr_q[0])) &&
               !(in_valid_i && (wr_ptr_q[0] == held_ptr_q[0])));
  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_controls_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({in_valid_i, out_ready_i}));
`endif

endmodule
