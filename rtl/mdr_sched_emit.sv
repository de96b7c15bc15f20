// Token emit: builds the per-tile token stream from the commands and the record beats.
module mdr_sched_emit
  import mdr_pkg::*;
#(
  localparam int unsigned CmdW = 7
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  abort_i,

  // Tiles whose tile-buffer begin was accepted
  input  logic                  tile_valid_i,
  output logic                  tile_ready_o,
  input  mdr_tile_info_t        tile_i,
  input  logic [1:0]            half_ready_i,

  input  logic                  cmd_valid_i,
  output logic                  cmd_ready_o,
  input  logic [CmdW-1:0]       cmd_i,

  // Header and geometry pairs
  input  logic                  pair_valid_i,
  output logic                  pair_ready_o,
  input  logic [2*DataW-1:0]    pair_i,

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

  typedef enum logic [2:0] {
    EmitIdle,
    EmitTile,
    EmitDrawRead,
    EmitDraw,
    EmitAbortEnd
  } emit_state_e;

  emit_state_e         state_q;
  mdr_tile_info_t      tile_q;
  mdr_draw_state_t     draw_q;
  logic [DrawIdxW-1:0] slot_q;
  logic                draw_known_q;
  logic                tok_valid_q;
  mdr_sched_tok_t      tok_q;

  logic [1:0]          cmd_kind;
  logic                cmd_has_rec;
  logic [RecLenW-1:0]  cmd_len;
  // verilator lint_off UNUSEDSIGNAL
  // Only the draw slot and the length of the header are read here
  mdr_rec_hdr_t        hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                slot_free;
  logic                tile_ok;

  assign {cmd_kind, cmd_has_rec, cmd_len} = cmd_i;
  assign hdr       = mdr_rec_hdr_t'(pair_i[DataW-1:0]);
  assign slot_free = !tok_valid_q || tok_ready_i;

  // A tile starts once its half is ready and its first record is on chip
  assign tile_ok   = tile_valid_i && half_ready_i[tile_i.half] && cmd_valid_i &&
                     (cmd_kind == CmdBegin) && (!cmd_has_rec || pair_valid_i);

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
    pair_ready_o = 1'b0;
    tile_ready_o = 1'b0;
    case (state_q)
      EmitIdle: begin
        if (abort_i) begin
          // A tile the tile buffer has begun still gets its begin and end
          if (tile_valid_i && half_ready_i[tile_i.half] && slot_free) begin
            abort_begin  = 1'b1;
            tile_ready_o = 1'b1;
          end
        end else if (tile_ok && slot_free) begin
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
        end else if (cmd_valid_i && (cmd_kind == CmdRec) && pair_valid_i) begin
          if (!draw_known_q || (hdr.draw_idx != slot_q)) begin
            read_draw = 1'b1;
          end else if (slot_free) begin
            emit_prim    = 1'b1;
            cmd_ready_o  = 1'b1;
            pair_ready_o = 1'b1;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= EmitIdle;
      draw_known_q <= 1'b0;
      tok_valid_q  <= 1'b0;
      last_end_o   <= 1'b0;
    end else begin
      last_end_o <= 1'b0;
      if (tok_valid_q && tok_ready_i) begin
        tok_valid_q <= 1'b0;
        last_end_o  <= (tok_q.kind == TokTileEnd) && tok_q.tile.last && !abort_i;
      end
      if (emit_begin || abort_begin || emit_draw || emit_prim || emit_end) begin
        tok_valid_q <= 1'b1;
      end
      case (state_q)
        EmitIdle: begin
          if (emit_begin) begin
            state_q      <= EmitTile;
            draw_known_q <= 1'b0;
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
          state_q      <= EmitDraw;
          draw_known_q <= 1'b1;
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
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_begin || abort_begin) begin
      tile_q <= tile_i;
    end
    if (read_draw) begin
      slot_q <= hdr.draw_idx;
    end
    if (state_q == EmitDrawRead) begin
      draw_q <= dt_rdata_i;
    end
    if (emit_begin || abort_begin) begin
      tok_q.kind <= TokTileBegin;
      tok_q.tile <= tile_i;
      tok_q.draw <= draw_q;
      tok_q.hdr  <= '0;
      tok_q.geom <= '0;
    end else if (emit_draw) begin
      tok_q.kind <= TokDraw;
      tok_q.tile <= tile_q;
      tok_q.draw <= draw_q;
      tok_q.hdr  <= '0;
      tok_q.geom <= '0;
    end else if (emit_prim) begin
      tok_q.kind <= TokPrim;
      tok_q.tile <= tile_q;
      tok_q.draw <= draw_q;
      tok_q.hdr  <= pair_i[DataW-1:0];
      tok_q.geom <= pair_i[2*DataW-1:DataW];
    end else if (emit_end) begin
      tok_q.kind <= TokTileEnd;
      tok_q.tile <= tile_q;
      tok_q.draw <= draw_q;
      tok_q.hdr  <= '0;
      tok_q.geom <= '0;
    end
  end

  assign tok_valid_o   = tok_valid_q;
  assign tok_o         = tok_q;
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
  a_prim_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    emit_prim |-> (hdr.len == cmd_len));
`endif

endmodule
