// Blind acquisition of FFT size, prefix length, symbol boundary and fractional carrier offset.
// The correlator gives both lags' prefix correlations P and the window energy R for every
// sample, and a sample qualifies when |P|/R clears the threshold. The blind pass times each
// lag's sustained runs of qualifying samples, snaps the spacing of two runs less N to the
// nearest candidate prefix, and the refine pass then correlates over the prefix less the
// roll-off and takes the running maximum of |P|^2 - R^2 once per symbol to place the
// boundary. The carrier offset is the angle of P summed over the confirmed peaks.
module jdb_acq
  import jdb_pkg::*;
#(
    parameter int BLIND_WINDOW = 128,
    parameter int MIN_WINDOW = 48,
    parameter int SNAP_TOL = 32,
    parameter int REFINE_TOL = 32,
    parameter int RISE_LEN = 64,
    parameter int BOUNDARY_LEAD = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input iq16_t i_sample,
    input chan_state_e i_state,
    input live_cfg_t i_live,
    input bank_cfg_t i_cfg,
    output logic o_found,
    output acq_result_t o_result,
    output logic o_mismatch
);

  localparam int SUM_W = 26;
  localparam int RED_W = 16;
  localparam int SQ_W = 2 * RED_W;
  localparam int ANGLE_IN_W = 18;
  localparam int WIN_MAX = 1024;
  localparam int SUM_SCALE_W = $clog2($clog2(WIN_MAX) + 1);
  localparam int SCALE_MAX = $clog2(WIN_MAX);
  localparam int ANGLE_HEAD = ANGLE_IN_W - RED_W;
  localparam int RECIP_W = 32;
  localparam int STREAK_W = $clog2(RISE_LEN + 1);
  localparam int PERIOD_W = IDX_W + 1;
  localparam int CAND_IDX_W = $clog2(CAND_MAX);
  localparam int SNAP_W = PREFIX_W + 1;
  localparam int HOLD_W = IDX_W;
  localparam int HITS_W = 4;
  localparam int EXP_W = 6;
  localparam int MAG_PROD_W = 2 * ANGLE_IN_W;
  localparam int METRIC_W = 16;
  localparam int LAGS = 2;
  localparam int ACC_W = SUM_W + HITS_W;
  localparam int SHIFT_W = SUM_SCALE_W + 1;
  localparam int SHIFT_MAX = SCALE_MAX + HITS_W - ANGLE_HEAD;
  localparam int METRIC_LEFT = SHIFT_MAX - 1;
  localparam int SCALED_W = MAG_PROD_W + METRIC_LEFT;

  typedef enum logic [2:0] {
    ACQ_IDLE = 3'd0,
    ACQ_BLIND = 3'd1,
    ACQ_REFINE_START = 3'd2,
    ACQ_REFINE = 3'd3,
    ACQ_REPORT = 3'd4,
    ACQ_METRIC = 3'd5,
    ACQ_FOUND = 3'd6
  } acq_state_e;

  typedef enum logic [2:0] {
    EVAL_IDLE    = 3'd0,
    EVAL_OFFSET  = 3'd1,
    EVAL_DEVIATE = 3'd2,
    EVAL_CHECK   = 3'd3,
    EVAL_NEXT    = 3'd4
  } eval_state_e;

  acq_state_e state_r;
  acq_state_e state_nxt;
  logic searching;
  sample_count_t count_r;

  // Correlator
  logic corr_restart;
  logic [PREFIX_W-1:0] window_r;
  logic c_valid;
  sample_count_t c_count;
  logic c_full4;
  logic c_full8;
  logic signed [SUM_W-1:0] c_p4_re;
  logic signed [SUM_W-1:0] c_p4_im;
  logic signed [SUM_W-1:0] c_p8_re;
  logic signed [SUM_W-1:0] c_p8_im;
  logic [SUM_W-1:0] c_energy;
  logic [SUM_SCALE_W-1:0] c_scale;

  // Metric pipeline
  fft_mode_e lag_r;
  logic s_valid_r;
  logic signed [RED_W-1:0] s_p4_re_r;
  logic signed [RED_W-1:0] s_p4_im_r;
  logic signed [RED_W-1:0] s_p8_re_r;
  logic signed [RED_W-1:0] s_p8_im_r;
  logic [RED_W-1:0] s_level_r;
  sample_count_t s_count_r;
  logic [LAGS-1:0] s_full_r;
  logic signed [SUM_W-1:0] s_p_re_r;
  logic signed [SUM_W-1:0] s_p_im_r;
  logic [SUM_W-1:0] s_energy_r;
  logic [SUM_SCALE_W-1:0] s_scale_r;
  logic [3:0] q_valid_r;
  sample_count_t q_count_r[4];
  logic [3:0][LAGS-1:0] q_full_r;
  logic signed [SUM_W-1:0] q_p_re_r[4];
  logic signed [SUM_W-1:0] q_p_im_r[4];
  logic [SUM_W-1:0] q_energy_r[4];
  logic [SUM_SCALE_W-1:0] q_scale_r[4];
  logic [SQ_W-1:0] q_sq_re_r[LAGS];
  logic [SQ_W-1:0] q_sq_im_r[LAGS];
  logic [SQ_W-1:0] q_scaled_r;
  logic [SQ_W-1:0] q_rsq_r[3];
  logic [SQ_W-1:0] q_psq2_r[LAGS];
  logic [RED_W-1:0] q_level_r;
  logic [SQ_W-1:0] q_psq3_r[LAGS];
  logic [SQ_W-1:0] q_tsq_r;
  logic [LAGS-1:0] m_qual_r;
  logic m_strong_r;
  logic signed [SQ_W:0] m_score_r;
  logic m_valid;
  sample_count_t m_count;
  logic signed [SUM_W-1:0] m_p_re;
  logic signed [SUM_W-1:0] m_p_im;
  logic [SUM_W-1:0] m_energy;
  logic [SUM_SCALE_W-1:0] m_scale;
  logic m_full_sel;
  logic m_qual_sel;

  // Blind runs and snapping, per lag
  logic [LAGS-1:0] armed_r;
  logic [LAGS-1:0] in_run_r;
  logic [LAGS-1:0] fall;
  logic [LAGS-1:0] fall_r;
  logic [LAGS-1:0] have_mark_r;
  logic [LAGS-1:0] have_prev_r;
  sample_count_t mark_r[LAGS];
  sample_count_t mark_prev_r[LAGS];
  sample_count_t mark_older_r[LAGS];
  logic [STREAK_W-1:0] streak_r[LAGS];
  logic [LAGS-1:0] have_older_r;
  logic [HOLD_W-1:0] hold_r[LAGS];
  sample_count_t rise_r[LAGS];
  logic [LAGS-1:0] rise;
  logic [LAGS-1:0] spacing_valid_r;
  logic [LAGS-1:0] spacing_alt_r;
  sample_count_t spacing_r[LAGS];
  sample_count_t spacing_long_r[LAGS];
  logic [LAGS-1:0] snap_busy_r;
  logic [LAGS-1:0] snap_retry_r;
  logic [LAGS-1:0] snap_end;
  logic [LAGS-1:0] snap_pass_ok;
  logic [LAGS-1:0] snap_reload;
  logic [LAGS-1:0] snap_range_r;
  logic [SNAP_W-1:0] snap_offset_r[LAGS];
  logic [CAND_IDX_W:0] snap_idx_r[LAGS];
  logic [SNAP_W-1:0] snap_err_r[LAGS];
  logic [PREFIX_W-1:0] snap_best_r[LAGS];
  logic [LAGS-1:0] snap_done_r;
  sample_count_t snap_spacing[LAGS];
  logic [SNAP_W-1:0] snap_cand[LAGS];
  logic [SNAP_W-1:0] snap_error[LAGS];
  logic [LAGS-1:0] snap_live;
  logic [LAGS-1:0] snap_ok;
  logic blind_hit;
  fft_mode_e blind_mode;
  logic [PREFIX_W-1:0] blind_prefix;

  // Refine
  fft_mode_e mode_r;
  logic [PREFIX_W-1:0] prefix_r;
  logic [PERIOD_W-1:0] period_r;
  sample_count_t seg_lead_r;
  sample_count_t seg_lag_r;
  logic [PREFIX_W:0] clean_len;
  logic [PREFIX_W-1:0] refine_window;
  logic fresh_r;
  logic seg_open_r;
  logic seg_end_valid_r;
  logic seg_wait_r;
  sample_count_t seg_start_r;
  sample_count_t seg_end_r;
  sample_count_t seg_ahead;
  logic seg_in;
  logic seg_last;
  logic best_any_r;
  logic signed [SQ_W:0] best_score_r;
  sample_count_t best_count_r;
  logic signed [SUM_W-1:0] best_p_re_r;
  logic signed [SUM_W-1:0] best_p_im_r;
  logic [SUM_W-1:0] best_energy_r;
  logic [SUM_SCALE_W-1:0] best_scale_r;
  logic take_best;

  // Peak evaluation
  eval_state_e eval_r;
  logic peak_qual_r;
  sample_count_t peak_count_r;
  logic signed [SUM_W-1:0] peak_p_re_r;
  logic signed [SUM_W-1:0] peak_p_im_r;
  logic [SUM_W-1:0] peak_energy_r;
  logic [SUM_SCALE_W-1:0] peak_scale_r;
  logic consistent;
  logic signed [ACC_W-1:0] acc_p_re_r;
  logic signed [ACC_W-1:0] acc_p_im_r;
  logic [ACC_W-1:0] acc_energy_r;
  logic [HITS_W-1:0] acc_count;
  logic [SHIFT_W-1:0] angle_shift;
  logic [SHIFT_W-1:0] angle_shift_r;
  logic signed [ANGLE_IN_W-1:0] angle_re_r;
  logic signed [ANGLE_IN_W-1:0] angle_im_r;
  logic [RECIP_W-1:0] recip_in_r;
  sample_count_t ref_count_r;
  sample_count_t peak_offset_r;
  sample_count_t deviation_r;
  logic [HITS_W-1:0] hits_r;
  logic blind_found_r;
  logic [HITS_W-1:0] confirm_need;
  logic eval_fail;
  logic eval_accept;

  // Report
  logic accept_r;
  logic report_start_r;
  logic cordic_valid;
  logic [ANGLE_IN_W-1:0] cordic_mag;
  logic signed [15:0] cordic_angle;
  logic recip_valid;
  logic [ANGLE_IN_W-1:0] recip_mant;
  logic [EXP_W-1:0] recip_shift;
  logic recip_zero;
  logic [ANGLE_IN_W-1:0] recip_mant_r;
  logic [EXP_W-1:0] metric_shift_r;
  logic recip_zero_r;
  logic metric_step_r;
  logic [MAG_PROD_W-1:0] mag_prod_r;
  logic [METRIC_W-1:0] metric;
  logic [SCALED_W-1:0] scaled;
  acq_result_t result_r;
  sample_count_t boundary_r;

  function automatic logic [PERIOD_W-1:0] symbol_len(input fft_mode_e mode,
                                                     input logic [PREFIX_W-1:0] prefix);
    return ((mode == FFT_8K) ? PERIOD_W'(N_MAX) : PERIOD_W'(N_MIN)) + PERIOD_W'(prefix);
  endfunction

  function automatic sample_count_t lag_len(input int lag);
    return (lag == 1) ? sample_count_t'(N_MAX) : sample_count_t'(N_MIN);
  endfunction

  // Sample count, shared in meaning with the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_valid) begin
      count_r <= count_r + 1'b1;
    end
  end

  assign searching = (i_state == CH_SEARCH);

  jdb_acq_corr #(
      .SUM_W  (SUM_W),
      .WIN_MAX(WIN_MAX)
  ) u_corr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (searching),
      .i_restart(corr_restart),
      .i_window (window_r),
      .i_valid  (i_valid),
      .i_sample (i_sample),
      .i_count  (count_r),
      .o_valid  (c_valid),
      .o_count  (c_count),
      .o_full4  (c_full4),
      .o_full8  (c_full8),
      .o_p4_re  (c_p4_re),
      .o_p4_im  (c_p4_im),
      .o_p8_re  (c_p8_re),
      .o_p8_im  (c_p8_im),
      .o_energy (c_energy),
      .o_scale  (c_scale)
  );

  // Metric: |P|^2 against (threshold R)^2 on sums scaled down by 2^ceil(log2 W)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
      q_valid_r <= '0;
    end else begin
      s_valid_r <= c_valid;
      q_valid_r <= {q_valid_r[2:0], s_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    // Scale
    if (c_valid) begin
      s_p4_re_r  <= RED_W'(c_p4_re >>> c_scale);
      s_p4_im_r  <= RED_W'(c_p4_im >>> c_scale);
      s_p8_re_r  <= RED_W'(c_p8_re >>> c_scale);
      s_p8_im_r  <= RED_W'(c_p8_im >>> c_scale);
      s_level_r  <= RED_W'(c_energy >> c_scale);
      s_count_r  <= c_count;
      s_full_r   <= {c_full8, c_full4};
      s_p_re_r   <= (lag_r == FFT_8K) ? c_p8_re : c_p4_re;
      s_p_im_r   <= (lag_r == FFT_8K) ? c_p8_im : c_p4_im;
      s_energy_r <= c_energy;
      s_scale_r  <= c_scale;
    end

    // Square
    if (s_valid_r) begin
      q_sq_re_r[0] <= SQ_W'(SQ_W'(s_p4_re_r) * SQ_W'(s_p4_re_r));
      q_sq_im_r[0] <= SQ_W'(SQ_W'(s_p4_im_r) * SQ_W'(s_p4_im_r));
      q_sq_re_r[1] <= SQ_W'(SQ_W'(s_p8_re_r) * SQ_W'(s_p8_re_r));
      q_sq_im_r[1] <= SQ_W'(SQ_W'(s_p8_im_r) * SQ_W'(s_p8_im_r));
      q_scaled_r <= SQ_W'(i_live.acq_threshold) * SQ_W'(s_level_r);
      q_rsq_r[0] <= SQ_W'(s_level_r) * SQ_W'(s_level_r);
      q_count_r[0] <= s_count_r;
      q_full_r[0] <= s_full_r;
      q_p_re_r[0] <= s_p_re_r;
      q_p_im_r[0] <= s_p_im_r;
      q_energy_r[0] <= s_energy_r;
      q_scale_r[0] <= s_scale_r;
    end

    // Sum of squares
    if (q_valid_r[0]) begin
      for (int g = 0; g < LAGS; g++) begin
        q_psq2_r[g] <= q_sq_re_r[g] + q_sq_im_r[g];
      end
      q_level_r <= q_scaled_r[SQ_W-1:RED_W];
    end

    // Threshold level squared
    if (q_valid_r[1]) begin
      q_psq3_r <= q_psq2_r;
      q_tsq_r  <= SQ_W'(q_level_r) * SQ_W'(q_level_r);
    end

    // Compare
    if (q_valid_r[2]) begin
      for (int g = 0; g < LAGS; g++) begin
        m_qual_r[g] <= q_full_r[2][g] && (q_psq3_r[g] >= q_tsq_r);
      end
      m_score_r <= (SQ_W + 1)'((lag_r == FFT_8K) ? q_psq3_r[1] : q_psq3_r[0])
          - (SQ_W + 1)'(q_rsq_r[2]);
      m_strong_r <= ((lag_r == FFT_8K) ? q_psq3_r[1] : q_psq3_r[0]) >= (q_rsq_r[2] >> 2);
    end

    for (int s = 1; s < 3; s++) begin
      if (q_valid_r[s-1]) begin
        q_rsq_r[s] <= q_rsq_r[s-1];
      end
    end

    for (int s = 1; s < 4; s++) begin
      if (q_valid_r[s-1]) begin
        q_count_r[s]  <= q_count_r[s-1];
        q_full_r[s]   <= q_full_r[s-1];
        q_p_re_r[s]   <= q_p_re_r[s-1];
        q_p_im_r[s]   <= q_p_im_r[s-1];
        q_energy_r[s] <= q_energy_r[s-1];
        q_scale_r[s]  <= q_scale_r[s-1];
      end
    end
  end

  assign m_valid = q_valid_r[3];
  assign m_count = q_count_r[3];
  assign m_p_re = q_p_re_r[3];
  assign m_p_im = q_p_im_r[3];
  assign m_energy = q_energy_r[3];
  assign m_scale = q_scale_r[3];
  assign m_full_sel = (lag_r == FFT_8K) ? q_full_r[3][1] : q_full_r[3][0];
  assign m_qual_sel = (lag_r == FFT_8K) ? m_qual_r[1] : m_qual_r[0];

  // Blind pass: runs of each lag's metric
  // A run starts with RISE_LEN qualifying samples after a full, non-qualifying one, and
  // ends at the next non-qualifying sample. Data alone clears a low threshold over the
  // blind window now and then, but rarely for RISE_LEN samples, while a prefix holds the
  // metric up for well over that. The non-qualifying sample in front keeps a window that
  // fills inside a prefix from starting a run short of the true edge. We time a run by its
  // middle, because the edges of a peak tapered by the roll-off are shallow and each
  // alone jitters by tens of samples. After a run the lag waits half a symbol, so the
  // ragged tail of one peak counts once.
  always_comb begin
    for (int g = 0; g < LAGS; g++) begin
      rise[g] = m_valid && m_qual_r[g] && armed_r[g]
          && (streak_r[g] == STREAK_W'(RISE_LEN - 1)) && (hold_r[g] == '0);
      fall[g] = m_valid && !m_qual_r[g] && in_run_r[g];
    end
  end

  // Until the first run, every qualifying sample outside a run reloads the hold, so the
  // ragged tail of a peak cut by the fill cannot start a run either.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != ACQ_BLIND)) begin
      armed_r <= '0;
      in_run_r <= '0;
      have_mark_r <= '0;
      have_prev_r <= '0;
      have_older_r <= '0;
      fall_r <= '0;
      spacing_valid_r <= '0;
      for (int g = 0; g < LAGS; g++) begin
        streak_r[g] <= '0;
        hold_r[g]   <= '0;
      end
    end else begin
      fall_r <= fall;
      spacing_valid_r <= fall_r & have_prev_r;
      if (m_valid) begin
        for (int g = 0; g < LAGS; g++) begin
          if (!m_qual_r[g]) begin
            armed_r[g]  <= q_full_r[3][g];
            streak_r[g] <= '0;
          end else if (armed_r[g] && (streak_r[g] != STREAK_W'(RISE_LEN))) begin
            streak_r[g] <= streak_r[g] + 1'b1;
          end

          if (rise[g]) begin
            in_run_r[g] <= 1'b1;
          end else if (fall[g]) begin
            in_run_r[g] <= 1'b0;
            have_mark_r[g] <= 1'b1;
            have_prev_r[g] <= have_mark_r[g];
            have_older_r[g] <= have_prev_r[g];
          end

          if (fall[g]) begin
            hold_r[g] <= HOLD_W'(lag_len(g) >> 1);
          end else if (m_qual_r[g] && !armed_r[g] && !have_mark_r[g]) begin
            hold_r[g] <= HOLD_W'(lag_len(g) >> 1);
          end else if (hold_r[g] != '0) begin
            hold_r[g] <= hold_r[g] - 1'b1;
          end
        end
      end
    end
  end

  // Spacings to the last two runs, so one false run between two true ones costs nothing
  // A mark is the sum of a run's first and last counts, twice its middle.
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < LAGS; g++) begin
      if (rise[g]) begin
        rise_r[g] <= m_count;
      end
      if (fall[g]) begin
        mark_r[g] <= rise_r[g] + m_count;
        mark_prev_r[g] <= mark_r[g];
        mark_older_r[g] <= mark_prev_r[g];
      end
      if (fall_r[g]) begin
        spacing_r[g] <= (mark_r[g] - mark_prev_r[g]) >> 1;
        spacing_long_r[g] <= (mark_r[g] - mark_older_r[g]) >> 1;
        spacing_alt_r[g] <= have_older_r[g];
      end
    end
  end

  // Snap the spacing less N to the nearest candidate, one candidate per cycle
  // When the spacing to the last rise misses, the spacing to the rise before it is tried.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != ACQ_BLIND)) begin
      snap_busy_r  <= '0;
      snap_retry_r <= '0;
      snap_done_r  <= '0;
    end else begin
      snap_done_r <= '0;
      for (int g = 0; g < LAGS; g++) begin
        if (spacing_valid_r[g]) begin
          snap_busy_r[g]  <= 1'b1;
          snap_retry_r[g] <= spacing_alt_r[g];
        end else if (snap_reload[g]) begin
          snap_retry_r[g] <= 1'b0;
        end else if (snap_end[g]) begin
          snap_busy_r[g] <= 1'b0;
          snap_done_r[g] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < LAGS; g++) begin
      snap_cand[g] = SNAP_W'(i_live.cand_prefix[snap_idx_r[g][CAND_IDX_W-1:0]]);
      snap_error[g] = (snap_offset_r[g] >= snap_cand[g]) ? snap_offset_r[g] - snap_cand[g]
          : snap_cand[g] - snap_offset_r[g];
      snap_live[g] = snap_busy_r[g] && (snap_idx_r[g] < (CAND_IDX_W + 1)'(i_live.cand_count))
          && (snap_idx_r[g] < (CAND_IDX_W + 1)'(CAND_MAX));
    end
  end

  always_comb begin
    for (int g = 0; g < LAGS; g++) begin
      snap_end[g] = snap_busy_r[g] && !snap_live[g];
      snap_pass_ok[g] = snap_range_r[g] && (snap_err_r[g] <= SNAP_W'(SNAP_TOL));
      snap_reload[g] = snap_end[g] && snap_retry_r[g] && !snap_pass_ok[g];
      snap_spacing[g] = (snap_reload[g] ? spacing_long_r[g] : spacing_r[g]) - lag_len(g);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < LAGS; g++) begin
      if (spacing_valid_r[g] || snap_reload[g]) begin
        snap_offset_r[g] <= SNAP_W'(snap_spacing[g]);
        snap_range_r[g] <= (snap_spacing[g] < sample_count_t'(1 << (SNAP_W - 1)));
        snap_idx_r[g] <= '0;
        snap_err_r[g] <= '1;
        snap_best_r[g] <= '0;
      end else if (snap_busy_r[g]) begin
        snap_idx_r[g] <= snap_idx_r[g] + 1'b1;
        if (snap_live[g] && (snap_error[g] < snap_err_r[g])) begin
          snap_err_r[g]  <= snap_error[g];
          snap_best_r[g] <= snap_cand[g][PREFIX_W-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < LAGS; g++) begin
      snap_ok[g] = snap_done_r[g] && snap_pass_ok[g];
    end
    blind_hit = |snap_ok;
    blind_mode = snap_ok[0] ? FFT_4K : FFT_8K;
    blind_prefix = snap_ok[0] ? snap_best_r[0] : snap_best_r[1];
  end

  // Refine window: the prefix less the roll-off, at least MIN_WINDOW, even
  assign clean_len = {1'b0, prefix_r} - {1'b0, i_cfg.rolloff};

  always_comb begin
    if (clean_len[PREFIX_W] || (clean_len < (PREFIX_W + 1)'(MIN_WINDOW))) begin
      refine_window = PREFIX_W'(MIN_WINDOW);
    end else if (clean_len > (PREFIX_W + 1)'(WIN_MAX)) begin
      refine_window = PREFIX_W'(WIN_MAX);
    end else begin
      refine_window = {clean_len[PREFIX_W-1:1], 1'b0};
    end
  end

  // Search state
  always_comb begin
    state_nxt = state_r;
    corr_restart = 1'b0;
    case (state_r)
      ACQ_IDLE: begin
        corr_restart = 1'b1;
        state_nxt = i_live.blind ? ACQ_BLIND : ACQ_REFINE_START;
      end
      ACQ_BLIND: begin
        if (blind_hit) begin
          state_nxt = ACQ_REFINE_START;
        end
      end
      ACQ_REFINE_START: begin
        corr_restart = 1'b1;
        state_nxt = ACQ_REFINE;
      end
      ACQ_REFINE: begin
        if (eval_fail) begin
          state_nxt = ACQ_IDLE;
        end else if (eval_accept) begin
          state_nxt = ACQ_REPORT;
        end
      end
      ACQ_REPORT: begin
        if (cordic_valid) begin
          state_nxt = ACQ_METRIC;
        end
      end
      ACQ_METRIC: begin
        if (metric_step_r) begin
          state_nxt = ACQ_FOUND;
        end
      end
      ACQ_FOUND: begin
        state_nxt = ACQ_IDLE;
      end
      default: begin
        state_nxt = ACQ_IDLE;
      end
    endcase
    if (!searching) begin
      state_nxt = ACQ_IDLE;
      corr_restart = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ACQ_IDLE;
      window_r <= PREFIX_W'(BLIND_WINDOW);
      lag_r <= FFT_4K;
      mode_r <= FFT_4K;
      prefix_r <= '0;
      blind_found_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == ACQ_IDLE) begin
        window_r <= PREFIX_W'(BLIND_WINDOW);
        mode_r <= i_cfg.mode;
        prefix_r <= i_cfg.prefix;
        lag_r <= i_cfg.mode;
        blind_found_r <= 1'b0;
      end
      if ((state_r == ACQ_BLIND) && blind_hit) begin
        blind_found_r <= 1'b1;
        mode_r <= blind_mode;
        prefix_r <= blind_prefix;
        lag_r <= blind_mode;
      end
      if (state_r == ACQ_REFINE_START) begin
        window_r <= refine_window;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    period_r   <= symbol_len(mode_r, prefix_r);
    seg_lead_r <= sample_count_t'(period_r) - sample_count_t'(2 * REFINE_TOL);
    seg_lag_r  <= sample_count_t'(period_r) + sample_count_t'(REFINE_TOL);
  end

  // Refine pass: running maximum over a segment of samples
  // The score |P|^2 - R^2 is flat in the sample energy, which |P| alone is not, so short
  // windows still peak at the end of the clean prefix. Only samples with |P|/R of at least
  // 1/2 compete. Inside a tapered prefix the sample energy dips to about half, and there
  // the score of plain data can beat a true peak whose metric is below 0.9.
  // The first segment is one symbol long. Later ones run from twice REFINE_TOL before the
  // next expected peak to REFINE_TOL after it, because the peak slides early far more than
  // late. A segment that started right after the last peak would see the falling edge of
  // that peak, which can outscore a noisy next peak.
  assign seg_ahead = m_count - seg_start_r;
  assign seg_in = m_valid && m_full_sel && fresh_r
      && (!seg_open_r || seg_end_valid_r || (seg_wait_r && !seg_ahead[COUNT_W-1]));
  assign seg_last = seg_in && seg_open_r && (m_count == seg_end_r);
  assign take_best = m_qual_sel && m_strong_r && (!best_any_r || (m_score_r > best_score_r));

  // Samples summed before the restart drain first, so a segment opens only after a sample
  // of the new, still partial window has passed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != ACQ_REFINE)) begin
      fresh_r <= 1'b0;
      seg_open_r <= 1'b0;
      seg_end_valid_r <= 1'b0;
      seg_wait_r <= 1'b0;
      best_any_r <= 1'b0;
    end else begin
      if (m_valid && !m_full_sel) begin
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
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ACQ_REFINE) && seg_in && !seg_open_r) begin
      seg_end_r <= m_count + sample_count_t'(period_r) - 1'b1;
    end else if (eval_r == EVAL_NEXT) begin
      seg_start_r <= ref_count_r + seg_lead_r;
      seg_end_r   <= ref_count_r + seg_lag_r;
    end
    if (seg_in && take_best) begin
      best_score_r  <= m_score_r;
      best_count_r  <= m_count;
      best_p_re_r   <= m_p_re;
      best_p_im_r   <= m_p_im;
      best_energy_r <= m_energy;
      best_scale_r  <= m_scale;
    end
  end

  // Segment peak: qualified, and one symbol after the last one when confirming
  // A blind hit already saw two rises one symbol apart, so it stands for the first of the
  // confirmations. Without it a third peak would push the search past five symbols.
  always_comb begin
    if (i_live.acq_confirm <= 4'd1) begin
      confirm_need = HITS_W'(1);
    end else if (blind_found_r) begin
      confirm_need = HITS_W'(i_live.acq_confirm - 1'b1);
    end else begin
      confirm_need = HITS_W'(i_live.acq_confirm);
    end
  end
  assign consistent = (hits_r != '0)
      && (deviation_r + sample_count_t'(REFINE_TOL) <= sample_count_t'(2 * REFINE_TOL));
  assign eval_fail = (eval_r == EVAL_CHECK) && !peak_qual_r;
  assign eval_accept = (eval_r == EVAL_CHECK) && peak_qual_r
      && ((hits_r + 1'b1) >= confirm_need) && (consistent || (hits_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != ACQ_REFINE)) begin
      eval_r <= EVAL_IDLE;
      hits_r <= '0;
    end else begin
      case (eval_r)
        EVAL_IDLE: begin
          if (seg_last) begin
            eval_r <= EVAL_OFFSET;
          end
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

  always_ff @(posedge i_clk) begin
    if (seg_last) begin
      peak_qual_r   <= take_best || best_any_r;
      peak_count_r  <= take_best ? m_count : best_count_r;
      peak_p_re_r   <= take_best ? m_p_re : best_p_re_r;
      peak_p_im_r   <= take_best ? m_p_im : best_p_im_r;
      peak_energy_r <= take_best ? m_energy : best_energy_r;
      peak_scale_r  <= take_best ? m_scale : best_scale_r;
    end
    if (eval_r == EVAL_OFFSET) begin
      peak_offset_r <= peak_count_r - ref_count_r;
    end
    if (eval_r == EVAL_DEVIATE) begin
      deviation_r <= peak_offset_r - sample_count_t'(period_r);
    end
    // A consistent peak moves the estimate halfway from the last one, one period on, so
    // the jitter of single peaks averages out of the boundary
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

  // Report: angle and magnitude of the summed P, reciprocal of the summed R
  // The CORDIC takes the sums shifted to 18 bits by the window scale and the number of
  // peaks, and the metric shift undoes that.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= 1'b0;
      report_start_r <= 1'b0;
    end else begin
      accept_r <= eval_accept && (state_r == ACQ_REFINE) && searching;
      report_start_r <= accept_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_r) begin
      angle_re_r <= ANGLE_IN_W'(acc_p_re_r >>> angle_shift_r);
      angle_im_r <= ANGLE_IN_W'(acc_p_im_r >>> angle_shift_r);
      recip_in_r <= RECIP_W'(acc_energy_r);
    end
  end

  jdb_cordic_vec #(
      .WIDTH  (ANGLE_IN_W),
      .ANGLE_W(16),
      .ITER   (16)
  ) u_angle (
      .i_clk  (i_clk),
      .i_valid(report_start_r),
      .i_re   (angle_re_r),
      .i_im   (angle_im_r),
      .o_valid(cordic_valid),
      .o_mag  (cordic_mag),
      .o_angle(cordic_angle)
  );

  jdb_recip #(
      .IN_W (RECIP_W),
      .OUT_W(ANGLE_IN_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_valid(report_start_r),
      .i_x    (recip_in_r),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (recip_valid) begin
      recip_mant_r   <= recip_mant;
      metric_shift_r <= recip_shift + EXP_W'(SHIFT_MAX) - EXP_W'(angle_shift_r);
      recip_zero_r   <= recip_zero;
    end
    // The boundary is placed BOUNDARY_LEAD samples early. A late boundary cuts into the next
    // symbol, while an early one only moves the window deeper into the prefix.
    if (report_start_r) begin
      boundary_r <= ref_count_r + sample_count_t'(1 - BOUNDARY_LEAD);
    end
  end

  // Metric |P|/R in units of 2^-16: mag 2^angle_shift mant 2^-17 2^-recip_shift 2^16

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_step_r <= 1'b0;
    end else begin
      metric_step_r <= cordic_valid && (state_r == ACQ_REPORT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cordic_valid) begin
      mag_prod_r <= MAG_PROD_W'(cordic_mag) * MAG_PROD_W'(recip_mant_r);
    end
  end

  assign scaled = ({mag_prod_r, METRIC_LEFT'(0)}) >> metric_shift_r;

  always_comb begin
    if (recip_zero_r) begin
      metric = '0;
    end else if (|scaled[SCALED_W-1:METRIC_W]) begin
      metric = '1;
    end else begin
      metric = scaled[METRIC_W-1:0];
    end
  end

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_found <= 1'b0;
      o_mismatch <= 1'b0;
      result_r <= '0;
    end else begin
      o_found <= 1'b0;
      o_mismatch <= 1'b0;
      if ((state_r == ACQ_METRIC) && metric_step_r && searching) begin
        o_found <= 1'b1;
        o_mismatch <= (mode_r != i_cfg.mode) || (prefix_r != i_cfg.prefix);
        result_r.mode <= mode_r;
        result_r.prefix <= prefix_r;
        result_r.boundary <= boundary_r;
        result_r.cfo_angle <= cordic_angle;
        result_r.metric <= metric;
      end
    end
  end

  assign o_result = result_r;

  // Only the search settings of the live and bank configuration are used here, and the
  // threshold product keeps its upper half
  logic unused_ok;
  assign unused_ok = &{1'b0, i_live, i_cfg, q_scaled_r[RED_W-1:0]};

`ifndef SYNTHESIS
  a_found_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_found |=> !o_found);

  a_mismatch_with_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mismatch |-> o_found);

  a_found_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_found |-> $past(searching));

  a_window_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_r >= PREFIX_W'(MIN_WINDOW) && window_r <= PREFIX_W'(WIN_MAX) && !window_r[0]);

  a_scaled_energy_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_valid |-> ((c_energy >> c_scale) >> RED_W) == '0);

  a_angle_sum_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept_r |-> ((acc_p_re_r >>> angle_shift_r) >>> (ANGLE_IN_W - 1)) inside {'0, '1}
        && ((acc_p_im_r >>> angle_shift_r) >>> (ANGLE_IN_W - 1)) inside {'0, '1});

  a_recip_before_cordic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_valid |-> !recip_valid);
`endif

endmodule
