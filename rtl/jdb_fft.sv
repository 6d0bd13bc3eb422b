// Placeholder with the final ports, replaced by the unit's logic
module jdb_fft
  import jdb_pkg::*;
#(
  parameter int NUM_CHANNELS = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic [IDX_W-2:0] o_in_count,
  input  logic i_valid,
  input  logic i_first,
  input  iq16_t i_sample,
  input  frame_tag_t i_tag,
  input  logic i_cut,
  input  logic [NUM_CHANNELS-1:0] i_discard,
  output logic o_valid,
  output logic o_first,
  output logic o_last,
  output sc_index_t o_bin_num,
  output iq18_t o_bin,
  output frame_tag_t o_tag,
  output logic o_discard,
  output logic o_sat
);

  assign o_in_count = '0;
  assign o_valid = '0;
  assign o_first = '0;
  assign o_last = '0;
  assign o_bin_num = '0;
  assign o_bin = '0;
  assign o_tag = '0;
  assign o_discard = '0;
  assign o_sat = '0;

endmodule
