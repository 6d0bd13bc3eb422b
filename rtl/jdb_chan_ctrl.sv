// Placeholder with the final ports, replaced by the unit's logic
module jdb_chan_ctrl
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_chan_rst_n,
  input  logic i_reg_chan_rst,
  input  logic i_enable,
  input  bank_cfg_t [1:0] i_bank_cfg,
  input  logic i_acq_found,
  input  logic i_acq_mismatch,
  input  logic i_lock,
  input  logic i_sp_phase_valid,
  input  logic i_loss,
  input  logic i_mode_change,
  input  logic i_p2_done,
  input  frame_tag_t i_p2_tag,
  input  logic i_pass_busy,
  input  logic i_sweep_busy,
  output logic o_rst_n,
  output chan_state_e o_state,
  output logic [EPOCH_W-1:0] o_epoch,
  output logic o_sweep,
  output logic o_lock_event,
  output logic o_loss_event
);

  assign o_rst_n = '0;
  assign o_state = CH_SEARCH;
  assign o_epoch = '0;
  assign o_sweep = '0;
  assign o_lock_event = '0;
  assign o_loss_event = '0;

endmodule
