// Blind acquisition of FFT size, prefix length, symbol boundary and fractional carrier offset.
// The correlator gives both lags' prefix correlation P and window energy R for every sample,
// and the blind pass times each lag's runs of samples whose |P|/R clears the threshold and
// snaps their spacing less N to a candidate prefix. The refine pass then correlates over the
// clean prefix and a quarter of the roll-off, places the boundary on the per-symbol score
// peaks (moved back where the transmitter's cyclic suffix shows) and replaces a blind prefix
// that its peaks do not bear out. The carrier offset comes from P summed over those peaks.
module jdb_acq
  import jdb_pkg::*;
  import jdb_acq_pkg::*;
#(
    parameter int BLIND_WINDOW = 128,
    parameter int MIN_WINDOW = 48,
    parameter int SNAP_TOL = 32,
    parameter int REFINE_TOL = 32,
    parameter int RISE_LEN = 64,
    parameter int BOUNDARY_LEAD = 1,
    parameter int SUFFIX_MARGIN = 2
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

  localparam int SUM_W = ACQ_SUM_W;
  localparam int RED_W = ACQ_RED_W;
  localparam int SQ_W = ACQ_SQ_W;
  localparam int ANGLE_IN_W = 18;
  localparam int METRIC_W = 16;
  localparam int WIN_MAX = ACQ_WIN_MAX;
  localparam int SUM_SCALE_W = ACQ_SCALE_W;
  localparam int SCALE_MAX = $clog2(WIN_MAX);
  localparam int ANGLE_HEAD = ANGLE_IN_W - RED_W;
  localparam int HITS_W = 4;
  localparam int LAGS = 2;
  localparam int ACC_W = SUM_W + HITS_W;
  localparam int SHIFT_W = SUM_SCALE_W + 1;
  localparam int SHIFT_MAX = SCALE_MAX + HITS_W - ANGLE_HEAD;

  typedef enum logic [2:0] {
    ACQ_IDLE = 3'd0,
    ACQ_BLIND = 3'd1,
    ACQ_REFINE_START = 3'd2,
    ACQ_REFINE = 3'd3,
    ACQ_REPORT = 3'd4,
    ACQ_METRIC = 3'd5,
    ACQ_FOUND = 3'd6
  } acq_state_e;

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
  logic c_live4;
  logic c_live8;
  logic signed [SUM_W-1:0] c_p4_re;
  logic signed [SUM_W-1:0] c_p4_im;
  logic signed [SUM_W-1:0] c_p8_re;
  logic signed [SUM_W-1:0] c_p8_im;
  logic [SUM_W-1:0] c_energy;
  logic [SUM_W-1:0] c_energy_old;
  logic [SUM_SCALE_W-1:0] c_scale;

  // Metric
  fft_mode_e lag_r;
  logic m_valid;
  sample_count_t m_count;
  logic [LAGS-1:0] m_full;
  logic [LAGS-1:0] m_live;
  logic [LAGS-1:0] m_qual;
  logic [LAGS-1:0] m_firm;
  logic m_strong;
  logic signed [SQ_W:0] m_score;
  logic signed [SQ_W:0] m_newest_score;
  logic signed [SQ_W:0] m_coh_score;
  logic signed [SUM_W-1:0] m_p_re;
  logic signed [SUM_W-1:0] m_p_im;
  logic [SUM_W-1:0] m_energy;
  logic [SUM_SCALE_W-1:0] m_scale;
  logic m_full_sel;
  logic m_qual_sel;

  // Blind pass
  logic blind_active;
  logic [LAGS-1:0] lag_hit;
  logic [LAGS-1:0][PREFIX_W-1:0] lag_prefix;
  logic blind_hit;
  fft_mode_e blind_mode;
  logic [PREFIX_W-1:0] blind_prefix;
  logic blind_found_r;

  // Refine pass
  fft_mode_e mode_r;
  logic [PREFIX_W-1:0] prefix_r;
  logic [PREFIX_W:0] clean_len;
  logic [PREFIX_W:0] taper_len;
  logic [PREFIX_W:0] window_len;
  logic [PREFIX_W-1:0] refine_window;
  logic [PREFIX_W:0] overhang;
  logic [PREFIX_W-2:0] half_overhang_r;
  logic [PREFIX_W-1:0] lead_r;
  logic [PREFIX_W-4:0] suffix_roll_r;
  logic suffix_coh_r;
  logic [PREFIX_W:0] suffix_lead_r;
  sample_count_t suffix_shift_r;
  logic eval_fail;
  logic eval_accept;
  logic resnap;
  logic [PREFIX_W-1:0] resnap_prefix;
  logic resnap_r;
  sample_count_t ref_count;
  logic signed [ACC_W-1:0] acc_p_re;
  logic signed [ACC_W-1:0] acc_p_im;
  logic [ACC_W-1:0] acc_energy;
  logic [SHIFT_W-1:0] angle_shift;

  // Report
  logic angle_valid;
  turn16_t angle;
  logic [METRIC_W-1:0] metric;
  sample_count_t boundary;
  logic metric_step_r;
  acq_result_t result_r;

  // Sample count, the same count as the window's, so the boundary needs no translation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_valid) begin
      count_r <= count_r + 1'b1;
    end
  end

  // A disabled channel stays in SEARCH but holds the search idle
  assign searching = (i_state == CH_SEARCH) && i_live.enable;

  jdb_acq_corr #(
      .SUM_W  (SUM_W),
      .WIN_MAX(WIN_MAX)
  ) u_corr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (searching),
      .i_restart   (corr_restart),
      .i_window    (window_r),
      .i_lag       (lag_r),
      .i_valid     (i_valid),
      .i_sample    (i_sample),
      .i_count     (count_r),
      .o_valid     (c_valid),
      .o_count     (c_count),
      .o_full4     (c_full4),
      .o_full8     (c_full8),
      .o_live4     (c_live4),
      .o_live8     (c_live8),
      .o_p4_re     (c_p4_re),
      .o_p4_im     (c_p4_im),
      .o_p8_re     (c_p8_re),
      .o_p8_im     (c_p8_im),
      .o_energy    (c_energy),
      .o_energy_old(c_energy_old),
      .o_scale     (c_scale)
  );

  jdb_acq_metric #(
      .SUM_W      (SUM_W),
      .SUM_SCALE_W(SUM_SCALE_W),
      .RED_W      (RED_W)
  ) u_metric (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lag         (lag_r),
      .i_threshold   (i_live.acq_threshold),
      .i_valid       (c_valid),
      .i_count       (c_count),
      .i_full        ({c_full8, c_full4}),
      .i_live        ({c_live8, c_live4}),
      .i_p4_re       (c_p4_re),
      .i_p4_im       (c_p4_im),
      .i_p8_re       (c_p8_re),
      .i_p8_im       (c_p8_im),
      .i_energy      (c_energy),
      .i_energy_old  (c_energy_old),
      .i_scale       (c_scale),
      .o_valid       (m_valid),
      .o_count       (m_count),
      .o_full        (m_full),
      .o_live        (m_live),
      .o_qual        (m_qual),
      .o_firm        (m_firm),
      .o_strong      (m_strong),
      .o_score       (m_score),
      .o_newest_score(m_newest_score),
      .o_coh_score   (m_coh_score),
      .o_p_re        (m_p_re),
      .o_p_im        (m_p_im),
      .o_energy      (m_energy),
      .o_scale       (m_scale)
  );

  assign m_full_sel = (lag_r == FFT_8K) ? m_full[1] : m_full[0];
  assign m_qual_sel = (lag_r == FFT_8K) ? m_qual[1] : m_qual[0];

  // Blind pass, one timer per lag
  assign blind_active = (state_r == ACQ_BLIND);

  for (genvar g = 0; g < LAGS; g++) begin : g_lag
    jdb_acq_run #(
        .LAG     ((g == 1) ? N_MAX : N_MIN),
        .RISE_LEN(RISE_LEN),
        .SNAP_TOL(SNAP_TOL)
    ) u_run (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_active     (blind_active),
        .i_valid      (m_valid),
        .i_qual       (m_qual[g]),
        .i_firm       (m_firm[g]),
        .i_full       (m_full[g]),
        .i_live       (m_live[g]),
        .i_count      (m_count),
        .i_cand_count (i_live.cand_count),
        .i_cand_prefix(i_live.cand_prefix),
        .o_hit        (lag_hit[g]),
        .o_prefix     (lag_prefix[g])
    );
  end

  // Lag 4,096 wins a tie
  assign blind_hit = |lag_hit;
  assign blind_mode = lag_hit[0] ? FFT_4K : FFT_8K;
  assign blind_prefix = lag_hit[0] ? lag_prefix[0] : lag_prefix[1];

  // Refine window
  // We take the clean prefix and a quarter of the roll-off, at least MIN_WINDOW and even. Over
  // a suffix the window then overhangs the clean prefix into both tapers, which keeps the
  // boundary score steep on both sides of its peak, while without one the falling edge at the
  // symbol end stays sharp.
  assign clean_len = {1'b0, prefix_r} - {1'b0, i_cfg.rolloff};
  assign taper_len = (PREFIX_W + 1)'(i_cfg.rolloff[PREFIX_W-1:2]);

  always_comb begin
    if (clean_len[PREFIX_W]) begin
      window_len = taper_len;
    end else begin
      window_len = clean_len + taper_len;
    end
    if (window_len < (PREFIX_W + 1)'(MIN_WINDOW)) begin
      refine_window = PREFIX_W'(MIN_WINDOW);
    end else if (window_len > (PREFIX_W + 1)'(WIN_MAX)) begin
      refine_window = PREFIX_W'(WIN_MAX);
    end else begin
      refine_window = {window_len[PREFIX_W-1:1], 1'b0};
    end
  end

  // Half the overhang of the refine window past the clean prefix
  assign overhang = {1'b0, refine_window} - (clean_len[PREFIX_W] ? '0 : clean_len);

  always_ff @(posedge i_clk) begin
    half_overhang_r <= overhang[PREFIX_W] ? '0 : overhang[PREFIX_W-1:1];
  end

  // Boundary lead: BOUNDARY_LEAD, a sixteenth of the clean prefix and 1/256 of the roll-off
  // Echoes inside the prefix carry the correlation a few samples past the symbol end, so the
  // peak can come late, and we spend a quarter of the early margin against that. A long taper
  // scatters the peak by a few samples either way, hence the roll-off term.
  always_ff @(posedge i_clk) begin
    if (clean_len[PREFIX_W]) begin
      lead_r <= PREFIX_W'(BOUNDARY_LEAD) + PREFIX_W'(i_cfg.rolloff[PREFIX_W-1:8]);
    end else begin
      lead_r <= PREFIX_W'(BOUNDARY_LEAD) + PREFIX_W'(clean_len[PREFIX_W-1:4])
          + PREFIX_W'(i_cfg.rolloff[PREFIX_W-1:8]);
    end
  end

  // Suffix lead: half the overhang, BOUNDARY_LEAD, SUFFIX_MARGIN, a sixteenth of the clean
  // prefix and a share of the roll-off
  // Over a suffix both the coherence and the boundary-score peak centre the window on the
  // clean prefix, so they come late by half the overhang, and echoes pull them later still.
  // Up to a roll-off of half the prefix we take the coherence peak, the steadier there, and
  // give it an eighth of the roll-off against the echoes. Above that we take the
  // boundary-score peak and give it a sixteenth of the shorter of the roll-off and the clean
  // prefix. The refine pass takes the shift and the difference of the two leads in one step.
  always_ff @(posedge i_clk) begin
    suffix_coh_r <= !clean_len[PREFIX_W] && (i_cfg.rolloff <= clean_len[PREFIX_W-1:0]);
    if (clean_len[PREFIX_W]) begin
      suffix_roll_r <= '0;
    end else if (i_cfg.rolloff <= clean_len[PREFIX_W-1:0]) begin
      suffix_roll_r <= i_cfg.rolloff[PREFIX_W-1:3];
    end else begin
      suffix_roll_r <= (PREFIX_W - 3)'(clean_len[PREFIX_W-1:4]);
    end
    suffix_lead_r <= (PREFIX_W + 1)'(half_overhang_r)
        + (PREFIX_W + 1)'(suffix_roll_r)
        + (PREFIX_W + 1)'(clean_len[PREFIX_W] ? '0 : clean_len[PREFIX_W-1:4])
        + (PREFIX_W + 1)'(BOUNDARY_LEAD + SUFFIX_MARGIN);
    suffix_shift_r <= sample_count_t'(suffix_lead_r) - sample_count_t'(lead_r);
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
        corr_restart = resnap_r;
        if (eval_fail) begin
          state_nxt = ACQ_IDLE;
        end else if (eval_accept) begin
          state_nxt = ACQ_REPORT;
        end
      end
      ACQ_REPORT: begin
        if (angle_valid) begin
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
      resnap_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      resnap_r <= resnap && (state_r == ACQ_REFINE);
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

      // The refine pass found a different prefix, so the window follows it
      if ((state_r == ACQ_REFINE) && resnap) begin
        prefix_r <= resnap_prefix;
      end
      if ((state_r == ACQ_REFINE) && resnap_r) begin
        window_r <= refine_window;
      end
    end
  end

  jdb_acq_refine #(
      .REFINE_TOL(REFINE_TOL),
      .HITS_W    (HITS_W),
      .ANGLE_HEAD(ANGLE_HEAD)
  ) u_refine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_active       (state_r == ACQ_REFINE),
      .i_mode         (mode_r),
      .i_prefix       (prefix_r),
      .i_rolloff      (i_cfg.rolloff),
      .i_suffix_shift (suffix_shift_r),
      .i_suffix_coh   (suffix_coh_r),
      .i_confirm      (i_live.acq_confirm),
      .i_blind_found  (blind_found_r),
      .i_cand_count   (i_live.cand_count),
      .i_cand_prefix  (i_live.cand_prefix),
      .i_window       (refine_window),
      .i_valid        (m_valid),
      .i_count        (m_count),
      .i_full         (m_full_sel),
      .i_qual         (m_qual_sel),
      .i_strong       (m_strong),
      .i_score        (m_score),
      .i_newest_score (m_newest_score),
      .i_coh_score    (m_coh_score),
      .i_p_re         (m_p_re),
      .i_p_im         (m_p_im),
      .i_energy       (m_energy),
      .i_scale        (m_scale),
      .o_fail         (eval_fail),
      .o_accept       (eval_accept),
      .o_resnap       (resnap),
      .o_resnap_prefix(resnap_prefix),
      .o_ref_count    (ref_count),
      .o_acc_p_re     (acc_p_re),
      .o_acc_p_im     (acc_p_im),
      .o_acc_energy   (acc_energy),
      .o_angle_shift  (angle_shift)
  );

  jdb_acq_report #(
      .ACC_W     (ACC_W),
      .SHIFT_W   (SHIFT_W),
      .SHIFT_MAX (SHIFT_MAX),
      .ANGLE_IN_W(ANGLE_IN_W)
  ) u_report (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (eval_accept && (state_r == ACQ_REFINE) && searching),
      .i_ref_count  (ref_count),
      .i_lead       (lead_r),
      .i_acc_p_re   (acc_p_re),
      .i_acc_p_im   (acc_p_im),
      .i_acc_energy (acc_energy),
      .i_angle_shift(angle_shift),
      .o_angle_valid(angle_valid),
      .o_angle      (angle),
      .o_metric     (metric),
      .o_boundary   (boundary)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_step_r <= 1'b0;
    end else begin
      metric_step_r <= angle_valid && (state_r == ACQ_REPORT);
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
        result_r.boundary <= boundary;
        result_r.cfo_angle <= angle;
        result_r.metric <= metric;
      end
    end
  end

  assign o_result = result_r;

  // Only the search settings of the live and bank configuration are used here
  logic unused_ok;
  assign unused_ok = &{1'b0, i_live, i_cfg};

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

  a_one_lag_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ACQ_REFINE) |-> (lag_r == mode_r));

  a_found_from_metric :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_found |-> state_r == ACQ_FOUND);
`endif

endmodule
