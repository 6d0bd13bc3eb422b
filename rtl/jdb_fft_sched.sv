// Placeholder with the final ports, replaced by the unit's logic
module jdb_fft_sched
  import jdb_pkg::*;
#(
  parameter int NUM_CHANNELS = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic [NUM_CHANNELS-1:0] i_chan_active,
  input  logic [NUM_CHANNELS-1:0] i_frame_ready,
  input  frame_tag_t [NUM_CHANNELS-1:0] i_head_tag,
  output logic [NUM_CHANNELS-1:0] o_rd_start,
  input  logic [NUM_CHANNELS-1:0] i_rd_valid,
  input  iq16_t [NUM_CHANNELS-1:0] i_rd_sample,
  input  logic [NUM_CHANNELS-1:0] i_rd_cut,
  input  logic [NUM_CHANNELS-1:0] i_bank_avail,
  input  logic [IDX_W-2:0] i_fft_in_count,
  output logic o_fft_valid,
  output logic o_fft_first,
  output iq16_t o_fft_sample,
  output frame_tag_t o_fft_tag,
  output logic o_fft_cut
);

  assign o_rd_start = '0;
  assign o_fft_valid = '0;
  assign o_fft_first = '0;
  assign o_fft_sample = '0;
  assign o_fft_tag = '0;
  assign o_fft_cut = '0;

endmodule
