// Residual delay of each discriminator window, once per symbol. For every window we
// normalize the sums and form delta = den/(2 pi) Im{conj(A) B} S0^2 / (|A|^2 (S0 S2 - S1^2))
// in OFDM samples, Q8.24, with den = N over the half-width. One multiplier and one reciprocal
// follow a fixed 30-step schedule per window, and a window starts every 15 steps, while the
// one before waits for its reciprocal.
module jdb_align_solve
  import jdb_pkg::*;
  import jdb_align_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  fft_mode_e                         i_mode,
    input  align_sums_t [(1 << WINDOW_W)-1:0] i_sums,
    output logic                              o_valid,
    output window_t                           o_window,
    output logic                              o_ok,
    output logic signed [        DELAY_W-1:0] o_delta,
    output logic        [   POWER_MANT_W-1:0] o_power_m,
    output logic        [    POWER_EXP_W-1:0] o_power_e,
    output logic        [   POWER_MANT_W-1:0] o_s0_sq_m,
    output logic        [    POWER_EXP_W-1:0] o_s0_sq_e
);

  localparam int MANT_W = 18;
  localparam int MUL_A_W = 20;
  localparam int MUL_B_W = 19;
  // The A operand stays below 2^19 in magnitude, so every product fits one bit short of
  // the full width
  localparam int MUL_W = MUL_A_W + MUL_B_W - 1;
  localparam int WIDE_W = 2 * MANT_W + 1;
  localparam int EXP_W = 8;
  localparam int RECIP_IN_W = 2 * MANT_W;
  localparam int RECIP_EXP_W = $clog2(RECIP_IN_W + 1);
  localparam int RECIP_FRAC = MANT_W - 1;
  localparam int Q_SHIFT = 16;
  localparam int DELTA_PROD_W = 38;
  // A window is used with a weight sum of at least F / 2^WEIGHT_SHARE_LOG
  localparam int WEIGHT_SHARE_LOG = 5;
  // 2^19 / (2 pi), so den / (2 pi) = SCALE 2^(log2 den - 19)
  localparam logic signed [MUL_B_W-1:0] SCALE = MUL_B_W'(83443);
  localparam int SCALE_SHIFT = 19;
  localparam offset_t DELTA_MAX = {1'b0, {(OFFSET_W - 1) {1'b1}}};
  localparam offset_t DELTA_MIN = -DELTA_MAX;

  // Schedule of one window in two halves of 15 slots. A product issued in one slot is in
  // prod_r two slots later, and the halves of two windows share the multiplier without
  // collision (first half 2 to 8, 13 and 14, second half 9 and 11).
  localparam int SLOT_W = 4;
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(14);
  localparam logic [SLOT_W-1:0] MUL_LATENCY = SLOT_W'(2);
  localparam logic [SLOT_W-1:0] ST_LEAD = SLOT_W'(0);
  localparam logic [SLOT_W-1:0] ST_NORM = SLOT_W'(1);
  localparam logic [SLOT_W-1:0] ST_CROSS_1 = SLOT_W'(2);
  localparam logic [SLOT_W-1:0] ST_CROSS_2 = SLOT_W'(3);
  localparam logic [SLOT_W-1:0] ST_POWER_1 = SLOT_W'(4);
  localparam logic [SLOT_W-1:0] ST_POWER_2 = SLOT_W'(5);
  localparam logic [SLOT_W-1:0] ST_MOMENT_1 = SLOT_W'(6);
  localparam logic [SLOT_W-1:0] ST_MOMENT_2 = SLOT_W'(7);
  localparam logic [SLOT_W-1:0] ST_MOMENT_0 = SLOT_W'(8);
  localparam logic [SLOT_W-1:0] ST_TERMS_LEAD = SLOT_W'(11);
  localparam logic [SLOT_W-1:0] ST_TERMS_NORM = SLOT_W'(12);
  localparam logic [SLOT_W-1:0] ST_X = SLOT_W'(13);
  localparam logic [SLOT_W-1:0] ST_Y = SLOT_W'(14);

  // Second half
  localparam logic [SLOT_W-1:0] ST_X_TAKE = SLOT_W'(0);
  localparam logic [SLOT_W-1:0] ST_RECIP = SLOT_W'(1);
  localparam logic [SLOT_W-1:0] ST_X_NORM = SLOT_W'(2);
  localparam logic [SLOT_W-1:0] ST_Q = SLOT_W'(9);
  localparam logic [SLOT_W-1:0] ST_SCALE = SLOT_W'(11);
  localparam logic [SLOT_W-1:0] ST_DELTA_LEAD = SLOT_W'(13);
  localparam logic [SLOT_W-1:0] ST_LAST = SLOT_W'(14);

  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [EXP_W-1:0] exp_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // Sequence: the first half of one window beside the second half of the one before
  logic first_run_r;
  logic second_run_r;
  window_t first_window_r;
  window_t second_window_r;
  logic [SLOT_W-1:0] slot_r;
  logic busy;
  align_sums_t sums;
  logic [ACC_W-1:0] range_ab;
  logic [LOG_W:0] weight_min_log;

  // Normalized sums
  logic [LEAD_W-1:0] shift_ab_r;
  logic [LEAD_W-1:0] shift_s_r;
  logic weight_ok_r;
  mant_t a_re_r;
  mant_t a_im_r;
  mant_t b_re_r;
  mant_t b_im_r;
  mant_t s0_r;
  mant_t s1_r;
  mant_t s2_r;

  // Shared multiplier
  logic signed [MUL_A_W-1:0] mul_a;
  logic signed [MUL_B_W-1:0] mul_b;
  logic signed [MUL_A_W-1:0] mul_a_r;
  logic signed [MUL_B_W-1:0] mul_b_r;
  logic signed [MUL_W-1:0] prod_r;
  wide_t prod;

  // Im{conj(A) B}, |A|^2, S0 S2 - S1^2 and S0^2
  wide_t num_r;
  wide_t power_r;
  wide_t spread_r;
  wide_t s0_sq_r;
  logic [LEAD_W-1:0] shift_num_r;
  logic [LEAD_W-1:0] shift_power_r;
  logic [LEAD_W-1:0] shift_spread_r;
  logic [LEAD_W-1:0] shift_s0_sq_r;
  mant_t num_m_r;
  logic [MANT_W-1:0] power_m_r;
  logic [MANT_W-1:0] spread_m_r;
  logic [MANT_W-1:0] s0_sq_m_r;
  exp_t x_e_r;
  exp_t y_e_r;
  logic terms_ok_r;

  // X = num S0^2 over Y = |A|^2 (S0 S2 - S1^2)
  wide_t x_r;
  logic [LEAD_W-1:0] shift_x_r;
  mant_t x_m_r;
  exp_t x_e_norm_r;
  logic recip_valid;
  logic [MANT_W-1:0] recip_mant;
  logic [RECIP_EXP_W-1:0] recip_shift;
  logic recip_zero;
  exp_t q_e_r;
  exp_t delta_e_r;
  logic quotient_ok_r;

  // Result
  logic signed [DELTA_PROD_W-1:0] delta_prod_r;
  logic [LEAD_W-1:0] delta_lead_r;

  assign busy = first_run_r || second_run_r;
  assign sums = i_sums[first_window_r];
  assign range_ab = magnitude(sums.a_re) | magnitude(sums.a_im) | magnitude(sums.b_re)
                    | magnitude(sums.b_im);
  assign prod = wide_t'(prod_r);
  assign weight_min_log = (LOG_W + 1)'(window_log(first_window_r, i_mode))
                          + (LOG_W + 1)'(WEIGHT_FRAC - WEIGHT_SHARE_LOG);

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_run_r <= 1'b0;
      second_run_r <= 1'b0;
      first_window_r <= '0;
      second_window_r <= '0;
      slot_r <= '0;
    end else if (i_start) begin
      first_run_r <= 1'b1;
      second_run_r <= 1'b0;
      first_window_r <= '0;
      slot_r <= '0;
    end else if (busy) begin
      if (slot_r == SLOT_LAST) begin
        slot_r <= '0;
        first_run_r <= first_run_r && first_window_r != window_t'(FINE);
        first_window_r <= first_window_r + 1'b1;
        second_run_r <= first_run_r;
        second_window_r <= first_window_r;
      end else begin
        slot_r <= slot_r + 1'b1;
      end
    end
  end

  // Normalize A and B together, and the weight sums on S0
  always_ff @(posedge i_clk) begin
    if (slot_r == ST_LEAD) begin
      shift_ab_r <= fit_shift(leading_one(WIDE_W'(range_ab)), LEAD_W'(MANT_W - 2));
      shift_s_r <= fit_shift(leading_one(WIDE_W'(sums.s0)), LEAD_W'(MANT_W - 2));
      weight_ok_r <= sums.s0 >= (moment_t'(1) <<< weight_min_log);
    end
    if (slot_r == ST_NORM) begin
      a_re_r <= mant_t'(sums.a_re >>> shift_ab_r);
      a_im_r <= mant_t'(sums.a_im >>> shift_ab_r);
      b_re_r <= mant_t'(sums.b_re >>> shift_ab_r);
      b_im_r <= mant_t'(sums.b_im >>> shift_ab_r);
      s0_r <= mant_t'(sums.s0 >>> shift_s_r);
      s1_r <= mant_t'(sums.s1 >>> shift_s_r);
      s2_r <= mant_t'(sums.s2 >>> shift_s_r);
    end
  end

  // Operands by slot
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    unique case (slot_r)
      ST_CROSS_1: begin
        mul_a = MUL_A_W'(a_re_r);
        mul_b = MUL_B_W'(b_im_r);
      end
      ST_CROSS_2: begin
        mul_a = MUL_A_W'(a_im_r);
        mul_b = MUL_B_W'(b_re_r);
      end
      ST_POWER_1: begin
        mul_a = MUL_A_W'(a_re_r);
        mul_b = MUL_B_W'(a_re_r);
      end
      ST_POWER_2: begin
        mul_a = MUL_A_W'(a_im_r);
        mul_b = MUL_B_W'(a_im_r);
      end
      ST_MOMENT_1: begin
        mul_a = MUL_A_W'(s0_r);
        mul_b = MUL_B_W'(s2_r);
      end
      ST_MOMENT_2: begin
        mul_a = MUL_A_W'(s1_r);
        mul_b = MUL_B_W'(s1_r);
      end
      ST_MOMENT_0: begin
        mul_a = MUL_A_W'(s0_r);
        mul_b = MUL_B_W'(s0_r);
      end
      ST_X: begin
        mul_a = MUL_A_W'(num_m_r);
        mul_b = $signed({1'b0, s0_sq_m_r});
      end
      ST_Y: begin
        mul_a = MUL_A_W'($signed({1'b0, power_m_r}));
        mul_b = $signed({1'b0, spread_m_r});
      end
      ST_Q: begin
        mul_a = MUL_A_W'(x_m_r);
        mul_b = $signed({1'b0, recip_mant});
      end
      ST_SCALE: begin
        mul_a = MUL_A_W'(prod >>> Q_SHIFT);
        mul_b = SCALE;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    mul_a_r <= mul_a;
    mul_b_r <= mul_b;
    prod_r  <= MUL_W'(mul_a_r) * MUL_W'(mul_b_r);
  end

  // Sums of products
  always_ff @(posedge i_clk) begin
    unique case (slot_r)
      ST_CROSS_1 + MUL_LATENCY: num_r <= prod;
      ST_CROSS_2 + MUL_LATENCY: num_r <= num_r - prod;
      ST_POWER_1 + MUL_LATENCY: power_r <= prod;
      ST_POWER_2 + MUL_LATENCY: power_r <= power_r + prod;
      ST_MOMENT_1 + MUL_LATENCY: spread_r <= prod;
      ST_MOMENT_2 + MUL_LATENCY: spread_r <= spread_r - prod;
      ST_MOMENT_0 + MUL_LATENCY: s0_sq_r <= prod;
      default: begin
      end
    endcase
  end

  // Mantissas of the four terms
  always_ff @(posedge i_clk) begin
    if (slot_r == ST_TERMS_LEAD) begin
      shift_num_r <= fit_shift(leading_one(magnitude_wide(num_r)), LEAD_W'(MANT_W - 2));
      shift_power_r <= fit_shift(leading_one(power_r), LEAD_W'(MANT_W - 1));
      shift_spread_r <= fit_shift(leading_one(spread_r), LEAD_W'(MANT_W - 1));
      shift_s0_sq_r <= fit_shift(leading_one(s0_sq_r), LEAD_W'(MANT_W - 1));
    end
    if (slot_r == ST_TERMS_NORM) begin
      num_m_r <= mant_t'(num_r >>> shift_num_r);
      power_m_r <= MANT_W'(power_r >>> shift_power_r);
      spread_m_r <= MANT_W'(spread_r >>> shift_spread_r);
      s0_sq_m_r <= MANT_W'(s0_sq_r >>> shift_s0_sq_r);
      x_e_r <= exp_t'(shift_num_r) + exp_t'(shift_s0_sq_r);
      y_e_r <= exp_t'(shift_power_r) + exp_t'(shift_spread_r);
      terms_ok_r <= weight_ok_r && power_r != '0 && spread_r > '0;
    end
  end

  // |A|^2 and S0^2 of the fine window, held for the trust test
  always_ff @(posedge i_clk) begin
    if (first_run_r && first_window_r == window_t'(FINE) && slot_r == ST_TERMS_NORM) begin
      o_power_m <= MANT_W'(power_r >>> shift_power_r);
      o_power_e <= POWER_EXP_W'(shift_power_r) + POWER_EXP_W'(shift_ab_r)
                   + POWER_EXP_W'(shift_ab_r);
      o_s0_sq_m <= MANT_W'(s0_sq_r >>> shift_s0_sq_r);
      o_s0_sq_e <= POWER_EXP_W'(shift_s0_sq_r) + POWER_EXP_W'(shift_s_r)
                   + POWER_EXP_W'(shift_s_r);
    end
  end

  // 1/Y beside the X mantissa
  jdb_recip #(
      .IN_W (RECIP_IN_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(second_run_r && slot_r == ST_RECIP),
      .i_x    (RECIP_IN_W'(prod_r)),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (slot_r == ST_X_TAKE) begin
      x_r <= prod;
    end
    if (slot_r == ST_RECIP) begin
      shift_x_r <= fit_shift(leading_one(magnitude_wide(x_r)), LEAD_W'(MANT_W - 2));
    end
    if (slot_r == ST_X_NORM) begin
      x_m_r <= mant_t'(x_r >>> shift_x_r);
      x_e_norm_r <= x_e_r + exp_t'(shift_x_r);
    end
  end

  // q = X/Y = x_m mant 2^(x_e - y_e - shift - 17), then scaled by den / (2 pi)
  always_ff @(posedge i_clk) begin
    if (slot_r == ST_Q) begin
      q_e_r <= x_e_norm_r - y_e_r - exp_t'(recip_shift) - exp_t'(RECIP_FRAC);
      quotient_ok_r <= terms_ok_r && !recip_zero;
    end
    if (slot_r == ST_SCALE) begin
      delta_e_r <= q_e_r + exp_t'(Q_SHIFT) + exp_t'(window_shift(second_window_r))
                   - exp_t'(SCALE_SHIFT) + exp_t'(DELTA_FRAC);
    end
    if (slot_r == ST_DELTA_LEAD) begin
      delta_prod_r <= DELTA_PROD_W'(prod_r);
      delta_lead_r <= leading_one(magnitude_wide(prod));
    end
  end

  // Result in Q8.24, saturated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= second_run_r && slot_r == ST_LAST;
    end
  end

  always_ff @(posedge i_clk) begin
    if (second_run_r && slot_r == ST_LAST) begin
      o_window <= second_window_r;
      o_ok <= quotient_ok_r;
      o_delta <= to_offset(delta_prod_r, delta_e_r, delta_lead_r);
    end
  end

  // Ones' complement magnitude, enough to place the leading one
  function automatic logic [ACC_W-1:0] magnitude(input acc_t value);
    return value[ACC_W-1] ? ~value : value;
  endfunction

  function automatic wide_t magnitude_wide(input wide_t value);
    return value[WIDE_W-1] ? ~value : value;
  endfunction

  function automatic logic [LEAD_W-1:0] leading_one(input logic [WIDE_W-1:0] value);
    return LEAD_W'(jdb_pkg::leading_one(jdb_pkg::LEAD_VALUE_W'(value)));
  endfunction

  function automatic offset_t to_offset(input logic signed [DELTA_PROD_W-1:0] value,
                                        input exp_t shift, input logic [LEAD_W-1:0] lead);
    // The leading one bounds the range, so only the low bits are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DELTA_PROD_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (value == '0) begin
      return '0;
    end else if (int'(lead) + int'(shift) >= OFFSET_W - 1) begin
      return value[DELTA_PROD_W-1] ? DELTA_MIN : DELTA_MAX;
    end else if (shift >= 0) begin
      shifted = value <<< shift;
    end else if (shift <= -exp_t'(DELTA_PROD_W)) begin
      shifted = value[DELTA_PROD_W-1] ? '1 : '0;
    end else begin
      shifted = value >>> (-shift);
    end
    return shifted[OFFSET_W-1:0];
  endfunction

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy);

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r <= SLOT_LAST);

  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   second_run_r && slot_r == ST_Q |-> recip_valid);
`endif

endmodule
