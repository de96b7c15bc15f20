// Token emit: builds the per-tile token stream from the commands and the records' lead beats.
module mdr_sched_emit
  import mdr_pkg::*;
#(
  parameter int unsigned  LeadDepth  = 32,
  localparam int unsigned LeadCountW = $clog2(LeadDepth + 1),
  localparam int unsigned CmdW       = 7
) (
  input  logic                  clk_i,
  // verilator lint_off SYNCASYNCNET
  // The assertions also sample the reset in their disable condition.
  input  logic                  rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                  abort_i,
  input  logic                  flush_i,

  // Tiles whose tile-buffer begin was accepted
  input  logic                  tile_valid_i,
  output logic                  tile_ready_o,
  input  mdr_tile_info_t        tile_i,
  input  logic [1:0]            half_ready_i,

  input  logic                  cmd_valid_i,
  output logic                  cmd_ready_o,
  input  logic [CmdW-1:0]       cmd_i,

  // Header, geometry and depth plane of each record, with a flag for a draw slot change
  input  logic                  lead_valid_i,
  input  logic [3*DataW-1:0]    lead_i,
  input  logic                  lead_new_draw_i,
  output logic [LeadCountW-1:0] lead_count_o,

  output logic                  dt_re_o,
  output logic [DrawIdxW-1:0]   dt_raddr_o,
  input  mdr_draw_state_t       dt_rdata_i,

  output logic                  tok_valid_o,
  input  logic                  tok_ready_i,
  output mdr_sched_tok_t        tok_o,

  output logic                  plane_grant_o,   // a record's plane beats may go out
  output logic [RecLenW-1:0]    plane_beats_o,
  output logic                  last_end_o,      // the pass's last tile end was accepted
  output logic                  idle_o
);

  localparam logic [1:0] CmdBegin = 2'd0;
  localparam logic [1:0] CmdRec   = 2'd1;
  localparam logic [1:0] CmdEnd   = 2'd2;
  localparam int unsigned PtrW    = $clog2(LeadDepth);

  typedef enum logic [2:0] {
    EmitIdle,
    EmitTile,
    EmitDrawRead,
    EmitDraw,
    EmitAbortEnd
  } emit_state_e;

  // LEAD RAM
  // Lead beats are read ahead into two registers, one for the shown primitive and
  // one for the next, so that the RAM's read data never drives the token
  // port. A read lands in its register the cycle after it.
  logic [PtrW:0]           wr_ptr_q;
  logic [PtrW:0]           rd_ptr_q;       // next record to read from the RAM
  logic [PtrW:0]           head_ptr_q;     // next record to emit
  logic                    read_q;         // the RAM's read data lands in a register
  logic                    fill_sel_q;     // register of the next read
  logic                    head_sel_q;     // register of the head record
  logic                    shown_sel_q;    // register of the shown primitive
  logic [1:0]              ahead_q;        // records read and not yet emitted
  logic                    draw_done_q;    // draw token of the head record is out
  logic [LeadDepth-1:0]    new_draw_q;
  logic [3*DataW-1:0]      lead_rdata;
  logic [1:0][3*DataW-1:0] lead_q;
  logic [3*DataW-1:0]      shown_lead;
  logic                    lead_held;
  logic                    lead_read;
  logic                    lead_ready;
  logic                    head_loaded;
  logic                    head_new_draw;
  logic                    shown_prim;
  logic                    shown_free;
  logic [2:0]              lead_regs;      // registers taken once the output moves

  emit_state_e            state_q;
  logic                   tok_valid_q;
  logic [2:0]             kind_q;
  mdr_tile_info_t         tile_q;
  mdr_draw_state_t        draw_q;

  logic [1:0]             cmd_kind;
  logic                   cmd_has_rec;
  logic [RecLenW-1:0]     cmd_len;
  // verilator lint_off UNUSEDSIGNAL
  // Only the draw slot and the length of the header are read here
  mdr_rec_hdr_t           hdr;
  mdr_rec_hdr_t           shown_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                   slot_free;
  logic                   tile_ok;

  assign {cmd_kind, cmd_has_rec, cmd_len} = cmd_i;
  assign shown_lead    = lead_q[shown_sel_q];
  assign hdr           = mdr_rec_hdr_t'(lead_q[head_sel_q][DataW-1:0]);
  assign shown_hdr     = mdr_rec_hdr_t'(shown_lead[DataW-1:0]);
  assign slot_free     = !tok_valid_q || tok_ready_i;
  assign lead_held     = (wr_ptr_q != head_ptr_q);
  assign head_new_draw = new_draw_q[head_ptr_q[PtrW-1:0]] && !draw_done_q;

  // A read in flight is the youngest, so the head sits in its register
  // unless it is the only record ahead and still in flight.
  assign head_loaded   = (ahead_q > 2'(read_q));
  assign lead_ready    = (ahead_q != '0);

  // The shown primitive keeps its register until it is taken, and emitting
  // the head moves it from one count to the other.
  assign shown_prim    = tok_valid_q && (kind_q == TokPrim);
  assign shown_free    = shown_prim && tok_ready_i;
  assign lead_regs     = 3'(ahead_q) + 3'(shown_prim) - 3'(shown_free);
  assign lead_read     = (wr_ptr_q != rd_ptr_q) && !lead_valid_i && !flush_i && (lead_regs < 3'd2);
  assign lead_count_o  = wr_ptr_q - head_ptr_q;

  mdr_ram_sp #(
    .Words(LeadDepth),
    .Width(3 * DataW)
  ) u_lead_ram (
    .clk_i  (clk_i),
    .req_i  (lead_valid_i || lead_read),
    .we_i   (lead_valid_i),
    .addr_i (lead_valid_i ? wr_ptr_q[PtrW-1:0] : rd_ptr_q[PtrW-1:0]),
    .wdata_i(lead_i),
    .wmask_i('1),
    .rdata_o(lead_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (lead_valid_i) begin
      new_draw_q[wr_ptr_q[PtrW-1:0]] <= lead_new_draw_i;
    end
    for (int i = 0; i < 2; i++) begin
      if (read_q && (fill_sel_q == i[0])) begin
        lead_q[i] <= lead_rdata;
      end
    end
  end

  // A tile starts once its half is ready and its first record is on chip.
  // Its begin waits for an empty output, so the tile register never depends
  // on the output ready.
  assign tile_ok = tile_valid_i && half_ready_i[tile_i.half] && cmd_valid_i &&
                   (cmd_kind == CmdBegin) && (!cmd_has_rec || lead_held);

  logic emit_begin;
  logic emit_draw;
  logic emit_prim;
  logic emit_end;
  logic read_draw;
  logic abort_begin;

  always_comb begin
    emit_begin   = 1'b0;
    emit_draw    = 1'b0;
    emit_prim    = 1'b0;
    emit_end     = 1'b0;
    read_draw    = 1'b0;
    abort_begin  = 1'b0;
    cmd_ready_o  = 1'b0;
    tile_ready_o = 1'b0;
    case (state_q)
      EmitIdle: begin
        if (abort_i) begin
          // A tile the tile buffer has begun still gets its begin and end
          if (tile_valid_i && half_ready_i[tile_i.half] && !tok_valid_q) begin
            abort_begin  = 1'b1;
            tile_ready_o = 1'b1;
          end
        end else if (tile_ok && !tok_valid_q) begin
          emit_begin   = 1'b1;
          tile_ready_o = 1'b1;
          cmd_ready_o  = 1'b1;
        end
      end
      EmitTile: begin
        if (abort_i) begin
          emit_end = slot_free;
        end else if (cmd_valid_i && (cmd_kind == CmdEnd)) begin
          emit_end    = slot_free;
          cmd_ready_o = slot_free;
        end else if (cmd_valid_i && (cmd_kind == CmdRec) && lead_held) begin
          if (head_new_draw) begin
            // The draw register is reloaded only once no shown token reads it
            read_draw = head_loaded && !(tok_valid_q && ((kind_q == TokPrim) || (kind_q == TokDraw)));
          end else if (slot_free && lead_ready) begin
            emit_prim   = 1'b1;
            cmd_ready_o = 1'b1;
          end
        end
      end
      EmitDrawRead: ;
      EmitDraw: begin
        emit_draw = slot_free;
      end
      EmitAbortEnd: begin
        emit_end = slot_free;
      end
      default: ;
    endcase
  end

  assign dt_re_o    = read_draw;
  assign dt_raddr_o = hdr.draw_idx;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= EmitIdle;
      tok_valid_q <= 1'b0;
      kind_q      <= TokTileBegin;
      last_end_o  <= 1'b0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      head_ptr_q  <= '0;
      read_q      <= 1'b0;
      fill_sel_q  <= 1'b0;
      head_sel_q  <= 1'b0;
      shown_sel_q <= 1'b0;
      ahead_q     <= '0;
      draw_done_q <= 1'b0;
    end else begin
      last_end_o <= 1'b0;
      if (tok_valid_q && tok_ready_i) begin
        tok_valid_q <= 1'b0;
        last_end_o  <= (kind_q == TokTileEnd) && tile_q.last && !abort_i;
      end
      if (emit_begin || abort_begin || emit_draw || emit_prim || emit_end) begin
        tok_valid_q <= 1'b1;
      end

      if (emit_begin || abort_begin) begin
        kind_q <= TokTileBegin;
      end else if (emit_draw) begin
        kind_q <= TokDraw;
      end else if (emit_prim) begin
        kind_q <= TokPrim;
      end else if (emit_end) begin
        kind_q <= TokTileEnd;
      end

      case (state_q)
        EmitIdle: begin
          if (emit_begin) begin
            state_q <= EmitTile;
          end else if (abort_begin) begin
            state_q <= EmitAbortEnd;
          end
        end
        EmitTile: begin
          if (emit_end) begin
            state_q <= EmitIdle;
          end else if (read_draw) begin
            state_q <= EmitDrawRead;
          end
        end
        EmitDrawRead: begin
          state_q <= EmitDraw;
        end
        EmitDraw: begin
          if (emit_draw) begin
            state_q <= EmitTile;
          end
        end
        EmitAbortEnd: begin
          if (emit_end) begin
            state_q <= EmitIdle;
          end
        end
        default: state_q <= EmitIdle;
      endcase

      read_q <= lead_read;
      if (flush_i) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        head_ptr_q  <= '0;
        fill_sel_q  <= 1'b0;
        head_sel_q  <= 1'b0;
        shown_sel_q <= 1'b0;
        ahead_q     <= '0;
        draw_done_q <= 1'b0;
      end else begin
        wr_ptr_q   <= wr_ptr_q + (PtrW + 1)'(lead_valid_i);
        rd_ptr_q   <= rd_ptr_q + (PtrW + 1)'(lead_read);
        head_ptr_q <= head_ptr_q + (PtrW + 1)'(emit_prim);
        ahead_q    <= ahead_q + 2'(lead_read) - 2'(emit_prim);
        if (read_q) begin
          fill_sel_q <= !fill_sel_q;
        end
        if (emit_prim) begin
          head_sel_q  <= !head_sel_q;
          shown_sel_q <= head_sel_q;
          draw_done_q <= 1'b0;
        end else if (emit_draw) begin
          draw_done_q <= 1'b1;
        end
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (emit_begin || abort_begin) begin
      tile_q <= tile_i;
    end
    if (state_q == EmitDrawRead) begin
      draw_q <= dt_rdata_i;
    end
  end

  // OUTPUT
  // Fields a token kind does not carry are zero, so that the token stays
  // unchanged while it waits even when the lead registers or the draw state
  // move.
  always_comb begin
    tok_o      = '0;
    tok_o.kind = kind_q;
    tok_o.tile = tile_q;
    if ((kind_q == TokDraw) || (kind_q == TokPrim)) begin
      tok_o.draw = draw_q;
    end
    if (kind_q == TokPrim) begin
      tok_o.hdr    = shown_lead[DataW-1:0];
      tok_o.geom   = shown_lead[2*DataW-1:DataW];
      tok_o.zplane = shown_lead[3*DataW-1:2*DataW];
    end
  end

  assign tok_valid_o   = tok_valid_q;
  assign plane_grant_o = emit_prim && (cmd_len > RecLenW'(2));
  assign plane_beats_o = cmd_len - RecLenW'(2);
  assign idle_o        = (state_q == EmitIdle) && !tok_valid_q && !last_end_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tok_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tok_valid_o && !tok_ready_i) |=> tok_valid_o && $stable(tok_o));
  a_one_emit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({emit_begin, abort_begin, emit_draw, emit_prim, emit_end}));
  a_emit_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (emit_begin || abort_begin || emit_draw || emit_prim || emit_end) |-> slot_free);
  a_tile_starts_with_begin : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!abort_i && (state_q == EmitIdle) && cmd_valid_i) |-> (cmd_kind == CmdBegin));
  // The record fetch gives the header the entry's length, whatever the record held
  a_prim_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_prim |=> (shown_hdr.len == $past(cmd_len)) && (shown_hdr.len >= RecLenW'(3)) &&
                  (shown_hdr.len <= RecLenW'(MaxRecBeats)));
  a_lead_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lead_valid_i |-> (lead_count_o < LeadCountW'(LeadDepth)));
  a_lead_regs : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (3'(ahead_q) + 3'(shown_prim)) <= 3'd2);
  a_read_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((rd_ptr_q - head_ptr_q) == (PtrW + 1)'(ahead_q)) && ((wr_ptr_q - rd_ptr_q) <= (wr_ptr_q - head_ptr_q)));
  a_draw_read_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_draw |-> !(tok_valid_q && ((kind_q == TokPrim) || (kind_q == TokDraw))));
`endif

endmodule
