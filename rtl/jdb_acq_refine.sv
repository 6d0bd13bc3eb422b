// Refine pass of the acquisition: the boundary from the running maxima of three scores over
// one segment per symbol. Without a cyclic suffix we take the later of the newest-sample and
// coherence peaks, and over a suffix the coherence or boundary-score peak (i_suffix_coh) moved
// back by i_suffix_shift. A peak within REFINE_TOL of its expected place is consistent, moves
// the estimate halfway towards itself and adds its P and R to the sums for the report. After a
// blind hit, the first peak that misses snaps its spacing to the candidate prefixes, and a
// different candidate replaces the blind one (o_resnap).
module jdb_acq_refine
  import jdb_pkg::*;
  import jdb_acq_pkg::*;
#(
    parameter int REFINE_TOL = 32,
    parameter int SNAP_TOL = 16,
    parameter int PREFIX_LIMIT = 1024,
    parameter int SETTLE = 7,
    parameter int HITS_W = 4,
    parameter int ANGLE_HEAD = 2,
    localparam int ACC_W = ACQ_SUM_W + HITS_W,
    localparam int SHIFT_W = ACQ_SCALE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,
    input fft_mode_e i_mode,
    input logic [PREFIX_W-1:0] i_prefix,
    input logic [PREFIX_W-1:0] i_rolloff,
    input sample_count_t i_suffix_shift,
    input logic i_suffix_coh,
    input logic [3:0] i_confirm,
    input logic i_blind_found,
    input logic [3:0] i_cand_count,
    input logic [CAND_MAX-1:0][PREFIX_W-1:0] i_cand_prefix,
    input logic [PREFIX_W-1:0] i_window,
    input logic i_valid,
    input sample_count_t i_count,
    input logic i_full,
    input logic i_qual,
    input logic i_strong,
    input acq_score_t i_score,
    input acq_score_t i_newest_score,
    input acq_score_t i_coh_score,
    input logic signed [ACQ_SUM_W-1:0] i_p_re,
    input logic signed [ACQ_SUM_W-1:0] i_p_im,
    input logic [ACQ_SUM_W-1:0] i_energy,
    input logic [ACQ_SCALE_W-1:0] i_scale,
    output logic o_fail,
    output logic o_accept,
    output logic o_resnap,
    output logic [PREFIX_W-1:0] o_resnap_prefix,
    output sample_count_t o_ref_count,
    output logic signed [ACC_W-1:0] o_acc_p_re,
    output logic signed [ACC_W-1:0] o_acc_p_im,
    output logic [ACC_W-1:0] o_acc_energy,
    output logic [SHIFT_W-1:0] o_angle_shift
);

  localparam int PERIOD_W = IDX_W + 1;
  localparam int CAND_IDX_W = $clog2(CAND_MAX);
  localparam int SETTLE_W = $clog2(SETTLE + 1);
  localparam int STRETCH_TAIL = 8;
  localparam sample_count_t WIDE_4K = sample_count_t'(N_MIN + PREFIX_LIMIT + REFINE_TOL);
  localparam sample_count_t WIDE_8K = sample_count_t'(N_MAX + PREFIX_LIMIT + REFINE_TOL);

  typedef enum logic [3:0] {
    EVAL_IDLE    = 4'd0,
    EVAL_SPREAD  = 4'd1,
    EVAL_DECIDE  = 4'd2,
    EVAL_SHIFT   = 4'd3,
    EVAL_OFFSET  = 4'd4,
    EVAL_DEVIATE = 4'd5,
    EVAL_CHECK   = 4'd6,
    EVAL_NEXT    = 4'd7,
    EVAL_SNAP    = 4'd8,
    EVAL_SETTLE  = 4'd9,
    EVAL_MOVE    = 4'd10,
    EVAL_TURN    = 4'd11
  } eval_state_e;

  // Segments
  logic [PERIOD_W-1:0] period_r;
  sample_count_t early_tol_r;
  sample_count_t span_r;
  sample_count_t seg_lead_r;
  sample_count_t seg_lag_r;
  sample_count_t seg_far_lag_r;
  sample_count_t suffix_reach_r;
  sample_count_t eighth_roll_r;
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
  sample_count_t run_spread_r;
  sample_count_t run_coh_gap_r;
  logic suffix_seen_r;
  logic seg_early_end;
  logic seg_at_end;
  logic seg_stretch;
  sample_count_t seg_ahead;
  logic seg_in;
  logic seg_last;
  logic seg_widen;
  logic widen_armed_r;
  sample_count_t seg_wide_r;

  // Running maxima
  logic best_any_r;
  acq_peak_t [PEAK_KINDS-1:0] sample_peak;
  acq_peak_t [PEAK_KINDS-1:0] best_r;
  acq_peak_t [PEAK_KINDS-1:0] seg_best;
  logic [PEAK_KINDS-1:0] take;

  // Peak evaluation
  eval_state_e eval_r;
  logic peak_qual_r;
  acq_peak_t peak_r;
  acq_peak_t newest_r;
  acq_peak_t coh_r;
  sample_count_t spread_r;
  sample_count_t coh_gap_r;
  sample_count_t sixteenth_roll_r;
  logic suffix_r;
  logic newest_later_r;
  sample_count_t ref_count_r;
  sample_count_t peak_offset_r;
  sample_count_t deviation_r;
  logic [HITS_W-1:0] hits_r;
  logic [HITS_W-1:0] confirm_need;
  logic consistent;

  // The same peak under the other suffix decision
  acq_peak_t other_r;
  sample_count_t other_offset_r;
  sample_count_t other_deviation_r;
  sample_count_t suffix_gap_r;
  logic first_check_r;
  logic turn_try;

  // Prefix snap of the peak spacing
  logic snap_try;
  logic snap_tried_r;
  logic snap_walk;
  logic snap_live;
  logic snap_end;
  logic snap_take;
  logic suffix_prev_r;
  logic [CAND_IDX_W:0] snap_idx_r;
  sample_count_t snap_spacing;
  logic snap_range_r;
  logic [PREFIX_W:0] snap_offset_r;
  logic [PREFIX_W:0] snap_cand;
  logic [PREFIX_W:0] snap_error;
  logic [PREFIX_W:0] snap_err_r;
  logic [PREFIX_W-1:0] snap_best_r;
  logic [SETTLE_W-1:0] settle_r;
  sample_count_t old_shift_r;
  logic [PREFIX_W-1:0] old_window_r;
  sample_count_t move_r;
  sample_count_t shift_change_r;
  logic [PREFIX_W:0] clean_len;
  logic [PREFIX_W:0] plateau;
  logic signed [PREFIX_W+1:0] window_change;
  logic signed [PREFIX_W+1:0] window_move_r;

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
    suffix_reach_r <= sample_count_t'(i_rolloff[PREFIX_W-1:1])
        + sample_count_t'(i_rolloff[PREFIX_W-1:3]);
    eighth_roll_r <= sample_count_t'(i_rolloff[PREFIX_W-1:3]);
    sixteenth_roll_r <= sample_count_t'(i_rolloff[PREFIX_W-1:4]);
  end

  // Segment membership
  // Only samples with |P|/R of at least 0.71 compete, because the scores of plain data are
  // near zero wherever the sample energy dips, as inside a tapered prefix, and would beat a
  // true peak there. Later segments run from REFINE_TOL beyond the early tolerance before the
  // next expected peak to REFINE_TOL after it, because the peak slides early far more than
  // late, and a segment that started right after the last peak would see its falling edge.
  // A segment is stretched once when the newest-sample score still rises over its last
  // STRETCH_TAIL samples, so that its peak over a suffix falls inside, and it then ends as
  // soon as the peaks so far show a suffix.
  assign seg_ahead = i_count - seg_start_r;
  assign near_ahead = best_r[PEAK_NEWEST].count - seg_near_r;
  assign seg_in = i_valid && i_full && fresh_r
      && (!seg_open_r || seg_end_valid_r || (seg_wait_r && !seg_ahead[COUNT_W-1]));
  assign seg_at_end = seg_in && seg_open_r && (i_count == seg_end_r);
  assign seg_stretch = seg_at_end && stretch_armed_r
      && (take[PEAK_NEWEST] || (best_any_r && !near_ahead[COUNT_W-1]));
  assign seg_early_end = seg_in && seg_open_r && stretched_r && suffix_seen_r;
  assign seg_widen = seg_at_end && widen_armed_r && i_blind_found && !best_any_r
      && !take[PEAK_BOUNDARY];
  assign seg_last = (seg_at_end && !seg_stretch && !seg_widen) || seg_early_end;

  // The three scores of this sample, each with its sums, against the running maxima
  always_comb begin
    for (int k = 0; k < PEAK_KINDS; k++) begin
      sample_peak[k].count  = i_count;
      sample_peak[k].p_re   = i_p_re;
      sample_peak[k].p_im   = i_p_im;
      sample_peak[k].energy = i_energy;
      sample_peak[k].scale  = i_scale;
    end
    sample_peak[PEAK_BOUNDARY].score = i_score;
    sample_peak[PEAK_NEWEST].score = i_newest_score;
    sample_peak[PEAK_COH].score = i_coh_score;
    for (int k = 0; k < PEAK_KINDS; k++) begin
      take[k] = i_qual && i_strong && (!best_any_r || (sample_peak[k].score > best_r[k].score));
      seg_best[k] = take[k] ? sample_peak[k] : best_r[k];
    end
  end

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
      widen_armed_r <= 1'b0;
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
        end else if (take[PEAK_BOUNDARY]) begin
          best_any_r <= 1'b1;
        end
      end
      if (eval_r == EVAL_NEXT) begin
        seg_wait_r <= 1'b1;
        stretch_armed_r <= 1'b1;
        stretched_r <= 1'b0;
        widen_armed_r <= (i_prefix < PREFIX_W'(PREFIX_LIMIT));
      end else if (seg_widen) begin
        widen_armed_r <= 1'b0;
      end else if (seg_stretch) begin
        stretch_armed_r <= 1'b0;
        stretched_r <= 1'b1;
      end
    end
  end

  // Suffix test on the peaks so far, the same as the evaluation's but two cycles behind
  always_ff @(posedge i_clk) begin
    run_spread_r <= best_r[PEAK_NEWEST].count - best_r[PEAK_BOUNDARY].count;
    run_coh_gap_r <= best_r[PEAK_NEWEST].count - best_r[PEAK_COH].count;
    suffix_seen_r <= best_any_r && (eighth_roll_r != '0)
        && !run_spread_r[COUNT_W-1] && (run_spread_r >= eighth_roll_r)
        && !run_coh_gap_r[COUNT_W-1] && (run_coh_gap_r >= sixteenth_roll_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_start_r <= '0;
      seg_end_r   <= '0;
      seg_near_r  <= '0;
      seg_far_r   <= '0;
      seg_wide_r  <= '0;
    end else if (i_active && seg_in && !seg_open_r) begin
      seg_end_r <= i_count + sample_count_t'(period_r) - 1'b1;
    end else if (eval_r == EVAL_NEXT) begin
      seg_start_r <= ref_count_r + seg_lead_r;
      seg_end_r   <= ref_count_r + seg_lag_r;
      seg_near_r  <= ref_count_r + seg_lag_r - sample_count_t'(STRETCH_TAIL);
      seg_far_r   <= ref_count_r + seg_far_lag_r;
      seg_wide_r  <= ref_count_r + ((i_mode == FFT_8K) ? WIDE_8K : WIDE_4K);
    end else if (seg_widen) begin
      seg_end_r  <= seg_wide_r;
      seg_near_r <= seg_wide_r - sample_count_t'(STRETCH_TAIL);
      seg_far_r  <= seg_wide_r + suffix_reach_r;
    end else if (seg_stretch) begin
      seg_end_r <= seg_far_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_in) begin
      best_r <= seg_best;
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

  // Suffix decision turned
  // With echoes deep in the prefix the newest-sample peak can trail the boundary-score peak
  // by about the suffix test's bar, so the test goes either way from segment to segment and
  // the taken peak jumps by the suffix shift. Two such peaks can agree under one decision and
  // still miss each other by more than the tolerance. When the decision differs from the peak
  // before, we compare both peaks in their suffix form, which is the earlier one: a peak
  // without a suffix is moved to its suffix form, and after a peak without a suffix the
  // estimate is moved back by that peak's gap between the two forms (suffix_gap_r).
  assign turn_try = (eval_r == EVAL_CHECK) && first_check_r && peak_qual_r && (hits_r != '0)
      && !consistent && (suffix_r != suffix_prev_r)
      && (other_deviation_r + early_tol_r <= span_r);

  // Prefix snap after a blind hit
  // Two runs timed 20 samples off can snap the blind spacing to the neighbouring candidate,
  // 64 samples away, and every refine peak then misses its place by that much. The spacing
  // of two refine peaks is far more exact, so a peak that misses is snapped again, one
  // candidate per cycle, and a near candidate other than the blind one replaces it. The snap
  // is refused when the suffix test of the peak went the other way from the peak before,
  // because at 17 dB a failed suffix test hands over the newest-sample peak up to half a
  // roll-off late, which with the 192 prefix can pass for a step to 256.
  assign snap_try = (eval_r == EVAL_CHECK) && peak_qual_r && (hits_r != '0) && !consistent
      && !turn_try && i_blind_found && !snap_tried_r;
  assign snap_cand = (PREFIX_W + 1)'(i_cand_prefix[snap_idx_r[CAND_IDX_W-1:0]]);
  assign snap_spacing = peak_offset_r - sample_count_t'(period_r) + sample_count_t'(i_prefix);
  assign snap_error = (snap_offset_r >= snap_cand) ? snap_offset_r - snap_cand
      : snap_cand - snap_offset_r;
  assign snap_walk = (snap_idx_r < (CAND_IDX_W + 1)'(i_cand_count))
      && (snap_idx_r < (CAND_IDX_W + 1)'(CAND_MAX));
  assign snap_live = snap_walk && (snap_cand != '0);
  assign snap_end = (eval_r == EVAL_SNAP) && !snap_walk;
  assign snap_take = snap_end && snap_range_r
      && (snap_err_r <= (PREFIX_W + 1)'(SNAP_TOL) + (PREFIX_W + 1)'(snap_best_r[PREFIX_W-1:5]))
      && (snap_best_r != i_prefix) && (suffix_r == suffix_prev_r);
  assign o_resnap = snap_take;
  assign o_resnap_prefix = snap_best_r;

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
          if (turn_try) begin
            eval_r <= EVAL_TURN;
          end else if (snap_try) begin
            eval_r <= EVAL_SNAP;
          end else begin
            eval_r <= EVAL_NEXT;
            if (consistent) begin
              hits_r <= hits_r + 1'b1;
            end else begin
              hits_r <= HITS_W'(1);
            end
          end
        end
        EVAL_SNAP: begin
          if (snap_take) begin
            eval_r <= EVAL_SETTLE;
          end else if (snap_end) begin
            eval_r <= EVAL_CHECK;
          end
        end
        EVAL_SETTLE: begin
          if (settle_r == '0) begin
            eval_r <= EVAL_MOVE;
          end
        end
        EVAL_MOVE: begin
          eval_r <= EVAL_CHECK;
        end
        EVAL_TURN: begin
          eval_r <= EVAL_CHECK;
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

  // Snap search, and the move of the estimate to the new prefix
  // The peaks so far were taken with the window and suffix lead of the blind prefix. Without
  // a suffix the peak sits at the symbol end whatever the window. Over a suffix it lies half
  // the overhang past it, so the estimate moves by the change of the suffix shift less half
  // the change of the window once the registers of the new prefix have settled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      snap_tried_r <= 1'b0;
    end else if (snap_try) begin
      snap_tried_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_range_r <= 1'b0;
      snap_idx_r   <= '0;
    end else if (snap_try) begin
      snap_range_r <= (snap_spacing < sample_count_t'(1 << PREFIX_W));
      snap_idx_r   <= '0;
    end else if (eval_r == EVAL_SNAP) begin
      snap_idx_r <= snap_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (snap_take) begin
      settle_r <= SETTLE_W'(SETTLE);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snap_try) begin
      snap_offset_r <= snap_spacing[PREFIX_W:0];
      snap_err_r <= '1;
      snap_best_r <= '0;
    end else if ((eval_r == EVAL_SNAP) && snap_live && (snap_error < snap_err_r)) begin
      snap_err_r  <= snap_error;
      snap_best_r <= snap_cand[PREFIX_W-1:0];
    end
    if (snap_take) begin
      old_shift_r  <= i_suffix_shift;
      old_window_r <= i_window;
    end
    shift_change_r <= old_shift_r - i_suffix_shift;
    window_move_r  <= (window_change >>> 1) + $signed({2'b00, plateau[PREFIX_W:1]});
    if ((eval_r == EVAL_SETTLE) && (settle_r == '0)) begin
      move_r <= suffix_r ? shift_change_r - sample_count_t'(window_move_r) : '0;
    end
  end

  // A window shorter than the new clean prefix fits inside it at several places, and the
  // score is flat over them. The estimate then takes the earliest of them, since a late
  // boundary costs more than an early one.
  assign clean_len = {1'b0, i_prefix} - {1'b0, i_rolloff};
  assign plateau = (!clean_len[PREFIX_W] && (clean_len > {1'b0, old_window_r}))
      ? clean_len - {1'b0, old_window_r} : '0;
  assign window_change = $signed({2'b00, old_window_r}) - $signed({2'b00, i_window});

  function automatic acq_peak_t move_back(input acq_peak_t peak, input sample_count_t shift);
    acq_peak_t moved;
    moved = peak;
    moved.count = peak.count - shift;
    return moved;
  endfunction

  // Segment peak and estimate
  always_ff @(posedge i_clk) begin
    if (seg_last) begin
      peak_r <= seg_best[PEAK_BOUNDARY];
      newest_r <= seg_best[PEAK_NEWEST];
      coh_r <= seg_best[PEAK_COH];
    end
    if (eval_r == EVAL_SPREAD) begin
      spread_r  <= newest_r.count - peak_r.count;
      coh_gap_r <= newest_r.count - coh_r.count;
    end
    if (eval_r == EVAL_SHIFT) begin
      if (suffix_r && i_suffix_coh) begin
        peak_r <= move_back(coh_r, i_suffix_shift);
      end else if (suffix_r) begin
        peak_r <= move_back(peak_r, i_suffix_shift);
      end else if (newest_later_r) begin
        peak_r <= newest_r;
      end else begin
        peak_r <= coh_r;
      end
      if (!suffix_r && i_suffix_coh) begin
        other_r <= move_back(coh_r, i_suffix_shift);
      end else if (!suffix_r) begin
        other_r <= move_back(peak_r, i_suffix_shift);
      end else if (newest_later_r) begin
        other_r <= newest_r;
      end else begin
        other_r <= coh_r;
      end
    end
    if (eval_r == EVAL_OFFSET) begin
      peak_offset_r <= peak_r.count - ref_count_r;
      if (suffix_r) begin
        other_offset_r <= peak_r.count - ref_count_r + suffix_gap_r;
      end else begin
        other_offset_r <= other_r.count - ref_count_r;
      end
    end
    if ((eval_r == EVAL_DEVIATE) || (eval_r == EVAL_MOVE)) begin
      deviation_r <= peak_offset_r - sample_count_t'(period_r);
    end
    if (eval_r == EVAL_DEVIATE) begin
      other_deviation_r <= other_offset_r - sample_count_t'(period_r);
    end
    if (eval_r == EVAL_MOVE) begin
      peak_r <= move_back(peak_r, -move_r);
    end
    if (eval_r == EVAL_TURN) begin
      deviation_r <= other_deviation_r;
      if (!suffix_r) begin
        peak_r <= other_r;
      end
    end
  end

  // Peak flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_qual_r <= 1'b0;
      suffix_r <= 1'b0;
      newest_later_r <= 1'b0;
      first_check_r <= 1'b0;
    end else begin
      if (seg_last) begin
        peak_qual_r <= take[PEAK_BOUNDARY] || best_any_r;
      end
      // Suffix check
      // Without a suffix all three scores peak at the end of the clean prefix. Noise in R Q
      // pulls the coherence peak early into the taper, where Q dips, and echoes pull the
      // newest-sample peak early, so we take the later of the two. Over a suffix the
      // newest-sample score keeps rising for about half the roll-off, while the boundary score
      // falls on both sides of the clean prefix. The newest-sample peak must then lead the
      // boundary peak by an eighth and the coherence peak by a sixteenth of the roll-off. The
      // second test keeps a boundary peak pulled early by noise from passing for a suffix.
      if (eval_r == EVAL_DECIDE) begin
        suffix_r <= !spread_r[COUNT_W-1] && (spread_r >= eighth_roll_r) && (eighth_roll_r != '0)
            && !coh_gap_r[COUNT_W-1] && (coh_gap_r >= sixteenth_roll_r);
        newest_later_r <= !coh_gap_r[COUNT_W-1];
      end
      if (eval_r == EVAL_TURN) begin
        suffix_r <= 1'b1;
      end
      first_check_r <= (eval_r == EVAL_DEVIATE);
    end
  end

  // A consistent peak moves the estimate halfway from the last one, one period on, so the
  // jitter of single peaks averages out of the boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r   <= '0;
      suffix_prev_r <= 1'b0;
    end else if (eval_r == EVAL_MOVE) begin
      ref_count_r <= ref_count_r + move_r;
    end else if ((eval_r == EVAL_TURN) && suffix_r) begin
      ref_count_r <= ref_count_r - suffix_gap_r;
    end else if ((eval_r == EVAL_CHECK) && !snap_try && !turn_try) begin
      if (consistent) begin
        ref_count_r <= peak_r.count - sample_count_t'($signed(deviation_r) >>> 1);
      end else begin
        ref_count_r <= peak_r.count;
      end
      suffix_prev_r <= suffix_r;
    end
  end

  // Sums of P and R over the consistent peaks
  // The angle of one peak is too noisy when the roll-off leaves a short window, so we add
  // P and R over the run of consistent peaks and report the angle and ratio of the sums.
  assign acc_count = consistent ? hits_r + 1'b1 : HITS_W'(1);

  always_comb begin
    angle_shift = SHIFT_W'(peak_r.scale) - SHIFT_W'(ANGLE_HEAD);
    for (int b = 0; b < HITS_W; b++) begin
      if (acc_count > HITS_W'(1 << b)) begin
        angle_shift = SHIFT_W'(peak_r.scale) - SHIFT_W'(ANGLE_HEAD) + SHIFT_W'(b + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((eval_r == EVAL_CHECK) && !snap_try && !turn_try) begin
      suffix_gap_r <= peak_r.count - other_r.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((eval_r == EVAL_CHECK) && !snap_try && !turn_try) begin
      acc_p_re_r <= (consistent ? acc_p_re_r : '0) + ACC_W'(peak_r.p_re);
      acc_p_im_r <= (consistent ? acc_p_im_r : '0) + ACC_W'(peak_r.p_im);
      acc_energy_r <= (consistent ? acc_energy_r : '0) + ACC_W'(peak_r.energy);
      angle_shift_r <= angle_shift;
    end
  end

  assign o_ref_count = ref_count_r;
  assign o_acc_p_re = acc_p_re_r;
  assign o_acc_p_im = acc_p_im_r;
  assign o_acc_energy = acc_energy_r;
  assign o_angle_shift = angle_shift_r;

  // The roll-off is used from an eighth up, and the scores of the segment peaks are not
  // read after the running maxima
  logic unused_ok;
  assign unused_ok = &{
    1'b0, i_rolloff[2:0], peak_r.score, newest_r.score, coh_r.score, other_r.score, plateau[0]
  };

`ifndef SYNTHESIS
  a_decide_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fail && o_accept));

  a_segment_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_last |-> eval_r == EVAL_IDLE);

  a_stretch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_stretch |-> eval_r == EVAL_IDLE);

  a_stretch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_stretch |=> !stretch_armed_r);

  a_widen_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_widen |-> (eval_r == EVAL_IDLE) && !seg_stretch);

  a_resnap_after_blind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resnap |-> i_blind_found && (eval_r == EVAL_SNAP) && (o_resnap_prefix != i_prefix));

  a_resnap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resnap |-> snap_tried_r);

  a_turn_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (eval_r == EVAL_TURN) && i_active |=> consistent && suffix_r);
`endif

endmodule
