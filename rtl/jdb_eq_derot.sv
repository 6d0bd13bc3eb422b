// Placeholder with the final ports, replaced by the unit's logic
module jdb_eq_derot
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_p2_start,
  input  frame_tag_t i_p2_tag,
  input  fit_t i_fit,
  input  p2_beat_t i_beat,
  input  sc_info_t i_info,
  output p2_beat_t o_beat,
  output sc_info_t o_info
);

  assign o_beat = '0;
  assign o_info = '0;

endmodule
