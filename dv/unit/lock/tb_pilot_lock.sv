// Flat-port wrapper around pilot lock for the C++ testbench
module tb_pilot_lock
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [2:0] i_state,
    input logic [15:0] i_lock_threshold,
    input logic [3:0] i_lock_confirm,
    input logic [15:0] i_fit_threshold,
    input logic [3:0] i_loss_count,
    input logic [7:0] i_max_corrections,
    input logic i_mode,
    input logic [8:0] i_sp_spacing,
    input logic [7:0] i_sp_shift,
    input logic [8:0] i_sp_offset,
    input logic [8:0] i_sp_period,
    input logic [GEN_W-1:0] i_nco_gen,
    input logic i_p2_start,
    input logic [SYM_W-1:0] i_tag_symbol,
    input logic i_tag_cfg_bank,
    input logic [GEN_W-1:0] i_tag_nco_gen,
    input logic i_beat_valid,
    input logic i_beat_pad,
    input logic i_beat_first,
    input logic i_beat_last,
    input logic [IDX_W-1:0] i_beat_index,
    input logic [17:0] i_beat_re,
    input logic [17:0] i_beat_im,
    input logic i_info_excluded,
    input logic i_info_cp,
    input logic i_info_sp,
    input logic i_info_plc,
    input logic i_fit_valid,
    input logic i_fit_ok,
    input logic [15:0] i_fit_quality,
    output logic o_int_corr_valid,
    output logic [4:0] o_int_corr,
    output logic [4:0] o_int_offset,
    output logic o_lock,
    output logic o_loss,
    output logic o_sp_phase_valid,
    output logic [8:0] o_sp_phase
);

  live_cfg_t live;
  bank_cfg_t [1:0] bank_cfg;
  frame_tag_t tag;
  p2_beat_t beat;
  sc_info_t info;
  fit_t fit;

  always_comb begin
    live = '0;
    live.lock_threshold = i_lock_threshold;
    live.lock_confirm = i_lock_confirm;
    live.fit_threshold = i_fit_threshold;
    live.loss_count = i_loss_count;
    live.max_corrections = i_max_corrections;
    bank_cfg = '0;
    for (int b = 0; b < 2; b++) begin
      bank_cfg[b].mode = fft_mode_e'(i_mode);
      bank_cfg[b].sp_spacing = i_sp_spacing;
      bank_cfg[b].sp_shift = i_sp_shift;
      bank_cfg[b].sp_offset = i_sp_offset;
      bank_cfg[b].sp_period = i_sp_period;
    end
    tag = '0;
    tag.symbol = i_tag_symbol;
    tag.mode = fft_mode_e'(i_mode);
    tag.cfg_bank = i_tag_cfg_bank;
    tag.nco_gen = i_tag_nco_gen;
    beat.valid = i_beat_valid;
    beat.pad = i_beat_pad;
    beat.first = i_beat_first;
    beat.last = i_beat_last;
    beat.index = i_beat_index;
    beat.bin.re = i_beat_re;
    beat.bin.im = i_beat_im;
    info = '0;
    info.excluded = i_info_excluded;
    info.is_cp = i_info_cp;
    info.is_sp = i_info_sp;
    info.is_plc = i_info_plc;
    fit = '0;
    fit.valid = i_fit_valid;
    fit.ok = i_fit_ok;
    fit.quality = i_fit_quality;
  end

  jdb_pilot_lock u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (chan_state_e'(i_state)),
      .i_live          (live),
      .i_bank_cfg      (bank_cfg),
      .i_nco_gen       (i_nco_gen),
      .i_p2_start      (i_p2_start),
      .i_p2_tag        (tag),
      .i_p2_beat       (beat),
      .i_p2_info       (info),
      .i_fit           (fit),
      .o_int_corr_valid(o_int_corr_valid),
      .o_int_corr      (o_int_corr),
      .o_int_offset    (o_int_offset),
      .o_lock          (o_lock),
      .o_loss          (o_loss),
      .o_sp_phase_valid(o_sp_phase_valid),
      .o_sp_phase      (o_sp_phase)
  );

endmodule
