// Placeholder with the final ports, replaced by the unit's logic
module jdb_pilot_lock
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  chan_state_e i_state,
  input  live_cfg_t i_live,
  input  bank_cfg_t [1:0] i_bank_cfg,
  input  logic [GEN_W-1:0] i_nco_gen,
  input  logic i_p2_start,
  input  frame_tag_t i_p2_tag,
  input  p2_beat_t i_p2_beat,
  input  sc_info_t i_p2_info,
  input  fit_t i_fit,
  output logic o_int_corr_valid,
  output logic signed [4:0] o_int_corr,
  output logic signed [4:0] o_int_offset,
  output logic o_lock,
  output logic o_loss,
  output logic o_sp_phase_valid,
  output logic [8:0] o_sp_phase
);

  assign o_int_corr_valid = '0;
  assign o_int_corr = '0;
  assign o_int_offset = '0;
  assign o_lock = '0;
  assign o_loss = '0;
  assign o_sp_phase_valid = '0;
  assign o_sp_phase = '0;

endmodule
