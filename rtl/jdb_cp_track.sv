// Pass 1: continuous-pilot fit of one symbol's common phase and delay. For each entry of
// the symbol's CP list we read the bin and the estimator store at the same subcarrier,
// take the angle of bin * conj(H) against the prediction from the previous symbol, and
// sum the weighted terms of the 2x2 least-squares system, one pilot per cycle. The solve
// gives the change against the prediction, which is added to the unwrapped phase and to
// the delay. The delay is signed Q13.19 and wraps modulo 8,192 samples, which the pass-2
// derotation cannot tell apart, so it can take up any alignment total. A first walk of the
// list reads only the store and sets the weight scale of the symbol from its largest |H|^2.
module jdb_cp_track
  import jdb_pkg::*;
#(
    parameter int MIN_PILOTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input chan_state_e i_state,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_p1_start,
    input frame_tag_t i_p1_tag,
    output logic o_p1_done,
    output logic o_bin_rd_en,
    output sc_index_t o_bin_rd_addr,
    input iq18_t i_bin_rd_data,
    output logic o_cp_rd_en,
    output logic o_cp_rd_bank,
    output logic [CP_PTR_W-1:0] o_cp_rd_ptr,
    input sc_index_t i_cp_rd_index,
    input logic i_cp_rd_ref,
    input logic i_cp_rd_excluded,
    output logic o_store_rd_en,
    output sc_index_t o_store_rd_addr,
    input iq18_t i_store_rd_est,
    input logic i_store_rd_valid,
    input turn32_t i_pred_phase,
    input logic signed [DELAY_W-1:0] i_pred_delay,
    output fit_t o_fit
);

  localparam int X_W = 14;
  localparam int ANGLE_W = 18;
  localparam int W_W = 16;
  localparam int Z_W = 36;
  localparam int Z_SHIFT = 1;
  localparam int PHASE_W = $bits(turn32_t);
  localparam int DELAY_FRAC = 19;
  localparam int SLOPE_W = 31;
  localparam int SLOPE_FRAC = SLOPE_W - DELAY_W + DELAY_FRAC;
  localparam int TERM_FRAC = 8;
  localparam int TERM_W = W_W + TERM_FRAC + 1;
  localparam int WIDE_W = 44;
  localparam int SUM_W = 32;
  localparam int SQ_W = 36;
  localparam int PILOTS_W = 8;
  localparam int QUALITY_W = 16;
  localparam int CMULT_LATENCY = 3;
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_LATENCY = (CORDIC_ITER + 1) / 2 + 2;
  localparam int NORM_STAGES = 2;
  localparam int ANGLE_DELAY = NORM_STAGES + CORDIC_LATENCY;
  localparam int TERM_STAGES = 5;

  // Last list entry to its term: both reads, the read enable and bin registers, the
  // product, the angle and the terms, then a margin before the solve takes the sums
  localparam int READ_REGS = 2;
  localparam int DRAIN_MARGIN = 3;
  localparam int DRAIN = 2 * P1_RD_LATENCY + READ_REGS + CMULT_LATENCY + ANGLE_DELAY
      + TERM_STAGES + DRAIN_MARGIN;
  localparam int DRAIN_W = $clog2(DRAIN + 1);

  // Last entry of the level walk to its exponent: both reads, the square and the sum, the
  // level and its leading one
  localparam int LEVEL_WAIT = 2 * P1_RD_LATENCY + READ_REGS + 4;
  localparam int LEVEL_W = $clog2(LEVEL_WAIT + 1);

  // The largest weight of a symbol has its leading one at WEIGHT_TOP, so the weight sum of
  // 255 pilots in 2^-8 units still fits SUM_W
  localparam int WEIGHT_TOP = W_W - 2;
  localparam int POWER_W = SQ_W + 1;
  localparam int POWER_LEAD_W = $clog2(POWER_W);
  localparam int SCALED_W = POWER_W + WEIGHT_TOP;

  localparam int LEAD_W = $clog2(Z_W);
  localparam int KEEP_BITS = ANGLE_W - 2;

  typedef logic signed [X_W-1:0] x_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DELAY_W-1:0] delay_t;

  typedef struct packed {
    logic ref_bit;
    x_t   x;
  } pilot_side_t;

  typedef struct packed {
    logic valid;
    logic ref_bit;
    x_t x;
    logic [W_W-1:0] weight;
  } pilot_angle_t;

  typedef enum logic [2:0] {
    CP_IDLE,
    CP_LIST,
    CP_LEVEL,
    CP_DRAIN,
    CP_SOLVE,
    CP_UPDATE,
    CP_COMMIT
  } cp_state_e;

  // Subcarrier of an index, as a fraction of N times 2^X_W
  function automatic x_t index_to_x(input sc_index_t index, input fft_mode_e mode);
    sc_index_t half;
    logic signed [IDX_W:0] freq;
    half = (mode == FFT_8K) ? sc_index_t'(N_MAX / 2) : sc_index_t'(N_MIN / 2);
    freq = $signed({1'b0, index}) - $signed({1'b0, half});
    return (mode == FFT_8K) ? x_t'(freq <<< 1) : x_t'(freq <<< 2);
  endfunction

  function automatic term_t round_shift(input logic signed [WIDE_W-1:0] value, input int shift);
    // Terms are bounded by the weight, so the head of the rounded value is sign only
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [WIDE_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = (value + (WIDE_W'(1) <<< (shift - 1))) >>> shift;
    return rounded[TERM_W-1:0];
  endfunction

  // Control
  cp_state_e state_r;
  cp_state_e state_nxt;
  logic [CP_PTR_W-1:0] ptr_r;
  logic [CP_PTR_W-1:0] count_r;
  logic [DRAIN_W-1:0] drain_r;
  logic [LEVEL_W-1:0] level_wait_r;
  logic level_walk_r;
  logic bank_r;
  fft_mode_e mode_r;
  sym_num_t symbol_r;
  logic [P1_RD_LATENCY-1:0] list_pipe_r;

  // Accumulators and prediction
  turn32_t phase_r;
  delay_t delay_r;
  logic started_r;
  turn32_t base_phase_r;
  delay_t base_delay_r;
  logic [PREFIX_W-1:0] backoff_r;
  angle_t pred_angle;
  logic signed [SLOPE_W-1:0] pred_slope;
  logic signed [SLOPE_W-1:0] ramp_slope_r;

  // Bin and store reads
  logic rd_en_r;
  sc_index_t rd_addr_r;
  pilot_side_t [P1_RD_LATENCY:0] rd_side_r;
  logic [P1_RD_LATENCY:1] rd_valid_r;
  pilot_side_t b_side_r;
  logic b_valid_r;
  iq18_t b_bin_r;
  iq18_t b_est_r;
  logic b_est_valid_r;

  // Pilot weight and product with the store
  logic [SQ_W-1:0] sq_re_r;
  logic [SQ_W-1:0] sq_im_r;
  logic [POWER_W-1:0] est_power_r;
  logic [POWER_W-1:0] level_r;
  logic [POWER_LEAD_W-1:0] weight_shift_r;
  // The weight keeps W_W bits of the scaled power, whose head is zero by the level
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCALED_W-1:0] scaled_power;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [W_W-1:0] weight_r;
  logic [1:0] est_valid_pipe_r;
  logic [2:0] level_pipe_r;
  pilot_side_t c1_side_r;
  logic c1_valid_r;
  pilot_side_t c2_side_r;
  logic c2_valid_r;
  pilot_side_t c_side_r;
  logic c_valid_r;
  logic z_valid;
  logic signed [Z_W-1:0] z_re;
  logic signed [Z_W-1:0] z_im;

  // Normalization and angle
  pilot_angle_t [ANGLE_DELAY-1:0] angle_side_r;
  logic signed [Z_W-1:0] d_re_r;
  logic signed [Z_W-1:0] d_im_r;
  logic [Z_W-2:0] z_bound;
  logic [LEAD_W-1:0] z_lead;
  logic [LEAD_W-1:0] d_shift_r;
  logic e_valid_r;
  angle_t e_re_r;
  angle_t e_im_r;
  logic angle_valid;
  // Only the angle of bin * conj(H) is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] angle_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  angle_t angle;
  // The reference bit leaves the pipe two stages early, for the prediction
  /* verilator lint_off UNUSEDSIGNAL */
  pilot_angle_t f_side;
  /* verilator lint_on UNUSEDSIGNAL */

  // Prediction at the pilot, from the product bits at the angle's scale
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [X_W+SLOPE_W-1:0] slope_prod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  angle_t pred_r;

  // Terms and sums
  logic res_valid_r;
  x_t res_x_r;
  angle_t res_resid_r;
  logic [W_W-1:0] res_weight_r;
  logic prod1_valid_r;
  x_t prod1_x_r;
  angle_t prod1_resid_r;
  logic prod1_weighted_r;
  term_t prod1_s0_r;
  logic signed [WIDE_W-1:0] prod1_wx_r;
  logic signed [WIDE_W-1:0] prod1_wr_r;
  logic term1_valid_r;
  x_t term1_x_r;
  angle_t term1_resid_r;
  logic term1_weighted_r;
  term_t term1_s0_r;
  term_t term1_s1_r;
  term_t term1_t0_r;
  logic prod2_valid_r;
  logic prod2_weighted_r;
  term_t prod2_s0_r;
  term_t prod2_s1_r;
  term_t prod2_t0_r;
  logic signed [WIDE_W-1:0] prod2_xs1_r;
  logic signed [WIDE_W-1:0] prod2_rs1_r;
  logic signed [WIDE_W-1:0] prod2_rt0_r;
  logic term_valid_r;
  logic term_weighted_r;
  term_t term_s0_r;
  term_t term_s1_r;
  term_t term_s2_r;
  term_t term_t0_r;
  term_t term_t1_r;
  term_t term_q_r;
  sum_t sum_s0_r;
  sum_t sum_s1_r;
  sum_t sum_s2_r;
  sum_t sum_t0_r;
  sum_t sum_t1_r;
  sum_t sum_q_r;
  logic [PILOTS_W-1:0] pilots_r;

  // Solve and update
  logic solve_start;
  logic solve_done;
  logic solve_ok;
  turn32_t solve_phase;
  delay_t solve_delay;
  logic [QUALITY_W-1:0] solve_quality;
  logic fit_ok_r;
  turn32_t new_phase_r;
  delay_t new_delay_r;
  logic [QUALITY_W-1:0] quality_r;
  fit_t fit_r;
  logic done_r;

  // Sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      CP_IDLE: begin
        if (i_p1_start) begin
          state_nxt = (i_bank_cfg[i_p1_tag.cfg_bank].cp_count == '0) ? CP_DRAIN : CP_LIST;
        end
      end
      CP_LIST: begin
        if (ptr_r == count_r - 1'b1) begin
          state_nxt = level_walk_r ? CP_LEVEL : CP_DRAIN;
        end
      end
      CP_LEVEL:  if (level_wait_r == '0) state_nxt = CP_LIST;
      CP_DRAIN:  if (drain_r == '0) state_nxt = CP_SOLVE;
      CP_SOLVE:  if (solve_done) state_nxt = CP_UPDATE;
      CP_UPDATE: state_nxt = CP_COMMIT;
      CP_COMMIT: state_nxt = CP_IDLE;
      default:   state_nxt = CP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CP_IDLE;
      ptr_r <= '0;
      drain_r <= '0;
      level_wait_r <= '0;
      level_walk_r <= 1'b0;
      list_pipe_r <= '0;
    end else begin
      state_r <= state_nxt;
      list_pipe_r <= {list_pipe_r[P1_RD_LATENCY-2:0], state_r == CP_LIST};
      if (state_r == CP_LIST) begin
        ptr_r <= ptr_r + 1'b1;
      end else begin
        ptr_r <= '0;
      end
      if (state_r == CP_DRAIN) begin
        if (drain_r != '0) begin
          drain_r <= drain_r - 1'b1;
        end
      end else begin
        drain_r <= DRAIN_W'(DRAIN);
      end

      // Level walk first, then the fit walk
      if (state_r == CP_LEVEL) begin
        if (level_wait_r != '0) begin
          level_wait_r <= level_wait_r - 1'b1;
        end
      end else begin
        level_wait_r <= LEVEL_W'(LEVEL_WAIT);
      end
      if ((state_r == CP_IDLE) && i_p1_start) begin
        level_walk_r <= 1'b1;
      end else if ((state_r == CP_LEVEL) && (level_wait_r == '0)) begin
        level_walk_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r   <= 1'b0;
      mode_r   <= FFT_4K;
      symbol_r <= '0;
      count_r  <= '0;
    end else if ((state_r == CP_IDLE) && i_p1_start) begin
      bank_r   <= i_p1_tag.cfg_bank;
      mode_r   <= i_p1_tag.mode;
      symbol_r <= i_p1_tag.symbol;
      count_r  <= i_bank_cfg[i_p1_tag.cfg_bank].cp_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == CP_IDLE) && i_p1_start) begin
      base_phase_r <= phase_r + i_pred_phase;
      base_delay_r <= delay_r + i_pred_delay;
      backoff_r <= i_p1_tag.backoff;
    end
  end

  // The fit is taken against this prediction, truncated to the angle and slope widths
  assign pred_angle = base_phase_r[PHASE_W-1-:ANGLE_W];
  assign pred_slope = base_delay_r[DELAY_W-1-:SLOPE_W];

  // Pass 2 stores the bins without the backoff ramp, so we take the ramp out of the
  // prediction and the loops see only the timing error. The slope wraps like the delay,
  // which moves the product below by whole turns only because x times 2^14 is even.
  always_ff @(posedge i_clk) begin
    ramp_slope_r <= pred_slope - SLOPE_W'({backoff_r, SLOPE_FRAC'(0)});
  end

  assign o_cp_rd_en   = (state_r == CP_LIST);
  assign o_cp_rd_bank = bank_r;
  assign o_cp_rd_ptr  = ptr_r;

  // Entries out of order. The type stream passes one list entry per subcarrier, so an
  // entry it skips still moves its position on by one. We keep the same position here,
  // one bit wider than an index, so that the fit uses exactly the stream's pilots.
  logic list_entry;
  logic list_begun_r;
  logic [IDX_W:0] list_pos_r;
  logic entry_used;

  assign list_entry = list_pipe_r[P1_RD_LATENCY-1];
  assign entry_used = !list_begun_r || ({1'b0, i_cp_rd_index} > list_pos_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_begun_r <= 1'b0;
    end else if (((state_r == CP_IDLE) && i_p1_start)
        || ((state_r == CP_LEVEL) && (level_wait_r == '0))) begin
      list_begun_r <= 1'b0;
    end else if (list_entry) begin
      list_begun_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_pos_r <= '0;
    end else if (list_entry) begin
      list_pos_r <= entry_used ? {1'b0, i_cp_rd_index} : list_pos_r + 1'b1;
    end
  end

  // Bin and store reads for every pilot outside the exclusions, the store alone in the
  // level walk. The valid bits are reset all the way to the product, because the angle
  // pipe after it is cleared by reset and would otherwise take a pilot left in the flops
  // from before the reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
      rd_valid_r <= '0;
      b_valid_r <= 1'b0;
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      rd_en_r <= list_entry && entry_used && !i_cp_rd_excluded;
      rd_valid_r <= {rd_valid_r[P1_RD_LATENCY-1:1], rd_en_r};
      b_valid_r <= rd_valid_r[P1_RD_LATENCY] && !level_walk_r;
      c1_valid_r <= b_valid_r;
      c2_valid_r <= c1_valid_r;
      c_valid_r <= c2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r <= i_cp_rd_index;
    rd_side_r[0].ref_bit <= i_cp_rd_ref;
    rd_side_r[0].x <= index_to_x(i_cp_rd_index, mode_r);
    for (int s = 1; s <= P1_RD_LATENCY; s++) begin
      rd_side_r[s] <= rd_side_r[s-1];
    end
    b_side_r <= rd_side_r[P1_RD_LATENCY];
    b_bin_r <= i_bin_rd_data;
    b_est_r <= i_store_rd_est;
    b_est_valid_r <= i_store_rd_valid;
  end

  assign o_bin_rd_en = rd_en_r && !level_walk_r;
  assign o_bin_rd_addr = rd_addr_r;
  assign o_store_rd_en = rd_en_r;
  assign o_store_rd_addr = rd_addr_r;

  // Stored pilot power
  always_ff @(posedge i_clk) begin
    sq_re_r <= SQ_W'(b_est_r.re * b_est_r.re);
    sq_im_r <= SQ_W'(b_est_r.im * b_est_r.im);
    est_power_r <= {1'b0, sq_re_r} + {1'b0, sq_im_r};
    est_valid_pipe_r <= {est_valid_pipe_r[0], b_est_valid_r};
  end

  // Level of the symbol's pilots
  // The OR of the powers has the leading one of the largest, which is all the scale needs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_pipe_r <= '0;
    end else begin
      level_pipe_r <= {level_pipe_r[1:0], rd_valid_r[P1_RD_LATENCY] && level_walk_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == CP_IDLE) && i_p1_start) begin
      level_r <= '0;
    end else if (level_pipe_r[2] && est_valid_pipe_r[1]) begin
      level_r <= level_r | est_power_r;
    end
    weight_shift_r <= POWER_LEAD_W'(leading_one(LEAD_VALUE_W'(level_r)));
  end

  // Weight: the power scaled so that the largest of the symbol lies in [2^14, 2^15), zero
  // where the store has no estimate
  assign scaled_power = {est_power_r, WEIGHT_TOP'(0)} >> weight_shift_r;

  always_ff @(posedge i_clk) begin
    if (!est_valid_pipe_r[1]) begin
      weight_r <= '0;
    end else begin
      weight_r <= W_W'(scaled_power);
    end
  end

  // Subcarrier and reference bit alongside the product
  always_ff @(posedge i_clk) begin
    c1_side_r <= b_side_r;
    c2_side_r <= c1_side_r;
    c_side_r  <= c2_side_r;
  end

  jdb_cmult #(
      .A_W  ($bits(b_bin_r.re)),
      .B_W  ($bits(b_est_r.re)),
      .OUT_W(Z_W),
      .SHIFT(Z_SHIFT)
  ) u_cmult (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (b_valid_r),
      .i_conj_b(1'b1),
      .i_a_re  (b_bin_r.re),
      .i_a_im  (b_bin_r.im),
      .i_b_re  (b_est_r.re),
      .i_b_im  (b_est_r.im),
      .o_valid (z_valid),
      .o_re    (z_re),
      .o_im    (z_im)
  );

  // Scale bin * conj(H) to the CORDIC width on its leading one
  assign z_bound = (z_re[Z_W-2:0] ^ {(Z_W - 1) {z_re[Z_W-1]}})
      | (z_im[Z_W-2:0] ^ {(Z_W - 1) {z_im[Z_W-1]}});

  always_comb begin
    z_lead = '0;
    for (int b = 0; b < Z_W - 1; b++) begin
      if (z_bound[b]) begin
        z_lead = LEAD_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    d_re_r <= z_re;
    d_im_r <= z_im;
    d_shift_r <= (z_lead > LEAD_W'(KEEP_BITS)) ? z_lead - LEAD_W'(KEEP_BITS) : '0;
    e_re_r <= angle_t'(d_re_r >>> d_shift_r);
    e_im_r <= angle_t'(d_im_r >>> d_shift_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= angle_side_r[NORM_STAGES-2].valid;
    end
  end

  // One process for the whole pipe, because it is a single packed vector
  always_ff @(posedge i_clk) begin
    angle_side_r[0].ref_bit <= c_side_r.ref_bit;
    angle_side_r[0].x <= c_side_r.x;
    angle_side_r[0].weight <= weight_r;
    for (int s = 1; s < ANGLE_DELAY; s++) begin
      angle_side_r[s].ref_bit <= angle_side_r[s-1].ref_bit;
      angle_side_r[s].x <= angle_side_r[s-1].x;
      angle_side_r[s].weight <= angle_side_r[s-1].weight;
    end
    if (!i_rst_n) begin
      for (int s = 0; s < ANGLE_DELAY; s++) begin
        angle_side_r[s].valid <= 1'b0;
      end
    end else begin
      angle_side_r[0].valid <= c_valid_r && z_valid;
      for (int s = 1; s < ANGLE_DELAY; s++) begin
        angle_side_r[s].valid <= angle_side_r[s-1].valid;
      end
    end
  end

  jdb_cordic_vec #(
      .WIDTH  (ANGLE_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (CORDIC_ITER)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(e_valid_r),
      .i_re   (e_re_r),
      .i_im   (e_im_r),
      .o_valid(angle_valid),
      .o_mag  (angle_mag),
      .o_angle(angle)
  );

  assign f_side = angle_side_r[ANGLE_DELAY-1];

  // Prediction at the pilot, with the reference sign as a half turn. It is formed at the
  // end of the angle pipe, because it is constant over the pass and narrower there.
  always_ff @(posedge i_clk) begin
    slope_prod_r <= ramp_slope_r * angle_side_r[ANGLE_DELAY-3].x;
    pred_r <= pred_angle + angle_t'(slope_prod_r[ANGLE_W+X_W-1-:ANGLE_W])
        + {angle_side_r[ANGLE_DELAY-2].ref_bit, {(ANGLE_W - 1) {1'b0}}};
  end

  // Residual against the prediction, wrapped to half a turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r   <= 1'b0;
      prod1_valid_r <= 1'b0;
      term1_valid_r <= 1'b0;
      prod2_valid_r <= 1'b0;
      term_valid_r  <= 1'b0;
    end else begin
      res_valid_r   <= f_side.valid && angle_valid;
      prod1_valid_r <= res_valid_r;
      term1_valid_r <= prod1_valid_r;
      prod2_valid_r <= term1_valid_r;
      term_valid_r  <= prod2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    res_x_r <= f_side.x;
    res_weight_r <= f_side.weight;
    res_resid_r <= angle - pred_r;
  end

  // Terms of the normal equations, all scaled by 2^TERM_FRAC in weight units and rounded
  // to nearest, because truncation would bias the small terms of weak pilots
  always_ff @(posedge i_clk) begin
    prod1_x_r <= res_x_r;
    prod1_resid_r <= res_resid_r;
    prod1_weighted_r <= (res_weight_r != '0);
    prod1_s0_r <= term_t'({res_weight_r, TERM_FRAC'(0)});
    prod1_wx_r <= WIDE_W'($signed({1'b0, res_weight_r}) * res_x_r);
    prod1_wr_r <= WIDE_W'($signed({1'b0, res_weight_r}) * res_resid_r);

    term1_x_r <= prod1_x_r;
    term1_resid_r <= prod1_resid_r;
    term1_weighted_r <= prod1_weighted_r;
    term1_s0_r <= prod1_s0_r;
    term1_s1_r <= round_shift(prod1_wx_r, X_W - TERM_FRAC);
    term1_t0_r <= round_shift(prod1_wr_r, ANGLE_W - TERM_FRAC);

    prod2_weighted_r <= term1_weighted_r;
    prod2_s0_r <= term1_s0_r;
    prod2_s1_r <= term1_s1_r;
    prod2_t0_r <= term1_t0_r;
    prod2_xs1_r <= WIDE_W'(term1_s1_r * term1_x_r);
    prod2_rs1_r <= WIDE_W'(term1_s1_r * term1_resid_r);
    prod2_rt0_r <= WIDE_W'(term1_t0_r * term1_resid_r);

    term_weighted_r <= prod2_weighted_r;
    term_s0_r <= prod2_s0_r;
    term_s1_r <= prod2_s1_r;
    term_t0_r <= prod2_t0_r;
    term_s2_r <= round_shift(prod2_xs1_r, X_W);
    term_t1_r <= round_shift(prod2_rs1_r, ANGLE_W);
    term_q_r <= round_shift(prod2_rt0_r, ANGLE_W);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilots_r <= '0;
    end else if ((state_r == CP_IDLE) && i_p1_start) begin
      pilots_r <= '0;
    end else if (term_valid_r && term_weighted_r && (pilots_r != '1)) begin
      pilots_r <= pilots_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == CP_IDLE) && i_p1_start) begin
      sum_s0_r <= '0;
      sum_s1_r <= '0;
      sum_s2_r <= '0;
      sum_t0_r <= '0;
      sum_t1_r <= '0;
      sum_q_r  <= '0;
    end else if (term_valid_r) begin
      sum_s0_r <= sum_s0_r + sum_t'(term_s0_r);
      sum_s1_r <= sum_s1_r + sum_t'(term_s1_r);
      sum_s2_r <= sum_s2_r + sum_t'(term_s2_r);
      sum_t0_r <= sum_t0_r + sum_t'(term_t0_r);
      sum_t1_r <= sum_t1_r + sum_t'(term_t1_r);
      sum_q_r  <= sum_q_r + sum_t'(term_q_r);
    end
  end

  // Solve
  assign solve_start = (state_r == CP_DRAIN) && (drain_r == '0);

  jdb_track_solve #(
      .SUM_W     (SUM_W),
      .MIN_PILOTS(MIN_PILOTS)
  ) u_solve (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (solve_start),
      .i_pilots (pilots_r),
      .i_s0     (sum_s0_r),
      .i_s1     (sum_s1_r),
      .i_s2     (sum_s2_r),
      .i_t0     (sum_t0_r),
      .i_t1     (sum_t1_r),
      .i_q      (sum_q_r),
      .o_done   (solve_done),
      .o_ok     (solve_ok),
      .o_phase  (solve_phase),
      .o_delay  (solve_delay),
      .o_quality(solve_quality)
  );

  // Update: a failed fit follows the prediction once tracking has started, else holds zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_ok_r <= 1'b0;
    end else if ((state_r == CP_SOLVE) && solve_done) begin
      fit_ok_r <= solve_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == CP_SOLVE) && solve_done) begin
      quality_r <= solve_quality;
      if (solve_ok) begin
        new_phase_r <= {pred_angle, {(PHASE_W - ANGLE_W) {1'b0}}} + solve_phase;
        new_delay_r <= {pred_slope, {(DELAY_W - SLOPE_W) {1'b0}}} + solve_delay;
      end else if (started_r) begin
        new_phase_r <= base_phase_r;
        new_delay_r <= base_delay_r;
      end else begin
        new_phase_r <= '0;
        new_delay_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      delay_r <= '0;
      started_r <= 1'b0;
      fit_r <= '0;
      done_r <= 1'b0;
    end else if (i_state == CH_SEARCH) begin
      // A pass under way still finishes, so the sequencer is never left waiting
      phase_r <= '0;
      delay_r <= '0;
      started_r <= 1'b0;
      fit_r <= '0;
      fit_r.valid <= (state_r == CP_UPDATE);
      fit_r.symbol <= symbol_r;
      done_r <= (state_r == CP_UPDATE);
    end else begin
      done_r <= (state_r == CP_UPDATE);
      fit_r.valid <= (state_r == CP_UPDATE);
      if (state_r == CP_UPDATE) begin
        fit_r.ok <= fit_ok_r;
        fit_r.symbol <= symbol_r;
        fit_r.phase_delta <= new_phase_r - phase_r;
        fit_r.delay_delta <= new_delay_r - delay_r;
        fit_r.phase <= new_phase_r;
        fit_r.delay <= new_delay_r;
        fit_r.quality <= quality_r;
        phase_r <= new_phase_r;
        delay_r <= new_delay_r;
        if (fit_ok_r) begin
          started_r <= 1'b1;
        end
      end
    end
  end

  assign o_fit = fit_r;
  assign o_p1_done = done_r;

  logic unused_ok;
  assign unused_ok = &{1'b0, i_p1_tag};

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p1_start |-> state_r == CP_IDLE);

  // Every level read is in the level before the fit walk starts
  a_level_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == CP_LEVEL) && (level_wait_r == '0) |-> !rd_en_r && (rd_valid_r == '0)
      && (level_pipe_r == '0));

  a_weight_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r && (state_r == CP_LIST) |-> weight_r < W_W'(1 << (WEIGHT_TOP + 1)));

  a_ptr_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CP_LIST |-> ptr_r < count_r);

  // The sums must hold still while the solve reads them
  a_terms_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      term_valid_r |-> state_r inside {CP_LIST, CP_DRAIN});

  a_residual_from_pilot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_valid_r |-> $past(
      f_side.valid && angle_valid
  ));

  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      solve_start |-> !rd_en_r && !b_valid_r && !c_valid_r && !res_valid_r && !prod1_valid_r
      && !term1_valid_r && !prod2_valid_r && !term_valid_r);

  a_cmult_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> z_valid);

  a_cordic_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_side.valid |-> angle_valid);

  a_done_with_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p1_done == o_fit.valid);
`endif

endmodule
