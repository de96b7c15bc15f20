// Ring prefetch: reads the command ring in bursts into a beat FIFO for the sequencer.
module mdr_cmd_ring
  import mdr_pkg::*;
#(
  parameter type         rd_req_t  = mdr_rd_req_t,
  parameter type         rd_rsp_t  = mdr_rd_rsp_t,
  parameter int unsigned Depth     = 16,  // beats
  parameter int unsigned MaxBurst  = 8    // beats, at most Depth / 2 to keep two bursts in flight
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             fetch_en_i,
  input  logic [AddrW-1:0] ring_base_i,
  input  logic [31:0]      ring_size_i,
  input  logic [31:0]      ring_wptr_i,
  input  logic             flush_i,       // restart at flush_off_i, dropping every beat fetched
  input  logic [31:0]      flush_off_i,
  output rd_req_t          rd_req_o,
  input  rd_rsp_t          rd_rsp_i,
  output logic             beat_valid_o,
  input  logic             beat_ready_i,
  output logic [DataW-1:0] beat_data_o,
  output logic             beat_err_o,
  output logic             drained_o      // no read in flight
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned BeatW  = $clog2(MaxBurst + 1);

  typedef struct packed {
    logic             err;
    logic [DataW-1:0] data;
  } beat_t;

  logic [31:0]      size_mask;
  logic [31:0]      fetch_off_q;
  logic [31:0]      wptr_off;
  logic [31:0]      span;
  logic [AddrW-1:0] fetch_addr;
  logic [8:0]       page_beats;
  logic [27:0]      ring_beats;
  logic [BeatW-1:0] burst;
  logic [CountW-1:0] fifo_count;
  logic [CountW-1:0] inflight_q;
  logic [CountW-1:0] discard_q;
  logic [CountW-1:0] room;
  logic             issue;
  logic             arrive;
  logic             keep;
  logic             fifo_ready;
  logic             ar_valid_q;
  logic [AddrW-1:0] ar_addr_q;
  logic [3:0]       ar_len_q;
  beat_t            fifo_in;
  beat_t            fifo_out;

  // BURST SIZE
  // Limited by the write pointer, the ring end, the 4 KB page and MaxBurst.
  assign size_mask  = ring_size_i - 32'd1;
  assign wptr_off   = ring_wptr_i & size_mask & ~32'hF;
  assign span       = (wptr_off >= fetch_off_q) ? (wptr_off - fetch_off_q) :
                                                  (ring_size_i - fetch_off_q);
  assign ring_beats = span[31:4];
  assign fetch_addr = ring_base_i + fetch_off_q;
  assign page_beats = 9'h100 - {1'b0, fetch_addr[11:4]};

  always_comb begin
    burst = BeatW'(MaxBurst);
    if (ring_beats < 28'(MaxBurst)) begin
      burst = BeatW'(ring_beats);
    end
    if (page_beats < 9'(burst)) begin
      burst = BeatW'(page_beats);
    end
  end

  assign room  = CountW'(Depth) - fifo_count - inflight_q;
  assign issue = fetch_en_i && !flush_i && !ar_valid_q && (burst != '0) &&
                 (room >= CountW'(burst));

  // READ REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q  <= 1'b0;
      fetch_off_q <= '0;
    end else begin
      if (issue) begin
        ar_valid_q  <= 1'b1;
        fetch_off_q <= (fetch_off_q + {23'd0, burst, 4'd0}) & size_mask;
      end else if (rd_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      if (flush_i) begin
        fetch_off_q <= flush_off_i & size_mask & ~32'hF;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_addr_q <= fetch_addr;
      ar_len_q  <= 4'(burst - BeatW'(1));
    end
  end

  assign rd_req_o.ar_valid = ar_valid_q;
  assign rd_req_o.ar_addr  = ar_addr_q;
  assign rd_req_o.ar_len   = ar_len_q;

  // BEATS IN FLIGHT
  // After a flush the beats still on their way are counted off and dropped.
  assign arrive = rd_rsp_i.r_valid;
  assign keep   = arrive && (discard_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      discard_q  <= '0;
    end else begin
      inflight_q <= inflight_q + (issue ? CountW'(burst) : '0) - CountW'(arrive);
      if (flush_i) begin
        discard_q <= inflight_q - CountW'(arrive);
      end else if (arrive && (discard_q != '0)) begin
        discard_q <= discard_q - CountW'(1);
      end
    end
  end

  // BEAT FIFO
  assign fifo_in.err  = rd_rsp_i.r_err;
  assign fifo_in.data = rd_rsp_i.r_data;

  mdr_fifo #(
    .data_t(beat_t),
    .Depth (Depth)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (keep),
    .in_ready_o (fifo_ready),
    .in_data_i  (fifo_in),
    .out_valid_o(beat_valid_o),
    .out_ready_i(beat_ready_i),
    .out_data_o (fifo_out),
    .count_o    (fifo_count)
  );

  assign beat_data_o = fifo_out.data;
  assign beat_err_o  = fifo_out.err;
  assign drained_o   = (inflight_q == '0) && !ar_valid_q;

  // Bursts are counted in beats, the low bits of the span are zero
  logic unused_bits;
  assign unused_bits = ^span[3:0] ^ rd_rsp_i.r_last;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    keep && !flush_i |-> fifo_ready);
  a_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrive |-> inflight_q != '0);
  a_discard : assert property (@(posedge clk_i) disable iff (!rst_ni)
    discard_q <= inflight_q);
  a_ar_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o.ar_valid && !rd_rsp_i.ar_ready |=> rd_req_o.ar_valid &&
    $stable(rd_req_o.ar_addr) && $stable(rd_req_o.ar_len));
  a_no_4k_cross : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o.ar_valid |-> ({1'b0, rd_req_o.ar_addr[11:4]} + 9'(rd_req_o.ar_len)) < 9'h100);
`endif

endmodule
