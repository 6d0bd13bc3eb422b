// Refine pass of the acquisition: boundary from the running maxima of two scores per segment.
// The first segment is one symbol long, and each later one spans the expected next peak. A
// cyclic suffix carries the correlation past the symbol end, so each peak is checked for one
// and corrected (see the evaluation steps). A peak within REFINE_TOL of its expected place is
// consistent and moves the estimate halfway towards itself, and P and R are summed over the
// run of consistent peaks for the report.
module jdb_acq_refine
  import jdb_pkg::*;
#(
    parameter int REFINE_TOL = 32,
    parameter int SUM_W = 26,
    parameter int SUM_SCALE_W = 4,
    parameter int SQ_W = 32,
    parameter int RED_W = 16,
    parameter int HITS_W = 4,
    parameter int ANGLE_HEAD = 2,
    localparam int ACC_W = SUM_W + HITS_W,
    localparam int SHIFT_W = SUM_SCALE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,
    input fft_mode_e i_mode,
    input logic [PREFIX_W-1:0] i_prefix,
    input logic [PREFIX_W-1:0] i_rolloff,
    input logic [PREFIX_W-1:0] i_window,
    input logic [PREFIX_W-1:0] i_overhang,
    input sample_count_t i_suffix_shift,
    input logic [3:0] i_confirm,
    input logic i_blind_found,
    input logic i_valid,
    input sample_count_t i_count,
    input logic i_full,
    input logic i_qual,
    input logic i_strong,
    input logic signed [SQ_W:0] i_score,
    input logic signed [SQ_W:0] i_newest_score,
    input logic signed [SUM_W-1:0] i_p_re,
    input logic signed [SUM_W-1:0] i_p_im,
    input logic [SUM_W-1:0] i_energy,
    input logic [RED_W-1:0] i_level,
    input logic [RED_W-1:0] i_old_level,
    input logic [SUM_SCALE_W-1:0] i_scale,
    output logic o_fail,
    output logic o_accept,
    output sample_count_t o_ref_count,
    output logic signed [ACC_W-1:0] o_acc_p_re,
    output logic signed [ACC_W-1:0] o_acc_p_im,
    output logic [ACC_W-1:0] o_acc_energy,
    output logic [SHIFT_W-1:0] o_angle_shift
);

  localparam int PERIOD_W = IDX_W + 1;
  localparam int DIP_W = RED_W + PREFIX_W + 2;
  localparam int POWER_W = 2 * RED_W + PREFIX_W + 3;

  typedef enum logic [3:0] {
    EVAL_IDLE    = 4'd0,
    EVAL_SPREAD  = 4'd1,
    EVAL_CLAMP   = 4'd2,
    EVAL_DETECT  = 4'd3,
    EVAL_DECIDE  = 4'd4,
    EVAL_SHIFT   = 4'd5,
    EVAL_OFFSET  = 4'd6,
    EVAL_DEVIATE = 4'd7,
    EVAL_CHECK   = 4'd8,
    EVAL_NEXT    = 4'd9
  } eval_state_e;

  // Segments
  logic [PERIOD_W-1:0] period_r;
  sample_count_t early_tol_r;
  sample_count_t span_r;
  sample_count_t seg_lead_r;
  sample_count_t seg_lag_r;
  sample_count_t half_overhang_r;
  sample_count_t seg_far_lag_r;
  sample_count_t suffix_reach_r;
  sample_count_t eighth_roll_r;
  sample_count_t quarter_roll_r;
  logic overhang_any_r;
  logic shift_short_r;
  logic fresh_r;
  logic seg_open_r;
  logic seg_end_valid_r;
  logic seg_wait_r;
  sample_count_t seg_start_r;
  sample_count_t seg_end_r;
  sample_count_t seg_near_r;
  sample_count_t seg_far_r;
  sample_count_t near_ahead;
  logic stretch_armed_r;
  logic stretched_r;
  logic seg_at_end;
  logic seg_stretch;
  sample_count_t seg_ahead;
  logic seg_in;
  logic seg_last;

  // Running maximum
  logic best_any_r;
  logic signed [SQ_W:0] best_score_r;
  sample_count_t best_count_r;
  logic signed [SUM_W-1:0] best_p_re_r;
  logic signed [SUM_W-1:0] best_p_im_r;
  logic [SUM_W-1:0] best_energy_r;
  logic [SUM_SCALE_W-1:0] best_scale_r;
  logic signed [SQ_W:0] best_newest_r;
  sample_count_t best_newest_count_r;
  logic [RED_W-1:0] best_newest_level_r;
  logic [RED_W-1:0] best_newest_old_r;
  logic signed [SUM_W-1:0] best_newest_p_re_r;
  logic signed [SUM_W-1:0] best_newest_p_im_r;
  logic [SUM_W-1:0] best_newest_energy_r;
  logic [SUM_SCALE_W-1:0] best_newest_scale_r;
  sample_count_t plain_count_r;
  logic signed [SUM_W-1:0] plain_p_re_r;
  logic signed [SUM_W-1:0] plain_p_im_r;
  logic [SUM_W-1:0] plain_energy_r;
  logic [SUM_SCALE_W-1:0] plain_scale_r;
  logic take_best;
  logic take_newest;

  // Peak evaluation
  eval_state_e eval_r;
  logic peak_qual_r;
  sample_count_t peak_count_r;
  sample_count_t newest_count_r;
  logic [RED_W-1:0] newest_level_r;
  logic [RED_W-1:0] newest_old_r;
  logic signed [SQ_W:0] peak_score_r;
  logic signed [SUM_W-1:0] newest_p_re_r;
  logic signed [SUM_W-1:0] newest_p_im_r;
  logic [SUM_W-1:0] newest_energy_r;
  logic [SUM_SCALE_W-1:0] newest_scale_r;
  sample_count_t spread_r;
  logic signed [RED_W:0] level_diff_r;
  logic [SQ_W:0] shortfall_r;
  sample_count_t shift_r;
  logic signed [DIP_W-1:0] dip_r;
  logic signed [DIP_W-1:0] dip_floor_r;
  logic [2*RED_W+1:0] dip_square_r;
  logic [POWER_W-1:0] noise_r;
  logic [POWER_W-1:0] dip_power_r;
  logic dip_deep_r;
  logic wide_r;
  logic wider_r;
  logic suffix_r;
  sample_count_t centred_count_r;
  sample_count_t unbiased_count_r;
  logic signed [SUM_W-1:0] peak_p_re_r;
  logic signed [SUM_W-1:0] peak_p_im_r;
  logic [SUM_W-1:0] peak_energy_r;
  logic [SUM_SCALE_W-1:0] peak_scale_r;
  sample_count_t ref_count_r;
  sample_count_t peak_offset_r;
  sample_count_t deviation_r;
  logic [HITS_W-1:0] hits_r;
  logic [HITS_W-1:0] confirm_need;
  logic consistent;

  // Sums over consistent peaks
  logic signed [ACC_W-1:0] acc_p_re_r;
  logic signed [ACC_W-1:0] acc_p_im_r;
  logic [ACC_W-1:0] acc_energy_r;
  logic [HITS_W-1:0] acc_count;
  logic [SHIFT_W-1:0] angle_shift;
  logic [SHIFT_W-1:0] angle_shift_r;

  always_ff @(posedge i_clk) begin
    period_r <= ((i_mode == FFT_8K) ? PERIOD_W'(N_MAX) : PERIOD_W'(N_MIN)) + PERIOD_W'(i_prefix);
    early_tol_r <= sample_count_t'(REFINE_TOL) + sample_count_t'(i_rolloff[PREFIX_W-1:3]);
    span_r <= early_tol_r + sample_count_t'(REFINE_TOL);
    seg_lead_r <= sample_count_t'(period_r) - span_r;
    seg_lag_r <= sample_count_t'(period_r) + sample_count_t'(REFINE_TOL);
    seg_far_lag_r <= seg_lag_r + suffix_reach_r;
    half_overhang_r <= sample_count_t'(i_overhang[PREFIX_W-1:1]);
    if (overhang_any_r) begin
      suffix_reach_r <= (i_overhang > PREFIX_W'(i_rolloff[PREFIX_W-1:2])) ?
          sample_count_t'(i_overhang) : sample_count_t'(i_rolloff[PREFIX_W-1:2]);
    end else begin
      suffix_reach_r <= sample_count_t'(i_rolloff[PREFIX_W-1:1])
          + sample_count_t'(i_rolloff[PREFIX_W-1:3]);
    end
    eighth_roll_r <= sample_count_t'(i_rolloff[PREFIX_W-1:3]);
    quarter_roll_r <= sample_count_t'(i_rolloff[PREFIX_W-1:2]);
    overhang_any_r <= i_overhang != '0;
    shift_short_r <= (i_rolloff >= PREFIX_W'(2 * REFINE_TOL))
        && ($signed(i_suffix_shift) <= $signed(sample_count_t'(REFINE_TOL)))
        && ($signed(i_suffix_shift) >= -$signed(sample_count_t'(REFINE_TOL)));
  end

  // Segment membership
  // The score |P|^2 - R^2 is flat in the sample energy, which |P| alone is not, so short
  // windows still peak at the end of the clean prefix. Only samples with |P|/R of at least
  // 0.71 compete, because the score of plain data is near zero wherever the sample energy
  // dips, as inside a tapered prefix, and would beat a true peak there.
  // Later segments run from REFINE_TOL beyond the early tolerance before the next expected
  // peak to REFINE_TOL after it, because the peak slides early far more than late. A segment
  // that started right after the last peak would see its falling edge, which can outscore a
  // noisy next peak.
  // A segment is stretched once when the newest-sample score still rises over its last 8
  // samples, so that its peak over a suffix falls inside. The maximum up to the unstretched
  // end is kept as well, because without a suffix that is the peak we report.
  assign seg_ahead = i_count - seg_start_r;
  assign near_ahead = best_newest_count_r - seg_near_r;
  assign seg_in = i_valid && i_full && fresh_r
      && (!seg_open_r || seg_end_valid_r || (seg_wait_r && !seg_ahead[COUNT_W-1]));
  assign seg_at_end = seg_in && seg_open_r && (i_count == seg_end_r);
  assign seg_stretch = seg_at_end && stretch_armed_r
      && (take_newest || (best_any_r && !near_ahead[COUNT_W-1]));
  assign seg_last = seg_at_end && !seg_stretch;
  assign take_best = i_qual && i_strong && (!best_any_r || (i_score > best_score_r));
  assign take_newest = i_qual && i_strong && (!best_any_r || (i_newest_score > best_newest_r));

  // Samples summed before the restart drain first, so a segment opens only after a sample
  // of the new, still partial window has passed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      fresh_r <= 1'b0;
      seg_open_r <= 1'b0;
      seg_end_valid_r <= 1'b0;
      seg_wait_r <= 1'b0;
      stretch_armed_r <= 1'b0;
      stretched_r <= 1'b0;
      best_any_r <= 1'b0;
    end else begin
      if (i_valid && !i_full) begin
        fresh_r <= 1'b1;
      end
      if (seg_in) begin
        seg_open_r <= 1'b1;
        seg_end_valid_r <= !seg_last;
        seg_wait_r <= 1'b0;
        if (seg_last) begin
          best_any_r <= 1'b0;
        end else if (take_best) begin
          best_any_r <= 1'b1;
        end
      end
      if (eval_r == EVAL_NEXT) begin
        seg_wait_r <= 1'b1;
        stretch_armed_r <= 1'b1;
        stretched_r <= 1'b0;
      end else if (seg_stretch) begin
        stretch_armed_r <= 1'b0;
        stretched_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_active && seg_in && !seg_open_r) begin
      seg_end_r <= i_count + sample_count_t'(period_r) - 1'b1;
    end else if (eval_r == EVAL_NEXT) begin
      seg_start_r <= ref_count_r + seg_lead_r;
      seg_end_r   <= ref_count_r + seg_lag_r;
      seg_near_r  <= ref_count_r + seg_lag_r - sample_count_t'(8);
      seg_far_r   <= ref_count_r + seg_far_lag_r;
    end else if (seg_stretch) begin
      seg_end_r <= seg_far_r;
    end
    if (seg_stretch) begin
      plain_count_r  <= take_newest ? i_count : best_newest_count_r;
      plain_p_re_r   <= take_newest ? i_p_re : best_newest_p_re_r;
      plain_p_im_r   <= take_newest ? i_p_im : best_newest_p_im_r;
      plain_energy_r <= take_newest ? i_energy : best_newest_energy_r;
      plain_scale_r  <= take_newest ? i_scale : best_newest_scale_r;
    end
    if (seg_in && take_newest) begin
      best_newest_r <= i_newest_score;
      best_newest_count_r <= i_count;
      best_newest_level_r <= i_level;
      best_newest_old_r <= i_old_level;
      best_newest_p_re_r <= i_p_re;
      best_newest_p_im_r <= i_p_im;
      best_newest_energy_r <= i_energy;
      best_newest_scale_r <= i_scale;
    end
    if (seg_in && take_best) begin
      best_score_r  <= i_score;
      best_count_r  <= i_count;
      best_p_re_r   <= i_p_re;
      best_p_im_r   <= i_p_im;
      best_energy_r <= i_energy;
      best_scale_r  <= i_scale;
    end
  end

  // Confirmations
  // A blind hit already saw two runs one symbol apart, so it stands for the first of the
  // confirmations.
  always_comb begin
    if (i_confirm <= 4'd1) begin
      confirm_need = HITS_W'(1);
    end else if (i_blind_found) begin
      confirm_need = HITS_W'(i_confirm - 1'b1);
    end else begin
      confirm_need = HITS_W'(i_confirm);
    end
  end

  // A peak may come early by REFINE_TOL plus an eighth of the roll-off, since a long taper
  // flattens the early side of the score, and late by REFINE_TOL
  assign consistent = (hits_r != '0) && (deviation_r + early_tol_r <= span_r);
  assign o_fail = (eval_r == EVAL_CHECK) && !peak_qual_r;
  assign o_accept = (eval_r == EVAL_CHECK) && peak_qual_r
      && ((hits_r + 1'b1) >= confirm_need) && (consistent || (hits_r == '0));

  // Evaluation steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      eval_r <= EVAL_IDLE;
      hits_r <= '0;
    end else begin
      case (eval_r)
        EVAL_IDLE: begin
          if (seg_last) begin
            eval_r <= EVAL_SPREAD;
          end
        end
        EVAL_SPREAD: begin
          eval_r <= EVAL_CLAMP;
        end
        EVAL_CLAMP: begin
          eval_r <= EVAL_DETECT;
        end
        EVAL_DETECT: begin
          eval_r <= EVAL_DECIDE;
        end
        EVAL_DECIDE: begin
          eval_r <= EVAL_SHIFT;
        end
        EVAL_SHIFT: begin
          eval_r <= EVAL_OFFSET;
        end
        EVAL_OFFSET: begin
          eval_r <= EVAL_DEVIATE;
        end
        EVAL_DEVIATE: begin
          eval_r <= EVAL_CHECK;
        end
        EVAL_CHECK: begin
          eval_r <= EVAL_NEXT;
          if (consistent) begin
            hits_r <= hits_r + 1'b1;
          end else begin
            hits_r <= HITS_W'(1);
          end
        end
        EVAL_NEXT: begin
          eval_r <= EVAL_IDLE;
        end
        default: begin
          eval_r <= EVAL_IDLE;
        end
      endcase
    end
  end

  // Segment peak and estimate
  always_ff @(posedge i_clk) begin
    if (seg_last) begin
      peak_qual_r   <= take_best || best_any_r;
      peak_count_r  <= take_best ? i_count : best_count_r;
      newest_count_r <= take_newest ? i_count : best_newest_count_r;
      newest_level_r <= take_newest ? i_level : best_newest_level_r;
      newest_old_r  <= take_newest ? i_old_level : best_newest_old_r;
      peak_score_r <= take_best ? i_score : best_score_r;
      newest_p_re_r <= take_newest ? i_p_re : best_newest_p_re_r;
      newest_p_im_r <= take_newest ? i_p_im : best_newest_p_im_r;
      newest_energy_r <= take_newest ? i_energy : best_newest_energy_r;
      newest_scale_r <= take_newest ? i_scale : best_newest_scale_r;
      peak_p_re_r   <= take_best ? i_p_re : best_p_re_r;
      peak_p_im_r   <= take_best ? i_p_im : best_p_im_r;
      peak_energy_r <= take_best ? i_energy : best_energy_r;
      peak_scale_r  <= take_best ? i_scale : best_scale_r;
    end
    // Suffix check and correction
    // Over a cyclic suffix the newest-sample score peaks about half a roll-off late, while
    // the boundary score does not. We take a suffix when the two peaks are an eighth of the
    // roll-off apart. With a window longer than the clean prefix the boundary peak is then
    // moved back by up to half the overhang, and otherwise the newest-sample peak by half
    // the roll-off and the difference of the leads. Where a wrong shift would cost a symbol
    // or the early bound, the peaks must also be a quarter roll-off apart and the delayed
    // energy must exceed the newest by a sixteenth of the roll-off in samples and by about
    // six standard deviations (dip^2 W >= 64 (-score), the score being -2 s^2 R'^2 and the
    // dip's variance 4 s^2 R'^2 / W). The margin is wide because the newest-sample peak
    // favours samples whose own energy happens to be low.
    if (eval_r == EVAL_SPREAD) begin
      spread_r <= newest_count_r - peak_count_r;
      level_diff_r <= $signed({1'b0, newest_old_r}) - $signed({1'b0, newest_level_r});
      shortfall_r <= peak_score_r[SQ_W] ? (SQ_W + 1)'(-peak_score_r) : '0;
    end
    if (eval_r == EVAL_CLAMP) begin
      if (spread_r[COUNT_W-1]) begin
        shift_r <= '0;
      end else if (spread_r > half_overhang_r) begin
        shift_r <= half_overhang_r;
      end else begin
        shift_r <= spread_r;
      end
      dip_r <= DIP_W'(level_diff_r) * $signed({1'b0, i_window});
      dip_floor_r <= $signed(DIP_W'(i_rolloff[PREFIX_W-1:4]) * DIP_W'(newest_level_r));
      dip_square_r <= (2 * RED_W + 2)'(level_diff_r * level_diff_r);
      noise_r <= POWER_W'(shortfall_r) << 6;
      wide_r <= !spread_r[COUNT_W-1] && (spread_r >= eighth_roll_r) && (eighth_roll_r != '0);
      wider_r <= !spread_r[COUNT_W-1] && (spread_r >= quarter_roll_r);
    end
    if (eval_r == EVAL_DETECT) begin
      dip_power_r <= POWER_W'(dip_square_r) * POWER_W'(i_window);
      dip_deep_r <= dip_r > dip_floor_r;
      centred_count_r <= peak_count_r - shift_r;
      unbiased_count_r <= newest_count_r - i_suffix_shift;
    end
    if (eval_r == EVAL_DECIDE) begin
      suffix_r <= wide_r && (overhang_any_r || shift_short_r
          || (wider_r && dip_deep_r && (dip_power_r >= noise_r)));
    end
    if (eval_r == EVAL_SHIFT) begin
      if (!suffix_r && stretched_r) begin
        peak_count_r  <= plain_count_r;
        peak_p_re_r   <= plain_p_re_r;
        peak_p_im_r   <= plain_p_im_r;
        peak_energy_r <= plain_energy_r;
        peak_scale_r  <= plain_scale_r;
      end else if (!suffix_r) begin
        peak_count_r  <= newest_count_r;
        peak_p_re_r   <= newest_p_re_r;
        peak_p_im_r   <= newest_p_im_r;
        peak_energy_r <= newest_energy_r;
        peak_scale_r  <= newest_scale_r;
      end else if (overhang_any_r) begin
        peak_count_r <= centred_count_r;
      end else begin
        peak_count_r <= unbiased_count_r;
      end
    end
    if (eval_r == EVAL_OFFSET) begin
      peak_offset_r <= peak_count_r - ref_count_r;
    end
    if (eval_r == EVAL_DEVIATE) begin
      deviation_r <= peak_offset_r - sample_count_t'(period_r);
    end
    // A consistent peak moves the estimate halfway from the last one, one period on, so the
    // jitter of single peaks averages out of the boundary
    if (eval_r == EVAL_CHECK) begin
      ref_count_r <= consistent ? peak_count_r - sample_count_t'($signed(deviation_r) >>> 1) :
          peak_count_r;
    end
  end

  // Sums of P and R over the consistent peaks
  // The angle of one peak is too noisy when the roll-off leaves a short window, so we add
  // P and R over the run of consistent peaks and report the angle and ratio of the sums.
  assign acc_count = consistent ? hits_r + 1'b1 : HITS_W'(1);

  always_comb begin
    angle_shift = SHIFT_W'(peak_scale_r) - SHIFT_W'(ANGLE_HEAD);
    for (int b = 0; b < HITS_W; b++) begin
      if (acc_count > HITS_W'(1 << b)) begin
        angle_shift = SHIFT_W'(peak_scale_r) - SHIFT_W'(ANGLE_HEAD) + SHIFT_W'(b + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (eval_r == EVAL_CHECK) begin
      acc_p_re_r <= (consistent ? acc_p_re_r : '0) + ACC_W'(peak_p_re_r);
      acc_p_im_r <= (consistent ? acc_p_im_r : '0) + ACC_W'(peak_p_im_r);
      acc_energy_r <= (consistent ? acc_energy_r : '0) + ACC_W'(peak_energy_r);
      angle_shift_r <= angle_shift;
    end
  end

  assign o_ref_count = ref_count_r;
  assign o_acc_p_re = acc_p_re_r;
  assign o_acc_p_im = acc_p_im_r;
  assign o_acc_energy = acc_energy_r;
  assign o_angle_shift = angle_shift_r;

  // The early tolerance takes an eighth of the roll-off
  logic unused_ok;
  assign unused_ok = &{1'b0, i_rolloff[2:0]};

`ifndef SYNTHESIS
  a_decide_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fail && o_accept));

  a_segment_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_last |-> eval_r == EVAL_IDLE);

  a_stretch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_stretch |-> !stretched_r && (eval_r == EVAL_IDLE));
`endif

endmodule
