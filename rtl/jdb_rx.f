-f rtl/jdb_common.f
rtl/jdb_sample_pkg.sv
rtl/jdb_halfband_coef_pkg.sv
rtl/jdb_farrow_coef_pkg.sv
rtl/jdb_halfband_rail.sv
rtl/jdb_halfband.sv
rtl/jdb_half_phase.sv
rtl/jdb_farrow_rail.sv
rtl/jdb_resampler.sv
rtl/jdb_derotator.sv
rtl/jdb_acq_pkg.sv
rtl/jdb_acq_corr.sv
rtl/jdb_acq_metric.sv
rtl/jdb_acq_run.sv
rtl/jdb_acq_refine.sv
rtl/jdb_acq_report.sv
rtl/jdb_acq.sv
rtl/jdb_window.sv
rtl/jdb_fft_inbuf.sv
rtl/jdb_fft_sched.sv
rtl/jdb_fft_pkg.sv
rtl/jdb_twiddle_pkg.sv
rtl/jdb_fft_delay.sv
rtl/jdb_fft_stage0.sv
rtl/jdb_fft_stage.sv
rtl/jdb_fft_twiddle.sv
rtl/jdb_fft_tagq.sv
rtl/jdb_fft.sv
rtl/jdb_track_mul.sv
rtl/jdb_track_solve.sv
rtl/jdb_reorder.sv
rtl/jdb_map_lfsr_pkg.sv
rtl/jdb_map_stream.sv
rtl/jdb_map_phase.sv
rtl/jdb_map_expand.sv
rtl/jdb_map.sv
rtl/jdb_cp_track.sv
rtl/jdb_lock_trial.sv
rtl/jdb_lock_sp.sv
rtl/jdb_pilot_lock.sv
rtl/jdb_loop_pkg.sv
rtl/jdb_loop_align.sv
rtl/jdb_loop_land.sv
rtl/jdb_loop_pull.sv
rtl/jdb_loop.sv
rtl/jdb_eq_derot.sv
rtl/jdb_eq_log2_pkg.sv
rtl/jdb_eq_log2.sv
rtl/jdb_chest_pkg.sv
rtl/jdb_chest_update.sv
rtl/jdb_chest_coef.sv
rtl/jdb_chest_smooth_taps.sv
rtl/jdb_chest_smooth_lane.sv
rtl/jdb_chest_smooth.sv
rtl/jdb_chest.sv
rtl/jdb_align_pkg.sv
rtl/jdb_align_term.sv
rtl/jdb_align_trust.sv
rtl/jdb_align_search.sv
rtl/jdb_align_solve.sv
rtl/jdb_align.sv
rtl/jdb_eq.sv
rtl/jdb_out.sv
rtl/jdb_chan_ctrl.sv
rtl/jdb_regs_chan.sv
rtl/jdb_regs.sv
rtl/jdb_channel.sv
rtl/jdb_rx_top.sv
