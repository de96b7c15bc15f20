// Decode of fetched beats into the vertex store, in order entry order, with the slots of the vertex cache.
module mdr_vertex_decode
  import mdr_pkg::*;
#(
  parameter mdr_cfg_t    Cfg        = MdrDefaultCfg,
  parameter int unsigned Slots      = 10,  // vertex store, at least the cache entries and two
  parameter int unsigned QueueDepth = 4,   // decoded elements ahead of the assembly, a power of two
  localparam int unsigned SlotW     = $clog2(Slots),
  localparam int unsigned Entries   = (Cfg.VertexCache > 1) ? Cfg.VertexCache : 2,
  localparam int unsigned EntryW    = $clog2(Entries)
) (
  input  logic              clk_i,
  /* verilator lint_off SYNCASYNCNET */
  // The assertions sample the reset in their disable condition
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic              abort_i,

  // Order entry at the head of the order queue
  input  logic              order_valid_i,
  output logic              order_pop_o,
  input  logic              order_hit_i,
  input  logic              order_fill_i,         // a miss that the cache keeps
  input  logic              order_first_i,        // first element of a draw
  input  logic              order_shared_i,       // first beat is the final beat of the vertex before
  input  logic              order_restart_i,
  input  logic              order_empty_i,
  input  logic              order_last_i,
  input  logic [EntryW-1:0] order_entry_i,
  input  logic [2:0]        order_beats_i,
  input  logic [1:0]        order_word_offset_i,
  input  logic [3:0]        order_attr_count_i,

  // Beats in request order
  input  logic              beat_valid_i,
  output logic              beat_pop_o,
  input  logic [DataW-1:0]  beat_data_i,

  // Vertex elements in index order, by store slot
  output logic              out_valid_o,
  input  logic              out_ready_i,
  output logic [SlotW-1:0]  out_slot_o,
  output logic              out_restart_o,
  output logic              out_empty_o,
  output logic              out_last_o,

  // Store write of a decoded vertex, in the cycle its element is queued
  output logic              store_write_o,
  output logic [SlotW-1:0]  store_slot_o,
  output mdr_vertex_t       store_vertex_o,
  input  logic [Slots-1:0]  held_slots_i,   // slots the assembly still reads

  output logic              busy_o          // elements queued for the assembly
);

  localparam int unsigned MaxBeats = 4;   // 48 bytes at any word offset
  localparam int unsigned WordsMax = 4 + MaxAttrs;
  localparam int unsigned QueueW   = $clog2(QueueDepth);

  // SLOT MAP
  // Each cache entry names the store slot of its latest fill. The map moves in
  // decode order, so a hit finds the fill that its tag matched, and a live
  // entry keeps its slot from being written.
  logic [Entries-1:0][SlotW-1:0] entry_slot_q;
  logic [Entries-1:0]            entry_live_q;
  logic [Entries-1:0]            entry_live_next;
  logic [Slots-1:0]              cache_slots;
  logic [Slots-1:0]              queue_slots;
  logic [Slots-1:0]              free_slots;
  logic [SlotW-1:0]              free_slot;
  logic                          free_any;

  always_comb begin
    cache_slots = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (entry_live_q[e]) begin
        cache_slots[entry_slot_q[e]] = 1'b1;
      end
    end
  end

  assign free_slots = ~(cache_slots | queue_slots | held_slots_i);
  assign free_any   = |free_slots;

  // Lowest free slot
  always_comb begin
    free_slot = '0;
    for (int unsigned s = Slots; s > 0; s--) begin
      if (free_slots[s-1]) begin
        free_slot = SlotW'(s - 1);
      end
    end
  end

  // ASSEMBLY OF BEATS
  logic [MaxBeats-2:0][DataW-1:0] gather_q;     // entry 0 keeps the final beat of the vertex before
  logic [1:0]                     gather_count_q;
  logic [2:0]                     gather_held;
  logic                           head_miss;
  logic                           head_whole;   // final beat of a miss at the buffer head
  logic                           queue_push;
  mdr_vertex_t                    decoded;

  assign head_miss   = order_valid_i && !order_hit_i && !order_restart_i && !order_empty_i;
  assign gather_held = {1'b0, gather_count_q} + {2'b00, order_shared_i};
  assign head_whole  = head_miss && beat_valid_i && (gather_held + 3'd1 == order_beats_i);

  // Words of the vertex from the gathered beats and the final beat
  /* verilator lint_off UNUSEDSIGNAL */
  // The last word of the fourth beat is past any vertex
  logic [MaxBeats-1:0][DataW-1:0]  span;
  logic [MaxBeats*DataW-1:0]       span_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WordsMax-1:0][31:0]       words;

  always_comb begin
    for (int unsigned k = 0; k < MaxBeats; k++) begin
      if (k < MaxBeats - 1 && 3'(k) < gather_held) begin
        span[k] = gather_q[k];
      end else if (3'(k) == gather_held) begin
        span[k] = beat_data_i;
      end else begin
        span[k] = '0;
      end
    end
    span_bits = span;
    words     = span_bits[{2'b00, order_word_offset_i, 5'd0} +: WordsMax * 32];
  end

  always_comb begin
    decoded.x         = words[0];
    decoded.y         = words[1];
    decoded.z         = words[2][ZW-1:0];
    decoded.edge_flag = words[2][31];
    decoded.rhw       = words[3];
    for (int unsigned k = 0; k < MaxAttrs; k++) begin
      decoded.attr[k] = (4'(k) < order_attr_count_i) ? words[4+k] : 32'h0;
    end
  end

  // ELEMENT QUEUE
  // Decoded elements wait here for the assembly, so that decode runs ahead
  // of a primitive held in the output. A queued vertex keeps its slot, and a
  // miss is written to the store as it enters.
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic             vertex;
    logic             restart;
    logic             empty;
    logic             last;
  } elem_t;

  elem_t [QueueDepth-1:0] queue_q;
  logic [QueueDepth-1:0]  queue_valid_q;
  logic [QueueW-1:0]      queue_wr_q;
  logic [QueueW-1:0]      queue_rd_q;
  logic                   queue_pop;
  logic                   head_ready;
  elem_t                  queue_in;
  elem_t                  queue_head;

  always_comb begin
    queue_slots = '0;
    for (int unsigned q = 0; q < QueueDepth; q++) begin
      if (queue_valid_q[q] && queue_q[q].vertex) begin
        queue_slots[queue_q[q].slot] = 1'b1;
      end
    end
  end

  // A hit names the slot of its entry. A miss waits for its final beat and a
  // free slot.
  always_comb begin
    head_ready    = 1'b0;
    queue_in.slot = free_slot;
    if (order_valid_i && !abort_i) begin
      if (order_restart_i || order_empty_i) begin
        head_ready    = 1'b1;
      end else if (order_hit_i) begin
        head_ready    = 1'b1;
        queue_in.slot = entry_slot_q[order_entry_i];
      end else begin
        head_ready    = head_whole && free_any;
      end
    end
  end

  assign queue_in.vertex  = !order_restart_i && !order_empty_i;
  assign queue_in.restart = order_restart_i;
  assign queue_in.empty   = order_empty_i;
  assign queue_in.last    = order_last_i;

  assign queue_push     = head_ready && !queue_valid_q[queue_wr_q];
  assign order_pop_o    = queue_push;
  assign store_write_o  = queue_push && head_miss;
  assign store_slot_o   = free_slot;
  assign store_vertex_o = decoded;
  assign beat_pop_o        = store_write_o || (head_miss && !abort_i && beat_valid_i &&
                                            (gather_held + 3'd1 < order_beats_i));

  assign queue_head    = queue_q[queue_rd_q];
  assign out_valid_o   = queue_valid_q[queue_rd_q] && !abort_i;
  assign out_slot_o    = queue_head.slot;
  assign out_restart_o = queue_head.restart;
  assign out_empty_o   = queue_head.empty;
  assign out_last_o    = queue_head.last;
  assign queue_pop     = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
    end else if (abort_i) begin
      queue_valid_q <= '0;
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
    end else begin
      if (queue_push) begin
        queue_valid_q[queue_wr_q] <= 1'b1;
        queue_wr_q                <= queue_wr_q + 1'b1;
      end
      if (queue_pop) begin
        queue_valid_q[queue_rd_q] <= 1'b0;
        queue_rd_q                <= queue_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_wr_q] <= queue_in;
    end
  end

  always_comb begin
    entry_live_next = entry_live_q;
    if (queue_push && order_first_i) begin
      entry_live_next = '0;
    end
    if (store_write_o && order_fill_i) begin
      entry_live_next[order_entry_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_count_q <= '0;
      entry_live_q   <= '0;
      entry_slot_q   <= '0;
    end else if (abort_i) begin
      gather_count_q <= '0;
      entry_live_q   <= '0;
    end else begin
      if (store_write_o) begin
        gather_count_q <= '0;
      end else if (beat_pop_o) begin
        gather_count_q <= gather_count_q + 1'b1;
      end
      entry_live_q <= entry_live_next;
      if (store_write_o && order_fill_i) begin
        entry_slot_q[order_entry_i] <= free_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_write_o) begin
      gather_q[0] <= beat_data_i;
    end else if (beat_pop_o) begin
      gather_q[gather_held[1:0]] <= beat_data_i;
    end
  end

  assign busy_o = |queue_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Slots < Entries + 2) begin : g_slots_check
    $error("the vertex store needs at least two slots beyond the cache entries");
  end
  if ((QueueDepth & (QueueDepth - 1)) != 0) begin : g_queue_check
    $error("the element queue depth must be a power of two");
  end

  a_out_hold : assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(queue_head));
  a_hit_live : assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid_i && order_hit_i |-> entry_live_q[order_entry_i]);
  a_store_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_write_o |-> !held_slots_i[store_slot_o] && !cache_slots[store_slot_o] &&
                      !queue_slots[store_slot_o]);
  a_slot_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_push && queue_in.vertex |-> (SlotW + 1)'(queue_in.slot) < (SlotW + 1)'(Slots));
  a_shared_span : assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid_i && order_shared_i |-> !order_hit_i && (order_beats_i >= 3'd2));
`endif

endmodule
