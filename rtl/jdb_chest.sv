// Placeholder with the final ports, replaced by the unit's logic
module jdb_chest
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  chan_state_e i_state,
  input  logic i_gear,
  input  logic i_sweep,
  output logic o_sweep_busy,
  input  bank_cfg_t [1:0] i_bank_cfg,
  input  logic i_p2_start,
  input  frame_tag_t i_p2_tag,
  output logic o_coef_rd_en,
  output logic o_coef_rd_bank,
  output logic [7:0] o_coef_rd_addr,
  input  logic signed [17:0] i_coef_rd_data,
  input  p2_beat_t i_beat,
  input  sc_info_t i_info,
  output p2_beat_t o_beat,
  output sc_info_t o_info,
  output iq18_t o_est,
  output logic o_est_valid,
  output logic [15:0] o_noise,
  input  logic i_p1_rd_en,
  input  sc_index_t i_p1_rd_addr,
  output iq18_t o_p1_est,
  output logic o_p1_valid,
  output logic o_mer_valid,
  output logic [15:0] o_mer
);

  assign o_sweep_busy = '0;
  assign o_coef_rd_en = '0;
  assign o_coef_rd_bank = '0;
  assign o_coef_rd_addr = '0;
  assign o_beat = '0;
  assign o_info = '0;
  assign o_est = '0;
  assign o_est_valid = '0;
  assign o_noise = '0;
  assign o_p1_est = '0;
  assign o_p1_valid = '0;
  assign o_mer_valid = '0;
  assign o_mer = '0;

endmodule
