// Residual delay of one discriminator window. We take the sums of one window per cycle,
// normalize them, and form delta = den/(2 pi) Im{conj(A) B} S0^2 / (|A|^2 (S0 S2 - S1^2))
// in OFDM samples, Q8.24, with den = N over the half-width. Every step is a fixed
// pipeline stage with mantissa and exponent, so the latency does not depend on the data.
module jdb_align_solve
  import jdb_pkg::*;
  import jdb_align_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  window_t                   i_window,
    input  fft_mode_e                 i_mode,
    input  align_sums_t               i_sums,
    output logic                      o_valid,
    output window_t                   o_window,
    output logic                      o_ok,
    output logic signed [31:0]        o_delta
);

  localparam int LATENCY = 20;
  localparam int MANT_W = 18;
  localparam int PROD_W = 2 * MANT_W;
  localparam int WIDE_W = PROD_W + 1;
  localparam int EXP_W = 8;
  localparam int LEAD_W = 6;
  localparam int RECIP_EXP_W = $clog2(PROD_W + 1);
  localparam int RECIP_FRAC = MANT_W - 1;
  localparam int RECIP_AT = 8;
  localparam int Q_SHIFT = 16;
  localparam int QH_W = PROD_W - Q_SHIFT;
  localparam int DELTA_PROD_W = QH_W + MANT_W;
  localparam int OFFSET_FRAC = 24;
  // 2^19 / (2 pi), so den / (2 pi) = SCALE 2^(log2 den - 19)
  localparam logic [MANT_W-1:0] SCALE = 18'd83443;
  localparam int SCALE_SHIFT = 19;
  localparam logic signed [31:0] DELTA_MAX = 32'sh7fff_ffff;
  localparam logic signed [31:0] DELTA_MIN = -32'sh7fff_ffff;

  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  logic [LATENCY:1] valid_q;
  window_t [LATENCY:1] window_q;
  logic [LATENCY:2] ok_q;

  // Stage 1: sums and the ranges of both groups
  align_sums_t sums_r;
  logic [ACC_W-1:0] range_ab_r;
  logic [3:0] log_half_r;

  // Stage 2: normalizing shifts
  align_sums_t sums_2_r;
  logic [LEAD_W-1:0] shift_ab_r;
  logic [LEAD_W-1:0] shift_s_r;

  // Stage 3: mantissas
  mant_t a_re_r;
  mant_t a_im_r;
  mant_t b_re_r;
  mant_t b_im_r;
  mant_t s0_r;
  mant_t s1_r;
  mant_t s2_r;

  // Stage 4: products
  logic signed [PROD_W-1:0] cross_1_r;
  logic signed [PROD_W-1:0] cross_2_r;
  logic signed [PROD_W-1:0] power_1_r;
  logic signed [PROD_W-1:0] power_2_r;
  logic signed [PROD_W-1:0] moment_1_r;
  logic signed [PROD_W-1:0] moment_2_r;
  logic signed [PROD_W-1:0] moment_0_r;

  // Stage 5: numerator, power, spread and S0^2
  logic signed [WIDE_W-1:0] num_r;
  logic signed [WIDE_W-1:0] power_r;
  logic signed [WIDE_W-1:0] spread_r;
  logic signed [WIDE_W-1:0] s0_sq_r;

  // Stage 6: normalizing shifts
  logic signed [WIDE_W-1:0] num_6_r;
  logic signed [WIDE_W-1:0] power_6_r;
  logic signed [WIDE_W-1:0] spread_6_r;
  logic signed [WIDE_W-1:0] s0_sq_6_r;
  logic [LEAD_W-1:0] shift_num_r;
  logic [LEAD_W-1:0] shift_power_r;
  logic [LEAD_W-1:0] shift_spread_r;
  logic [LEAD_W-1:0] shift_s0_sq_r;

  // Stage 7: mantissas
  mant_t num_m_r;
  logic [MANT_W-1:0] power_m_r;
  logic [MANT_W-1:0] spread_m_r;
  logic [MANT_W-1:0] s0_sq_m_r;
  exp_t num_e_r;
  exp_t den_e_r;

  // Stage 8: X = num S0^2 and Y = |A|^2 (S0 S2 - S1^2)
  logic signed [WIDE_W-1:0] x_r;
  logic [PROD_W-1:0] y_r;
  exp_t x_e_r;
  exp_t y_e_r;

  // Stages 9 and 10: X mantissa, then held for the reciprocal
  logic signed [WIDE_W-1:0] x_9_r;
  logic [LEAD_W-1:0] shift_x_r;
  exp_t [RECIP_AT+8:9] x_e_q;
  exp_t [RECIP_AT+8:9] y_e_q;
  mant_t [RECIP_AT+8:10] x_m_q;

  logic recip_valid;
  logic [MANT_W-1:0] recip_mant;
  logic [RECIP_EXP_W-1:0] recip_shift;
  logic recip_zero;

  // Stage 17: quotient
  logic signed [PROD_W-1:0] q_r;
  exp_t q_e_r;

  // Stage 18: scaled by den / (2 pi)
  logic signed [DELTA_PROD_W-1:0] delta_prod_r;
  exp_t delta_e_r;

  // Stage 19: range of the result
  logic signed [DELTA_PROD_W-1:0] delta_prod_19_r;
  exp_t delta_e_19_r;
  logic [LEAD_W-1:0] delta_lead_r;

  // Carry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    window_q[1] <= i_window;
    for (int s = 2; s <= LATENCY; s++) begin
      window_q[s] <= window_q[s-1];
    end
  end

  // Stage 1
  always_ff @(posedge i_clk) begin
    sums_r <= i_sums;
    range_ab_r <= magnitude(i_sums.a_re) | magnitude(i_sums.a_im) | magnitude(i_sums.b_re)
                  | magnitude(i_sums.b_im);
    log_half_r <= window_log(i_window, i_mode);
  end

  // Stage 2. A window with less than half of its full weight left is not used.
  always_ff @(posedge i_clk) begin
    sums_2_r <= sums_r;
    shift_ab_r <= fit_shift(leading_one(WIDE_W'(range_ab_r)), LEAD_W'(MANT_W - 2));
    shift_s_r <= fit_shift(leading_one(WIDE_W'(sums_r.s0)), LEAD_W'(MANT_W - 2));
    ok_q[2] <= sums_r.s0 >= (moment_t'(1) <<< ({1'b0, log_half_r} + 5'd15));
  end

  // Stage 3
  always_ff @(posedge i_clk) begin
    a_re_r <= mant_t'(sums_2_r.a_re >>> shift_ab_r);
    a_im_r <= mant_t'(sums_2_r.a_im >>> shift_ab_r);
    b_re_r <= mant_t'(sums_2_r.b_re >>> shift_ab_r);
    b_im_r <= mant_t'(sums_2_r.b_im >>> shift_ab_r);
    s0_r <= mant_t'(sums_2_r.s0 >>> shift_s_r);
    s1_r <= mant_t'(sums_2_r.s1 >>> shift_s_r);
    s2_r <= mant_t'(sums_2_r.s2 >>> shift_s_r);
    ok_q[3] <= ok_q[2];
  end

  // Stage 4
  always_ff @(posedge i_clk) begin
    cross_1_r <= a_re_r * b_im_r;
    cross_2_r <= a_im_r * b_re_r;
    power_1_r <= a_re_r * a_re_r;
    power_2_r <= a_im_r * a_im_r;
    moment_1_r <= s0_r * s2_r;
    moment_2_r <= s1_r * s1_r;
    moment_0_r <= s0_r * s0_r;
    ok_q[4] <= ok_q[3];
  end

  // Stage 5
  always_ff @(posedge i_clk) begin
    num_r <= WIDE_W'(cross_1_r) - WIDE_W'(cross_2_r);
    power_r <= WIDE_W'(power_1_r) + WIDE_W'(power_2_r);
    spread_r <= WIDE_W'(moment_1_r) - WIDE_W'(moment_2_r);
    s0_sq_r <= WIDE_W'(moment_0_r);
    ok_q[5] <= ok_q[4];
  end

  // Stage 6
  always_ff @(posedge i_clk) begin
    num_6_r <= num_r;
    power_6_r <= power_r;
    spread_6_r <= spread_r;
    s0_sq_6_r <= s0_sq_r;
    shift_num_r <= fit_shift(leading_one(magnitude_wide(num_r)), LEAD_W'(MANT_W - 2));
    shift_power_r <= fit_shift(leading_one(power_r), LEAD_W'(MANT_W - 1));
    shift_spread_r <= fit_shift(leading_one(spread_r), LEAD_W'(MANT_W - 1));
    shift_s0_sq_r <= fit_shift(leading_one(s0_sq_r), LEAD_W'(MANT_W - 1));
    ok_q[6] <= ok_q[5] && power_r != '0 && spread_r > '0;
  end

  // Stage 7
  always_ff @(posedge i_clk) begin
    num_m_r <= mant_t'(num_6_r >>> shift_num_r);
    power_m_r <= MANT_W'(power_6_r >>> shift_power_r);
    spread_m_r <= MANT_W'(spread_6_r >>> shift_spread_r);
    s0_sq_m_r <= MANT_W'(s0_sq_6_r >>> shift_s0_sq_r);
    num_e_r <= exp_t'(shift_num_r) + exp_t'(shift_s0_sq_r);
    den_e_r <= exp_t'(shift_power_r) + exp_t'(shift_spread_r);
    ok_q[7] <= ok_q[6];
  end

  // Stage 8
  always_ff @(posedge i_clk) begin
    x_r <= num_m_r * $signed({1'b0, s0_sq_m_r});
    y_r <= power_m_r * spread_m_r;
    x_e_r <= num_e_r;
    y_e_r <= den_e_r;
    ok_q[8] <= ok_q[7];
  end

  // Stages 9 to 16: 1/Y beside the X mantissa
  jdb_recip #(
      .IN_W (PROD_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_valid(valid_q[RECIP_AT]),
      .i_x    (y_r),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    x_9_r <= x_r;
    shift_x_r <= fit_shift(leading_one(magnitude_wide(x_r)), LEAD_W'(MANT_W - 2));
    x_e_q[9] <= x_e_r;
    y_e_q[9] <= y_e_r;
    x_m_q[10] <= mant_t'(x_9_r >>> shift_x_r);
    x_e_q[10] <= x_e_q[9] + exp_t'(shift_x_r);
    y_e_q[10] <= y_e_q[9];
    for (int s = 11; s <= RECIP_AT + 8; s++) begin
      x_m_q[s] <= x_m_q[s-1];
      x_e_q[s] <= x_e_q[s-1];
      y_e_q[s] <= y_e_q[s-1];
    end
    for (int s = 9; s <= RECIP_AT + 8; s++) begin
      ok_q[s] <= ok_q[s-1];
    end
  end

  // Stage 17: q = X/Y = xm mant 2^(xe - ye - shift - 17)
  always_ff @(posedge i_clk) begin
    q_r <= x_m_q[RECIP_AT+8] * $signed({1'b0, recip_mant});
    q_e_r <= x_e_q[RECIP_AT+8] - y_e_q[RECIP_AT+8] - exp_t'(recip_shift) - exp_t'(RECIP_FRAC);
    ok_q[17] <= ok_q[16] && recip_valid && !recip_zero;
  end

  // Stage 18
  always_ff @(posedge i_clk) begin
    delta_prod_r <= QH_W'(q_r >>> Q_SHIFT) * $signed({1'b0, SCALE});
    delta_e_r <= q_e_r + exp_t'(Q_SHIFT) + exp_t'(window_shift(window_q[17]))
                 - exp_t'(SCALE_SHIFT) + exp_t'(OFFSET_FRAC);
    ok_q[18] <= ok_q[17];
  end

  // Stage 19
  always_ff @(posedge i_clk) begin
    delta_prod_19_r <= delta_prod_r;
    delta_e_19_r <= delta_e_r;
    delta_lead_r <= leading_one(magnitude_wide(WIDE_W'(delta_prod_r)));
    ok_q[19] <= ok_q[18];
  end

  // Stage 20: Q8.24, saturated
  always_ff @(posedge i_clk) begin
    o_delta <= to_offset(delta_prod_19_r, delta_e_19_r, delta_lead_r);
    ok_q[20] <= ok_q[19];
  end

  assign o_valid = valid_q[LATENCY];
  assign o_window = window_q[LATENCY];
  assign o_ok = ok_q[LATENCY];

  // Ones' complement magnitude, enough to place the leading one
  function automatic logic [ACC_W-1:0] magnitude(input acc_t value);
    return value[ACC_W-1] ? ~value : value;
  endfunction

  function automatic logic signed [WIDE_W-1:0] magnitude_wide(input logic signed [WIDE_W-1:0] value);
    return value[WIDE_W-1] ? ~value : value;
  endfunction

  function automatic logic [LEAD_W-1:0] leading_one(input logic [WIDE_W-1:0] value);
    logic [LEAD_W-1:0] lead;
    lead = '0;
    for (int b = 0; b < WIDE_W; b++) begin
      if (value[b]) begin
        lead = LEAD_W'(b);
      end
    end
    return lead;
  endfunction

  // Right shift that brings the leading one down to bit top
  function automatic logic [LEAD_W-1:0] fit_shift(input logic [LEAD_W-1:0] lead,
                                                  input logic [LEAD_W-1:0] top);
    return (lead > top) ? lead - top : '0;
  endfunction

  function automatic logic signed [31:0] to_offset(input logic signed [DELTA_PROD_W-1:0] value,
                                                   input exp_t shift,
                                                   input logic [LEAD_W-1:0] lead);
    // Only the low 32 bits are kept, the range was checked on the leading one
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DELTA_PROD_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    if (value == '0) begin
      return '0;
    end else if (int'(lead) + int'(shift) >= 31) begin
      return value[DELTA_PROD_W-1] ? DELTA_MIN : DELTA_MAX;
    end else if (shift >= 0) begin
      shifted = value <<< shift;
    end else if (shift <= -exp_t'(DELTA_PROD_W)) begin
      shifted = value[DELTA_PROD_W-1] ? '1 : '0;
    end else begin
      shifted = value >>> (-shift);
    end
    return shifted[31:0];
  endfunction

`ifndef SYNTHESIS
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_q[16] |-> recip_valid);
`endif

endmodule
