// Flat-port wrapper around the loops for the C++ testbench
module tb_loop
  import jdb_pkg::*;
#(
    parameter int APPLY_4K = 0,
    parameter int APPLY_8K = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [2:0] i_state,
    input logic [15:0] i_car_kp_acq,
    input logic [15:0] i_car_ki_acq,
    input logic [15:0] i_car_kp_track,
    input logic [15:0] i_car_ki_track,
    input logic [15:0] i_tim_kp_acq,
    input logic [15:0] i_tim_ki_acq,
    input logic [15:0] i_tim_kp_track,
    input logic [15:0] i_tim_ki_track,
    input logic [7:0] i_gear_count,
    input logic i_couple,
    input logic [31:0] i_couple_ratio,
    input logic [15:0] i_fit_threshold,
    input logic i_acq_found,
    input logic i_acq_mode,
    input logic [15:0] i_acq_cfo_angle,
    input logic [10:0] i_acq_prefix,
    input logic [10:0] i_backoff,
    input logic [10:0] i_rolloff,
    input logic i_int_corr_valid,
    input logic [4:0] i_int_corr,
    input logic i_fit_valid,
    input logic [15:0] i_fit_symbol,
    input logic i_fit_ok,
    input logic [31:0] i_fit_phase_delta,
    input logic [31:0] i_fit_delay_delta,
    input logic [31:0] i_fit_phase,
    input logic [31:0] i_fit_delay,
    input logic [15:0] i_fit_quality,
    input logic i_window_end,
    input logic [15:0] i_window_symbol,
    input logic i_window_start,
    input logic i_res_valid,
    input logic i_p1_start,
    input logic [15:0] i_p1_symbol,
    input logic i_align_valid,
    input logic [15:0] i_align_symbol,
    input logic i_align_ok,
    input logic [31:0] i_align_offset,
    output logic [31:0] o_nco_freq,
    output logic o_nco_step,
    output logic o_nco_adj_valid,
    output logic [31:0] o_nco_adj,
    output logic [31:0] o_res_step,
    output logic o_res_adj_valid,
    output logic [31:0] o_res_adj,
    output logic o_res_skip_valid,
    output logic [12:0] o_res_skip,
    output logic [31:0] o_pred_phase,
    output logic [31:0] o_pred_delay,
    output logic o_gear,
    output logic o_restart_valid,
    output logic [15:0] o_restart_symbol,
    output logic [31:0] o_align_total,
    output logic [31:0] o_loop_freq,
    output logic [31:0] o_loop_step,
    output logic [31:0] o_loop_adj
);

  live_cfg_t live;
  bank_cfg_t [1:0] bank_cfg;
  acq_result_t acq;
  fit_t fit;

  always_comb begin
    live = '0;
    live.car_kp_acq = i_car_kp_acq;
    live.car_ki_acq = i_car_ki_acq;
    live.car_kp_track = i_car_kp_track;
    live.car_ki_track = i_car_ki_track;
    live.tim_kp_acq = i_tim_kp_acq;
    live.tim_ki_acq = i_tim_ki_acq;
    live.tim_kp_track = i_tim_kp_track;
    live.tim_ki_track = i_tim_ki_track;
    live.gear_count = i_gear_count;
    live.couple = i_couple;
    live.couple_ratio = i_couple_ratio;
    live.fit_threshold = i_fit_threshold;
    bank_cfg = '0;
    bank_cfg[0].backoff = i_backoff;
    bank_cfg[0].rolloff = i_rolloff;
    acq = '0;
    acq.mode = fft_mode_e'(i_acq_mode);
    acq.cfo_angle = i_acq_cfo_angle;
    acq.prefix = i_acq_prefix;
    fit = '0;
    fit.valid = i_fit_valid;
    fit.ok = i_fit_ok;
    fit.phase_delta = i_fit_phase_delta;
    fit.delay_delta = i_fit_delay_delta;
    fit.phase = i_fit_phase;
    fit.delay = i_fit_delay;
    fit.quality = i_fit_quality;
    fit.symbol = i_fit_symbol;
  end

  jdb_loop #(
      .APPLY_4K(APPLY_4K),
      .APPLY_8K(APPLY_8K),
      .ALIGN_4K(4),
      .ALIGN_8K(2)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (chan_state_e'(i_state)),
      .i_live          (live),
      .i_bank_cfg      (bank_cfg),
      .i_next_bank     (1'b0),
      .i_acq_found     (i_acq_found),
      .i_acq_result    (acq),
      .i_int_corr_valid(i_int_corr_valid),
      .i_int_corr      (i_int_corr),
      .i_fit           (fit),
      .i_window_end    (i_window_end),
      .i_window_symbol (i_window_symbol),
      .i_window_start  (i_window_start),
      .i_res_valid     (i_res_valid),
      .i_p1_start      (i_p1_start),
      .i_p1_symbol     (i_p1_symbol),
      .i_align_valid   (i_align_valid),
      .i_align_symbol  (i_align_symbol),
      .i_align_ok      (i_align_ok),
      .i_align_offset  (i_align_offset),
      .o_nco_freq      (o_nco_freq),
      .o_nco_step      (o_nco_step),
      .o_nco_adj_valid (o_nco_adj_valid),
      .o_nco_adj       (o_nco_adj),
      .o_res_step      (o_res_step),
      .o_res_adj_valid (o_res_adj_valid),
      .o_res_adj       (o_res_adj),
      .o_res_skip_valid(o_res_skip_valid),
      .o_res_skip      (o_res_skip),
      .o_pred_phase    (o_pred_phase),
      .o_pred_delay    (o_pred_delay),
      .o_gear          (o_gear),
      .o_restart_valid (o_restart_valid),
      .o_restart_symbol(o_restart_symbol),
      .o_align_total   (o_align_total)
  );

  // Loop state ahead of the correction queue, for a build with a lead
  assign o_loop_freq = u_dut.freq_r;
  assign o_loop_step = u_dut.step_r;
  assign o_loop_adj  = u_dut.adj_r;

endmodule
