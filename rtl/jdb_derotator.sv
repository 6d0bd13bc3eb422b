// Placeholder with the final ports, replaced by the unit's logic
module jdb_derotator
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_valid,
  input  iq16_t i_sample,
  input  logic signed [31:0] i_freq,
  input  logic i_freq_step,
  input  logic i_phase_adj_valid,
  input  turn32_t i_phase_adj,
  output logic o_valid,
  output iq16_t o_sample,
  output logic [GEN_W-1:0] o_nco_gen
);

  assign o_valid = '0;
  assign o_sample = '0;
  assign o_nco_gen = '0;

endmodule
