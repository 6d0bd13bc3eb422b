// Carrier and timing loops of one channel, run once per symbol on the pass-1 fit. The
// carrier loop is a proportional-integral loop on the per-symbol phase change and sets
// the NCO frequency. The timing loop is a proportional-integral loop on the fitted delay,
// with the proportional part as a one-shot resampler phase step and the integral part
// (optionally plus a term coupled to the carrier frequency) on the resampler step. Once
// locked, the result of the fit of symbol s waits in a short queue and reaches the front end
// at the end of the window of symbol s + APPLY_4K (or APPLY_8K), so the channel's own
// sample count fixes where it lands, whatever the shared FFT's load. In the acquisition
// gear the step is set once from the measured drift, and the integral then waits for the
// tracking gear while the phase steps pull the timing in. From lock on, the window alignment
// moves the resampler so that the windows sit on the programmed backoff of the strongest
// path, in steps paced through the gap after a window.
module jdb_loop
  import jdb_pkg::*;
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
    input logic signed [4:0] i_int_corr,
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
    input logic signed [31:0] i_align_offset,
    output logic signed [31:0] o_nco_freq,
    output logic o_nco_step,
    output logic o_nco_adj_valid,
    output turn32_t o_nco_adj,
    output logic [31:0] o_res_step,
    output logic o_res_adj_valid,
    output logic signed [31:0] o_res_adj,
    output turn32_t o_pred_phase,
    output logic signed [31:0] o_pred_delay,
    output logic o_gear,
    output logic o_pull_valid,
    output sym_num_t o_pull_symbol,
    output logic signed [31:0] o_align_total
);

  localparam int WORD_W = 32;
  localparam int PROD_W = 2 * WORD_W;
  localparam int GAIN_W = 16;
  localparam int CAR_SHIFT = 24;
  localparam int TIM_P_SHIFT = 9;
  localparam int TIM_I_SHIFT = 16;
  localparam int COUPLE_SHIFT = 31;
  localparam logic [WORD_W-1:0] STEP_NOMINAL = 32'h8000_0000;
  localparam int GEAR_W = 8;
  localparam int LENGTH_W = 14;
  localparam int RECIP_W = 21;
  localparam int RECIP_SHIFT = 32;
  localparam int PULL_SHIFT = 25;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int HISTORY_DEPTH = 4;
  localparam int HISTORY_PTR_W = $clog2(HISTORY_DEPTH);
  localparam int ADJ_TO_ERR_SHIFT = 7;
  localparam bit COMPENSATE = (APPLY_4K > 0) || (APPLY_8K > 0);

  // Window alignment, in OFDM samples Q8.24 unless named otherwise
  localparam int ALIGN_DEPTH = 8;
  localparam int ALIGN_PTR_W = $clog2(ALIGN_DEPTH);
  localparam int SCAN_W = ALIGN_PTR_W;
  localparam logic signed [WORD_W-1:0] ALIGN_DEAD = 32'sh0001_0000;
  localparam logic signed [WORD_W-1:0] ALIGN_FULL = 32'sh0100_0000;
  localparam logic signed [WORD_W-1:0] ALIGN_MAX = 32'sh0800_0000;
  localparam int ALIGN_SHIFT = 2;
  // A piece of 0.875 sample (1.75 input samples) keeps the resampler's step plus
  // adjustment inside 0 to 4 input samples at any clock offset we track
  localparam logic signed [WORD_W-1:0] PIECE_MAX = 32'sh00E0_0000;
  localparam int PACE_CYCLES = 12;
  localparam int PACE_OUTPUTS = 3;
  localparam int PACE_W = 4;

  // Re-pull in the tracking gear on a drift of more than 1/16 sample per symbol (6.8 ppm
  // at 8K with the 1,024 prefix), then not again for REPULL_HOLD fits
  localparam logic signed [WORD_W-1:0] REPULL_DRIFT = 32'sh0010_0000;
  localparam int REPULL_HOLD = 8;
  localparam int HOLD_W = $clog2(REPULL_HOLD + 1);

  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [PROD_W-1:0] prod_t;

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

  typedef struct packed {
    logic valid;
    sym_num_t target;
    word_t amount;
    word_t total;
  } align_t;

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

  // Saturate a product after its fixed-point shift
  function automatic word_t sat_shift(input prod_t value, input int shift);
    prod_t shifted;
    shifted = value >>> shift;
    if (shifted > prod_t'(word_t'({1'b0, {(WORD_W - 1) {1'b1}}}))) begin
      return {1'b0, {(WORD_W - 1) {1'b1}}};
    end else if (shifted < prod_t'(word_t'({1'b1, {(WORD_W - 1) {1'b0}}}))) begin
      return {1'b1, {(WORD_W - 1) {1'b0}}};
    end
    return shifted[WORD_W-1:0];
  endfunction

  function automatic word_t sat_sub(input word_t a, input word_t b);
    logic signed [WORD_W:0] diff;
    diff = {a[WORD_W-1], a} - {b[WORD_W-1], b};
    if (diff[WORD_W] != diff[WORD_W-1]) begin
      return diff[WORD_W] ? {1'b1, {(WORD_W - 1) {1'b0}}} : {1'b0, {(WORD_W - 1) {1'b1}}};
    end
    return diff[WORD_W-1:0];
  endfunction

  function automatic word_t sat_add(input word_t a, input word_t b);
    logic signed [WORD_W:0] sum;
    sum = {a[WORD_W-1], a} + {b[WORD_W-1], b};
    if (sum[WORD_W] != sum[WORD_W-1]) begin
      return sum[WORD_W] ? {1'b1, {(WORD_W - 1) {1'b0}}} : {1'b0, {(WORD_W - 1) {1'b1}}};
    end
    return sum[WORD_W-1:0];
  endfunction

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

  // Corrections waiting for their window end
  sym_num_t fit_symbol_r;
  correction_t queue_r[QUEUE_DEPTH];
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
  history_t history_r[HISTORY_DEPTH];
  logic [HISTORY_PTR_W-1:0] history_wr_r;
  logic [SCAN_W-1:0] comp_index_r;
  history_t comp_entry;
  logic comp_in_flight;
  logic comp_landed;
  word_t comp_freq_r;
  word_t comp_adj_r;
  word_t comp_tim_r;
  word_t freq_before_r;

  // Window alignment: measurement, issue and bookkeeping
  logic align_take;
  logic align_req_r;
  word_t align_offset_r;
  sym_num_t align_symbol_r;
  logic align_diff_r;
  word_t align_remain_r;
  logic align_step_valid_r;
  word_t align_step_r;
  sym_num_t align_target_r;
  logic align_write;
  logic align_hold;
  sym_num_t align_target_final;
  align_t align_r[ALIGN_DEPTH];
  logic [ALIGN_PTR_W-1:0] align_wr_r;
  logic [ALIGN_PTR_W-1:0] align_land_r;
  logic [ALIGN_PTR_W:0] align_pending_r;
  logic align_land;
  sym_num_t align_head_target;
  word_t align_head_amount;
  word_t align_issued_r;
  word_t align_landed_total_r;
  word_t align_inflight_r;
  word_t align_landed_r;
  sym_num_t align_last_target_r;
  logic window_seen_r;
  sym_num_t window_done_r;
  word_t align_scan_amount;
  logic align_scan_in_flight;

  // Alignment jump in the prediction of the symbol it lands on
  word_t align_base_r;
  word_t entry_jump_r[ALIGN_DEPTH];
  word_t entry_pred_r[ALIGN_DEPTH];
  word_t base_jump_r;
  word_t base_pred_r;
  logic [ALIGN_DEPTH-1:0] p1_before;
  logic [ALIGN_DEPTH-1:0] p1_pick;
  word_t p1_pred;
  word_t p1_total;
  word_t p1_jump;
  word_t p1_landed_r;
  word_t p1_jump_r;
  word_t fit_jump_r;
  word_t fit_delta_r;
  logic fit_ok_r;

  // Landing sequence: the loop's phase step, then the alignment in paced pieces
  logic seq_active_r;
  word_t seq_remain_r;
  word_t seq_piece_r;
  logic seq_fresh_r;
  logic [PACE_W-1:0] pace_cycles_r;
  logic [1:0] pace_outputs_r;
  logic pace_done;
  logic piece_emit;

  // Frequency pull-in
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] rem_r;
  logic [LENGTH_W:0] rem_shift;
  logic [LENGTH_W+1:0] rem_diff;
  logic [RECIP_W-1:0] recip_r;
  logic [5:0] div_count_r;
  word_t err_drift_r;
  word_t pull_r;
  prod_t pull_prod_r;
  logic usable_prev_r;
  logic pull_now_r;
  logic repull_now_r;
  logic repull_over;
  logic repull_over_r;
  logic [HOLD_W-1:0] repull_hold_r;
  word_t comp_drift_r;
  logic pulled_r;
  sym_num_t pull_symbol_r;

  // Shared multiplier
  word_t err_car_r;
  word_t err_tim_r;
  op_e op_r;
  logic [2:0] res_count_r;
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
  assign acq_freq = (i_acq_result.mode == FFT_8K)
      ? word_t'(i_acq_result.cfo_angle) <<< 3 : word_t'(i_acq_result.cfo_angle) <<< 4;
  assign corr_freq = (mode_r == FFT_8K) ? word_t'(i_int_corr) <<< (WORD_W - $clog2(
      N_MAX
  )) : word_t'(i_int_corr) <<< (WORD_W - $clog2(
      N_MIN
  ));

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
        if (prod_valid && (res_count_r == 3'(OP_PULL))) begin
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
  assign align_scan_amount = align_r[comp_index_r].amount;
  assign align_scan_in_flight = align_r[comp_index_r].valid
      && sym_reached(align_r[comp_index_r].target, fit_symbol_r);

  always_ff @(posedge i_clk) begin
    if (fit_take) begin
      err_car_r <= i_fit.phase_delta;
      err_tim_r <= -i_fit.delay;
      err_drift_r <= -i_fit.delay_delta;
      fit_symbol_r <= i_fit.symbol;
      freq_before_r <= freq_r;
    end
    if (loop_state_r == LOOP_IDLE) begin
      comp_index_r <= '0;
      comp_freq_r <= '0;
      comp_adj_r <= '0;
      comp_drift_r <= '0;
      align_inflight_r <= '0;
    end else if (loop_state_r == LOOP_COMP) begin
      comp_index_r <= comp_index_r + 1'b1;
      if (comp_in_flight) begin
        comp_freq_r <= sat_add(comp_freq_r, comp_entry.freq_change);
        comp_adj_r <= sat_add(comp_adj_r, comp_entry.adj);
      end
      if (comp_landed) begin
        comp_drift_r <= comp_entry.adj >>> ADJ_TO_ERR_SHIFT;
      end
      if (align_scan_in_flight) begin
        align_inflight_r <= sat_add(align_inflight_r, align_scan_amount);
      end
    end

    // The pull-in measures the drift without the alignment and the phase step that
    // landed on this symbol
    if ((loop_state_r == LOOP_COMP) && (comp_index_r == '0)) begin
      err_drift_r <= sat_sub(err_drift_r, fit_jump_r);
    end
    if (loop_state_r == LOOP_COMP_MUL) begin
      err_drift_r <= sat_add(err_drift_r, comp_drift_r);
    end

    // The product arrives three cycles after LOOP_COMP_MUL, so comp_tim_r is ready
    if (loop_state_r == LOOP_COMP_MUL) begin
      align_landed_r <= sat_sub(align_issued_r, align_inflight_r);
    end
    comp_tim_r <= sat_add(comp_adj_r >>> ADJ_TO_ERR_SHIFT, align_landed_r);
    if ((loop_state_r == LOOP_COMP_WAIT) && prod_valid) begin
      err_car_r <= err_car_r - prod[WORD_W-1:0];
      err_tim_r <= sat_sub(err_tim_r, comp_tim_r);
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
          mul_a = err_drift_r;
          mul_b = word_t'({{(WORD_W - RECIP_W) {1'b0}}, recip_r});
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
        3'(OP_CAR_KP): car_kp_prod_r <= prod;
        3'(OP_CAR_KI): car_ki_prod_r <= prod;
        3'(OP_TIM_KP): tim_kp_prod_r <= prod;
        3'(OP_TIM_KI): tim_ki_prod_r <= prod;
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
          // After a re-pull the integral waits while the phase steps take out the error
          // that built up before the new step landed, as after the first pull-in
          if (repull_now_r) begin
            tim_int_r <= sat_add(tim_int_r, sat_shift(pull_prod_r, PULL_SHIFT));
          end else if ((!pulled_r || gear_r) && (repull_hold_r == '0)) begin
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
          if (pull_now_r) begin
            tim_int_r <= sat_sub(pull_r, couple_r);
            step_offset_r <= pull_r;
          end else begin
            step_offset_r <= sat_add(tim_int_r, couple_r);
          end
        end
        LOOP_STEP: step_r <= STEP_NOMINAL + step_offset_r;
        default:   ;
      endcase
    end
  end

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
      res_adj_valid_r <= queue_pop || piece_emit;
      if (queue_pop) begin
        applied_freq_r <= queue_head.freq;
        applied_step_r <= queue_head.step;
        res_adj_r <= queue_head.adj;
        queue_rd_r <= queue_rd_r + 1'b1;
      end else if (piece_emit) begin
        res_adj_r <= seq_piece_r <<< ADJ_TO_ERR_SHIFT;
      end
      if (queue_push) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (QUEUE_PTR_W + 1)'(queue_push)
          - (QUEUE_PTR_W + 1)'(queue_pop);
    end
  end

  // Window alignment. A measurement asks for the part of its offset that has not been
  // issued yet. Offsets above one sample are issued whole up to ALIGN_MAX per symbol,
  // smaller ones a quarter at a time to average the measurement noise.
  assign align_take = i_align_valid && i_align_ok && locked;
  assign align_hold = i_window_end || fit_take || (loop_state_r == LOOP_COMP)
      || (loop_state_r == LOOP_COMP_MUL);
  assign align_write = align_step_valid_r && !align_hold;

  // A target window that has already ended moves to the next one, so the landing still
  // depends only on the channel's own sample count
  always_comb begin
    align_target_final = align_target_r;
    if (window_seen_r && sym_reached(window_done_r, align_target_r)) begin
      align_target_final = window_done_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked || search_entry || i_acq_found) begin
      align_req_r <= 1'b0;
      align_diff_r <= 1'b0;
      align_step_valid_r <= 1'b0;
      align_issued_r <= '0;
      align_last_target_r <= '0;
      window_seen_r <= 1'b0;
      window_done_r <= '0;
    end else begin
      if (i_window_end) begin
        window_seen_r <= 1'b1;
        window_done_r <= i_window_symbol;
      end

      // Measurement
      if (align_take) begin
        align_req_r <= 1'b1;
        align_offset_r <= i_align_offset;
        align_symbol_r <= i_align_symbol;
      end else if (!align_diff_r && !align_step_valid_r) begin
        align_req_r <= 1'b0;
      end

      // Remainder against the total issued
      align_diff_r <= align_req_r && !align_take && !align_diff_r && !align_step_valid_r;
      if (align_req_r && !align_diff_r && !align_step_valid_r) begin
        align_remain_r <= sat_sub(align_offset_r, align_issued_r);
        align_target_r <= align_symbol_r
            + sym_num_t'((mode_r == FFT_8K) ? ALIGN_8K : ALIGN_4K);
      end

      // Step and target
      if (align_diff_r) begin
        align_step_valid_r <= (align_remain_r > ALIGN_DEAD) || (align_remain_r < -ALIGN_DEAD);
        if (align_remain_r > ALIGN_MAX) begin
          align_step_r <= ALIGN_MAX;
        end else if (align_remain_r < -ALIGN_MAX) begin
          align_step_r <= -ALIGN_MAX;
        end else if ((align_remain_r > ALIGN_FULL) || (align_remain_r < -ALIGN_FULL)) begin
          align_step_r <= align_remain_r;
        end else begin
          align_step_r <= align_remain_r >>> ALIGN_SHIFT;
        end
        if (!sym_reached(align_target_r, align_last_target_r + 1'b1)) begin
          align_target_r <= align_last_target_r + 1'b1;
        end
      end

      // Issue
      if (align_write) begin
        align_step_valid_r <= 1'b0;
        align_issued_r <= sat_add(align_issued_r, align_step_r);
        align_last_target_r <= align_target_final;
      end
    end
  end

  // Issued alignments, kept after they land for the fits that follow
  assign align_head_target = align_r[align_land_r].target;
  assign align_head_amount = align_r[align_land_r].amount;
  assign align_land = (align_pending_r != '0) && i_window_end
      && sym_reached(i_window_symbol, align_head_target);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked || search_entry || i_acq_found) begin
      align_wr_r <= '0;
      align_land_r <= '0;
      align_pending_r <= '0;
      align_landed_total_r <= '0;
      align_base_r <= '0;
      for (int i = 0; i < ALIGN_DEPTH; i++) begin
        align_r[i].valid <= 1'b0;
      end
    end else begin
      if (align_write) begin
        align_wr_r <= align_wr_r + 1'b1;
        align_r[align_wr_r].valid <= 1'b1;
        align_r[align_wr_r].target <= align_target_final;
        align_r[align_wr_r].amount <= align_step_r;
        align_r[align_wr_r].total <= sat_add(align_issued_r, align_step_r);
        if (align_r[align_wr_r].valid) begin
          align_base_r <= align_r[align_wr_r].total;
        end
      end
      if (align_land) begin
        align_land_r <= align_land_r + 1'b1;
        align_landed_total_r <= sat_add(align_landed_total_r, align_head_amount);
      end
      align_pending_r <= align_pending_r + (ALIGN_PTR_W + 1)'(align_write)
          - (ALIGN_PTR_W + 1)'(align_land);
    end
  end

  // Landing sequence. The loop's phase step goes first, then pieces of at most PIECE_MAX.
  // Every adjustment waits until three resampler outputs issued after the previous one
  // have appeared, so that each accumulator update takes at most one adjustment and the
  // spare pair an adjustment may use is free again.
  assign pace_done = (pace_cycles_r == '0) && (pace_outputs_r == '0);
  assign piece_emit = seq_active_r && pace_done && !seq_fresh_r && !res_adj_valid_r
      && !queue_pop && (seq_remain_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked || search_entry || i_acq_found) begin
      seq_active_r <= 1'b0;
      seq_remain_r <= '0;
      seq_piece_r <= '0;
      seq_fresh_r <= 1'b0;
      pace_cycles_r <= '0;
      pace_outputs_r <= '0;
    end else begin
      seq_fresh_r <= align_land || piece_emit;
      if (align_land) begin
        seq_active_r <= 1'b1;
        seq_remain_r <= -align_head_amount;
      end else if (piece_emit) begin
        seq_remain_r <= seq_remain_r - seq_piece_r;
      end else if (seq_active_r && pace_done && !seq_fresh_r && !res_adj_valid_r
          && (seq_remain_r == '0)) begin
        seq_active_r <= 1'b0;
      end

      if (seq_remain_r > PIECE_MAX) begin
        seq_piece_r <= PIECE_MAX;
      end else if (seq_remain_r < -PIECE_MAX) begin
        seq_piece_r <= -PIECE_MAX;
      end else begin
        seq_piece_r <= seq_remain_r;
      end

      if (res_adj_valid_r) begin
        pace_cycles_r <= PACE_W'(PACE_CYCLES);
        pace_outputs_r <= 2'(PACE_OUTPUTS);
      end else if (pace_cycles_r != '0) begin
        pace_cycles_r <= pace_cycles_r - 1'b1;
      end else if ((pace_outputs_r != '0) && i_res_valid) begin
        pace_outputs_r <= pace_outputs_r - 1'b1;
      end
    end
  end

  // Reciprocal of the symbol length, 2^32 / (N + L), by restoring division one bit per
  // cycle. It restarts with every acquisition result and ends long before the first fit.
  assign length = {mode_r == FFT_8K, mode_r == FFT_4K, 1'b0, prefix_r};
  assign rem_shift = {rem_r, div_count_r == 6'(RECIP_SHIFT + 1)};
  assign rem_diff = {1'b0, rem_shift} - {2'b0, length};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_count_r <= 6'(RECIP_SHIFT + 1);
      rem_r <= '0;
      recip_r <= '0;
    end else if (i_acq_found) begin
      div_count_r <= 6'(RECIP_SHIFT + 1);
      rem_r <= '0;
      recip_r <= '0;
    end else if (div_count_r != '0) begin
      div_count_r <= div_count_r - 1'b1;
      if (rem_diff[LENGTH_W+1]) begin
        rem_r   <= rem_shift[LENGTH_W-1:0];
        recip_r <= {recip_r[RECIP_W-2:0], 1'b0};
      end else begin
        rem_r   <= rem_diff[LENGTH_W-1:0];
        recip_r <= {recip_r[RECIP_W-2:0], 1'b1};
      end
    end
  end

  // Pull-in on the second of two usable fits in a row, once per lock. In the tracking gear
  // a drift well beyond the noise on two usable fits in a row means the clock has stepped,
  // and the step moves by the second fit's drift instead of waiting for the integral. The
  // first fit is not used, because the step may have come in the middle of its symbol.
  assign repull_over = gear_r && (repull_hold_r == '0)
      && ((err_drift_r > REPULL_DRIFT) || (err_drift_r < -REPULL_DRIFT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_prev_r <= 1'b0;
      pull_now_r <= 1'b0;
      pulled_r <= 1'b0;
      repull_now_r <= 1'b0;
      repull_over_r <= 1'b0;
      repull_hold_r <= '0;
    end else if (!locked) begin
      usable_prev_r <= 1'b0;
      pull_now_r <= 1'b0;
      pulled_r <= 1'b0;
      repull_now_r <= 1'b0;
      repull_over_r <= 1'b0;
      repull_hold_r <= '0;
    end else begin
      if (fit_take) begin
        repull_now_r <= 1'b0;
        if (repull_hold_r != '0) begin
          repull_hold_r <= repull_hold_r - 1'b1;
        end
      end
      if ((loop_state_r == LOOP_COMP_WAIT) && prod_valid) begin
        repull_over_r <= repull_over && !repull_over_r;
        repull_now_r <= repull_over && repull_over_r;
      end
      if ((loop_state_r == LOOP_STEP) && repull_now_r) begin
        repull_hold_r <= HOLD_W'(REPULL_HOLD);
      end
      if (i_fit.valid) begin
        usable_prev_r <= fit_usable;
      end
      if (fit_take) begin
        pull_now_r <= usable_prev_r && !gear_r && !pulled_r;
      end
      if ((loop_state_r == LOOP_STEP) && pull_now_r) begin
        pulled_r <= 1'b1;
        pull_symbol_r <= apply_symbol;
      end
    end
  end

  // Prediction for the next symbol's fit. The delay prediction is the drift without the
  // alignment, plus what landed between the window of the previous pass 1 and this one.
  // The alignments kept are in target order, so the newest with a target before this
  // symbol gives the total landed ahead of its window, and the steps that land after an
  // older symbol's window but before its pass (a cut frame, an output stall) all count.
  // The predictions for every choice are ready in registers, so a pass 1 only adds a
  // 16-bit compare and a mux ahead of the fit's first adder.
  always_comb begin
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      p1_before[i] = align_r[i].valid && !sym_reached(align_r[i].target, i_p1_symbol);
    end
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      p1_pick[i] = p1_before[i] && ((ALIGN_PTR_W'(i + 1) == align_wr_r)
          || !p1_before[(i+1)%ALIGN_DEPTH]);
    end
    p1_pred = (p1_pick == '0) ? base_pred_r : '0;
    p1_total = (p1_pick == '0) ? align_base_r : '0;
    p1_jump = (p1_pick == '0) ? base_jump_r : '0;
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      p1_pred = p1_pred | (p1_pick[i] ? entry_pred_r[i] : '0);
      p1_total = p1_total | (p1_pick[i] ? align_r[i].total : '0);
      p1_jump = p1_jump | (p1_pick[i] ? entry_jump_r[i] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !locked || search_entry || i_acq_found) begin
      p1_landed_r <= '0;
      p1_jump_r <= '0;
    end else if (i_p1_start) begin
      p1_landed_r <= p1_total;
      p1_jump_r <= p1_jump;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ALIGN_DEPTH; i++) begin
      entry_jump_r[i] <= sat_sub(align_r[i].total, p1_landed_r);
      entry_pred_r[i] <= sat_sub(pred_delay_r, entry_jump_r[i]);
    end
    base_jump_r <= sat_sub(align_base_r, p1_landed_r);
    base_pred_r <= sat_sub(pred_delay_r, base_jump_r);
    if (i_fit.valid) begin
      fit_jump_r <= p1_jump_r;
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
        pred_delay_r <= sat_add(fit_delta_r, fit_jump_r);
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
  assign o_pred_delay = p1_pred;
  assign o_gear = gear_r;
  assign o_pull_valid = pulled_r;
  assign o_pull_symbol = pull_symbol_r;
  assign o_align_total = align_landed_total_r;

  // The carrier loop works on frequency only, because pass 2 removes every symbol's
  // common phase
  assign o_nco_adj_valid = 1'b0;
  assign o_nco_adj = '0;

  // Modes come from the acquisition result, not from the table banks
  logic unused_ok;
  assign unused_ok = &{1'b0, i_bank_cfg, i_next_bank, i_live, i_acq_result, i_fit,
      i_window_start};

`ifndef SYNTHESIS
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

  a_recip_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fit_take |-> div_count_r == '0);

  a_adj_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_adj_valid |=> !o_res_adj_valid);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && locked |-> (queue_count_r < (QUEUE_PTR_W + 1)'(QUEUE_DEPTH)) || queue_pop);

  // An alignment that has not landed is never overwritten
  a_align_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      align_write |-> (align_pending_r < (ALIGN_PTR_W + 1)'(ALIGN_DEPTH)) || align_land);

  a_align_land_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) align_land |-> !seq_active_r);

  // Every piece has been taken by the resampler before the next window opens
  a_align_before_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_start |-> !seq_active_r);
`endif

endmodule
