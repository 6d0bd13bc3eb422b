// One receive channel: front end, symbol banks and back end around the shared FFT.
// Samples run through the half-band filter, resampler, derotator and window into the
// FFT input buffer. Frames come back from the shared FFT into the reorder banks, and
// each symbol then takes pass 1 (pilot fit) and pass 2 (estimate, equalize, output).
module jdb_channel
  import jdb_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_rst_n,

    // Samples
    input  logic  i_sample_valid,
    input  iq16_t i_sample,
    output logic  o_sample_ready,

    // AXI4-Stream of equalized subcarriers
    output logic        o_axis_tvalid,
    input  logic        i_axis_tready,
    output logic [63:0] o_axis_tdata,
    output logic        o_axis_tlast,
    output logic [15:0] o_axis_tuser,

    // FFT scheduler side
    output logic       o_frame_ready,
    output frame_tag_t o_head_tag,
    input  logic       i_rd_start,
    output logic       o_rd_valid,
    output iq16_t      o_rd_sample,
    output logic       o_rd_cut,
    output logic       o_bank_avail,
    output logic       o_active,
    output logic       o_discard,

    // FFT output, shared by the channels
    input logic       i_fft_valid,
    input logic       i_fft_first,
    input logic       i_fft_last,
    input sc_index_t  i_fft_bin_num,
    input iq18_t      i_fft_bin,
    input frame_tag_t i_fft_tag,
    input logic       i_fft_discard,
    input logic       i_fft_sat,

    // Registers
    input  tbus_req_t    i_tbus,
    output tbus_rsp_t    o_tbus,
    input  commit_req_t  i_commit,
    input  live_cfg_t    i_live,
    input  logic         i_reg_chan_rst,
    output chan_status_t o_status,
    output chan_events_t o_events
);

  localparam int LOOP_APPLY_4K = 3;
  localparam int LOOP_APPLY_8K = 2;
  localparam int LOOP_ALIGN_4K = 4;
  localparam int LOOP_ALIGN_8K = 2;

  // Channel reset and state
  logic rst_n;
  logic sample_ready;
  chan_state_e state;
  logic [EPOCH_W-1:0] epoch;
  logic sweep;
  logic sweep_busy;
  logic lock_event;
  logic loss_event;

  // Front end
  logic hb_valid;
  iq16_t hb_sample;
  logic res_valid;
  iq16_t res_sample;
  logic rot_valid;
  iq16_t rot_sample;
  logic [GEN_W-1:0] nco_gen;

  // Acquisition and window
  logic acq_hit;
  logic acq_miss;
  logic acq_found;
  acq_result_t acq_result;
  logic acq_mismatch;
  logic acq_match;
  logic sym_start;
  frame_tag_t sym_tag;
  sym_num_t next_symbol;
  logic wr_valid;
  iq16_t wr_sample;
  logic wr_first;
  logic wr_last;
  frame_tag_t wr_tag;
  logic inbuf_room;
  fft_mode_e next_mode;
  logic window_drop;

  // Map
  bank_cfg_t [1:0] bank_cfg;
  logic next_bank;
  commit_status_t commit_status;
  logic map_late;
  logic map_mode_change;
  logic cp_rd_en;
  logic [CP_PTR_W-1:0] cp_rd_ptr;
  logic cp_rd_bank;
  sc_index_t cp_rd_index;
  logic cp_rd_ref;
  logic cp_rd_excluded;
  logic coef_rd_en;
  logic coef_rd_bank;
  logic [MAP_ADDR_W-1:0] coef_rd_addr;
  logic signed [17:0] coef_rd_data;
  sc_info_t p2_info;
  logic sp_phase_valid;
  logic [SP_POS_W-1:0] sp_phase;

  // Symbol banks and passes
  logic p1_start;
  frame_tag_t p1_tag;
  logic p1_done;
  logic p1_bin_rd_en;
  sc_index_t p1_bin_rd_addr;
  iq18_t p1_bin_rd_data;
  logic p2_start;
  frame_tag_t p2_tag;
  logic p2_emit;
  p2_beat_t p2_issue;
  p2_beat_t p2_beat;
  logic p2_done;
  logic pass_busy;
  logic sym_done;
  logic sym_done_bank;
  logic out_space_ok;
  logic bank_collision;
  logic frame_cut;
  logic fft_saturation;

  // Pilot fit, lock and loops
  fit_t fit;
  turn32_t pred_phase;
  logic signed [DELAY_W-1:0] pred_delay;
  logic store_rd_en;
  sc_index_t store_rd_addr;
  iq18_t store_rd_est;
  logic store_rd_valid;
  logic int_corr_valid;
  logic signed [INT_OFFSET_W-1:0] int_corr;
  logic signed [INT_OFFSET_W-1:0] int_offset;
  logic pl_lock;
  logic pl_loss;
  turn32_t nco_freq;
  logic nco_step;
  logic nco_adj_valid;
  turn32_t nco_adj;
  logic [RES_WORD_W-1:0] res_step;
  logic res_adj_valid;
  logic signed [RES_WORD_W-1:0] res_adj;
  logic res_skip_valid;
  jdb_loop_pkg::skip_t res_skip;
  logic gear;
  logic restart_valid;
  sym_num_t restart_symbol;
  logic skip_valid;
  sym_num_t skip_symbol;
  logic est_restart;
  sym_num_t est_restart_symbol;

  // Window alignment
  logic align_valid;
  sym_num_t align_symbol;
  logic align_ok;
  logic [1:0] align_stage;
  logic signed [DELAY_W-1:0] align_offset;
  logic signed [DELAY_W-1:0] align_total;

  // Pass 2 data path
  p2_beat_t rot2_beat;
  sc_info_t rot2_info;
  p2_beat_t est_beat;
  sc_info_t est_info;
  iq18_t est_value;
  logic est_valid;
  logic est_filled;
  logic align_est_valid;
  logic [15:0] est_noise;
  logic mer_valid;
  logic [15:0] mer;
  logic eq_valid;
  eq_beat_t eq_beat;
  logic symbol_out;
  logic out_rst_n;

  jdb_chan_ctrl u_chan_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_rst_n    (i_chan_rst_n),
      .i_reg_chan_rst  (i_reg_chan_rst),
      .i_enable        (i_live.enable),
      .i_bank_cfg      (bank_cfg),
      .i_acq_found     (acq_found),
      .i_acq_mismatch  (acq_mismatch),
      .i_lock          (pl_lock),
      .i_sp_phase_valid(sp_phase_valid),
      .i_restart_valid (restart_valid),
      .i_restart_symbol(restart_symbol),
      .i_loss          (pl_loss),
      .i_mode_change   (map_mode_change),
      .i_p2_done       (p2_done),
      .i_p2_tag        (p2_tag),
      .i_pass_busy     (pass_busy),
      .i_sweep_busy    (sweep_busy),
      .o_rst_n         (rst_n),
      .o_sample_ready  (sample_ready),
      .o_state         (state),
      .o_epoch         (epoch),
      .o_sweep         (sweep),
      .o_lock_event    (lock_event),
      .o_loss_event    (loss_event)
  );

  // Front end
  assign o_sample_ready = sample_ready;

  jdb_halfband u_halfband (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_valid (i_sample_valid & rst_n),
      .i_sample(i_sample),
      .o_valid (hb_valid),
      .o_sample(hb_sample)
  );

  jdb_resampler #(
      .SKIP_W(jdb_loop_pkg::SKIP_W)
  ) u_resampler (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_valid          (hb_valid),
      .i_sample         (hb_sample),
      .i_step           (res_step),
      .i_phase_adj_valid(res_adj_valid),
      .i_phase_adj      (res_adj),
      .i_skip_valid     (res_skip_valid),
      .i_skip           (res_skip),
      .o_valid          (res_valid),
      .o_sample         (res_sample)
  );

  jdb_derotator u_derotator (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_valid          (res_valid),
      .i_sample         (res_sample),
      .i_freq           (nco_freq),
      .i_freq_step      (nco_step),
      .i_phase_adj_valid(nco_adj_valid),
      .i_phase_adj      (nco_adj),
      .o_valid          (rot_valid),
      .o_sample         (rot_sample),
      .o_nco_gen        (nco_gen)
  );

  // A find already on its way when ENABLE falls is dropped
  assign acq_found = acq_hit && i_live.enable;
  assign acq_mismatch = acq_miss && i_live.enable;

  // Only a matching find reaches the window and loop. A mismatched one leaves the channel in
  // SEARCH, where the loop would keep its carrier offset and the next find would measure
  // only the residual on the derotated samples.
  assign acq_match = acq_found && !acq_mismatch;

  jdb_acq u_acq (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_valid   (rot_valid),
      .i_sample  (rot_sample),
      .i_state   (state),
      .i_live    (i_live),
      .i_cfg     (bank_cfg[next_bank]),
      .o_found   (acq_hit),
      .o_result  (acq_result),
      .o_mismatch(acq_miss)
  );

  jdb_window #(
      .CHANNEL(CHANNEL)
  ) u_window (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_valid      (rot_valid),
      .i_sample     (rot_sample),
      .i_nco_gen    (nco_gen),
      .i_state      (state),
      .i_epoch      (epoch),
      .i_acq_found  (acq_match),
      .i_acq_result (acq_result),
      .i_next_bank  (next_bank),
      .i_bank_cfg   (bank_cfg),
      .i_inbuf_room (inbuf_room),
      .o_sym_start  (sym_start),
      .o_sym_tag    (sym_tag),
      .o_next_symbol(next_symbol),
      .o_wr_valid   (wr_valid),
      .o_wr_sample  (wr_sample),
      .o_wr_first   (wr_first),
      .o_wr_last    (wr_last),
      .o_wr_tag     (wr_tag),
      .o_window_drop(window_drop),
      .o_next_mode  (next_mode)
  );

  jdb_fft_inbuf u_inbuf (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_wr_valid   (wr_valid),
      .i_wr_sample  (wr_sample),
      .i_wr_first   (wr_first),
      .i_wr_last    (wr_last),
      .i_wr_tag     (wr_tag),
      .i_next_mode  (next_mode),
      .i_bank_avail (o_bank_avail),
      .o_room       (inbuf_room),
      .o_frame_ready(o_frame_ready),
      .o_head_tag   (o_head_tag),
      .i_rd_start   (i_rd_start),
      .o_rd_valid   (o_rd_valid),
      .o_rd_sample  (o_rd_sample),
      .o_rd_cut     (o_rd_cut)
  );

  assign o_active  = rst_n;
  assign o_discard = ~rst_n;

  // Symbol banks
  jdb_reorder #(
      .CHANNEL(CHANNEL)
  ) u_reorder (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_state         (state),
      .i_epoch         (epoch),
      .i_fft_valid     (i_fft_valid),
      .i_fft_first     (i_fft_first),
      .i_fft_last      (i_fft_last),
      .i_fft_bin_num   (i_fft_bin_num),
      .i_fft_bin       (i_fft_bin),
      .i_fft_tag       (i_fft_tag),
      .i_fft_discard   (i_fft_discard),
      .i_fft_sat       (i_fft_sat),
      .i_admit         (i_rd_start),
      .o_bank_avail    (o_bank_avail),
      .o_p1_start      (p1_start),
      .o_p1_tag        (p1_tag),
      .i_p1_done       (p1_done),
      .i_p1_rd_en      (p1_bin_rd_en),
      .i_p1_rd_addr    (p1_bin_rd_addr),
      .o_p1_rd_data    (p1_bin_rd_data),
      .o_p2_start      (p2_start),
      .o_p2_tag        (p2_tag),
      .o_p2_emit       (p2_emit),
      .o_p2_issue      (p2_issue),
      .o_p2_beat       (p2_beat),
      .i_p2_space_ok   (out_space_ok),
      .o_p2_done       (p2_done),
      .o_pass_busy     (pass_busy),
      .o_sym_done      (sym_done),
      .o_sym_done_bank (sym_done_bank),
      .o_bank_collision(bank_collision),
      .o_frame_cut     (frame_cut),
      .o_fft_saturation(fft_saturation)
  );

  // Tables
  jdb_map u_map (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chan_rst_n    (rst_n),
      .i_state         (state),
      .i_tbus          (i_tbus),
      .o_tbus          (o_tbus),
      .i_commit        (i_commit),
      .o_commit_status (commit_status),
      .o_late          (map_late),
      .o_mode_change   (map_mode_change),
      .o_bank_cfg      (bank_cfg),
      .o_next_bank     (next_bank),
      .i_next_symbol   (next_symbol),
      .i_sym_start     (sym_start),
      .i_sym_tag       (sym_tag),
      .i_sym_done      (sym_done),
      .i_sym_done_bank (sym_done_bank),
      .i_cp_rd_en      (cp_rd_en),
      .i_cp_rd_bank    (cp_rd_bank),
      .i_cp_rd_ptr     (cp_rd_ptr),
      .o_cp_rd_index   (cp_rd_index),
      .o_cp_rd_ref     (cp_rd_ref),
      .o_cp_rd_excluded(cp_rd_excluded),
      .i_coef_rd_en    (coef_rd_en),
      .i_coef_rd_bank  (coef_rd_bank),
      .i_coef_rd_addr  (coef_rd_addr),
      .o_coef_rd_data  (coef_rd_data),
      .i_p2_start      (p2_start),
      .i_p2_tag        (p2_tag),
      .i_p2_issue      (p2_issue),
      .o_p2_info       (p2_info),
      .i_sp_phase_valid(sp_phase_valid),
      .i_sp_phase      (sp_phase)
  );

  // Pass 1
  jdb_cp_track u_cp_track (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_state         (state),
      .i_bank_cfg      (bank_cfg),
      .i_p1_start      (p1_start),
      .i_p1_tag        (p1_tag),
      .o_p1_done       (p1_done),
      .o_bin_rd_en     (p1_bin_rd_en),
      .o_bin_rd_addr   (p1_bin_rd_addr),
      .i_bin_rd_data   (p1_bin_rd_data),
      .o_cp_rd_en      (cp_rd_en),
      .o_cp_rd_bank    (cp_rd_bank),
      .o_cp_rd_ptr     (cp_rd_ptr),
      .i_cp_rd_index   (cp_rd_index),
      .i_cp_rd_ref     (cp_rd_ref),
      .i_cp_rd_excluded(cp_rd_excluded),
      .o_store_rd_en   (store_rd_en),
      .o_store_rd_addr (store_rd_addr),
      .i_store_rd_est  (store_rd_est),
      .i_store_rd_valid(store_rd_valid),
      .i_pred_phase    (pred_phase),
      .i_pred_delay    (pred_delay),
      .o_fit           (fit)
  );

  jdb_pilot_lock u_pilot_lock (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_state         (state),
      .i_live          (i_live),
      .i_bank_cfg      (bank_cfg),
      .i_nco_gen       (nco_gen),
      .i_p2_start      (p2_start),
      .i_p2_tag        (p2_tag),
      .i_p2_beat       (p2_beat),
      .i_p2_info       (p2_info),
      .i_fit           (fit),
      .o_int_corr_valid(int_corr_valid),
      .o_int_corr      (int_corr),
      .o_int_offset    (int_offset),
      .o_lock          (pl_lock),
      .o_loss          (pl_loss),
      .o_sp_phase_valid(sp_phase_valid),
      .o_sp_phase      (sp_phase)
  );

  // A correction lands three window ends after its symbol in 4K and two in 8K. That
  // covers the worst path from a window end to its fit (admission wait, FFT and pass 1).
  // An alignment comes from pass 2, a whole 4K pass later, and lands one window later.
  jdb_loop #(
      .APPLY_4K(LOOP_APPLY_4K),
      .APPLY_8K(LOOP_APPLY_8K),
      .ALIGN_4K(LOOP_ALIGN_4K),
      .ALIGN_8K(LOOP_ALIGN_8K)
  ) u_loop (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_state         (state),
      .i_live          (i_live),
      .i_bank_cfg      (bank_cfg),
      .i_next_bank     (next_bank),
      .i_acq_found     (acq_match),
      .i_acq_result    (acq_result),
      .i_int_corr_valid(int_corr_valid),
      .i_int_corr      (int_corr),
      .i_fit           (fit),
      .i_window_end    (wr_valid && wr_last),
      .i_window_symbol (wr_tag.symbol),
      .i_window_start  (wr_valid && wr_first),
      .i_res_valid     (res_valid),
      .i_p1_start      (p1_start),
      .i_p1_symbol     (p1_tag.symbol),
      .i_align_valid   (align_valid),
      .i_align_symbol  (align_symbol),
      .i_align_ok      (align_ok),
      .i_align_offset  (align_offset),
      .o_nco_freq      (nco_freq),
      .o_nco_step      (nco_step),
      .o_nco_adj_valid (nco_adj_valid),
      .o_nco_adj       (nco_adj),
      .o_res_step      (res_step),
      .o_res_adj_valid (res_adj_valid),
      .o_res_adj       (res_adj),
      .o_res_skip_valid(res_skip_valid),
      .o_res_skip      (res_skip),
      .o_pred_phase    (pred_phase),
      .o_pred_delay    (pred_delay),
      .o_gear          (gear),
      .o_restart_valid (restart_valid),
      .o_restart_symbol(restart_symbol),
      .o_skip_valid    (skip_valid),
      .o_skip_symbol   (skip_symbol),
      .o_align_total   (align_total)
  );

  // Until the pulled-in resampler step reaches the windows, the symbols carry the clock
  // offset's drift and its inter-carrier interference at the band edges, and so do the
  // windows before any later large rate correction. Windows before a large alignment step
  // may carry intersymbol interference. In every gear, a pilot therefore restarts any
  // store entry last written before the loop's restart symbol, so nothing of those
  // symbols stays in the average. In the acquisition gear before the pull, every entry
  // written before the current symbol restarts. A clock-step catch-up in the tracking gear
  // is the exception. Its windows skip the store update, and its restart symbol only
  // restarts the entries of the symbol before its fit.
  assign est_restart = !gear || restart_valid;
  assign est_restart_symbol = restart_valid ? restart_symbol : p2_tag.symbol;

  // Pass 2
  jdb_eq_derot u_eq_derot (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_p2_start(p2_start),
      .i_p2_tag  (p2_tag),
      .i_fit     (fit),
      .i_beat    (p2_beat),
      .i_info    (p2_info),
      .o_beat    (rot2_beat),
      .o_info    (rot2_info)
  );

  jdb_chest u_chest (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_state         (state),
      .i_gear          (gear),
      .i_restart       (est_restart),
      .i_restart_symbol(est_restart_symbol),
      .i_skip_valid    (skip_valid),
      .i_skip_symbol   (skip_symbol),
      .i_sweep         (sweep),
      .o_sweep_busy    (sweep_busy),
      .i_bank_cfg      (bank_cfg),
      .i_p2_start      (p2_start),
      .i_p2_tag        (p2_tag),
      .o_coef_rd_en    (coef_rd_en),
      .o_coef_rd_bank  (coef_rd_bank),
      .o_coef_rd_addr  (coef_rd_addr),
      .i_coef_rd_data  (coef_rd_data),
      .i_beat          (rot2_beat),
      .i_info          (rot2_info),
      .o_beat          (est_beat),
      .o_info          (est_info),
      .o_est           (est_value),
      .o_est_valid     (est_valid),
      .o_est_filled    (est_filled),
      .o_noise         (est_noise),
      .i_p1_rd_en      (store_rd_en),
      .i_p1_rd_addr    (store_rd_addr),
      .o_p1_est        (store_rd_est),
      .o_p1_valid      (store_rd_valid),
      .o_mer_valid     (mer_valid),
      .o_mer           (mer)
  );

  // The path search sees only estimates from the smoothing sets. A filled hole would
  // stand in for a pilot phase that the store does not hold yet.
  assign align_est_valid = est_valid && !est_filled;

  jdb_align u_align (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_state    (state),
      .i_p2_start (p2_start),
      .i_p2_tag   (p2_tag),
      .i_beat     (est_beat),
      .i_info     (est_info),
      .i_est      (est_value),
      .i_est_valid(align_est_valid),
      .o_valid    (align_valid),
      .o_symbol   (align_symbol),
      .o_ok       (align_ok),
      .o_stage    (align_stage),
      .o_offset   (align_offset)
  );

  jdb_eq u_eq (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_p2_tag   (p2_tag),
      .i_p2_emit  (p2_emit),
      .i_bank_cfg (bank_cfg),
      .i_beat     (est_beat),
      .i_info     (est_info),
      .i_est      (est_value),
      .i_est_valid(est_valid),
      .i_noise    (est_noise),
      .o_valid    (eq_valid),
      .o_beat     (eq_beat)
  );

  // The output also sees the reset inputs themselves, so no beat is loaded in the cycle
  // a reset arrives, one cycle before the registered channel reset reaches it
  assign out_rst_n = rst_n & i_chan_rst_n & ~i_reg_chan_rst;

  jdb_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chan_rst_n (out_rst_n),
      .i_valid      (eq_valid),
      .i_beat       (eq_beat),
      .o_space_ok   (out_space_ok),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tlast (o_axis_tlast),
      .o_axis_tuser (o_axis_tuser),
      .o_symbol_out (symbol_out)
  );

  // Status and events
  always_comb begin
    o_status = '0;
    o_status.state = state;
    o_status.epoch = epoch;
    o_status.acq = acq_result;
    o_status.int_offset = int_offset;
    o_status.sp_phase = sp_phase;
    o_status.nco_freq = nco_freq;
    o_status.resampler_step = res_step;
    o_status.mer = mer;
    o_status.fit_phase = fit.phase;
    o_status.fit_delay = fit.delay;
    o_status.window_align = align_total;
    o_status.commit = commit_status;
  end

  always_comb begin
    o_events = '0;
    o_events.lock = lock_event;
    o_events.loss_of_lock = loss_event;
    o_events.window_drop = window_drop;
    o_events.frame_cut = frame_cut;
    o_events.bank_collision = bank_collision;
    o_events.fft_saturation = fft_saturation;
    o_events.late_commit = map_late;
    o_events.mode_mismatch = acq_mismatch;
    o_events.symbol_out = symbol_out;
    o_events.int_correction = int_corr_valid;
    o_events.acq_found = acq_found;
    o_events.mer_ready = mer_valid && p2_emit;
  end

  // The discriminator stage has no status field
  logic unused_ok;
  assign unused_ok = &{1'b0, align_stage};

`ifndef SYNTHESIS
  // The emit flag belongs to the symbol whose MER is ready only while its pass runs
  a_mer_in_pass :
  assert property (@(posedge i_clk) disable iff (!rst_n) mer_valid |-> pass_busy);
`endif

endmodule
