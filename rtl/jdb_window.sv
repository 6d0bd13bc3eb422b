// Placeholder with the final ports, replaced by the unit's logic
module jdb_window
  import jdb_pkg::*;
#(
  parameter int CHANNEL = 0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_valid,
  input  iq16_t i_sample,
  input  logic [GEN_W-1:0] i_nco_gen,
  input  chan_state_e i_state,
  input  logic [EPOCH_W-1:0] i_epoch,
  input  logic i_acq_found,
  input  acq_result_t i_acq_result,
  input  logic i_next_bank,
  input  bank_cfg_t [1:0] i_bank_cfg,
  input  logic i_inbuf_room,
  output logic o_sym_start,
  output frame_tag_t o_sym_tag,
  output sym_num_t o_next_symbol,
  output logic o_wr_valid,
  output iq16_t o_wr_sample,
  output logic o_wr_first,
  output logic o_wr_last,
  output frame_tag_t o_wr_tag,
  output logic o_window_drop,
  output fft_mode_e o_next_mode
);

  assign o_sym_start = '0;
  assign o_sym_tag = '0;
  assign o_next_symbol = '0;
  assign o_wr_valid = '0;
  assign o_wr_sample = '0;
  assign o_wr_first = '0;
  assign o_wr_last = '0;
  assign o_wr_tag = '0;
  assign o_window_drop = '0;
  assign o_next_mode = FFT_4K;

endmodule
