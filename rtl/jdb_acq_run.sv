// Blind timing of one lag: runs of qualifying samples and the prefix they imply.
// A run starts with RISE_LEN qualifying samples after a live, non-qualifying one and ends
// after FALL_LEN non-qualifying ones. Its mark is the sum of its first and last counts, twice
// its middle. The spacing of two marks less the lag is snapped to the nearest candidate
// prefix, one candidate per cycle, and o_hit pulses when the snap is close and unambiguous
// and one of the two runs held a firm sample.
module jdb_acq_run
  import jdb_pkg::*;
#(
    parameter int LAG = N_MIN,
    parameter int RISE_LEN = 64,
    parameter int FALL_LEN = 16,
    parameter int CUT_TOL = 40,
    parameter int SNAP_TOL = 32,
    parameter int SNAP_MARGIN = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,
    input logic i_valid,
    input logic i_qual,
    input logic i_firm,
    input logic i_full,
    input logic i_live,
    input sample_count_t i_count,
    input logic [3:0] i_cand_count,
    input logic [CAND_MAX-1:0][PREFIX_W-1:0] i_cand_prefix,
    output logic o_hit,
    output logic [PREFIX_W-1:0] o_prefix
);

  localparam int STREAK_W = $clog2(RISE_LEN + 1);
  localparam int GAP_W = $clog2(FALL_LEN);
  localparam int HOLD_W = IDX_W;
  localparam int CAND_IDX_W = $clog2(CAND_MAX);
  localparam int SNAP_W = PREFIX_W + 1;
  localparam logic [HOLD_W-1:0] HOLD = HOLD_W'(LAG / 2);

  // Runs
  logic armed_r;
  logic armed_cut_r;
  logic run_cut_r;
  logic mark_cut_r;
  logic prev_cut_r;
  logic firm_r;
  logic mark_firm_r;
  logic prev_firm_r;
  logic older_firm_r;
  logic cut_reject;
  logic in_run_r;
  logic rise;
  logic fall;
  logic fall_r;
  logic have_mark_r;
  logic have_prev_r;
  logic have_older_r;
  logic [STREAK_W-1:0] streak_r;
  logic [HOLD_W-1:0] hold_r;
  logic [GAP_W-1:0] gap_r;
  sample_count_t gap_start_r;
  sample_count_t run_end;
  sample_count_t rise_r;
  sample_count_t length_r;
  sample_count_t length_prev_r;
  sample_count_t mark_r;
  sample_count_t mark_prev_r;
  sample_count_t mark_older_r;

  // Spacings
  logic spacing_valid_r;
  logic spacing_alt_r;
  sample_count_t spacing_r;
  sample_count_t spacing_long_r;

  // Snap
  logic snap_busy_r;
  logic snap_retry_r;
  logic snap_done_r;
  logic snap_range_r;
  logic snap_firm_r;
  logic [SNAP_W-1:0] snap_offset_r;
  logic [CAND_IDX_W:0] snap_idx_r;
  logic [SNAP_W-1:0] snap_err_r;
  logic [SNAP_W-1:0] snap_err2_r;
  logic [PREFIX_W-1:0] snap_best_r;
  logic snap_end;
  logic snap_pass_ok;
  logic snap_reload;
  logic snap_walk;
  logic snap_live;
  sample_count_t snap_spacing;
  logic [SNAP_W-1:0] snap_cand;
  logic [SNAP_W-1:0] snap_error;
  logic [SNAP_W-1:0] snap_tol;

  // Run edges
  // Data alone clears a low threshold now and then, but rarely for RISE_LEN samples, while a
  // prefix holds the metric up for well over that. The non-qualifying sample in front keeps
  // a window that fills inside a prefix from starting a run short of the true edge. A run is
  // timed from the first of its FALL_LEN closing samples, because under a long taper the
  // metric can dip for a few samples in mid-peak. After a firm run we wait half a symbol, so
  // the ragged tail of one peak counts once. A run that never got firm loads no hold, because
  // a weak run just ahead of a prefix would otherwise hide that prefix's own run. A run armed
  // inside the fill still loads it, so that the cut-run reject below meets the next peak and
  // not a fragment of the cut one.
  assign rise = i_valid && i_qual && armed_r && !in_run_r && (streak_r == STREAK_W'(RISE_LEN - 1))
      && (hold_r == '0);
  assign fall = i_valid && !i_qual && in_run_r && (gap_r == GAP_W'(FALL_LEN - 1));
  assign run_end = (gap_r == '0) ? i_count : gap_start_r;

  // Until the first run, every qualifying sample outside a run reloads the hold, so the
  // ragged tail of a peak cut by the fill cannot start a run either.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      armed_r <= 1'b0;
      armed_cut_r <= 1'b0;
      in_run_r <= 1'b0;
      have_mark_r <= 1'b0;
      have_prev_r <= 1'b0;
      have_older_r <= 1'b0;
      fall_r <= 1'b0;
      spacing_valid_r <= 1'b0;
      streak_r <= '0;
      hold_r <= '0;
      gap_r <= '0;
    end else begin
      fall_r <= fall;
      spacing_valid_r <= fall_r && have_prev_r && !cut_reject;
      if (cut_reject) begin
        have_prev_r  <= 1'b0;
        have_older_r <= 1'b0;
      end
      if (i_valid) begin
        if (!i_qual) begin
          armed_r <= i_live;
          armed_cut_r <= !i_full;
          streak_r <= '0;
        end else if (armed_r && (streak_r != STREAK_W'(RISE_LEN))) begin
          streak_r <= streak_r + 1'b1;
        end

        if (i_qual || !in_run_r || fall) begin
          gap_r <= '0;
        end else begin
          gap_r <= gap_r + 1'b1;
        end

        if (rise) begin
          in_run_r <= 1'b1;
        end else if (fall) begin
          in_run_r <= 1'b0;
          have_mark_r <= 1'b1;
          have_prev_r <= have_mark_r;
          have_older_r <= have_prev_r;
        end

        if (fall && (firm_r || run_cut_r)) begin
          hold_r <= HOLD;
        end else if (i_qual && !armed_r && !have_mark_r) begin
          hold_r <= HOLD;
        end else if (hold_r != '0) begin
          hold_r <= hold_r - 1'b1;
        end
      end
    end
  end

  // Runs armed inside the fill
  // The lag line fills with zero products, so a run can be armed where the window is not yet
  // full of real products. That saves a symbol when a prefix starts just after the entry
  // into search. But when the entry falls inside a prefix, the run that follows is cut at
  // its start and its middle comes late. We drop such a run when it is shorter than the next
  // one by more than CUT_TOL and a sixteenth of that length.
  assign cut_reject = fall_r && have_prev_r && prev_cut_r
      && ((length_prev_r + sample_count_t'(CUT_TOL) + (length_r >> 4)) < length_r);

  // Firm runs
  // In 8K the scattered pilots repeat every N/8 samples up to a phase, so lag 4,096 sees
  // |P|/R of about 0.3 over much of every symbol. With the threshold at 0.25 that gives
  // runs of a few hundred samples whose spacing can snap to a 4K prefix, and the false hit
  // then costs a failed refine segment and a new blind pass. A pilot run peaks below 0.6 and
  // a prefix run near 1, so a pair is only snapped when one of its runs reached |P|/R of
  // 0.61 (i_firm). One is enough, because under a long taper the peak can dip in the middle
  // and leave a short fragment of a true run that never gets there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      firm_r <= 1'b0;
      mark_firm_r <= 1'b0;
      prev_firm_r <= 1'b0;
      older_firm_r <= 1'b0;
    end else if (i_valid) begin
      if (!i_qual && !in_run_r) begin
        firm_r <= 1'b0;
      end else if (i_qual && i_firm) begin
        firm_r <= 1'b1;
      end
      if (fall) begin
        mark_firm_r  <= firm_r;
        prev_firm_r  <= mark_firm_r;
        older_firm_r <= prev_firm_r;
      end
    end
  end

  // Spacings to the last two runs, so one false run between two true ones costs nothing
  always_ff @(posedge i_clk) begin
    if (rise) begin
      rise_r <= i_count;
    end
    if (i_valid && !i_qual && (gap_r == '0)) begin
      gap_start_r <= i_count;
    end
    if (fall) begin
      mark_r <= rise_r + run_end;
      mark_prev_r <= mark_r;
      mark_older_r <= mark_prev_r;
      length_r <= run_end - rise_r;
      length_prev_r <= length_r;
    end
    if (fall_r) begin
      spacing_r <= (mark_r - mark_prev_r) >> 1;
      spacing_long_r <= (mark_r - mark_older_r) >> 1;
    end
  end

  // Cut marks of the last runs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_cut_r <= 1'b0;
      mark_cut_r <= 1'b0;
      prev_cut_r <= 1'b0;
      spacing_alt_r <= 1'b0;
    end else begin
      if (rise) begin
        run_cut_r <= armed_cut_r;
      end
      if (fall) begin
        mark_cut_r <= run_cut_r;
        prev_cut_r <= mark_cut_r;
      end
      if (fall_r) begin
        spacing_alt_r <= have_older_r;
      end
    end
  end

  // Snap control
  // When the spacing to the last run misses, the spacing to the run before it is tried.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      snap_busy_r  <= 1'b0;
      snap_retry_r <= 1'b0;
      snap_done_r  <= 1'b0;
    end else begin
      snap_done_r <= 1'b0;
      if (spacing_valid_r) begin
        snap_busy_r  <= 1'b1;
        snap_retry_r <= spacing_alt_r;
      end else if (snap_reload) begin
        snap_retry_r <= 1'b0;
      end else if (snap_end) begin
        snap_busy_r <= 1'b0;
        snap_done_r <= 1'b1;
      end
    end
  end

  // Candidate compare
  assign snap_cand = SNAP_W'(i_cand_prefix[snap_idx_r[CAND_IDX_W-1:0]]);
  assign snap_error = (snap_offset_r >= snap_cand) ? snap_offset_r - snap_cand
      : snap_cand - snap_offset_r;
  assign snap_walk = snap_busy_r && (snap_idx_r < (CAND_IDX_W + 1)'(i_cand_count))
      && (snap_idx_r < (CAND_IDX_W + 1)'(CAND_MAX));
  assign snap_live = snap_walk && (snap_cand != '0);

  assign snap_end = snap_busy_r && !snap_walk;

  // Longer prefixes get a wider tolerance, since their long tapers time runs less exactly.
  // A spacing about as close to a second candidate is not taken, because one of the two
  // runs was then timed badly. A repeat of the best candidate is no second candidate, and
  // a zero entry is no candidate at all.
  assign snap_tol = SNAP_W'(SNAP_TOL) + SNAP_W'(snap_best_r >> 4);
  assign snap_pass_ok = snap_range_r && snap_firm_r && (snap_err_r <= snap_tol)
      && ((snap_err_r + SNAP_W'(SNAP_MARGIN)) <= snap_err2_r);
  assign snap_reload = snap_end && snap_retry_r && !snap_pass_ok;
  assign snap_spacing = (snap_reload ? spacing_long_r : spacing_r) - sample_count_t'(LAG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_range_r <= 1'b0;
      snap_firm_r  <= 1'b0;
      snap_idx_r   <= '0;
    end else if (spacing_valid_r || snap_reload) begin
      snap_range_r <= (snap_spacing < sample_count_t'(1 << (SNAP_W - 1)));
      snap_firm_r  <= mark_firm_r || (snap_reload ? older_firm_r : prev_firm_r);
      snap_idx_r   <= '0;
    end else if (snap_busy_r) begin
      snap_idx_r <= snap_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (spacing_valid_r || snap_reload) begin
      snap_offset_r <= SNAP_W'(snap_spacing);
      snap_err_r <= '1;
      snap_err2_r <= '1;
      snap_best_r <= '0;
    end else if (snap_busy_r) begin
      if (snap_live && (snap_error < snap_err_r)) begin
        snap_err_r  <= snap_error;
        snap_err2_r <= snap_err_r;
        snap_best_r <= snap_cand[PREFIX_W-1:0];
      end else if (snap_live && (snap_error < snap_err2_r)
          && (snap_cand[PREFIX_W-1:0] != snap_best_r)) begin
        snap_err2_r <= snap_error;
      end
    end
  end

  assign o_hit = snap_done_r && snap_pass_ok;
  assign o_prefix = snap_best_r;

`ifndef SYNTHESIS
  a_rise_outside_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise |-> !in_run_r);

  a_snap_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snap_busy_r |-> snap_idx_r <= (CAND_IDX_W + 1)'(CAND_MAX));

  a_hit_after_snap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit |-> !snap_busy_r);

  a_gap_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gap_r != '0) |-> in_run_r);

  a_streak_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) streak_r <= STREAK_W'(RISE_LEN));
`endif

endmodule
