// Channel estimator. A store of 8,192 entries (two per RAM word) holds each subcarrier's
// time-averaged estimate, validity, last update and residual energy. Pass 2 reads the
// store ahead through a small prefetch queue, updates every entry it passes at the lead
// and writes the pairs back, while the smoothing stage produces the estimate eight bins
// behind. Pass-1 reads take the port first, and the validity sweep fills idle cycles.
module jdb_chest
  import jdb_pkg::*;
  import jdb_chest_pkg::*;
  import jdb_eq_log2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input chan_state_e i_state,
    input logic i_gear,
    input logic i_restart,
    input sym_num_t i_restart_symbol,
    input logic i_skip_valid,
    input sym_num_t i_skip_symbol,
    input logic i_sweep,
    output logic o_sweep_busy,
    input bank_cfg_t [1:0] i_bank_cfg,
    input logic i_p2_start,
    input frame_tag_t i_p2_tag,
    output logic o_coef_rd_en,
    output logic o_coef_rd_bank,
    output logic [MAP_ADDR_W-1:0] o_coef_rd_addr,
    input coef_t i_coef_rd_data,
    input p2_beat_t i_beat,
    input sc_info_t i_info,
    output p2_beat_t o_beat,
    output sc_info_t o_info,
    output iq18_t o_est,
    output logic o_est_valid,
    output logic o_est_filled,
    output noise_t o_noise,
    input logic i_p1_rd_en,
    input sc_index_t i_p1_rd_addr,
    output iq18_t o_p1_est,
    output logic o_p1_valid,
    output logic o_mer_valid,
    output logic [15:0] o_mer
);

  localparam int WORD_W = $bits(est_word_t);
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  // Write-back pairs come every other beat at most and take the port in the next cycle
  localparam int WRITE_DEPTH = 2;
  localparam int WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int RECIP_SHIFT_W = $clog2(EST_POWER_W + 1);
  localparam int RECIP_LATENCY = 8;
  localparam int RATIO_FRAC = 28;
  localparam int RATIO_W = 40;
  localparam int RATIO_PROD_W = NOISE_FIX_W + RECIP_OUT_W;
  localparam int RATIO_LATENCY = RECIP_LATENCY + 2;
  localparam int COUNT_SUM_W = IDX_W + 1;
  localparam int RATIO_SUM_W = RATIO_W + IDX_W;
  localparam int COUNT_LOG_W = $clog2(COUNT_SUM_W) + LOG2_OUT_FRAC;
  localparam int RATIO_LOG_W = $clog2(RATIO_SUM_W) + LOG2_OUT_FRAC;
  // Pass-1 outlier test on leading-one positions, counted on the scale of |h|^2
  localparam int P1_LEAD_W = $clog2(EST_POWER_W);
  localparam int P1_SUM_W = P1_LEAD_W + 1;
  localparam int P1_OUTLIER_MARGIN = 3;
  localparam int LOG_DIFF_W = RATIO_LOG_W + 1;
  localparam int GAIN_LOG_W = $clog2(GAIN_W) + LOG2_OUT_FRAC;
  localparam int MER_LOG_W = LOG_DIFF_W + 1;
  localparam int MER_W = $bits(o_mer);
  localparam int MER_PROD_W = MER_LOG_W + $bits(QDB_PER_LOG2) + 1;
  localparam logic [MER_W-1:0] MER_MAX = '1;
  // log2 of 2^30 / 2^28, the scale of g^2 with g in Q1.15 over that of the ratios
  localparam logic [GAIN_LOG_W:0] GAIN_SQ_ONE =
      (GAIN_LOG_W + 1)'((2 * GAIN_FRAC - RATIO_FRAC) << LOG2_OUT_FRAC);
  localparam int RATIO_LIFT = RATIO_FRAC - RECIP_FRAC;
  localparam int RATIO_WIDE_W = RATIO_PROD_W + RATIO_LIFT;
  localparam logic [RATIO_W-1:0] RATIO_MAX = '1;
  localparam int QDB_SHIFT = QDB_PER_LOG2_FRAC + LOG2_OUT_FRAC;

  typedef struct packed {
    logic [WORD_ADDR_W-1:0] addr;
    est_word_t word;
  } write_t;

  // Symbol context
  bank_cfg_t start_cfg;
  beat_ctx_t ctx_r;
  logic [WORD_ADDR_W-1:0] last_word_r;
  logic loop_restart_r;
  sym_num_t loop_restart_symbol_r;
  logic loop_skip_valid_r;
  sym_num_t loop_skip_symbol_r;
  logic restart_load_r;
  logic restart_r;
  sym_num_t restart_symbol_r;
  logic restart_low_r;
  sym_num_t restart_low_symbol_r;
  sym_num_t restart_distance;
  logic restart_reached;
  logic restart_past;
  logic restart_spent;
  logic spent_r;
  sym_num_t spent_symbol_r;
  logic skip_open_r;
  logic skip_held_r;
  sym_num_t skip_symbol_r;
  sym_num_t skip_end_r;
  logic skip_after_r;
  sym_num_t skip_distance;
  sym_num_t skip_end_distance;
  logic skip_reached;
  logic skip_owned;
  logic skip_pass_r;
  logic pass_beats_r;
  beat_ctx_t ctx;

  // Store port
  logic ram_en;
  logic ram_we;
  logic [WORD_ADDR_W-1:0] ram_addr;
  est_word_t ram_wdata;
  est_word_t ram_rdata;
  logic p1_go;
  logic write_go;
  logic fetch_go;
  logic sweep_go;

  // Prefetch
  logic fetch_active_r;
  logic [WORD_ADDR_W-1:0] fetch_addr_r;
  logic fetch_pending_r;
  logic fetch_ready;
  logic fetch_room;
  logic fetch_valid;
  logic fetch_pop;
  est_word_t fetch_word;
  logic [PREFETCH_COUNT_W-1:0] fetch_count;
  est_entry_t odd_entry_r;
  est_entry_t entry_in;
  logic real_beat;

  // Write-back
  logic write_push;
  logic write_ready;
  logic write_valid;
  write_t write_in;
  write_t write_head;
  logic [WRITE_COUNT_W-1:0] write_count;
  est_entry_t even_entry_r;

  // Pass 1
  logic [1:0] p1_pending_r;
  logic [1:0] p1_odd_r;
  est_word_t p1_word_r;
  iq18_t p1_h;
  noise_t p1_noise;
  logic [EST_W-1:0] p1_magnitude;
  logic [P1_LEAD_W-1:0] p1_h_lead;
  logic [P1_LEAD_W-1:0] p1_noise_lead;
  logic p1_outlier;

  // Sweep and pass state
  logic pass_open_r;
  logic pass_busy;
  logic sweep_pending_r;
  logic sweep_active_r;
  logic [WORD_ADDR_W-1:0] sweep_addr_r;

  // Update and smoothing
  logic meta_valid;
  meta_t meta;
  beat_ctx_t meta_ctx;
  logic lead_valid;
  lead_t lead;
  beat_ctx_t lead_ctx;
  est_entry_t lead_entry;
  logic mer_term_valid;
  logic [EST_POWER_W-1:0] mer_term_power;
  logic [NOISE_FIX_W-1:0] mer_term_noise;
  logic sel_valid;
  logic sel_bank;
  set_kind_e sel_kind;
  logic [DIST_W-1:0] sel_distance;
  logic [HALF_W-1:0] sel_half;
  coef_t taps[NUM_TAPS];
  logic coef_loading;

  // MER
  logic mer_close;
  logic [RATIO_LATENCY:1] close_r;
  logic [RECIP_LATENCY:1][NOISE_FIX_W-1:0] sigma_r;
  logic recip_valid;
  logic [RECIP_OUT_W-1:0] recip_mant;
  logic [RECIP_SHIFT_W-1:0] recip_shift;
  logic recip_zero;
  logic prod_valid_r;
  logic [RATIO_PROD_W-1:0] ratio_prod_r;
  logic [RECIP_SHIFT_W-1:0] ratio_shift_r;
  logic ratio_zero_r;
  logic [GAIN_W-1:0] gain_close_r;
  logic ratio_valid_r;
  logic [RATIO_W-1:0] ratio_r;
  logic [RATIO_SUM_W-1:0] ratio_sum_r;
  logic [COUNT_SUM_W-1:0] term_count_r;
  logic mer_go_r;
  logic [COUNT_SUM_W-1:0] count_total_r;
  logic [RATIO_SUM_W-1:0] ratio_total_r;
  logic count_log_valid;
  logic [COUNT_LOG_W-1:0] count_log;
  logic count_zero;
  logic ratio_log_valid;
  logic [RATIO_LOG_W-1:0] ratio_log;
  logic ratio_zero;
  logic [GAIN_W-1:0] gain_total_r;
  logic gain_log_valid;
  logic [GAIN_LOG_W-1:0] gain_log;
  logic gain_zero;
  logic mer_ratio_valid_r;
  logic signed [LOG_DIFF_W-1:0] mer_ratio_r;
  logic signed [MER_LOG_W-1:0] mer_gain_r;
  logic mer_void_r;
  logic mer_diff_valid_r;
  logic signed [MER_LOG_W-1:0] mer_diff_r;
  logic mer_prod_valid_r;
  logic signed [MER_PROD_W-1:0] mer_prod_r;

  // Loop's restart and skip, registered
  // Each feeds a symbol subtract and an age compare in the cycle it is used, so we take
  // them one cycle after the loop, to keep the channel's wiring out of those paths.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_restart_r <= 1'b0;
      loop_restart_symbol_r <= '0;
      loop_skip_valid_r <= 1'b0;
      loop_skip_symbol_r <= '0;
    end else begin
      loop_restart_r <= i_restart;
      loop_restart_symbol_r <= i_restart_symbol;
      loop_skip_valid_r <= i_skip_valid;
      loop_skip_symbol_r <= i_skip_symbol;
    end
  end

  // Symbol context, taken at the pass start from the symbol's own bank
  assign start_cfg = i_bank_cfg[i_p2_tag.cfg_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      last_word_r <= '0;
    end else if (i_p2_start) begin
      ctx_r.update_ok <= 1'b0;
      ctx_r.symbol <= i_p2_tag.symbol;
      ctx_r.gain <= start_cfg.pilot_gain;
      ctx_r.avg_shift <= i_gear ? start_cfg.est_avg_track : start_cfg.est_avg_acq;
      ctx_r.noise_shift <= start_cfg.est_noise_avg;
      ctx_r.age_limit <= start_cfg.est_age_limit;
      ctx_r.half <= start_cfg.est_half;
      ctx_r.bank <= i_p2_tag.cfg_bank;
      last_word_r <= (i_p2_tag.mode == FFT_8K) ? WORD_ADDR_W'(N_MAX / 2 - 1)
                                               : WORD_ADDR_W'(N_MIN / 2 - 1);
    end
  end

  // Restart window. Only a pass whose own window is at or after the restart symbol
  // restarts the entries written before it, because the passes in between would lose the
  // clean history of the store for pilots that the restart symbol drops anyway. A restart
  // symbol stays in force in the tracking gear, so once a pass lies beyond the age limit
  // past it, no live entry can predate it and we drop it before the symbol difference
  // wraps. Past 16,384 symbols it is dropped whatever the limit, which only spares entries
  // without a pilot for that long.
  // The pass's restart is judged in the cycle after its start, from the context registers,
  // and the update takes it with the first beat, several cycles later.
  assign restart_distance = ctx_r.symbol - loop_restart_symbol_r;
  assign restart_reached = !restart_distance[SYM_W-1];
  assign restart_past = !restart_distance[SYM_W-1]
      && (restart_distance[SYM_W-2] || (restart_distance > ctx_r.age_limit));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_load_r <= 1'b0;
      restart_r <= 1'b0;
      restart_symbol_r <= '0;
      restart_low_r <= 1'b0;
      restart_low_symbol_r <= '0;
    end else begin
      restart_load_r <= i_p2_start;
      if (restart_load_r) begin
        restart_r <= loop_restart_r && restart_reached && !restart_spent && !restart_past;
        restart_symbol_r <= loop_restart_symbol_r;
        restart_low_r <= skip_owned;
        restart_low_symbol_r <= skip_symbol_r - 1'b1;
      end
    end
  end
  assign restart_spent = spent_r && (spent_symbol_r == loop_restart_symbol_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spent_r <= 1'b0;
      spent_symbol_r <= '0;
    end else if (restart_load_r && restart_past) begin
      spent_r <= 1'b1;
      spent_symbol_r <= loop_restart_symbol_r;
    end else if (spent_symbol_r != loop_restart_symbol_r) begin
      spent_r <= 1'b0;
    end
  end

  // Skip over a clock-step catch-up. From the catch-up's fit until its last landing, the
  // loop holds the skip open and no pass at or after the fit symbol writes the store. After
  // that, the passes before the restart symbol still skip, and the restart symbol only
  // restarts the entries that the symbol before the fit wrote, whose window the step may
  // have reached. The other entries come from windows at the old rate, which was right
  // until the step. The skip stays with the restart symbol until that moves on or is dropped
  // past the age limit, and a pass never skips beyond the age limit past the fit symbol, by
  // which time no entry from before the step is live anyway.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_gear) begin
      skip_open_r <= 1'b0;
      skip_held_r <= 1'b0;
      skip_symbol_r <= '0;
      skip_end_r <= '0;
      skip_after_r <= 1'b0;
    end else begin
      skip_open_r <= loop_skip_valid_r;
      if (loop_skip_valid_r) begin
        skip_held_r <= 1'b1;
        skip_symbol_r <= loop_skip_symbol_r;
        skip_end_r <= loop_restart_symbol_r;
        skip_after_r <= !sym_reached(loop_skip_symbol_r, loop_restart_symbol_r);
      end else if ((loop_restart_symbol_r != skip_end_r) || (restart_load_r && restart_past)) begin
        skip_held_r <= 1'b0;
      end
    end
  end

  assign skip_distance = ctx_r.symbol - skip_symbol_r;
  assign skip_end_distance = ctx_r.symbol - skip_end_r;
  assign skip_reached = !skip_distance[SYM_W-1] && (skip_distance <= ctx_r.age_limit);
  assign skip_owned = skip_held_r && !skip_open_r && (loop_restart_symbol_r == skip_end_r)
      && skip_after_r;

  // A pass holds its skip from its first beat, which comes long after the loop decides
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_beats_r <= 1'b0;
      skip_pass_r  <= 1'b0;
    end else begin
      if (i_p2_start) begin
        pass_beats_r <= 1'b0;
      end else if (i_beat.valid) begin
        pass_beats_r <= 1'b1;
      end
      if (!pass_beats_r && !i_beat.valid) begin
        skip_pass_r <= skip_held_r && skip_reached && (skip_open_r || skip_end_distance[SYM_W-1]);
      end
    end
  end

  // The store only learns in the fill and track states
  always_comb begin
    ctx = ctx_r;
    ctx.update_ok = (i_state == CH_FILL) || (i_state == CH_TRACK);
    ctx.skip = skip_pass_r;
  end

  // Port arbitration: pass-1 read, write-back, prefetch, sweep
  assign p1_go = i_p1_rd_en;
  assign write_go = !p1_go && write_valid;
  assign fetch_ready = fetch_active_r
                       && (int'(fetch_count) + int'(fetch_pending_r) < PREFETCH_DEPTH);
  assign fetch_go = !p1_go && !write_valid && fetch_ready;
  assign sweep_go = !p1_go && !write_valid && !fetch_ready && sweep_active_r;

  assign ram_en = p1_go || write_go || fetch_go || sweep_go;
  assign ram_we = write_go || sweep_go;

  always_comb begin
    ram_addr  = sweep_addr_r;
    ram_wdata = '0;
    if (p1_go) begin
      ram_addr = i_p1_rd_addr[IDX_W-1:1];
    end else if (write_go) begin
      ram_addr  = write_head.addr;
      ram_wdata = write_head.word;
    end else if (fetch_go) begin
      ram_addr = fetch_addr_r;
    end
  end

  jdb_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(STORE_WORDS)
  ) u_store (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Prefetch of the pass's words, ascending from word 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_active_r <= 1'b0;
      fetch_addr_r <= '0;
      fetch_pending_r <= 1'b0;
    end else begin
      fetch_pending_r <= fetch_go;
      if (i_p2_start) begin
        fetch_active_r <= 1'b1;
        fetch_addr_r   <= '0;
      end else if (fetch_go) begin
        fetch_active_r <= (fetch_addr_r != last_word_r);
        fetch_addr_r   <= fetch_addr_r + 1'b1;
      end
    end
  end

  jdb_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_fetch_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fetch_pending_r),
      .o_ready(fetch_room),
      .i_data (ram_rdata),
      .o_valid(fetch_valid),
      .i_ready(fetch_pop),
      .o_data (fetch_word),
      .o_count(fetch_count)
  );

  // An even beat takes a word and keeps its odd entry for the next beat
  assign real_beat = i_beat.valid && !i_beat.pad;
  assign fetch_pop = real_beat && !i_beat.index[0];
  assign entry_in  = i_beat.index[0] ? odd_entry_r : fetch_word[0];

  always_ff @(posedge i_clk) begin
    if (fetch_pop) begin
      odd_entry_r <= fetch_word[1];
    end
  end

  jdb_chest_update u_update (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_valid             (i_beat.valid),
      .i_beat              (i_beat),
      .i_info              (i_info),
      .i_ctx               (ctx),
      .i_entry             (entry_in),
      .i_restart           (restart_r),
      .i_restart_symbol    (restart_symbol_r),
      .i_restart_low       (restart_low_r),
      .i_restart_low_symbol(restart_low_symbol_r),
      .o_meta_valid        (meta_valid),
      .o_meta              (meta),
      .o_meta_ctx          (meta_ctx),
      .o_lead_valid        (lead_valid),
      .o_lead              (lead),
      .o_lead_ctx          (lead_ctx),
      .o_entry             (lead_entry),
      .o_mer_valid         (mer_term_valid),
      .o_mer_power         (mer_term_power),
      .o_mer_noise         (mer_term_noise)
  );

  // Write-back in pairs
  assign write_push = lead_valid && lead.meta.present && lead.beat.index[0];
  assign write_in.addr = lead.beat.index[IDX_W-1:1];
  assign write_in.word = {lead_entry, even_entry_r};

  always_ff @(posedge i_clk) begin
    if (lead_valid && lead.meta.present && !lead.beat.index[0]) begin
      even_entry_r <= lead_entry;
    end
  end

  jdb_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(WRITE_DEPTH)
  ) u_write_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(write_push),
      .o_ready(write_ready),
      .i_data (write_in),
      .o_valid(write_valid),
      .i_ready(write_go),
      .o_data (write_head),
      .o_count(write_count)
  );

  // Pass-1 outliers. A pilot whose residual energy is above 1/8 of its own power (never
  // one below 1/64) reads as having no estimate, so the phase fit gives it no weight. A
  // continuous pilot beside a strong tone in an exclusion band would otherwise pull phase
  // and delay. Leading-one positions stand in for the products to keep this in one stage.
  always_comb begin
    p1_h = p1_word_r[p1_odd_r[1]].h;
    p1_noise = p1_word_r[p1_odd_r[1]].noise;
    p1_magnitude = (p1_h.re[EST_W-1] ? ~p1_h.re : p1_h.re)
        | (p1_h.im[EST_W-1] ? ~p1_h.im : p1_h.im);
    p1_h_lead = '0;
    for (int b = 0; b < EST_W - 1; b++) begin
      if (p1_magnitude[b]) begin
        p1_h_lead = P1_LEAD_W'(b);
      end
    end
    p1_noise_lead = '0;
    for (int b = 0; b < NOISE_MANT_W; b++) begin
      if (p1_noise.mant[b]) begin
        p1_noise_lead = P1_LEAD_W'(b);
      end
    end
    p1_outlier = (p1_noise.mant != '0)
        && (P1_SUM_W'(p1_noise_lead) + P1_SUM_W'(p1_noise.exp) + P1_SUM_W'(P1_OUTLIER_MARGIN)
            >= {p1_h_lead, 1'b0});
  end

  // Pass-1 reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_pending_r <= '0;
      o_p1_valid   <= 1'b0;
    end else begin
      p1_pending_r <= {p1_pending_r[0], p1_go};
      o_p1_valid   <= p1_pending_r[1] && p1_word_r[p1_odd_r[1]].valid && !p1_outlier;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_odd_r  <= {p1_odd_r[0], i_p1_rd_addr[0]};
    p1_word_r <= ram_rdata;
    o_p1_est  <= p1_word_r[p1_odd_r[1]].h;
  end

  // Pass and sweep state. A sweep waits for the pass to drain and gives way to any
  // other access, so it can never reorder against pass traffic.
  assign pass_busy = pass_open_r || fetch_active_r || fetch_pending_r || write_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_open_r <= 1'b0;
      sweep_pending_r <= 1'b1;
      sweep_active_r <= 1'b0;
      sweep_addr_r <= '0;
    end else begin
      if (i_p2_start) begin
        pass_open_r <= 1'b1;
      end else if (lead_valid && lead.meta.present && lead.beat.last) begin
        pass_open_r <= 1'b0;
      end

      if (sweep_go) begin
        sweep_addr_r <= sweep_addr_r + 1'b1;
        if (sweep_addr_r == WORD_ADDR_W'(STORE_WORDS - 1)) begin
          sweep_active_r <= 1'b0;
        end
      end else if (sweep_pending_r && !sweep_active_r && !pass_busy && !i_p2_start) begin
        sweep_pending_r <= 1'b0;
        sweep_active_r <= 1'b1;
        sweep_addr_r <= '0;
      end
      if (i_sweep) begin
        sweep_pending_r <= 1'b1;
      end
    end
  end

  assign o_sweep_busy = sweep_pending_r || sweep_active_r;

  // Smoothing
  jdb_chest_coef u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (i_p2_start),
      .i_load_bank   (i_p2_tag.cfg_bank),
      .o_coef_rd_en  (o_coef_rd_en),
      .o_coef_rd_bank(o_coef_rd_bank),
      .o_coef_rd_addr(o_coef_rd_addr),
      .i_coef_rd_data(i_coef_rd_data),
      .o_loading     (coef_loading),
      .i_sel_valid   (sel_valid),
      .i_sel_bank    (sel_bank),
      .i_sel_kind    (sel_kind),
      .i_sel_distance(sel_distance),
      .i_sel_half    (sel_half),
      .o_taps        (taps)
  );

  jdb_chest_smooth u_smooth (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_meta_valid  (meta_valid),
      .i_meta        (meta),
      .i_meta_half   (meta_ctx.half),
      .i_meta_bank   (meta_ctx.bank),
      .i_lead_valid  (lead_valid),
      .i_lead        (lead),
      .o_sel_valid   (sel_valid),
      .o_sel_bank    (sel_bank),
      .o_sel_kind    (sel_kind),
      .o_sel_distance(sel_distance),
      .o_sel_half    (sel_half),
      .i_taps        (taps),
      .o_beat        (o_beat),
      .o_info        (o_info),
      .o_est         (o_est),
      .o_est_valid   (o_est_valid),
      .o_est_filled  (o_est_filled),
      .o_noise       (o_noise)
  );

  // Symbol MER over the pilots that had a residual, as the mean of each pilot's noise over
  // its own channel power. The ratio comes from the reciprocal of |h|^2, so the symbol's
  // close waits for the last pilot's ratio.
  assign mer_close = lead_valid && lead.meta.present && lead.beat.last;

  jdb_recip #(
      .IN_W (EST_POWER_W),
      .OUT_W(RECIP_OUT_W)
  ) u_ratio_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mer_term_valid),
      .i_x    (mer_term_power),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (mer_close) begin
      gain_close_r <= lead_ctx.gain;
    end
  end

  always_ff @(posedge i_clk) begin
    sigma_r[1] <= mer_term_noise;
    for (int s = 2; s <= RECIP_LATENCY; s++) begin
      sigma_r[s] <= sigma_r[s-1];
    end
  end

  // Ratio sigma^2 / |h|^2 = sigma^2 mant / 2^(17 + shift), kept with 28 fraction bits
  always_ff @(posedge i_clk) begin
    ratio_prod_r  <= RATIO_PROD_W'(sigma_r[RECIP_LATENCY]) * RATIO_PROD_W'(recip_mant);
    ratio_shift_r <= recip_shift;
    ratio_zero_r  <= recip_zero;
  end

  always_ff @(posedge i_clk) begin
    ratio_r <= ratio_zero_r ? RATIO_MAX : scale_ratio(ratio_prod_r, ratio_shift_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_r <= '0;
      prod_valid_r <= 1'b0;
      ratio_valid_r <= 1'b0;
      ratio_sum_r <= '0;
      term_count_r <= '0;
      mer_go_r <= 1'b0;
    end else begin
      close_r <= {close_r[RATIO_LATENCY-1:1], mer_close};
      prod_valid_r <= recip_valid;
      ratio_valid_r <= prod_valid_r;
      mer_go_r <= 1'b0;
      if (close_r[RATIO_LATENCY]) begin
        ratio_sum_r <= '0;
        term_count_r <= '0;
        mer_go_r <= (term_count_r != '0) || ratio_valid_r;
      end else if (ratio_valid_r) begin
        ratio_sum_r  <= ratio_sum_r + RATIO_SUM_W'(ratio_r);
        term_count_r <= term_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_r[RATIO_LATENCY]) begin
      count_total_r <= term_count_r + COUNT_SUM_W'(ratio_valid_r);
      ratio_total_r <= ratio_sum_r + (ratio_valid_r ? RATIO_SUM_W'(ratio_r) : '0);
      gain_total_r  <= gain_close_r;
    end
  end

  jdb_eq_log2 #(
      .IN_W(COUNT_SUM_W)
  ) u_count_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mer_go_r),
      .i_x    (count_total_r),
      .o_valid(count_log_valid),
      .o_log  (count_log),
      .o_zero (count_zero)
  );

  jdb_eq_log2 #(
      .IN_W(RATIO_SUM_W)
  ) u_ratio_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mer_go_r),
      .i_x    (ratio_total_r),
      .o_valid(ratio_log_valid),
      .o_log  (ratio_log),
      .o_zero (ratio_zero)
  );

  // The pilot estimates carry the noise scaled by g^2, so g^2 is put back to give the MER of
  // the data cells
  jdb_eq_log2 #(
      .IN_W(GAIN_W)
  ) u_gain_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mer_go_r),
      .i_x    (gain_total_r),
      .o_valid(gain_log_valid),
      .o_log  (gain_log),
      .o_zero (gain_zero)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mer_ratio_valid_r <= 1'b0;
      mer_diff_valid_r <= 1'b0;
      mer_prod_valid_r <= 1'b0;
      o_mer_valid <= 1'b0;
    end else begin
      mer_ratio_valid_r <= count_log_valid;
      mer_diff_valid_r <= mer_ratio_valid_r;
      mer_prod_valid_r <= mer_diff_valid_r;
      o_mer_valid <= mer_prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mer_ratio_r <= LOG_DIFF_W'(count_log) - LOG_DIFF_W'(ratio_log);
    mer_gain_r <= MER_LOG_W'({gain_log, 1'b0}) - MER_LOG_W'(GAIN_SQ_ONE);
    mer_void_r <= count_zero || gain_zero;
    mer_diff_r <= mer_void_r ? '0 : MER_LOG_W'(mer_ratio_r) + mer_gain_r;
    mer_prod_r <= mer_diff_r * $signed({1'b0, QDB_PER_LOG2});
    o_mer <= quarter_db(mer_prod_r);
  end

  // prod 2^(11 - shift), floored, raised to one and saturated
  function automatic logic [RATIO_W-1:0] scale_ratio(input logic [RATIO_PROD_W-1:0] prod,
                                                     input logic [RECIP_SHIFT_W-1:0] shift);
    logic [RATIO_WIDE_W-1:0] shifted;
    logic [RATIO_W-1:0] ratio;
    shifted = (RATIO_WIDE_W'(prod) << RATIO_LIFT) >> shift;
    ratio   = shifted[RATIO_W-1:0];
    if (shifted > RATIO_WIDE_W'(RATIO_MAX)) begin
      ratio = RATIO_MAX;
    end else if (shifted == '0) begin
      ratio = RATIO_W'(1);
    end
    return ratio;
  endfunction

  function automatic logic [MER_W-1:0] quarter_db(input logic signed [MER_PROD_W-1:0] value);
    logic signed [MER_PROD_W-1:0] rounded;
    rounded = (value + MER_PROD_W'(1 << (QDB_SHIFT - 1))) >>> QDB_SHIFT;
    if (rounded < 0) begin
      return '0;
    end else if (rounded > MER_PROD_W'(signed'({1'b0, MER_MAX}))) begin
      return MER_MAX;
    end
    return rounded[MER_W-1:0];
  endfunction

  // Tag, bank and context fields that only other units read
  logic unused_ok;
  assign unused_ok = &{1'b0, i_p2_tag, start_cfg, meta_ctx, lead_ctx};

`ifndef SYNTHESIS
  a_fetch_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_pop |-> fetch_valid);
  a_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_pending_r |-> fetch_room);
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_push |-> write_ready);
  a_write_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_count < WRITE_COUNT_W'(WRITE_DEPTH));
  a_restart_before_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2_start |-> !i_beat.valid [* 2]);
  a_no_pass_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2_start |-> !sweep_active_r);
  a_p1_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p1_rd_en |-> !fetch_active_r && !pass_open_r);
  a_coef_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid |-> !coef_loading);
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mer_term_valid |-> ##RECIP_LATENCY recip_valid);
  a_logs_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_log_valid == ratio_log_valid && count_log_valid == gain_log_valid);
  a_ratio_not_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ratio_log_valid |-> !ratio_zero);
  a_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_log_valid |-> !count_zero);
  // The loop opens a skip before the first beat of the fit symbol's pass
  a_skip_before_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loop_skip_valid_r && !skip_open_r |-> !pass_beats_r || !pass_open_r);
`endif

endmodule
