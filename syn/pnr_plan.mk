# Layout plan, in run order. Every cell of the design is in exactly one layout. A unit
# below about 40,000 cells in make unit-timing is laid out whole. A larger one is laid out
# by parts: its own logic as a shell, in which the submodules of PNR_SHELL_<unit> are cut
# out to ports, and each of those submodules alone. A layout runs with the parameters of
# its instance (PNR_PARAMS_<layout>, NAME VALUE pairs), and a second instance of a module
# with other parameters gets a layout of its own name (PNR_MODULE_<layout>). jdb_rx_top has
# no cells of its own, and jdb_channel's own gates are its shell. A net between two cut-out
# submodules passes through the shell as a buffer.
PNR_PLAN = jdb_reorder jdb_fft_inbuf jdb_chan_ctrl jdb_out jdb_regs jdb_eq \
  jdb_fft_sched jdb_window jdb_derotator jdb_pilot_lock jdb_eq_derot jdb_loop \
  $(PNR_PARTS_jdb_map) $(PNR_PARTS_jdb_resampler) $(PNR_PARTS_jdb_acq) \
  $(PNR_PARTS_jdb_cp_track) $(PNR_PARTS_jdb_fft) $(PNR_PARTS_jdb_chest) \
  $(PNR_PARTS_jdb_align) $(PNR_PARTS_jdb_halfband) jdb_channel $(PNR_DEEP_RAMS)

PNR_PARAMS_jdb_loop = APPLY_4K 3 APPLY_8K 2 ALIGN_4K 4 ALIGN_8K 2

PNR_SHELL_jdb_channel = jdb_chan_ctrl jdb_halfband jdb_resampler jdb_derotator jdb_acq \
  jdb_window jdb_fft_inbuf jdb_reorder jdb_map jdb_cp_track jdb_pilot_lock jdb_loop \
  jdb_eq_derot jdb_chest jdb_align jdb_eq jdb_out

# The pattern phase's residue outputs leave straight from flops, and the routed wires took
# about 54 ps of the hold buffers that the resizer placed on them against global-route estimates
# (-38.4 ps at BC in the first run with the 40 ps of config.mk), so this layout repairs
# hold with a larger margin.
PNR_HOLD_MARGIN_jdb_map_phase = 100

# The acquisition run's result outputs also leave straight from flops on a short clock tree,
# and its fourth run missed hold at BC by 24 ps on o_prefix with the 40 ps margin
PNR_HOLD_MARGIN_jdb_acq_run = 100

PNR_SHELL_jdb_map = jdb_map_stream jdb_map_phase jdb_map_expand
PNR_PARTS_jdb_map = jdb_map_stream jdb_map_phase jdb_map_expand jdb_map

# The I and Q rails of each front-end filter are two instances of one module with the same
# parameters, so one layout serves both
PNR_SHELL_jdb_halfband = jdb_halfband_rail
PNR_PARTS_jdb_halfband = jdb_halfband_rail jdb_halfband

PNR_SHELL_jdb_resampler = jdb_half_phase jdb_farrow_rail
PNR_PARTS_jdb_resampler = jdb_half_phase jdb_farrow_rail jdb_resampler

PNR_SHELL_jdb_acq = jdb_acq_corr jdb_acq_metric jdb_acq_run jdb_acq_refine jdb_acq_report
PNR_PARTS_jdb_acq = jdb_acq_run jdb_acq_run_8k jdb_acq_report jdb_acq_refine jdb_acq_metric \
  jdb_acq_corr jdb_acq
PNR_MODULE_jdb_acq_run_8k = jdb_acq_run
PNR_PARAMS_jdb_acq_run_8k = LAG 8192

PNR_SHELL_jdb_cp_track = jdb_cmult jdb_cordic_vec jdb_track_solve
PNR_PARTS_jdb_cp_track = jdb_cmult_track jdb_cordic_vec jdb_track_solve jdb_cp_track
PNR_MODULE_jdb_cmult_track = jdb_cmult
PNR_PARAMS_jdb_cmult_track = OUT_W 32 SHIFT 4

# The FFT's stages and twiddle multipliers, each with its own delay line
PNR_SHELL_jdb_fft = jdb_fft_stage0 jdb_fft_stage jdb_fft_twiddle jdb_fft_tagq
PNR_PARTS_jdb_fft = jdb_fft_tagq jdb_fft_stage0 jdb_fft_stage_1 jdb_fft_stage_2 jdb_fft_stage_3 jdb_fft_stage_4 jdb_fft_stage_5 jdb_fft_stage_6 \
  jdb_fft_stage_7 jdb_fft_stage_8 jdb_fft_stage_9 jdb_fft_stage_10 jdb_fft_stage_11 jdb_fft_stage_12 \
  jdb_fft_twiddle_4 jdb_fft_twiddle_6 jdb_fft_twiddle_8 jdb_fft_twiddle_10 \
  jdb_fft_twiddle_12 jdb_fft_twiddle_13 jdb_fft
$(foreach stage,1 2 3 4 5 6 7 8 9 10 11 12,\
  $(eval PNR_MODULE_jdb_fft_stage_$(stage) = jdb_fft_stage)\
  $(eval PNR_PARAMS_jdb_fft_stage_$(stage) = STAGE $(stage)))
$(foreach size,4 6 8 10 12 13,\
  $(eval PNR_MODULE_jdb_fft_twiddle_$(size) = jdb_fft_twiddle)\
  $(eval PNR_PARAMS_jdb_fft_twiddle_$(size) = LOG2_SIZE $(size)))

# The smoothing is a shell of its own: its two lanes (re and im) are cut out of it, and the
# two eight-tap groups of each lane out of the lane. Both lanes share one layout, and the
# four groups another, because their instances have the same parameters.
PNR_SHELL_jdb_chest = jdb_chest_update jdb_chest_coef jdb_chest_smooth
PNR_SHELL_jdb_chest_smooth = jdb_chest_smooth_lane
PNR_SHELL_jdb_chest_smooth_lane = jdb_chest_smooth_taps
PNR_PARTS_jdb_chest = jdb_chest_update jdb_chest_coef jdb_chest_smooth_taps \
  jdb_chest_smooth_lane jdb_chest_smooth jdb_chest

# The discriminator's rotator, solve, two window engines (the fine one plain, the nested one
# squared), trust test and path search, each alone
PNR_SHELL_jdb_align = jdb_cordic_rot jdb_align_solve jdb_align_term jdb_align_trust \
  jdb_align_search
PNR_PARTS_jdb_align = jdb_cordic_rot_align jdb_align_solve jdb_align_term_fine \
  jdb_align_term_nested jdb_align_trust jdb_align_search jdb_align
PNR_MODULE_jdb_cordic_rot_align = jdb_cordic_rot
PNR_PARAMS_jdb_cordic_rot_align = WIDTH 19
PNR_MODULE_jdb_align_term_fine = jdb_align_term
PNR_PARAMS_jdb_align_term_fine = SQUARE 0
PNR_MODULE_jdb_align_term_nested = jdb_align_term
PNR_PARAMS_jdb_align_term_nested = SQUARE 1

# Units with fakeram7_2048x39 macros, laid out without them: the RAM wrapper (or the FFT's
# delay line around it) is cut out to ports like a submodule of a shell. With the macros in
# the layout, the detailed router of jdb_reorder grew by about 0.6 GB a minute in its first
# pass and passed 10 GB at a fifth of it, beyond this machine (Verification plan, Layout).
PNR_DEEP_LOGIC = jdb_reorder_logic jdb_fft_inbuf_logic jdb_fft_stage0_logic \
  jdb_fft_stage_1_logic jdb_fft_stage_2_logic jdb_fft_stage_3_logic
# Without the macros, the RAM buses are ports, and nearly every output bit of them needs
# hold buffers for the neighbours' clock latency that the output minimum counts (about 860
# for jdb_reorder_logic, two for each bit). At the usual 40% the detailed placer could not
# fit them beside the pins, so these layouts get a die at 20%.
$(foreach layout,$(PNR_DEEP_LOGIC),$(eval PNR_UTILIZATION_$(layout) = 20))
PNR_MODULE_jdb_reorder_logic = jdb_reorder
PNR_SHELL_jdb_reorder_logic = jdb_ram_sp
PNR_MODULE_jdb_fft_inbuf_logic = jdb_fft_inbuf
PNR_SHELL_jdb_fft_inbuf_logic = jdb_ram_sp
PNR_MODULE_jdb_fft_stage0_logic = jdb_fft_stage0
PNR_SHELL_jdb_fft_stage0_logic = jdb_fft_delay
$(foreach stage,1 2 3,\
  $(eval PNR_MODULE_jdb_fft_stage_$(stage)_logic = jdb_fft_stage)\
  $(eval PNR_PARAMS_jdb_fft_stage_$(stage)_logic = STAGE $(stage))\
  $(eval PNR_SHELL_jdb_fft_stage_$(stage)_logic = jdb_fft_delay))

# The RAM wrappers cut out of the layouts above, each configuration alone with its macros at
# the real size, so that their bank decode, read hold and macro pins are timed once: the input
# buffer (5,120 words of 64 bits, six macros), one symbol bank (8,192 words of 36 bits, four
# macros) and the delay lines of the first four FFT stages (two 39-bit samples a word).
PNR_DEEP_RAMS = jdb_ram_sp_inbuf jdb_ram_sp_bank jdb_fft_delay_0 jdb_fft_delay_1 \
  jdb_fft_delay_2 jdb_fft_delay_3
PNR_MODULE_jdb_ram_sp_inbuf = jdb_ram_sp
PNR_PARAMS_jdb_ram_sp_inbuf = WIDTH 64 DEPTH 5120
PNR_MODULE_jdb_ram_sp_bank = jdb_ram_sp
PNR_PARAMS_jdb_ram_sp_bank = WIDTH 36 DEPTH 8192
$(foreach stage,0 1 2 3,\
  $(eval PNR_MODULE_jdb_fft_delay_$(stage) = jdb_fft_delay)\
  $(eval PNR_PARAMS_jdb_fft_delay_$(stage) = WIDTH 39 DELAY $(shell echo $$((4096 >> $(stage))))))
