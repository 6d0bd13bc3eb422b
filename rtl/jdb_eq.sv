// Placeholder with the final ports, replaced by the unit's logic
module jdb_eq
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  frame_tag_t i_p2_tag,
  input  logic i_p2_emit,
  input  bank_cfg_t [1:0] i_bank_cfg,
  input  p2_beat_t i_beat,
  input  sc_info_t i_info,
  input  iq18_t i_est,
  input  logic i_est_valid,
  input  logic [15:0] i_noise,
  output logic o_valid,
  output eq_beat_t o_beat
);

  assign o_valid = '0;
  assign o_beat = '0;

endmodule
