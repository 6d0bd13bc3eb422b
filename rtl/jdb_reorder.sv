// Placeholder with the final ports, replaced by the unit's logic
module jdb_reorder
  import jdb_pkg::*;
#(
  parameter int CHANNEL = 0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  chan_state_e i_state,
  input  logic [EPOCH_W-1:0] i_epoch,
  input  logic i_fft_valid,
  input  logic i_fft_first,
  input  logic i_fft_last,
  input  sc_index_t i_fft_bin_num,
  input  iq18_t i_fft_bin,
  input  frame_tag_t i_fft_tag,
  input  logic i_fft_discard,
  input  logic i_fft_sat,
  input  logic i_admit,
  output logic o_bank_avail,
  output logic o_p1_start,
  output frame_tag_t o_p1_tag,
  input  logic i_p1_done,
  input  logic i_p1_rd_en,
  input  sc_index_t i_p1_rd_addr,
  output iq18_t o_p1_rd_data,
  output logic o_p2_start,
  output frame_tag_t o_p2_tag,
  output logic o_p2_emit,
  output p2_beat_t o_p2_issue,
  output p2_beat_t o_p2_beat,
  input  logic i_p2_space_ok,
  output logic o_p2_done,
  output logic o_pass_busy,
  output logic o_sym_done,
  output logic o_sym_done_bank,
  output logic o_bank_collision,
  output logic o_frame_cut,
  output logic o_fft_saturation
);

  assign o_bank_avail = '0;
  assign o_p1_start = '0;
  assign o_p1_tag = '0;
  assign o_p1_rd_data = '0;
  assign o_p2_start = '0;
  assign o_p2_tag = '0;
  assign o_p2_emit = '0;
  assign o_p2_issue = '0;
  assign o_p2_beat = '0;
  assign o_p2_done = '0;
  assign o_pass_busy = '0;
  assign o_sym_done = '0;
  assign o_sym_done_bank = '0;
  assign o_bank_collision = '0;
  assign o_frame_cut = '0;
  assign o_fft_saturation = '0;

endmodule
