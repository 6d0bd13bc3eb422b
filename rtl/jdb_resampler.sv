// Placeholder with the final ports, replaced by the unit's logic
module jdb_resampler
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_valid,
  input  iq16_t i_sample,
  input  logic [31:0] i_step,
  input  logic i_phase_adj_valid,
  input  logic signed [31:0] i_phase_adj,
  output logic o_valid,
  output iq16_t o_sample
);

  assign o_valid = '0;
  assign o_sample = '0;

endmodule
