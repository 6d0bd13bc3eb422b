// Landing sequence of the window alignment. A step that lands at a window end goes to the
// resampler after the loop's own phase step, as a skip of whole input samples and then one
// fractional piece of at most a quarter sample. Every adjustment and skip waits until three
// resampler outputs issued after the previous one have appeared, and a backward skip also
// until its run of outputs has, so that each accumulator update takes at most one of them.
// The NCO phase then moves with the skip, so the symbols after it keep their common phase.
module jdb_loop_land
  import jdb_pkg::*;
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
    input turn32_t i_nco_freq,
    output logic o_piece_valid,
    output loop_word_t o_piece,
    output logic o_skip_valid,
    output skip_t o_skip,
    output logic o_nco_adj_valid,
    output turn32_t o_nco_adj
);

  // An output appears 12 cycles after the resampler issues it, so we skip those cycles
  // before counting the outputs issued after the adjustment
  localparam int PACE_CYCLES = 12;
  localparam int PACE_OUTPUTS = 3;
  localparam int PACE_W = $clog2(PACE_CYCLES + 1);
  localparam int OUTPUTS_W = SKIP_W + 1;

  // The step in input samples (Q13.20) splits into whole inputs, rounded to nearest, and
  // the rest of -0.5 to 0.5 input sample
  localparam int SPLIT_W = LOOP_WORD_W + 1;
  localparam int HALF_INPUT = 1 << (ALIGN_FRAC - 1);
  localparam loop_word_t QUARTER = 32'sh0040_0000;

  logic signed [SPLIT_W-1:0] land_inputs;
  logic signed [SPLIT_W-1:0] land_rounded;
  skip_t land_skip;
  loop_word_t land_piece;

  logic seq_active_r;
  skip_t seq_skip_r;
  loop_word_t seq_piece_r;
  logic seq_fresh_r;
  logic skip_valid_r;
  skip_t skip_r;
  logic [PACE_W-1:0] pace_cycles_r;
  logic [OUTPUTS_W-1:0] pace_outputs_r;
  logic pace_done;
  logic seq_ready;
  logic skip_emit;
  logic piece_emit;

  // NCO phase of a skip, F K / 2 turns, one bit of K a cycle with the sign bit weighing
  // negative. The product wraps with the NCO phase, so it is kept modulo 2^33.
  localparam int PHASE_W = $bits(turn32_t) + 1;
  localparam int BITS_W = $clog2(SKIP_W + 1);
  logic [BITS_W-1:0] phase_bits_r;
  skip_t phase_skip_r;
  logic [PHASE_W-1:0] phase_freq_r;
  logic [PHASE_W-1:0] phase_sum_r;
  logic phase_valid_r;

  // Split
  // A late window moves back, so the resampler gets minus twice the step in input samples
  assign land_inputs = -(SPLIT_W'(i_land_amount) <<< 1);
  assign land_rounded = land_inputs + SPLIT_W'(HALF_INPUT);
  assign land_skip = skip_t'(land_rounded >>> ALIGN_FRAC);
  assign land_piece = (loop_word_t'(land_rounded[ALIGN_FRAC-1:0]) - loop_word_t'(HALF_INPUT))
      <<< (FIT_FRAC - ALIGN_FRAC - 1);

  // Nothing goes out in the cycle after a land or an emit, so the pacing has started
  assign pace_done = (pace_cycles_r == '0) && (pace_outputs_r == '0);
  assign seq_ready = seq_active_r && pace_done && !seq_fresh_r && !i_adj_valid && !skip_valid_r;
  assign skip_emit = seq_ready && !i_loop_adj && (seq_skip_r != '0);
  assign piece_emit = seq_ready && !i_loop_adj && (seq_skip_r == '0) && (seq_piece_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seq_active_r <= 1'b0;
      seq_skip_r <= '0;
      seq_piece_r <= '0;
      seq_fresh_r <= 1'b0;
      skip_valid_r <= 1'b0;
      skip_r <= '0;
      pace_cycles_r <= '0;
      pace_outputs_r <= '0;
    end else begin
      seq_fresh_r  <= i_land || skip_emit || piece_emit;
      skip_valid_r <= skip_emit;
      if (skip_emit) begin
        skip_r <= seq_skip_r;
      end

      if (i_land) begin
        seq_active_r <= 1'b1;
        seq_skip_r   <= land_skip;
        seq_piece_r  <= land_piece;
      end else if (skip_emit) begin
        seq_skip_r <= '0;
      end else if (piece_emit) begin
        seq_piece_r <= '0;
      end else if (seq_ready && (seq_skip_r == '0) && (seq_piece_r == '0)) begin
        seq_active_r <= 1'b0;
      end

      // Pacing, with the run of a backward skip on top
      if (i_adj_valid) begin
        pace_cycles_r  <= PACE_W'(PACE_CYCLES);
        pace_outputs_r <= OUTPUTS_W'(PACE_OUTPUTS);
      end else if (skip_valid_r) begin
        pace_cycles_r  <= PACE_W'(PACE_CYCLES);
        pace_outputs_r <= OUTPUTS_W'(PACE_OUTPUTS) + (skip_r[SKIP_W-1] ? OUTPUTS_W'(-skip_r) : '0);
      end else if (pace_cycles_r != '0) begin
        pace_cycles_r <= pace_cycles_r - 1'b1;
      end else if ((pace_outputs_r != '0) && i_res_valid) begin
        pace_outputs_r <= pace_outputs_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      phase_bits_r  <= '0;
      phase_valid_r <= 1'b0;
    end else begin
      phase_valid_r <= (phase_bits_r == BITS_W'(1));
      if (skip_emit) begin
        phase_bits_r <= BITS_W'(SKIP_W);
        phase_skip_r <= seq_skip_r;
        phase_freq_r <= PHASE_W'(i_nco_freq);
        phase_sum_r  <= '0;
      end else if (phase_bits_r != '0) begin
        phase_bits_r <= phase_bits_r - 1'b1;
        phase_skip_r <= phase_skip_r >>> 1;
        phase_freq_r <= phase_freq_r << 1;
        if (phase_skip_r[0]) begin
          phase_sum_r <= (phase_bits_r == BITS_W'(1)) ? phase_sum_r - phase_freq_r
              : phase_sum_r + phase_freq_r;
        end
      end
    end
  end

  assign o_nco_adj_valid = phase_valid_r;
  assign o_nco_adj = phase_sum_r[PHASE_W-1:1];

  assign o_piece_valid = piece_emit;
  assign o_piece = seq_piece_r;
  assign o_skip_valid = skip_valid_r;
  assign o_skip = skip_r;

`ifndef SYNTHESIS
  a_land_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land |-> !seq_active_r);

  // The skip word holds every step the alignment issues
  a_land_skip_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land |-> (land_rounded >>> ALIGN_FRAC) == SPLIT_W'(land_skip));

  a_piece_quarter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid |-> (o_piece < QUARTER) && (o_piece >= -QUARTER));

  a_skip_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_skip_valid |-> !i_adj_valid);

  // The phase is out before the skip's pacing ends
  a_phase_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_bits_r != '0) |-> !seq_ready);

  // Every skip and piece has been taken by the resampler before the next window opens
  a_align_before_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> !seq_active_r);
`endif

endmodule
