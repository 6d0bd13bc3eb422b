// Placeholder with the final ports, replaced by the unit's logic
module jdb_loop
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  chan_state_e i_state,
  input  live_cfg_t i_live,
  input  bank_cfg_t [1:0] i_bank_cfg,
  input  logic i_next_bank,
  input  logic i_acq_found,
  input  acq_result_t i_acq_result,
  input  logic i_int_corr_valid,
  input  logic signed [4:0] i_int_corr,
  input  fit_t i_fit,
  output logic signed [31:0] o_nco_freq,
  output logic o_nco_step,
  output logic o_nco_adj_valid,
  output turn32_t o_nco_adj,
  output logic [31:0] o_res_step,
  output logic o_res_adj_valid,
  output logic signed [31:0] o_res_adj,
  output turn32_t o_pred_phase,
  output logic signed [31:0] o_pred_delay,
  output logic o_gear
);

  assign o_nco_freq = '0;
  assign o_nco_step = '0;
  assign o_nco_adj_valid = '0;
  assign o_nco_adj = '0;
  assign o_res_step = '0;
  assign o_res_adj_valid = '0;
  assign o_res_adj = '0;
  assign o_pred_phase = '0;
  assign o_pred_delay = '0;
  assign o_gear = '0;

endmodule
