// Placeholder with the final ports, replaced by the unit's logic
module jdb_acq
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_valid,
  input  iq16_t i_sample,
  input  chan_state_e i_state,
  input  live_cfg_t i_live,
  input  bank_cfg_t i_cfg,
  output logic o_found,
  output acq_result_t o_result,
  output logic o_mismatch
);

  assign o_found = '0;
  assign o_result = '0;
  assign o_mismatch = '0;

endmodule
