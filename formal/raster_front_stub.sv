// Front-end stand-in for the rasterizer proof: kinds only, through three stages and a queue.
module mdr_raster_front
  import mdr_pkg::*;
#(
  parameter int unsigned EdgeW  = 36,
  parameter int unsigned CoefW  = 22,
  parameter int unsigned BoundW = 6,
  parameter int unsigned Depth  = 4,
  localparam int unsigned NumEdges   = 4,
  localparam int unsigned NumSamples = 4,
  localparam int unsigned NumRects   = 8,
  localparam int unsigned TilePix    = 32,
  localparam int unsigned Stages     = 3,
  localparam int unsigned CountW     = $clog2(Depth + 1)
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                in_valid_i,
  input  logic [2:0]                          in_kind_i,
  input  mdr_sched_tok_t                      in_i,
  output logic                                credit_o,
  output logic                                out_valid_o,
  input  logic                                out_pop_i,
  output logic [2:0]                          out_kind_o,
  output logic [TileCoordW-1:0]               out_tx_o,
  output logic [TileCoordW-1:0]               out_ty_o,
  output logic [NumEdges-1:0]                 out_edge_en_o,
  output logic [NumEdges-1:0][CoefW-1:0]      out_a_o,
  output logic [NumEdges-1:0][CoefW-1:0]      out_b_o,
  output logic [NumEdges-1:0][EdgeW-1:0]      out_e0_o,
  output logic                                out_pixel_o,
  output logic                                out_msaa4_o,
  output logic [NumSamples-1:0][7:0]          out_samples_o,
  output logic [BoundW-1:0]                   out_x0_o,
  output logic [BoundW-1:0]                   out_x1_o,
  output logic [BoundW-1:0]                   out_y0_o,
  output logic [BoundW-1:0]                   out_y1_o,
  output logic [NumRects-1:0]                 out_incl_o,
  output logic [NumRects-1:0]                 out_excl_o,
  output logic [TilePix-1:0]                  out_stip_bits_o,
  output logic [4:0]                          out_stip_base_o,
  output logic                                out_stip_reverse_o,
  output logic                                out_stip_columns_o,
  output logic                                out_stip_en_o,
  output logic                                idle_o
);

  logic unused;

  assign unused = ^in_i;

  // STAGES
  // Every admitted token spends exactly three cycles in the stages, as in the real front end.
  logic [Stages-1:0]      valid_q;
  logic [Stages-1:0][2:0] kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      kind_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
      kind_q  <= {kind_q[Stages-2:0], in_kind_i};
    end
  end

  // QUEUE
  logic [Depth-1:0][2:0] queue_q;     // entry 0 is the head
  logic [CountW-1:0]     count_q;
  logic                  push;
  logic                  pop;
  logic [CountW:0]       reserved;

  assign push     = valid_q[Stages-1];
  assign pop      = out_pop_i && out_valid_o;
  assign reserved = (CountW + 1)'(count_q) + (CountW + 1)'(valid_q[0]) +
                    (CountW + 1)'(valid_q[1]) + (CountW + 1)'(valid_q[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      count_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (pop) begin
          queue_q[i] <= (i + 1 < Depth) ? queue_q[i+1] : '0;
        end
      end
      if (push) begin
        queue_q[count_q - CountW'(pop)] <= kind_q[Stages-1];
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  assign credit_o    = reserved < (CountW + 1)'(Depth);
  assign out_valid_o = (count_q != '0);
  assign out_kind_o  = queue_q[0];
  assign idle_o      = (reserved == '0);

  assign out_tx_o           = '0;
  assign out_ty_o           = '0;
  assign out_edge_en_o      = '0;
  assign out_a_o            = '0;
  assign out_b_o            = '0;
  assign out_e0_o           = '0;
  assign out_pixel_o        = 1'b0;
  assign out_msaa4_o        = 1'b0;
  assign out_samples_o      = '0;
  assign out_x0_o           = '0;
  assign out_x1_o           = '0;
  assign out_y0_o           = '0;
  assign out_y1_o           = '0;
  assign out_incl_o         = '0;
  assign out_excl_o         = '0;
  assign out_stip_bits_o    = '0;
  assign out_stip_base_o    = '0;
  assign out_stip_reverse_o = 1'b0;
  assign out_stip_columns_o = 1'b0;
  assign out_stip_en_o      = 1'b0;

endmodule
