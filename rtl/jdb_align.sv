// Timing discriminator. We turn every valid estimate of a symbol back by the current delay
// estimate d and sum it into four nested windows around the band centre, which give the
// windowed impulse response at d and its slope. After the last beat each window yields the
// residual delay of the strongest path it sees, the finest window in range moves d, and o_ok
// also needs that path to hold 9/16 of the estimate's power. A coarse path search over the
// whole prefix reseeds d when the fine window settles on a path that is not trusted, when the
// result lies beyond the coarse window's pull-in before the fine window has settled, or when
// the fine window has not settled for four symbols.
module jdb_align
  import jdb_pkg::*;
  import jdb_align_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  chan_state_e               i_state,
    input  logic                      i_p2_start,
    // Only the epoch, mode, symbol, beat flags, index and exclusion are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_tag_t                i_p2_tag,
    input  p2_beat_t                  i_beat,
    input  sc_info_t                  i_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  iq18_t                     i_est,
    input  logic                      i_est_valid,
    output logic                      o_valid,
    output sym_num_t                  o_symbol,
    output logic                      o_ok,
    output logic        [        1:0] o_stage,
    output logic signed [DELAY_W-1:0] o_offset
);

  // Beat timing through the rotator and the term engines
  localparam int ANGLE_W = 18;
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_LATENCY = (CORDIC_ITER + 1) / 2 + 2;
  localparam int TERM_LEAD = 4;
  localparam int TERM_LATENCY = 2;
  localparam int CORDIC_AT = 3;
  localparam int G_AT = CORDIC_AT + CORDIC_LATENCY;
  localparam int WEIGHT_AT = G_AT - TERM_LEAD;
  localparam int TERMS_AT = G_AT + TERM_LATENCY;
  localparam int ACC_AT = TERMS_AT + 1;

  // The product f d keeps the fraction bits of d that put f d / N_MAX, in turns, at its top
  localparam int PHASE_W = 32;
  localparam int PHASE_FRAC = PHASE_W - IDX_W;
  localparam int PHASE_DROP = OFFSET_FRAC - PHASE_FRAC;

  // Live and stored nested windows
  localparam int MID = FINE - 1;
  localparam int STORED = MID - 1;
  localparam int SQUARE_W = 2 * G_W - 1;
  localparam int STORE_W = 2 * G_W + 1;
  localparam int STORE_DEPTH = N_MAX >> (window_shift(window_t'(STORED)) - 1);
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int READ_AT = TERM_LEAD - 1;

  // Stage rules on the Q8.24 residuals: move to the next finer window when the residual of the
  // window in use is at most STEP_IN, fall back when it is above HOLD
  localparam offset_t STEP_IN_0 = offset_t'(8) <<< DELTA_FRAC;
  localparam offset_t STEP_IN_1 = offset_t'(2) <<< DELTA_FRAC;
  localparam offset_t STEP_IN_2 = offset_t'(1) <<< (DELTA_FRAC - 1);
  localparam offset_t HOLD_1 = offset_t'(16) <<< DELTA_FRAC;
  localparam offset_t HOLD_2 = offset_t'(4) <<< DELTA_FRAC;
  localparam offset_t HOLD_3 = offset_t'(1) <<< DELTA_FRAC;
  localparam offset_t CONVERGED = offset_t'(1) <<< (DELTA_FRAC - 4);

  // Range of d in Q12.20 samples
  localparam int OFFSET_WHOLE_MAX = (1 << (OFFSET_W - OFFSET_FRAC - 1)) - 1;
  localparam logic signed [OFFSET_W:0] OFFSET_MAX =
      (OFFSET_W + 1)'(OFFSET_WHOLE_MAX) <<< OFFSET_FRAC;

  // A search result at least SEED_FAR samples (one candidate spacing) from d may reseed it
  // after SEED_WAIT results without a settled fine window. A result beyond the coarse window's
  // pull-in, at least SEED_EARLY_4K (48) or SEED_EARLY_8K (112) samples from d, seeds as soon
  // as it is offered while the fine window has not settled. A search must also have started
  // after the last seed or restart, which is the case from the second symbol start.
  localparam logic signed [OFFSET_W:0] SEED_FAR =
      (OFFSET_W + 1)'(1 << SEARCH_SPACING_LOG) <<< OFFSET_FRAC;
  localparam logic signed [OFFSET_W:0] SEED_EARLY_4K = SEED_FAR * 3 / 2;
  localparam logic signed [OFFSET_W:0] SEED_EARLY_8K = SEED_FAR * 7 / 2;
  // A fine window that settled on a path and failed the trust test is reseeded by a result more
  // than the 16 samples from d that a path can lie from its nearest candidate
  localparam logic signed [OFFSET_W:0] SEED_NEAR = SEED_FAR * 5 / 8;
  localparam int SEED_WAIT = 4;
  localparam int QUIET_W = $clog2(SEED_WAIT);
  localparam int SEED_STARTS = 2;
  localparam int STARTS_W = $clog2(SEED_STARTS + 1);

  typedef struct packed {
    logic valid;
    logic active;
    logic open;
    logic first;
    logic last;
    freq_t f;
    fft_mode_e mode;
  } ctx_t;

  // Job of the shared nested engine
  typedef struct packed {
    logic valid;
    logic stored;
    window_t window;
    logic [STORE_ADDR_W-1:0] addr;
  } job_t;

  typedef struct packed {
    logic active;
    g_t   im;
    g_t   re;
  } store_t;

  logic running;

  // Beat context, carried beside the rotation
  ctx_t ctx_in;
  ctx_t [ACC_AT-1:1] ctx_r;
  iq18_t [CORDIC_AT:1] est_r;

  // Rotation by exp(-j 2 pi f d / N)
  offset_t offset_r;
  logic signed [OFFSET_W-1-PHASE_DROP:0] offset_top;
  // Bits below the rounding bit of the angle drop out
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PHASE_W-1:0] phase_prod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] angle_8k;
  logic [ANGLE_W-1:0] angle_4k;
  logic [ANGLE_W-1:0] angle_r;
  logic rot_valid;
  g_t g_re;
  g_t g_im;

  // Fine window, one job per beat
  align_terms_t fine_terms;

  // Nested windows: window 2 live, then windows 1 and 0 replayed from the store
  logic mid_live;
  logic replay_armed_r;
  logic replay_run_r;
  window_t replay_window_r;
  freq_t replay_f_r;
  fft_mode_e replay_mode_r;
  freq_t replay_last;
  job_t job;
  job_t [TERMS_AT-WEIGHT_AT:1] job_r;
  freq_t job_f;
  logic [LOG_W-1:0] job_log;
  logic store_we;
  logic [STORE_ADDR_W-1:0] store_waddr;
  store_t store_wdata;
  store_t store_rdata;
  logic nested_active;
  g_t nested_g_re;
  g_t nested_g_im;
  align_terms_t nested_terms;

  align_sums_t [WINDOWS-1:0] sums_r;

  // Power of the estimates, for the trust test
  logic [SQUARE_W-1:0] square_re_r;
  logic [SQUARE_W-1:0] square_im_r;
  logic [SQUARE_W:0] est_power_r;
  logic [ENERGY_W-1:0] energy_r;
  logic [EST_COUNT_W-1:0] count_r;
  logic [EST_COUNT_W-1:0] open_count_r;
  logic dense_r;
  logic [POWER_MANT_W-1:0] fine_power_m;
  logic [POWER_EXP_W-1:0] fine_power_e;
  logic [POWER_MANT_W-1:0] fine_s0_sq_m;
  logic [POWER_EXP_W-1:0] fine_s0_sq_e;
  logic trust;

  // Symbol control
  logic sym_ok_r;
  logic pending_r;
  sym_num_t symbol_r;
  logic solve_start_r;
  fft_mode_e solve_mode_r;
  logic live_r;

  // Window results and the decision
  logic solve_valid;
  window_t solve_window;
  logic solve_ok;
  offset_t solve_delta;
  offset_t delta_r[WINDOWS];
  logic [WINDOWS-1:0] window_ok_r;
  logic [WINDOWS-1:0] fall_r;
  logic [WINDOWS-1:0] rise_r;
  logic [WINDOWS-1:0] settled_r;
  logic decide_r;
  window_t stage_r;
  window_t pick;
  window_t pick_r;
  offset_t pick_delta_r;
  logic pick_ok_r;
  logic converged_r;
  logic settled_fine_r;
  logic apply_r;
  offset_t update;
  logic signed [OFFSET_W:0] offset_sum;

  // Seed from the previous symbol's path search
  logic [EPOCH_W-1:0] epoch_r;
  logic epoch_seen_r;
  logic new_epoch;
  logic search_found;
  search_eps_t search_eps;
  offset_t seed_offset;
  logic signed [OFFSET_W:0] seed_gap_r;
  logic seed_far_r;
  logic seed_early_r;
  logic seed_near_r;
  logic [STARTS_W-1:0] searches_r;
  logic [QUIET_W-1:0] quiet_r;
  logic seed;

  assign running = i_state == CH_FILL || i_state == CH_TRACK;

  // Input
  always_comb begin
    ctx_in.valid  = i_beat.valid && !i_beat.pad;
    ctx_in.active = i_beat.valid && !i_beat.pad && !i_info.excluded && i_est_valid;
    ctx_in.open   = i_beat.valid && !i_beat.pad && !i_info.excluded;
    ctx_in.first  = i_beat.first;
    ctx_in.last   = i_beat.last;
    ctx_in.mode   = i_p2_tag.mode;
    if (i_p2_tag.mode == FFT_8K) begin
      ctx_in.f = freq_t'({1'b0, i_beat.index}) - freq_t'(N_MAX / 2);
    end else begin
      ctx_in.f = freq_t'({1'b0, i_beat.index}) - freq_t'(N_MIN / 2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
    end else begin
      ctx_r <= {ctx_r[ACC_AT-2:1], ctx_in};
    end
  end

  always_ff @(posedge i_clk) begin
    est_r <= {est_r[CORDIC_AT-1:1], i_est};
  end

  // Rotation angle -f d / N in turns, rounded to 18 bits. The low bits of d move the angle
  // by less than a quarter of its LSB, so they are left out of the product.
  assign offset_top = offset_r[OFFSET_W-1:PHASE_DROP];

  always_ff @(posedge i_clk) begin
    phase_prod_r <= PHASE_W'(ctx_r[1].f) * PHASE_W'(offset_top);
  end

  assign angle_8k = phase_prod_r[PHASE_W-1-:ANGLE_W] + ANGLE_W'(phase_prod_r[PHASE_W-1-ANGLE_W]);
  assign angle_4k = phase_prod_r[PHASE_W-2-:ANGLE_W] + ANGLE_W'(phase_prod_r[PHASE_W-2-ANGLE_W]);

  always_ff @(posedge i_clk) begin
    angle_r <= (ctx_r[2].mode == FFT_8K) ? -angle_8k : -angle_4k;
  end

  jdb_cordic_rot #(
      .WIDTH  (G_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (CORDIC_ITER)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ctx_r[CORDIC_AT].valid),
      .i_re   (G_W'(est_r[CORDIC_AT].re)),
      .i_im   (G_W'(est_r[CORDIC_AT].im)),
      .i_angle(angle_r),
      .o_valid(rot_valid),
      .o_re   (g_re),
      .o_im   (g_im)
  );

  // Fine window: 1 - x^2 over the whole band, on every beat
  jdb_align_term #(
      .SQUARE(1'b0)
  ) u_fine (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_f       (ctx_r[WEIGHT_AT].f),
      .i_log_half(window_log(window_t'(FINE), ctx_r[WEIGHT_AT].mode)),
      .i_active  (ctx_r[G_AT].active),
      .i_g_re    (g_re),
      .i_g_im    (g_im),
      .o_terms   (fine_terms)
  );

  // Nested windows share one engine with (1 - x^2)^2. Window 2 takes every beat inside it as
  // it passes. The estimates inside window 1 are kept in a store and replayed for windows 1
  // and 0 once the stream has left window 2, which leaves 3N/8 beats for the N/16 + N/64
  // jobs. The sums are exact integers, so the order of the terms does not change them.
  assign mid_live = ctx_r[WEIGHT_AT].valid && in_window(
      ctx_r[WEIGHT_AT].f, window_t'(MID), ctx_r[WEIGHT_AT].mode
  );
  assign replay_last = freq_t'((1 << window_log(replay_window_r, replay_mode_r)) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running) begin
      replay_armed_r <= 1'b0;
      replay_run_r   <= 1'b0;
    end else begin
      if (ctx_r[WEIGHT_AT].valid && ctx_r[WEIGHT_AT].first) begin
        replay_armed_r <= 1'b1;
      end
      if (replay_armed_r && ctx_r[WEIGHT_AT].valid && !ctx_r[WEIGHT_AT].first && !in_window(
              ctx_r[WEIGHT_AT].f, window_t'(MID), ctx_r[WEIGHT_AT].mode
          ) && !ctx_r[WEIGHT_AT].f[F_W-1]) begin
        replay_armed_r <= 1'b0;
        replay_run_r   <= 1'b1;
      end
      if (replay_run_r && replay_f_r == replay_last && replay_window_r == window_t'(COARSE)) begin
        replay_run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_mode_r <= FFT_4K;
      replay_window_r <= window_t'(STORED);
      replay_f_r <= '0;
    end else begin
      if (ctx_r[WEIGHT_AT].valid && ctx_r[WEIGHT_AT].first) begin
        replay_mode_r <= ctx_r[WEIGHT_AT].mode;
      end
      if (!replay_run_r) begin
        replay_window_r <= window_t'(STORED);
        replay_f_r <= -freq_t'((1 << window_log(window_t'(STORED), ctx_r[WEIGHT_AT].mode)) - 1);
      end else if (replay_f_r == replay_last) begin
        replay_window_r <= window_t'(COARSE);
        replay_f_r <= -freq_t'((1 << window_log(window_t'(COARSE), replay_mode_r)) - 1);
      end else begin
        replay_f_r <= replay_f_r + 1'b1;
      end
    end
  end

  always_comb begin
    job.valid = mid_live || replay_run_r;
    job.stored = !mid_live;
    job.window = mid_live ? window_t'(MID) : replay_window_r;
    job_f = mid_live ? ctx_r[WEIGHT_AT].f : replay_f_r;
    job.addr = store_addr(job_f, replay_mode_r);
    job_log = window_log(job.window, mid_live ? ctx_r[WEIGHT_AT].mode : replay_mode_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
    end else begin
      job_r <= {job_r[TERMS_AT-WEIGHT_AT-1:1], job};
    end
  end

  // Store of the rotated estimates inside window 1
  assign store_we = ctx_r[G_AT].valid && in_window(
      ctx_r[G_AT].f, window_t'(STORED), ctx_r[G_AT].mode
  );
  assign store_waddr = store_addr(ctx_r[G_AT].f, ctx_r[G_AT].mode);
  assign store_wdata = '{active: ctx_r[G_AT].active, im: g_im, re: g_re};

  jdb_rf_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (store_we),
      .i_waddr(store_waddr),
      .i_wdata(store_wdata),
      .i_re   (job_r[READ_AT].valid && job_r[READ_AT].stored),
      .i_raddr(job_r[READ_AT].addr),
      .i_drop (1'b0),
      .o_rdata(store_rdata)
  );

  assign nested_active = job_r[G_AT-WEIGHT_AT].stored ? store_rdata.active : ctx_r[G_AT].active;
  assign nested_g_re   = job_r[G_AT-WEIGHT_AT].stored ? store_rdata.re : g_re;
  assign nested_g_im   = job_r[G_AT-WEIGHT_AT].stored ? store_rdata.im : g_im;

  jdb_align_term #(
      .SQUARE(1'b1)
  ) u_nested (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_f       (job_f),
      .i_log_half(job_log),
      .i_active  (nested_active),
      .i_g_re    (nested_g_re),
      .i_g_im    (nested_g_im),
      .o_terms   (nested_terms)
  );

  // Sums, cleared or loaded by the first beat of a symbol
  always_ff @(posedge i_clk) begin
    if (ctx_r[ACC_AT-1].valid && ctx_r[ACC_AT-1].first) begin
      sums_r[FINE] <= widen(fine_terms);
      for (int w = 0; w < FINE; w++) begin
        sums_r[w] <= '0;
      end
    end else begin
      if (ctx_r[ACC_AT-1].valid) begin
        sums_r[FINE] <= add(sums_r[FINE], fine_terms);
      end
      if (job_r[TERMS_AT-WEIGHT_AT].valid) begin
        sums_r[job_r[TERMS_AT-WEIGHT_AT].window] <=
            add(sums_r[job_r[TERMS_AT-WEIGHT_AT].window], nested_terms);
      end
    end
  end

  // Power and count of the active estimates
  always_ff @(posedge i_clk) begin
    square_re_r <= SQUARE_W'(g_re) * SQUARE_W'(g_re);
    square_im_r <= SQUARE_W'(g_im) * SQUARE_W'(g_im);
    if (ctx_r[G_AT+1].active) begin
      est_power_r <= (SQUARE_W + 1)'(square_re_r) + (SQUARE_W + 1)'(square_im_r);
    end else begin
      est_power_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_r[ACC_AT-1].valid) begin
      if (ctx_r[ACC_AT-1].first) begin
        energy_r <= ENERGY_W'(est_power_r);
        count_r <= EST_COUNT_W'(ctx_r[ACC_AT-1].active);
        open_count_r <= EST_COUNT_W'(ctx_r[ACC_AT-1].open);
      end else begin
        energy_r <= energy_r + ENERGY_W'(est_power_r);
        count_r <= count_r + EST_COUNT_W'(ctx_r[ACC_AT-1].active);
        open_count_r <= open_count_r + EST_COUNT_W'(ctx_r[ACC_AT-1].open);
      end
    end
  end

  // Symbol control. A symbol counts only when the channel runs from its first beat to
  // the end of the solve, so any restart drops the symbol in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running) begin
      sym_ok_r <= 1'b0;
      pending_r <= 1'b0;
      solve_start_r <= 1'b0;
      live_r <= 1'b0;
    end else begin
      if (i_p2_start) begin
        sym_ok_r <= 1'b0;
      end
      if (ctx_in.valid && ctx_in.first) begin
        sym_ok_r <= 1'b1;
      end
      if (ctx_in.valid && ctx_in.last && (sym_ok_r || ctx_in.first)) begin
        pending_r <= 1'b1;
      end
      solve_start_r <= ctx_r[ACC_AT-1].valid && ctx_r[ACC_AT-1].last && pending_r;
      if (ctx_r[ACC_AT-1].valid && ctx_r[ACC_AT-1].last && pending_r) begin
        sym_ok_r <= 1'b0;
        live_r   <= 1'b1;
      end
      if (apply_r) begin
        pending_r <= 1'b0;
        live_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_r <= '0;
      solve_mode_r <= FFT_4K;
    end else begin
      if (ctx_in.valid && ctx_in.last) begin
        symbol_r <= i_p2_tag.symbol;
      end
      if (ctx_r[ACC_AT-1].valid && ctx_r[ACC_AT-1].last) begin
        solve_mode_r <= ctx_r[ACC_AT-1].mode;
      end
    end
  end

  // Window solve, one window after the other
  jdb_align_solve u_solve (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (solve_start_r),
      .i_mode   (solve_mode_r),
      .i_sums   (sums_r),
      .o_valid  (solve_valid),
      .o_window (solve_window),
      .o_ok     (solve_ok),
      .o_delta  (solve_delta),
      .o_power_m(fine_power_m),
      .o_power_e(fine_power_e),
      .o_s0_sq_m(fine_s0_sq_m),
      .o_s0_sq_e(fine_s0_sq_e)
  );

  // Trust test of the fine window's path
  jdb_align_trust u_trust (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_power_m(fine_power_m),
      .i_power_e(fine_power_e),
      .i_s0_sq_m(fine_s0_sq_m),
      .i_s0_sq_e(fine_s0_sq_e),
      .i_energy (energy_r),
      .i_count  (count_r),
      .o_trust  (trust)
  );

  // The first beat of a symbol from a new epoch clears the search, so that nothing from before
  // a relock can seed d
  assign new_epoch = ctx_in.valid && ctx_in.first && epoch_seen_r && i_p2_tag.epoch != epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running) begin
      epoch_seen_r <= 1'b0;
    end else if (ctx_in.valid && ctx_in.first) begin
      epoch_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else if (ctx_in.valid && ctx_in.first) begin
      epoch_r <= i_p2_tag.epoch;
    end
  end

  // Path search over the whole prefix, on the estimates as they arrive
  jdb_align_search u_search (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_run   (running),
      .i_valid (ctx_in.valid),
      .i_first (ctx_in.first),
      .i_active(ctx_in.active),
      .i_open  (!i_info.excluded),
      .i_clear (new_epoch),
      .i_index (i_beat.index),
      .i_mode  (i_p2_tag.mode),
      .i_est   (i_est),
      .o_found (search_found),
      .o_eps   (search_eps)
  );

  // Window limits, per result
  always_ff @(posedge i_clk) begin
    if (solve_valid) begin
      delta_r[solve_window] <= to_offset(solve_delta);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_ok_r <= '0;
      fall_r <= '0;
      rise_r <= '0;
      settled_r <= '0;
    end else if (solve_valid) begin
      window_ok_r[solve_window] <= solve_ok;
      fall_r[solve_window] <= !solve_ok || above(solve_delta, hold_limit(solve_window));
      rise_r[solve_window] <= solve_ok ? !above(
          solve_delta, step_limit(solve_window)
      ) : solve_window == window_t'(COARSE);
      settled_r[solve_window] <= solve_ok && !above(solve_delta, CONVERGED);
    end
  end

  // Stage choice: fall back while the window in use is out of range or has no weight, then
  // step in while its residual is small. Only the coarse window may be passed over without
  // weight, because a finer window far from its path can settle on a sidelobe. When the
  // chosen window has no weight, d and the stage stay as they are.
  always_comb begin
    pick = stage_r;
    for (int i = 0; i < FINE; i++) begin
      if (pick != window_t'(COARSE) && fall_r[pick]) begin
        pick = pick - 1'b1;
      end
    end
    for (int i = 0; i < FINE; i++) begin
      if (pick != window_t'(FINE) && rise_r[pick]) begin
        pick = pick + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running) begin
      decide_r <= 1'b0;
      apply_r  <= 1'b0;
    end else begin
      decide_r <= solve_valid && solve_window == window_t'(FINE) && live_r;
      apply_r  <= decide_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_delta_r <= delta_r[pick];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= '0;
      pick_ok_r <= 1'b0;
      dense_r <= 1'b0;
      converged_r <= 1'b0;
      settled_fine_r <= 1'b0;
    end else begin
      pick_r <= pick;
      pick_ok_r <= window_ok_r[pick];
      dense_r <= {1'b0, count_r, 1'b0} >= (EST_COUNT_W + 2)'(open_count_r);
      converged_r <= pick == window_t'(FINE) && settled_r[FINE] && trust;
      settled_fine_r <= pick == window_t'(FINE) && settled_r[FINE];
    end
  end

  // Distance of the search result from d. Both hold still for the whole symbol before its
  // update, so the two stages leave them settled long before apply_r.
  assign seed_offset = offset_t'(search_eps) <<< OFFSET_FRAC;

  always_ff @(posedge i_clk) begin
    seed_gap_r <= (OFFSET_W + 1)'(seed_offset) - (OFFSET_W + 1)'(offset_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_far_r   <= 1'b0;
      seed_early_r <= 1'b0;
      seed_near_r  <= 1'b0;
    end else begin
      seed_far_r  <= seed_gap_r >= SEED_FAR || seed_gap_r <= -SEED_FAR;
      seed_near_r <= seed_gap_r >= SEED_NEAR || seed_gap_r <= -SEED_NEAR;
      if (solve_mode_r == FFT_8K) begin
        seed_early_r <= seed_gap_r >= SEED_EARLY_8K || seed_gap_r <= -SEED_EARLY_8K;
      end else begin
        seed_early_r <= seed_gap_r >= SEED_EARLY_4K || seed_gap_r <= -SEED_EARLY_4K;
      end
    end
  end

  // Seeding gates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running) begin
      searches_r <= '0;
      quiet_r <= '0;
    end else begin
      if (new_epoch) begin
        searches_r <= STARTS_W'(1);
      end else if (ctx_in.valid && ctx_in.first && searches_r != STARTS_W'(SEED_STARTS)) begin
        searches_r <= searches_r + 1'b1;
      end
      if (apply_r) begin
        if (seed) begin
          searches_r <= '0;
          quiet_r <= '0;
        end else if (settled_fine_r) begin
          quiet_r <= '0;
        end else if (quiet_r != QUIET_W'(SEED_WAIT - 1)) begin
          quiet_r <= quiet_r + 1'b1;
        end
      end
    end
  end

  // Update or seed
  assign update = pick_ok_r ? pick_delta_r : '0;
  assign offset_sum = (OFFSET_W + 1)'(offset_r) + (OFFSET_W + 1)'(update);
  assign seed = search_found && searches_r == STARTS_W'(SEED_STARTS)
                && (settled_fine_r ? !converged_r && seed_near_r
                    : seed_far_r && (quiet_r == QUIET_W'(SEED_WAIT - 1) || seed_early_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !running) begin
      offset_r <= '0;
      stage_r <= '0;
      o_valid <= 1'b0;
      o_symbol <= '0;
      o_ok <= 1'b0;
      o_stage <= '0;
    end else begin
      o_valid <= apply_r;
      if (apply_r && seed) begin
        offset_r <= seed_offset;
        stage_r <= '0;
        o_stage <= stage_code(window_t'(COARSE));
        o_symbol <= symbol_r;
        o_ok <= 1'b0;
      end else if (apply_r) begin
        if (offset_sum > OFFSET_MAX) begin
          offset_r <= OFFSET_W'(OFFSET_MAX);
        end else if (offset_sum < -OFFSET_MAX) begin
          offset_r <= OFFSET_W'(-OFFSET_MAX);
        end else begin
          offset_r <= OFFSET_W'(offset_sum);
        end
        if (pick_ok_r) begin
          stage_r <= pick_r;
          o_stage <= stage_code(pick_r);
        end else begin
          o_stage <= stage_code(stage_r);
        end
        o_symbol <= symbol_r;
        o_ok <= converged_r && dense_r;
      end else if (new_epoch) begin
        // A relock can leave the fine window settled on a sidelobe of the new path, within
        // a candidate spacing of the search result, so the windows start again from coarse
        stage_r <= '0;
      end
    end
  end

  assign o_offset = offset_r;

  // Window residual from Q8.24 to the offset format, rounded
  function automatic offset_t to_offset(input offset_t delta);
    logic signed [OFFSET_W:0] rounded;
    rounded = (OFFSET_W + 1)'(delta) + ((OFFSET_W + 1)'(1) <<< (DELTA_FRAC - OFFSET_FRAC - 1));
    return OFFSET_W'(rounded >>> (DELTA_FRAC - OFFSET_FRAC));
  endfunction

  function automatic acc_t term_to_acc(input term_t term);
    return acc_t'(term);
  endfunction

  function automatic align_sums_t widen(input align_terms_t terms);
    align_sums_t sums;
    sums.a_re = term_to_acc(terms.a_re);
    sums.a_im = term_to_acc(terms.a_im);
    sums.b_re = term_to_acc(terms.b_re);
    sums.b_im = term_to_acc(terms.b_im);
    sums.s0   = moment_t'({1'b0, terms.s0});
    sums.s1   = moment_t'(terms.s1);
    sums.s2   = moment_t'({1'b0, terms.s2});
    return sums;
  endfunction

  function automatic align_sums_t add(input align_sums_t sums, input align_terms_t terms);
    align_sums_t next;
    align_sums_t step;
    step = widen(terms);
    next.a_re = sums.a_re + step.a_re;
    next.a_im = sums.a_im + step.a_im;
    next.b_re = sums.b_re + step.b_re;
    next.b_im = sums.b_im + step.b_im;
    next.s0 = sums.s0 + step.s0;
    next.s1 = sums.s1 + step.s1;
    next.s2 = sums.s2 + step.s2;
    return next;
  endfunction

  // Store word of f inside window 1
  function automatic logic [STORE_ADDR_W-1:0] store_addr(input freq_t f, input fft_mode_e mode);
    return STORE_ADDR_W'(f + freq_t'(1 << window_log(window_t'(STORED), mode)));
  endfunction

  function automatic stage_e stage_code(input window_t window);
    if (window == window_t'(COARSE)) begin
      return STAGE_COARSE;
    end else if (window == window_t'(FINE)) begin
      return STAGE_FINE;
    end
    return STAGE_MID;
  endfunction

  function automatic logic above(input offset_t delta, input offset_t limit);
    return delta > limit || delta < -limit;
  endfunction

  function automatic offset_t step_limit(input window_t window);
    case (window)
      window_t'(0): return STEP_IN_0;
      window_t'(1): return STEP_IN_1;
      default: return STEP_IN_2;
    endcase
  endfunction

  function automatic offset_t hold_limit(input window_t window);
    case (window)
      window_t'(1): return HOLD_1;
      window_t'(2): return HOLD_2;
      default: return HOLD_3;
    endcase
  endfunction

`ifndef SYNTHESIS
  a_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid);

  a_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stage <= STAGE_FINE);

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (OFFSET_W + 1)'(offset_r) <= OFFSET_MAX
                   && (OFFSET_W + 1)'(offset_r) >= -OFFSET_MAX);

  a_searches_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) searches_r <= STARTS_W'(SEED_STARTS));

  // The next symbol must not start before the solve has moved d
  a_symbol_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ctx_in.valid && ctx_in.first |-> !pending_r);

  a_first_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ctx_in.valid && ctx_in.first |-> i_beat.index == '0);

  a_rotation_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_r[G_AT].valid |-> rot_valid);

  logic jobs_in_flight;

  always_comb begin
    jobs_in_flight = 1'b0;
    for (int i = 1; i <= TERMS_AT - WEIGHT_AT; i++) begin
      jobs_in_flight |= job_r[i].valid;
    end
  end

  // The replay reads the store as the stream left it, so every index must arrive in turn
  sc_index_t last_index_r;

  always_ff @(posedge i_clk) begin
    if (ctx_in.valid) begin
      last_index_r <= i_beat.index;
    end
  end

  a_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !running)
                   ctx_in.valid && !ctx_in.first |-> i_beat.index == last_index_r + 1'b1);

  a_replay_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mid_live && replay_run_r));

  // The nested sums must be complete when the solve reads them
  a_replay_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ctx_r[ACC_AT-1].valid && ctx_r[ACC_AT-1].last
                   |-> !replay_run_r && !jobs_in_flight);

  // The seed reads a distance formed two cycles before from d and the search result
  a_seed_offset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !running) apply_r |-> $past(
      offset_r, 2
  ) == offset_r);

  a_seed_search_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !running) apply_r |-> $past(
      search_eps, 2
  ) == search_eps);
`endif

endmodule
