// Placeholder with the final ports, replaced by the unit's logic
module jdb_fft_inbuf
  import jdb_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_wr_valid,
  input  iq16_t i_wr_sample,
  input  logic i_wr_first,
  input  logic i_wr_last,
  input  frame_tag_t i_wr_tag,
  input  fft_mode_e i_next_mode,
  output logic o_room,
  output logic o_frame_ready,
  output frame_tag_t o_head_tag,
  input  logic i_rd_start,
  output logic o_rd_valid,
  output iq16_t o_rd_sample,
  output logic o_rd_cut
);

  assign o_room = '0;
  assign o_frame_ready = '0;
  assign o_head_tag = '0;
  assign o_rd_valid = '0;
  assign o_rd_sample = '0;
  assign o_rd_cut = '0;

endmodule
