// Carrier and timing loops of one channel, run once per symbol on the pass-1 fit. The carrier
// loop is a proportional-integral loop on the phase change and sets the NCO frequency. The
// timing loop works on the fitted delay, with its proportional part as a one-shot resampler
// phase step and its integral part (plus an optional term coupled to the carrier frequency) on
// the resampler step. Once locked, the update from the fit of symbol s waits in a short queue
// and lands at the window end of symbol s + APPLY_4K (or APPLY_8K), so the channel's own sample
// count fixes where it lands, whatever the shared FFT's load.
module jdb_loop
  import jdb_pkg::*;
  import jdb_loop_pkg::*;
#(
    parameter int APPLY_4K = 0,
    parameter int APPLY_8K = 0,
    parameter int ALIGN_4K = 0,
    parameter int ALIGN_8K = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input chan_state_e i_state,
    input live_cfg_t i_live,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_next_bank,
    input logic i_acq_found,
    input acq_result_t i_acq_result,
    input logic i_int_corr_valid,
    input logic signed [INT_OFFSET_W-1:0] i_int_corr,
    input fit_t i_fit,
    input logic i_window_end,
    input sym_num_t i_window_symbol,
    input logic i_window_start,
    input logic i_res_valid,
    input logic i_p1_start,
    input sym_num_t i_p1_symbol,
    input logic i_align_valid,
    input sym_num_t i_align_symbol,
    input logic i_align_ok,
    input logic signed [DELAY_W-1:0] i_align_offset,
    output turn32_t o_nco_freq,
    output logic o_nco_step,
    output logic o_nco_adj_valid,
    output turn32_t o_nco_adj,
    output logic [RES_WORD_W-1:0] o_res_step,
    output logic o_res_adj_valid,
    output logic signed [RES_WORD_W-1:0] o_res_adj,
    output logic o_res_skip_valid,
    output skip_t o_res_skip,
    output turn32_t o_pred_phase,
    output logic signed [DELAY_W-1:0] o_pred_delay,
    output logic o_gear,
    output logic o_restart_valid,
    output sym_num_t o_restart_symbol,
    output logic o_skip_valid,
    output sym_num_t o_skip_symbol,
    output logic signed [DELAY_W-1:0] o_align_total
);

  localparam int WORD_W = LOOP_WORD_W;
  localparam int GAIN_W = 16;
  localparam int GEAR_W = $bits(i_live.gear_count);

  // Product shifts
  localparam int CAR_SHIFT = 24;
  localparam int TIM_P_SHIFT = 9;
  localparam int TIM_I_SHIFT = 16;
  localparam int COUPLE_SHIFT = 31;
  localparam int PULL_SHIFT = 25;

  // d N / 2(N + L) is d R N / 2^33, the pull product with a shorter shift
  localparam int HALF_SHIFT_8K = 33 - $clog2(N_MAX);
  localparam int HALF_SHIFT_4K = 33 - $clog2(N_MIN);

  // NCO words per sample from an acquisition angle per symbol and from whole bins
  localparam int ACQ_SHIFT_8K = WORD_W - $bits(turn16_t) - $clog2(N_MAX);
  localparam int ACQ_SHIFT_4K = WORD_W - $bits(turn16_t) - $clog2(N_MIN);
  localparam int CORR_SHIFT_8K = WORD_W - $clog2(N_MAX);
  localparam int CORR_SHIFT_4K = WORD_W - $clog2(N_MIN);

  // Resampler step of 2.0 input samples in Q2.30
  localparam logic [WORD_W-1:0] STEP_NOMINAL = 32'h8000_0000;

  // Step changes that restart the estimator, where 1 ppm of the nominal step is about 2,147
  localparam loop_word_t RATE_LIMIT_4K = 32'sd1024;
  localparam loop_word_t RATE_LIMIT_8K = 32'sd512;

  // The trim after a catch-up moves the step by at most seven eighths of the rate limit, so
  // that it keeps the estimator store, with room for the coupled term's change in one symbol
  localparam loop_word_t TRIM_MAX_4K = 32'sd896;
  localparam loop_word_t TRIM_MAX_8K = 32'sd448;

  // Resampler phase words are 2^7 times the timing error words
  localparam int ADJ_TO_ERR_SHIFT = 7;

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int HISTORY_DEPTH = 4;
  localparam int HISTORY_PTR_W = $clog2(HISTORY_DEPTH);
  localparam int TIM_WIDE_W = WORD_W + FIT_FRAC - DELAY_FRAC;
  localparam logic signed [TIM_WIDE_W-1:0] TIM_MAX = TIM_WIDE_W'(LOOP_WORD_MAX);
  localparam logic signed [TIM_WIDE_W-1:0] TIM_MIN = TIM_WIDE_W'(LOOP_WORD_MIN);
  localparam bit COMPENSATE = (APPLY_4K > 0) || (APPLY_8K > 0);

  // The scan of the corrections in flight also reads every kept alignment step
  localparam int SCAN_W = ALIGN_PTR_W;

  typedef loop_word_t word_t;
  typedef loop_prod_t prod_t;

  typedef struct packed {
    sym_num_t symbol;
    word_t freq;
    logic [WORD_W-1:0] step;
    word_t adj;
  } correction_t;

  typedef struct packed {
    logic valid;
    sym_num_t symbol;
    sym_num_t after;
    word_t freq_change;
    word_t adj;
  } history_t;

  typedef enum logic [3:0] {
    LOOP_IDLE,
    LOOP_COMP,
    LOOP_COMP_MUL,
    LOOP_COMP_WAIT,
    LOOP_MUL,
    LOOP_WAIT,
    LOOP_CAR_INT,
    LOOP_CAR_PROP,
    LOOP_CAR_FREQ,
    LOOP_TIM,
    LOOP_COUPLE,
    LOOP_COUPLE_WAIT,
    LOOP_STEP_SUM,
    LOOP_STEP
  } loop_state_e;

  typedef enum logic [2:0] {
    OP_CAR_KP,
    OP_CAR_KI,
    OP_TIM_KP,
    OP_TIM_KI,
    OP_PULL
  } op_e;

  localparam int OP_W = $bits(op_e);

  // State
  chan_state_e state_prev_r;
  logic search_entry;
  logic locked;
  logic fit_usable;
  logic fit_take;
  loop_state_e loop_state_r;
  loop_state_e loop_state_nxt;
  fft_mode_e mode_r;
  logic [PREFIX_W-1:0] prefix_r;

  // Carrier loop
  word_t freq_r;
  word_t car_prop_r;
  word_t car_prop_diff_r;
  word_t acq_freq;
  word_t corr_freq;
  logic nco_step_r;

  // Timing loop
  logic [WORD_W-1:0] step_r;
  word_t tim_int_r;
  word_t couple_r;
  word_t step_offset_r;
  word_t adj_r;
  logic res_adj_valid_r;
  word_t res_adj_r;

  // Corrections waiting for their window end. The queue and the history are packed arrays,
  // because Yosys elaborates an unpacked array indexed by a pointer as a memory with a port
  // for every access.
  sym_num_t fit_symbol_r;
  correction_t [QUEUE_DEPTH-1:0] queue_r;
  logic [QUEUE_PTR_W:0] queue_count_r;
  logic [QUEUE_PTR_W-1:0] queue_wr_r;
  logic [QUEUE_PTR_W-1:0] queue_rd_r;
  logic queue_push;
  logic queue_pop;
  correction_t queue_head;
  correction_t queue_entry;
  sym_num_t apply_symbol;
  word_t applied_freq_r;
  logic [WORD_W-1:0] applied_step_r;

  // Corrections not yet seen by the symbol being fitted
  history_t [HISTORY_DEPTH-1:0] history_r;
  logic [HISTORY_PTR_W-1:0] history_wr_r;
  logic [SCAN_W-1:0] comp_index_r;
  history_t comp_entry;
  logic comp_in_flight;
  logic comp_landed;
  word_t comp_freq_r;
  word_t comp_adj_r;
  word_t comp_tim_r;
  word_t freq_before_r;

  // Window alignment
  logic align_clear;
  logic align_busy;
  logic align_land;
  word_t align_land_amount;
  word_t align_landed;
  word_t align_pred_delay;
  word_t p1_jump;
  word_t fit_jump_r;
  word_t fit_delta_r;
  word_t fit_delay_r;
  logic signed [TIM_WIDE_W-1:0] tim_wide_r;
  word_t tim_word;
  logic fit_ok_r;
  logic piece_valid;
  word_t piece;
  logic scan_clear;
  logic scan_step;
  logic scan_done;
  logic jump_valid;
  sym_num_t jump_symbol;
  sym_num_t pull_after;
  logic restart_valid_r;
  sym_num_t restart_symbol_r;
  logic skip_valid_r;
  sym_num_t skip_symbol_r;
  logic skip_queued_r;
  logic skip_landed_r;
  sym_num_t skip_last_r;
  logic latest_valid_r;
  sym_num_t latest_symbol_r;

  // Rate restarts
  word_t rate_limit;
  logic rate_pop_r;
  sym_num_t rate_after_r;
  word_t rate_change_r;
  logic rate_valid_r;
  sym_num_t rate_symbol_r;

  // Frequency pull-in
  sym_num_t last_fit_symbol_r;
  logic last_fit_seen_r;
  logic drift_single_r;
  logic [LENGTH_W-1:0] length;
  logic [RECIP_W-1:0] recip;
  word_t err_drift_r;
  word_t pull_r;
  prod_t pull_prod_r;
  logic drift_valid;
  logic update_end;
  logic pull_now;
  logic refine_now;
  word_t pull_first_r;
  word_t pull_mean_r;
  logic repull_now;
  logic remain_now;
  logic average_now;
  logic trim_now;
  logic quiet_now;
  logic repull_hold;
  logic [LEAD_W-1:0] lead;
  word_t catch_base_r;
  word_t catch_half_r;
  word_t catch_once_r;
  word_t catch_twice_r;
  word_t catch_sum_r;
  word_t catch_lead_r;
  word_t catch_r;
  word_t catch_adj;
  word_t repull_drift_r;
  word_t repull_amount_r;
  word_t remain_drift_r;
  word_t remain_half_r;
  word_t mix_r;
  word_t drift_sum_r;
  logic signed [WORD_W:0] drift_pair;
  word_t pull_drift_r;
  word_t remain_pull_r;
  word_t trim_max;
  word_t trim_pull;
  word_t trim_pull_r;
  word_t comp_drift_r;
  logic pulled;
  sym_num_t pull_symbol;

  // Shared multiplier
  word_t err_car_r;
  word_t err_tim_r;
  op_e op_r;
  logic [OP_W-1:0] res_count_r;
  logic mul_valid;
  word_t mul_a;
  word_t mul_b;
  logic prod_valid;
  prod_t prod;
  prod_t car_kp_prod_r;
  prod_t car_ki_prod_r;
  prod_t tim_kp_prod_r;
  prod_t tim_ki_prod_r;
  logic [GAIN_W-1:0] car_kp;
  logic [GAIN_W-1:0] car_ki;
  logic [GAIN_W-1:0] tim_kp;
  logic [GAIN_W-1:0] tim_ki;

  // Prediction and gear
  turn32_t pred_phase_r;
  word_t pred_delay_r;
  logic [GEAR_W-1:0] gear_count_r;
  logic gear_r;

  assign search_entry = (i_state == CH_SEARCH) && (state_prev_r != CH_SEARCH);
  assign locked = (i_state == CH_FILL) || (i_state == CH_TRACK);
  assign fit_usable = i_fit.valid && i_fit.ok && (i_fit.quality >= i_live.fit_threshold) && locked;
  assign fit_take = fit_usable && (loop_state_r == LOOP_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_prev_r <= CH_SEARCH;
    end else begin
      state_prev_r <= i_state;
    end
  end

  // Gains by gear
  assign car_kp = gear_r ? i_live.car_kp_track : i_live.car_kp_acq;
  assign car_ki = gear_r ? i_live.car_ki_track : i_live.car_ki_acq;
  assign tim_kp = gear_r ? i_live.tim_kp_track : i_live.tim_kp_acq;
  assign tim_ki = gear_r ? i_live.tim_ki_track : i_live.tim_ki_acq;

  // Gear shift a programmed number of symbols after lock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_count_r <= '0;
      gear_r <= 1'b0;
    end else if (!locked) begin
      gear_count_r <= '0;
      gear_r <= 1'b0;
    end else begin
      if (i_fit.valid && (gear_count_r != '1)) begin
        gear_count_r <= gear_count_r + 1'b1;
      end
      // Hold the gear while an update runs, so that one update never mixes the gains
      if (loop_state_r == LOOP_IDLE) begin
        gear_r <= (gear_count_r >= i_live.gear_count);
      end
    end
  end

  // Frequency words from the acquisition and from integer corrections
  assign acq_freq = (i_acq_result.mode == FFT_8K) ? word_t'(i_acq_result.cfo_angle) <<< ACQ_SHIFT_8K
      : word_t'(i_acq_result.cfo_angle) <<< ACQ_SHIFT_4K;
  assign corr_freq = (mode_r == FFT_8K) ? word_t'(i_int_corr) <<< CORR_SHIFT_8K
      : word_t'(i_int_corr) <<< CORR_SHIFT_4K;

  // Update sequence
  always_comb begin
    loop_state_nxt = loop_state_r;
    case (loop_state_r)
      LOOP_IDLE: begin
        if (fit_take) begin
          loop_state_nxt = LOOP_COMP;
        end
      end
      LOOP_COMP: begin
        if (comp_index_r == SCAN_W'(ALIGN_DEPTH - 1)) begin
          loop_state_nxt = LOOP_COMP_MUL;
        end
      end
      LOOP_COMP_MUL: loop_state_nxt = LOOP_COMP_WAIT;
      LOOP_COMP_WAIT: begin
        if (prod_valid) begin
          loop_state_nxt = LOOP_MUL;
        end
      end
      LOOP_MUL: begin
        if (op_r == OP_PULL) begin
          loop_state_nxt = LOOP_WAIT;
        end
      end
      LOOP_WAIT: begin
        if (prod_valid && (res_count_r == OP_W'(OP_PULL))) begin
          loop_state_nxt = LOOP_CAR_INT;
        end
      end
      LOOP_CAR_INT: loop_state_nxt = LOOP_CAR_PROP;
      LOOP_CAR_PROP: loop_state_nxt = LOOP_CAR_FREQ;
      LOOP_CAR_FREQ: loop_state_nxt = LOOP_TIM;
      LOOP_TIM: loop_state_nxt = LOOP_COUPLE;
      LOOP_COUPLE: loop_state_nxt = i_live.couple ? LOOP_COUPLE_WAIT : LOOP_STEP_SUM;
      LOOP_COUPLE_WAIT: begin
        if (prod_valid) begin
          loop_state_nxt = LOOP_STEP_SUM;
        end
      end
      LOOP_STEP_SUM: loop_state_nxt = LOOP_STEP;
      LOOP_STEP: loop_state_nxt = LOOP_IDLE;
      default: loop_state_nxt = LOOP_IDLE;
    endcase
    if (search_entry) begin
      loop_state_nxt = LOOP_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_state_r <= LOOP_IDLE;
      op_r <= OP_CAR_KP;
      res_count_r <= '0;
    end else begin
      loop_state_r <= loop_state_nxt;
      if (loop_state_r == LOOP_MUL) begin
        op_r <= op_e'(op_r + 1'b1);
      end else if (loop_state_r == LOOP_IDLE) begin
        op_r <= OP_CAR_KP;
      end
      if ((loop_state_r == LOOP_IDLE) || (loop_state_r == LOOP_COMP_WAIT)) begin
        res_count_r <= '0;
      end else if (prod_valid) begin
        res_count_r <= res_count_r + 1'b1;
      end
    end
  end

  // Errors: the wrapped phase change and the timing error, positive when late. Both are
  // reduced by the corrections that reach the front end after this symbol's window, so
  // that a correction is not made a second time while it is in flight. The timing error
  // also drops the alignment that had landed by this symbol's window, so that the loop
  // only ever sees the drift.
  assign comp_entry = history_r[comp_index_r[HISTORY_PTR_W-1:0]];
  assign comp_in_flight = COMPENSATE && (comp_index_r < SCAN_W'(HISTORY_DEPTH))
      && comp_entry.valid && sym_reached(comp_entry.symbol, fit_symbol_r);
  assign comp_landed = COMPENSATE && (comp_index_r < SCAN_W'(HISTORY_DEPTH))
      && comp_entry.valid && (comp_entry.after == fit_symbol_r);

  // Scan index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (loop_state_r == LOOP_IDLE)) begin
      comp_index_r <= '0;
    end else if (loop_state_r == LOOP_COMP) begin
      comp_index_r <= comp_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_symbol_r <= '0;
    end else if (fit_take) begin
      fit_symbol_r <= i_fit.symbol;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fit_take) begin
      err_car_r <= i_fit.phase_delta;
      fit_delay_r <= i_fit.delay;
      err_drift_r <= -(i_fit.delay_delta <<< (FIT_FRAC - DELAY_FRAC));
      freq_before_r <= freq_r;
    end
    if (loop_state_r == LOOP_IDLE) begin
      comp_freq_r  <= '0;
      comp_adj_r   <= '0;
      comp_drift_r <= '0;
    end else if (loop_state_r == LOOP_COMP) begin
      if (comp_in_flight) begin
        comp_freq_r <= sat_add(comp_freq_r, comp_entry.freq_change);
        comp_adj_r  <= sat_add(comp_adj_r, comp_entry.adj);
      end
      if (comp_landed) begin
        comp_drift_r <= comp_entry.adj >>> ADJ_TO_ERR_SHIFT;
      end
    end

    // The pull-in measures the drift without the alignment and the phase step that
    // landed on this symbol. The drift and the jump both wrap at 128 samples in Q8.24,
    // which leaves their difference exact while the drift stays under 64 samples.
    if ((loop_state_r == LOOP_COMP) && (comp_index_r == '0)) begin
      err_drift_r <= err_drift_r - to_fit(fit_jump_r);
    end
    if (loop_state_r == LOOP_COMP_MUL) begin
      err_drift_r <= sat_add(err_drift_r, comp_drift_r);
    end

    // The product arrives three cycles after LOOP_COMP_MUL, so tim_wide_r and comp_tim_r
    // are ready. The fitted delay wraps at 8,192 samples and the alignment total does not,
    // so the difference is taken in Q13.24, where it wraps the same way, and saturates to
    // the loop word.
    tim_wide_r <= -{fit_delay_r, (FIT_FRAC - DELAY_FRAC)'(0)}
        - {align_landed[WORD_W-1], align_landed, (FIT_FRAC - ALIGN_FRAC)'(0)};
    comp_tim_r <= comp_adj_r >>> ADJ_TO_ERR_SHIFT;
    if ((loop_state_r == LOOP_COMP_WAIT) && prod_valid) begin
      err_car_r <= err_car_r - prod[WORD_W-1:0];
      err_tim_r <= sat_sub(tim_word, comp_tim_r);
    end
  end

  always_comb begin
    tim_word = tim_wide_r[WORD_W-1:0];
    if (tim_wide_r > TIM_MAX) begin
      tim_word = TIM_MAX[WORD_W-1:0];
    end else if (tim_wide_r < TIM_MIN) begin
      tim_word = TIM_MIN[WORD_W-1:0];
    end
  end

  // History of the last updates, kept after they are applied
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_wr_r <= '0;
      for (int i = 0; i < HISTORY_DEPTH; i++) begin
        history_r[i].valid <= 1'b0;
      end
    end else if (!locked || search_entry || i_acq_found) begin
      history_wr_r <= '0;
      for (int i = 0; i < HISTORY_DEPTH; i++) begin
        history_r[i].valid <= 1'b0;
      end
    end else if (queue_push) begin
      history_wr_r <= history_wr_r + 1'b1;
      history_r[history_wr_r].valid <= 1'b1;
      history_r[history_wr_r].symbol <= apply_symbol;
      history_r[history_wr_r].after <= apply_symbol + 1'b1;
      history_r[history_wr_r].freq_change <= freq_r - freq_before_r;
      history_r[history_wr_r].adj <= adj_r;
    end
  end

  // Multiplier operands
  always_comb begin
    mul_valid = (loop_state_r == LOOP_MUL) || (loop_state_r == LOOP_COMP_MUL)
        || ((loop_state_r == LOOP_COUPLE) && i_live.couple);
    mul_a = err_car_r;
    mul_b = word_t'({1'b0, car_kp});
    if (loop_state_r == LOOP_COMP_MUL) begin
      mul_a = comp_freq_r;
      mul_b = word_t'({{(WORD_W - LENGTH_W) {1'b0}}, length});
    end else if (loop_state_r == LOOP_COUPLE) begin
      mul_a = freq_r;
      mul_b = i_live.couple_ratio;
    end else begin
      case (op_r)
        OP_CAR_KP: begin
          mul_a = err_car_r;
          mul_b = word_t'({1'b0, car_kp});
        end
        OP_CAR_KI: begin
          mul_a = err_car_r;
          mul_b = word_t'({1'b0, car_ki});
        end
        OP_TIM_KP: begin
          mul_a = err_tim_r;
          mul_b = word_t'({1'b0, tim_kp});
        end
        OP_TIM_KI: begin
          mul_a = err_tim_r;
          mul_b = word_t'({1'b0, tim_ki});
        end
        default: begin
          mul_a = pull_drift_r;
          mul_b = word_t'({{(WORD_W - RECIP_W) {1'b0}}, recip});
        end
      endcase
    end
  end

  jdb_track_mul #(
      .A_W(WORD_W),
      .B_W(WORD_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_valid(prod_valid),
      .o_p    (prod)
  );

  always_ff @(posedge i_clk) begin
    if (prod_valid && ((loop_state_r == LOOP_MUL) || (loop_state_r == LOOP_WAIT))) begin
      case (res_count_r)
        OP_W'(OP_CAR_KP): car_kp_prod_r <= prod;
        OP_W'(OP_CAR_KI): car_ki_prod_r <= prod;
        OP_W'(OP_TIM_KP): tim_kp_prod_r <= prod;
        OP_W'(OP_TIM_KI): tim_ki_prod_r <= prod;
        default: pull_prod_r <= prod;
      endcase
    end
  end

  // Carrier loop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= FFT_4K;
      prefix_r <= '0;
      freq_r <= '0;
      car_prop_r <= '0;
      car_prop_diff_r <= '0;
      nco_step_r <= 1'b0;
    end else begin
      nco_step_r <= i_acq_found || i_int_corr_valid;
      if (i_acq_found) begin
        mode_r <= i_acq_result.mode;
        prefix_r <= i_acq_result.prefix;
        freq_r <= acq_freq;
        car_prop_r <= '0;
      end else if (search_entry) begin
        freq_r <= '0;
        car_prop_r <= '0;
      end else if (i_int_corr_valid) begin
        freq_r <= freq_r + corr_freq;
      end else begin
        case (loop_state_r)
          LOOP_CAR_INT: freq_r <= sat_add(freq_r, sat_shift(car_ki_prod_r, CAR_SHIFT));
          LOOP_CAR_PROP: begin
            car_prop_r <= sat_shift(car_kp_prod_r, CAR_SHIFT);
            car_prop_diff_r <= sat_shift(car_kp_prod_r, CAR_SHIFT) - car_prop_r;
          end
          LOOP_CAR_FREQ: freq_r <= sat_add(freq_r, car_prop_diff_r);
          default: ;
        endcase
      end
    end
  end

  // Timing loop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_NOMINAL;
      tim_int_r <= '0;
      couple_r <= '0;
      step_offset_r <= '0;
      adj_r <= '0;
    end else if (search_entry || i_acq_found) begin
      step_r <= STEP_NOMINAL;
      tim_int_r <= '0;
      couple_r <= '0;
      step_offset_r <= '0;
    end else begin
      case (loop_state_r)
        LOOP_TIM: begin
          adj_r <= sat_shift(tim_kp_prod_r, TIM_P_SHIFT);
          if (repull_now || pull_now) begin
            adj_r <= catch_adj;
            tim_int_r <= sat_add(tim_int_r, sat_shift(pull_prod_r, PULL_SHIFT));
            repull_amount_r <= sat_shift(pull_prod_r, PULL_SHIFT);
            repull_drift_r <= err_drift_r;
          end else if (remain_now || average_now) begin
            adj_r <= catch_adj;
            tim_int_r <= sat_add(tim_int_r, remain_pull_r);
            repull_amount_r <= sat_shift(pull_prod_r, PULL_SHIFT);
            remain_drift_r <= err_drift_r;
            remain_half_r <= catch_half_r;
            mix_r <= sat_sub(catch_half_r, remain_half_r);
            drift_sum_r <= sat_add(repull_drift_r, err_drift_r);
          end else if (trim_now) begin
            adj_r <= catch_adj;
            tim_int_r <= sat_add(tim_int_r, trim_pull_r);
          end else if (quiet_now) begin
            adj_r <= '0;
          end else if ((!pulled || gear_r) && !repull_hold) begin
            tim_int_r <= sat_add(tim_int_r, sat_shift(tim_ki_prod_r, TIM_I_SHIFT));
          end
          pull_r <= sat_shift(pull_prod_r, PULL_SHIFT);
        end
        LOOP_COUPLE: begin
          if (!i_live.couple) begin
            couple_r <= '0;
          end
        end
        LOOP_COUPLE_WAIT: begin
          if (prod_valid) begin
            couple_r <= sat_shift(prod, COUPLE_SHIFT);
          end
        end
        LOOP_STEP_SUM: begin
          if (pull_now) begin
            tim_int_r <= sat_sub(pull_r, couple_r);
            step_offset_r <= pull_r;
            pull_first_r <= pull_r;
          end else if (refine_now) begin
            tim_int_r <= sat_sub(pull_mean_r, couple_r);
            step_offset_r <= pull_mean_r;
          end else begin
            step_offset_r <= sat_add(tim_int_r, couple_r);
          end
        end
        LOOP_STEP: step_r <= STEP_NOMINAL + step_offset_r;
        default:   ;
      endcase
    end
  end

  // Catch-up after a clock step. The windows up to the one the correction lands on still
  // drift by d each, and the fit measures its window at the middle, so the phase step is
  // e + (D + N / 2(N + L)) d, where D is the lead. The remainder's phase step takes off the
  // first drift once, because one window after the first landing runs with that correction
  // only. The mean's phase step takes off the first drift and the remainder's for the same
  // reason.
  assign lead = LEAD_W'((mode_r == FFT_8K) ? APPLY_8K : APPLY_4K);

  // Mean of the remainder's drift and this one, floored. The sum takes one bit more, so it
  // never saturates.
  assign drift_pair = {remain_drift_r[WORD_W-1], remain_drift_r}
      + {err_drift_r[WORD_W-1], err_drift_r};

  // The trim's drift runs from the middle of the window before the mean's landing, so its
  // first half window still ran at the remainder's step. That share of the mean's change,
  // N / 2(N + L) of it, is the difference of their half-window terms and is taken off.
  always_ff @(posedge i_clk) begin
    if ((loop_state_r == LOOP_MUL) && (op_r == OP_CAR_KP)) begin
      pull_drift_r <= average_now ? drift_pair[WORD_W:1]
          : trim_now ? sat_sub(err_drift_r, mix_r) : err_drift_r;
    end
  end

  always_ff @(posedge i_clk) begin
    case (loop_state_r)
      LOOP_CAR_INT: begin
        remain_pull_r <= sat_sub(sat_shift(pull_prod_r, PULL_SHIFT), repull_amount_r);
        trim_pull_r <= trim_pull;
        catch_base_r <= remain_now ? sat_sub(err_tim_r, repull_drift_r)
            : average_now ? sat_sub(err_tim_r, drift_sum_r) : err_tim_r;
        catch_half_r <= (mode_r == FFT_8K) ? sat_shift(pull_prod_r, HALF_SHIFT_8K)
            : sat_shift(pull_prod_r, HALF_SHIFT_4K);
        catch_once_r <= pull_drift_r;
        catch_twice_r <= sat_add(pull_drift_r, pull_drift_r);
      end
      LOOP_CAR_PROP: begin
        catch_sum_r <= sat_add(catch_base_r, catch_half_r);
        case (lead)
          LEAD_W'(0): catch_lead_r <= '0;
          LEAD_W'(1): catch_lead_r <= catch_once_r;
          LEAD_W'(2): catch_lead_r <= catch_twice_r;
          default: catch_lead_r <= sat_add(catch_twice_r, catch_once_r);
        endcase
      end
      LOOP_CAR_FREQ: catch_r <= sat_add(catch_sum_r, catch_lead_r);
      default: ;
    endcase
  end

  // Trim's step change
  assign trim_max = (mode_r == FFT_8K) ? TRIM_MAX_8K : TRIM_MAX_4K;

  always_comb begin
    trim_pull = sat_shift(pull_prod_r, PULL_SHIFT);
    if (trim_pull > trim_max) begin
      trim_pull = trim_max;
    end else if (trim_pull < -trim_max) begin
      trim_pull = -trim_max;
    end
  end

  // One adjustment of at most PIECE_MAX, the limit of a single resampler adjustment
  assign catch_adj = clamp_piece(catch_r) <<< ADJ_TO_ERR_SHIFT;

  // Correction queue. An update is queued as its last step completes and leaves at the
  // end of the window it names, or at the first window end after that when the output
  // has held pass 1 back. Before lock every change goes straight through.
  assign apply_symbol = fit_symbol_r + sym_num_t'((mode_r == FFT_8K) ? APPLY_8K : APPLY_4K);
  assign queue_push = (loop_state_r == LOOP_STEP);
  assign queue_head = queue_r[queue_rd_r];
  assign queue_pop = (queue_count_r != '0) && i_window_end
      && sym_reached(i_window_symbol, queue_head.symbol);

  always_comb begin
    queue_entry.symbol = apply_symbol;
    queue_entry.freq = freq_r;
    queue_entry.step = STEP_NOMINAL + step_offset_r;
    queue_entry.adj = adj_r;
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_wr_r] <= queue_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      queue_wr_r <= '0;
      queue_rd_r <= '0;
      applied_freq_r <= '0;
      applied_step_r <= STEP_NOMINAL;
      res_adj_valid_r <= 1'b0;
      res_adj_r <= '0;
    end else if (!locked || search_entry || i_acq_found) begin
      queue_count_r <= '0;
      queue_wr_r <= '0;
      queue_rd_r <= '0;
      applied_freq_r <= freq_r;
      applied_step_r <= step_r;
      res_adj_valid_r <= 1'b0;
    end else begin
      res_adj_valid_r <= queue_pop || piece_valid;
      if (queue_pop) begin
        applied_freq_r <= queue_head.freq;
        applied_step_r <= queue_head.step;
        res_adj_r <= queue_head.adj;
        queue_rd_r <= queue_rd_r + 1'b1;
      end else if (piece_valid) begin
        res_adj_r <= piece <<< ADJ_TO_ERR_SHIFT;
      end
      if (queue_push) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (QUEUE_PTR_W + 1)'(queue_push)
          - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  // Window alignment, held off while the loop reads the kept steps
  assign align_clear = !locked || search_entry || i_acq_found;
  assign scan_clear  = (loop_state_r == LOOP_IDLE);
  assign scan_step   = (loop_state_r == LOOP_COMP);
  assign scan_done   = (loop_state_r == LOOP_COMP_MUL);
  assign align_busy  = fit_take || scan_step || scan_done;

  jdb_loop_align #(
      .ALIGN_4K(ALIGN_4K),
      .ALIGN_8K(ALIGN_8K)
  ) u_align (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (align_clear),
      .i_mode         (mode_r),
      .i_prefix       (prefix_r),
      .i_backoff      (i_bank_cfg[i_next_bank].backoff),
      .i_rolloff      (i_bank_cfg[i_next_bank].rolloff),
      .i_fill         (i_state == CH_FILL),
      .i_busy         (align_busy),
      .i_window_end   (i_window_end),
      .i_window_symbol(i_window_symbol),
      .i_align_valid  (i_align_valid),
      .i_align_symbol (i_align_symbol),
      .i_align_ok     (i_align_ok),
      .i_align_offset (i_align_offset),
      .i_scan_clear   (scan_clear),
      .i_scan_valid   (scan_step),
      .i_scan_index   (comp_index_r),
      .i_scan_symbol  (fit_symbol_r),
      .i_scan_done    (scan_done),
      .i_p1_start     (i_p1_start),
      .i_p1_symbol    (i_p1_symbol),
      .i_pred_delay   (pred_delay_r),
      .o_land         (align_land),
      .o_land_amount  (align_land_amount),
      .o_landed       (align_landed),
      .o_p1_jump      (p1_jump),
      .o_pred_delay   (align_pred_delay),
      .o_total        (o_align_total),
      .o_jump_valid   (jump_valid),
      .o_jump_symbol  (jump_symbol)
  );

  jdb_loop_land u_land (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (align_clear),
      .i_land         (align_land),
      .i_land_amount  (align_land_amount),
      .i_loop_adj     (queue_pop),
      .i_adj_valid    (res_adj_valid_r),
      .i_res_valid    (i_res_valid),
      .i_window_start (i_window_start),
      .i_nco_freq     (o_nco_freq),
      .o_piece_valid  (piece_valid),
      .o_piece        (piece),
      .o_skip_valid   (o_res_skip_valid),
      .o_skip         (o_res_skip),
      .o_nco_adj_valid(o_nco_adj_valid),
      .o_nco_adj      (o_nco_adj)
  );

  // Mean of the first two pulls
  always_ff @(posedge i_clk) begin
    if (loop_state_r == LOOP_COUPLE) begin
      pull_mean_r <= sat_add(pull_first_r >>> 1, pull_r >>> 1);
    end
  end

  // Pass 1 fits against the previous fit, so a drift spans one symbol only when the fit
  // before it had the symbol just before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked) begin
      last_fit_seen_r <= 1'b0;
      last_fit_symbol_r <= '0;
      drift_single_r <= 1'b0;
    end else if (i_fit.valid) begin
      last_fit_seen_r   <= 1'b1;
      last_fit_symbol_r <= i_fit.symbol;
      if (fit_take) begin
        drift_single_r <= last_fit_seen_r && (i_fit.symbol == last_fit_symbol_r + 1'b1);
      end
    end
  end

  assign length = {mode_r == FFT_8K, mode_r == FFT_4K, 1'b0, prefix_r};
  assign drift_valid = (loop_state_r == LOOP_COMP_WAIT) && prod_valid;
  assign update_end = (loop_state_r == LOOP_STEP);

  jdb_loop_pull u_pull (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_locked      (locked),
      .i_acq_found   (i_acq_found),
      .i_length      (length),
      .i_lead        (lead),
      .i_gear        (gear_r),
      .i_fit_take    (fit_take),
      .i_drift       (err_drift_r),
      .i_drift_single(drift_single_r),
      .i_drift_valid (drift_valid),
      .i_update_end  (update_end),
      .i_apply_symbol(apply_symbol),
      .o_recip       (recip),
      .o_pull        (pull_now),
      .o_refine      (refine_now),
      .o_repull      (repull_now),
      .o_remain      (remain_now),
      .o_average     (average_now),
      .o_trim        (trim_now),
      .o_quiet       (quiet_now),
      .o_hold        (repull_hold),
      .o_pulled      (pulled),
      .o_pull_symbol (pull_symbol)
  );

  // Prediction for the next symbol's fit, in the fit's Q13.19. The delay prediction is the
  // drift without the alignment, and jdb_loop_align adds what landed between the window
  // of the previous pass 1 and this one.
  always_ff @(posedge i_clk) begin
    if (i_fit.valid) begin
      fit_jump_r  <= p1_jump;
      fit_delta_r <= i_fit.delay_delta;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_phase_r <= '0;
      pred_delay_r <= '0;
      fit_ok_r <= 1'b0;
    end else if (search_entry || !locked) begin
      pred_phase_r <= '0;
      pred_delay_r <= '0;
      fit_ok_r <= 1'b0;
    end else begin
      fit_ok_r <= i_fit.valid && i_fit.ok;
      if (i_fit.valid && i_fit.ok) begin
        pred_phase_r <= i_fit.phase_delta;
      end
      if (fit_ok_r) begin
        pred_delay_r <= fit_delta_r + (fit_jump_r >>> (ALIGN_FRAC - DELAY_FRAC));
      end
    end
  end

  // Before lock the NCO follows acquisition and integer corrections in the same cycle as
  // o_nco_step, because the generation count must mark the first sample at the new frequency
  assign o_nco_freq = locked ? applied_freq_r : freq_r;
  assign o_nco_step = nco_step_r;
  assign o_res_step = locked ? applied_step_r : step_r;
  assign o_res_adj_valid = res_adj_valid_r;
  assign o_res_adj = res_adj_r;
  assign o_pred_phase = pred_phase_r;
  assign o_pred_delay = align_pred_delay;
  assign o_gear = gear_r;

  // Rate restarts. A landing that moves the step by RATE_LIMIT or more in one go (the pull,
  // its refinement, a clock-step catch-up and its remainder, or a large integral update)
  // leaves the windows before it with inter-carrier interference above about -54 dB at the
  // band edge, the most that 44 dB MER can take for 0.5 dB, so the first window after it
  // becomes a restart symbol. The limit is 0.48 ppm at 4K and half that at 8K, whose band
  // edge lies twice as many subcarriers out. The integral's ordinary updates move the step
  // by far less, and the averages forget what they leave long before it adds up.
  assign rate_limit = (mode_r == FFT_8K) ? RATE_LIMIT_8K : RATE_LIMIT_4K;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_pop_r <= 1'b0;
      rate_valid_r <= 1'b0;
      rate_symbol_r <= '0;
    end else if (!locked || search_entry || i_acq_found) begin
      rate_pop_r   <= 1'b0;
      rate_valid_r <= 1'b0;
    end else begin
      rate_pop_r <= queue_pop;
      if (rate_pop_r && ((rate_change_r >= rate_limit) || (rate_change_r <= -rate_limit))) begin
        rate_valid_r  <= 1'b1;
        rate_symbol_r <= rate_after_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      rate_after_r  <= queue_head.symbol + 1'b1;
      rate_change_r <= queue_head.step - applied_step_r;
    end
  end

  // The estimator and channel control restart from the first symbol whose window follows
  // the pulled step, the last rate restart and the last large alignment landing before
  // TRACK. All move at window ends, thousands of cycles before a pass reads them, so two
  // register stages cost nothing.
  assign pull_after = pull_symbol + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_valid_r   <= 1'b0;
      latest_symbol_r  <= '0;
      restart_valid_r  <= 1'b0;
      restart_symbol_r <= '0;
    end else begin
      latest_valid_r <= pulled || rate_valid_r;
      latest_symbol_r <= (rate_valid_r && (!pulled || sym_reached(rate_symbol_r, pull_after)))
          ? rate_symbol_r : pull_after;
      restart_valid_r <= latest_valid_r;
      restart_symbol_r <= (jump_valid && sym_reached(jump_symbol, latest_symbol_r)) ? jump_symbol
          : latest_symbol_r;
    end
  end

  assign o_restart_valid = restart_valid_r;
  assign o_restart_symbol = restart_symbol_r;

  // Store skip over a catch-up in the tracking gear. It opens with the catch-up's fit and
  // closes at the window end after the mean's landing with a lead of two or more, and the
  // remainder's otherwise, by which time the restart symbol names the first window after
  // it. The mean can be queued after the remainder has landed, so the remainder's landing
  // alone must not close it. The trim after the mean stays under the rate-restart limit
  // and needs no skip. The hold count closes it in any case.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked || search_entry || i_acq_found) begin
      skip_valid_r  <= 1'b0;
      skip_symbol_r <= '0;
      skip_queued_r <= 1'b0;
      skip_landed_r <= 1'b0;
      skip_last_r   <= '0;
    end else if (repull_now && gear_r) begin
      skip_valid_r  <= 1'b1;
      skip_symbol_r <= fit_symbol_r;
      skip_queued_r <= 1'b0;
      skip_landed_r <= 1'b0;
    end else if (skip_valid_r) begin
      if (((remain_now && (lead < LEAD_W'(2))) || average_now)
          && (loop_state_r == LOOP_STEP)) begin
        skip_queued_r <= 1'b1;
        skip_last_r   <= apply_symbol;
      end
      if (skip_queued_r && queue_pop && (queue_head.symbol == skip_last_r)) begin
        skip_landed_r <= 1'b1;
      end
      if ((skip_landed_r && i_window_end) || !repull_hold) begin
        skip_valid_r <= 1'b0;
      end
    end
  end

  assign o_skip_valid  = skip_valid_r;
  assign o_skip_symbol = skip_symbol_r;

  // Bank fields other than the backoff and roll-off stay unread, because the mode and
  // prefix come from the acquisition result. The mean of two drifts drops its lowest bit.
  logic unused_ok;
  assign unused_ok = &{1'b0, i_bank_cfg, i_next_bank, i_live, i_acq_result, i_fit, drift_pair[0]};

`ifndef SYNTHESIS
  // The catch-up builds the lead times the drift from the drift and twice the drift
  if ((APPLY_4K > 3) || (APPLY_8K > 3)) begin : g_lead_check
    $error("jdb_loop: APPLY_4K and APPLY_8K must be at most 3");
  end

  a_corr_before_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_int_corr_valid |-> !locked && (loop_state_r == LOOP_IDLE));

  a_acq_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acq_found |-> i_state == CH_SEARCH);

  // Checked as an immediate assertion, because Verilator samples loop_state_r after the
  // update in the concurrent form and fails on every accepted fit
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_fit.valid && i_fit.ok && locked) begin
      a_one_update : assert (loop_state_r == LOOP_IDLE);
    end
  end

  // A rate restart compares each landing with the step that the landing before left
  a_pop_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |=> !queue_pop);

  a_adj_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_adj_valid |=> !o_res_adj_valid);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && locked |-> (queue_count_r < (QUEUE_PTR_W + 1)'(QUEUE_DEPTH)) || queue_pop);
`endif

endmodule
