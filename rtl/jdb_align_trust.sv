// Trust test of the fine window. A path that the windows may be aligned to must hold at least
// 9/16 of the estimate's power, |A/S0|^2 >= (9/16)(E/C) with E the sum of |G|^2 over the C
// active estimates. No other path can then be as strong, so a sidelobe, a weaker echo and
// either of two equal paths fail. The test runs on held inputs and is ready five cycles after
// they settle.
module jdb_align_trust
  import jdb_pkg::*;
  import jdb_align_pkg::*;
(
    input  logic                    i_clk,
    // Only the assertions read the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [POWER_MANT_W-1:0] i_power_m,
    input  logic [ POWER_EXP_W-1:0] i_power_e,
    input  logic [POWER_MANT_W-1:0] i_s0_sq_m,
    input  logic [ POWER_EXP_W-1:0] i_s0_sq_e,
    input  logic [    ENERGY_W-1:0] i_energy,
    input  logic [ EST_COUNT_W-1:0] i_count,
    output logic                    o_trust
);

  localparam int MANT_W = POWER_MANT_W;
  localparam int LEFT_W = MANT_W + EST_COUNT_W;
  localparam int NUM_W = $clog2(TRUST_NUM + 1);
  localparam int RIGHT_W = 2 * MANT_W + NUM_W;
  localparam int ALIGN_W = RIGHT_W;
  localparam int EXP_W = POWER_EXP_W + 2;
  // The share of the rule and the Q1.16 scale of S0 squared
  localparam int LEFT_SCALE = TRUST_LOG + 2 * WEIGHT_FRAC;

  typedef logic signed [EXP_W-1:0] exp_t;

  // Energy mantissa
  logic [LEAD_W-1:0] energy_shift_r;
  logic [MANT_W-1:0] energy_m_r;
  logic [LEAD_W-1:0] energy_shift_2_r;
  logic [MANT_W+NUM_W-1:0] energy_share_r;

  // 16 |A|^2 C 2^32 against 9 S0^2 E, as mantissa products and exponents
  logic [LEFT_W-1:0] left_r;
  logic [RIGHT_W-1:0] right_r;
  exp_t left_e_r;
  exp_t right_e_r;

  // Both sides with the leading one at the top
  logic [ALIGN_W-1:0] left_align_r;
  logic [ALIGN_W-1:0] right_align_r;
  exp_t left_top_r;
  exp_t right_top_r;
  logic left_zero_r;

  always_ff @(posedge i_clk) begin
    energy_shift_r <= fit_shift(lead(ENERGY_W'(i_energy)), LEAD_W'(MANT_W - 1));
    energy_m_r <= MANT_W'(i_energy >> fit_shift(lead(ENERGY_W'(i_energy)), LEAD_W'(MANT_W - 1)));
  end

  always_ff @(posedge i_clk) begin
    energy_shift_2_r <= energy_shift_r;
    energy_share_r <= (MANT_W + NUM_W)'(energy_m_r) * (MANT_W + NUM_W)'(TRUST_NUM);
  end

  always_ff @(posedge i_clk) begin
    left_r <= LEFT_W'(i_power_m) * LEFT_W'(i_count);
    right_r <= RIGHT_W'(i_s0_sq_m) * RIGHT_W'(energy_share_r);
    left_e_r <= exp_t'(i_power_e) + exp_t'(LEFT_SCALE);
    right_e_r <= exp_t'(i_s0_sq_e) + exp_t'(energy_shift_2_r);
  end

  always_ff @(posedge i_clk) begin
    left_align_r <= ALIGN_W'(left_r) << (LEAD_W'(ALIGN_W - 1) - lead(ENERGY_W'(left_r)));
    right_align_r <= right_r << (LEAD_W'(ALIGN_W - 1) - lead(ENERGY_W'(right_r)));
    left_top_r <= left_e_r + exp_t'(lead(ENERGY_W'(left_r)));
    right_top_r <= right_e_r + exp_t'(lead(ENERGY_W'(right_r)));
    left_zero_r <= left_r == '0;
  end

  always_ff @(posedge i_clk) begin
    o_trust <= !left_zero_r && (left_top_r > right_top_r
                                || (left_top_r == right_top_r && left_align_r >= right_align_r));
  end

  function automatic logic [LEAD_W-1:0] lead(input logic [ENERGY_W-1:0] value);
    return LEAD_W'(leading_one(LEAD_VALUE_W'(value)));
  endfunction

`ifndef SYNTHESIS
  // Both sides stay far inside the exponent range
  a_exponent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) left_top_r >= 0 && right_top_r >= 0);
`endif

endmodule
