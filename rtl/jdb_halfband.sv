// Placeholder with the final ports, replaced by the unit's logic
module jdb_halfband
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_valid,
  input  iq16_t i_sample,
  output logic o_valid,
  output iq16_t o_sample
);

  assign o_valid = '0;
  assign o_sample = '0;

endmodule
