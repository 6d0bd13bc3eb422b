// Landing sequence of the window alignment. A step that lands at a window end goes to the
// resampler after the loop's own phase step, in pieces of at most PIECE_MAX. Every
// adjustment waits until three resampler outputs issued after the previous one have
// appeared, so that each accumulator update takes at most one adjustment and the spare
// pair an adjustment may use is free again.
module jdb_loop_land
  import jdb_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_land,
    input loop_word_t i_land_amount,
    input logic i_loop_adj,
    input logic i_adj_valid,
    input logic i_res_valid,
    input logic i_window_start,
    output logic o_piece_valid,
    output loop_word_t o_piece
);

  // An output appears 12 cycles after the resampler issues it, so we skip those cycles
  // before counting the outputs issued after the adjustment
  localparam int PACE_CYCLES = 12;
  localparam int PACE_OUTPUTS = 3;
  localparam int PACE_W = $clog2(PACE_CYCLES + 1);
  localparam int OUTPUTS_W = $clog2(PACE_OUTPUTS + 1);

  logic seq_active_r;
  loop_word_t seq_remain_r;
  loop_word_t seq_piece_r;
  logic seq_fresh_r;
  logic [PACE_W-1:0] pace_cycles_r;
  logic [OUTPUTS_W-1:0] pace_outputs_r;
  logic pace_done;
  logic seq_ready;
  logic piece_emit;

  // A piece is clamped from the remainder a cycle after the remainder changes, so no piece
  // goes out in that cycle
  assign pace_done  = (pace_cycles_r == '0) && (pace_outputs_r == '0);
  assign seq_ready  = seq_active_r && pace_done && !seq_fresh_r && !i_adj_valid;
  assign piece_emit = seq_ready && !i_loop_adj && (seq_remain_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seq_active_r <= 1'b0;
      seq_remain_r <= '0;
      seq_piece_r <= '0;
      seq_fresh_r <= 1'b0;
      pace_cycles_r <= '0;
      pace_outputs_r <= '0;
    end else begin
      seq_fresh_r <= i_land || piece_emit;
      if (i_land) begin
        seq_active_r <= 1'b1;
        seq_remain_r <= -i_land_amount;
      end else if (piece_emit) begin
        seq_remain_r <= seq_remain_r - seq_piece_r;
      end else if (seq_ready && (seq_remain_r == '0)) begin
        seq_active_r <= 1'b0;
      end

      seq_piece_r <= clamp_piece(seq_remain_r);

      // Pacing
      if (i_adj_valid) begin
        pace_cycles_r  <= PACE_W'(PACE_CYCLES);
        pace_outputs_r <= OUTPUTS_W'(PACE_OUTPUTS);
      end else if (pace_cycles_r != '0) begin
        pace_cycles_r <= pace_cycles_r - 1'b1;
      end else if ((pace_outputs_r != '0) && i_res_valid) begin
        pace_outputs_r <= pace_outputs_r - 1'b1;
      end
    end
  end

  assign o_piece_valid = piece_emit;
  assign o_piece = seq_piece_r;

`ifndef SYNTHESIS
  a_land_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land |-> !seq_active_r);

  a_piece_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid |-> (o_piece == clamp_piece(seq_remain_r)) && (o_piece != '0));

  // Every piece has been taken by the resampler before the next window opens
  a_align_before_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> !seq_active_r);
`endif

endmodule
