// Coarse path search of the discriminator over -1,024 to +992 samples. Every 512 subcarriers
// a run of 64 points (one estimate each in 4K, the sum of two in 8K) is correlated against 64
// candidate delays 32 samples apart, and the power of each run is added per candidate. A run
// is replayed eight times through eight lanes while the next one arrives, and the strongest
// candidate is kept as the last run's powers are written. A store that holds only some
// scattered-pilot phases still gives a result, but its peak is only taken within +-N/16
// samples, because its images repeat every N/8. The outputs give the previous symbol's
// result, and a restart or a new epoch drops every result and the scale, so the first symbol
// after either gives none.
module jdb_align_search
  import jdb_pkg::*;
  import jdb_align_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_run,
    input  logic        i_valid,
    input  logic        i_first,
    input  logic        i_active,
    input  logic        i_open,
    input  logic        i_clear,
    input  sc_index_t   i_index,
    input  fft_mode_e   i_mode,
    input  iq18_t       i_est,
    output logic        o_found,
    output search_eps_t o_eps
);

  localparam int EST_W = $bits(iq18_t) / 2;
  localparam int SUM_W = EST_W + 1;
  localparam int POINT_W = 10;
  localparam int POINT_MAX = (1 << (POINT_W - 1)) - 1;
  localparam int TRIG_W = 10;
  localparam int TURN = 1 << SEARCH_TURN_W;
  localparam int PROD_W = POINT_W + TRIG_W;
  localparam int LANE_W = PROD_W + 1 + SEARCH_POINT_W;
  localparam int X_W = 16;
  localparam int X_SHIFT = LANE_W - X_W - 1;
  localparam int POWER_W = 2 * X_W - 1;
  localparam int RUNS_MAX = N_MAX >> SEARCH_RUN_LOG;
  localparam int RUNS_W = $clog2(RUNS_MAX + 1);
  localparam int P_W = POWER_W + $clog2(RUNS_MAX);
  localparam int TOTAL_W = P_W + SEARCH_CAND_W;
  localparam int NEAR_4K = N_MIN >> SEARCH_NEAR_LOG;
  localparam int NEAR_8K = N_MAX >> SEARCH_NEAR_LOG;
  localparam int SHIFT_W = 4;
  // Points are scaled so that the largest part the previous symbol could give sits one bit
  // below the top
  localparam int POINT_TOP = POINT_W - 3;
  localparam logic [SHIFT_W-1:0] SHIFT_MAX = SHIFT_W'(SUM_W - 1 - POINT_TOP);
  localparam int STORE_W = 2 * POINT_W;
  localparam int STORE_DEPTH = 2 * SEARCH_POINTS;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam logic signed [TRIG_W-1:0] TRIG_ONE = TRIG_W'((1 << (TRIG_W - 1)) - 1);
  localparam logic [TURN*TRIG_W-1:0] COS_TABLE = cos_table();

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [POINT_W-1:0] point_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [X_W-1:0] x_t;
  typedef logic [SEARCH_TURN_W-1:0] turn_t;

  typedef struct packed {
    point_t im;
    point_t re;
  } cpoint_t;

  typedef struct packed {
    x_t im;
    x_t re;
  } cx_t;

  // A replayed run and what its powers do to the sums. The counts include the run, so those
  // of the last run give the symbol's.
  typedef struct packed {
    logic added;
    logic last;
    logic fresh;
    logic scaled;
    logic parity;
    logic generation;
    fft_mode_e mode;
    logic [RUNS_W-1:0] runs;
    logic [RUNS_W-1:0] sparse;
    logic [RUNS_W-1:0] open;
  } job_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [SEARCH_REPLAY_W-1:0] replay;
    job_t job;
  } lane_ctl_t;

  typedef struct packed {
    logic valid;
    logic [SEARCH_CAND_W-1:0] candidate;
    job_t job;
  } power_ctl_t;

  // Input beat
  logic in_valid_r;
  logic in_first_r;
  logic in_active_r;
  logic in_open_r;
  logic in_clear_r;
  logic in_restart;
  sc_index_t in_index_r;
  fft_mode_e in_mode_r;
  iq18_t in_est_r;
  logic in_run;
  logic in_closes;
  logic in_last_run;
  logic [SEARCH_POINT_W-1:0] in_point;

  // Points
  iq18_t even_r;
  logic even_active_r;
  logic even_open_r;
  logic point_counted;
  logic point_any;
  logic point_open;
  sum_t point_sum_re;
  sum_t point_sum_im;
  logic point_we_r;
  logic point_counted_r;
  logic point_any_r;
  logic point_open_r;
  logic point_end_r;
  logic point_last_run_r;
  logic [SEARCH_POINT_W-1:0] point_addr_r;
  sum_t point_re_r;
  sum_t point_im_r;
  cpoint_t point_scaled;
  logic [SHIFT_W-1:0] shift_r;
  logic scaled_r;
  logic [EST_W-1:0] part_or_r;
  logic [LEAD_W-1:0] part_lead;

  // Runs and the symbol
  logic parity_r;
  logic fresh_r;
  logic [RUNS_W-1:0] runs_r;
  logic [RUNS_W-1:0] sparse_runs_r;
  logic [RUNS_W-1:0] open_runs_r;
  logic [SEARCH_POINT_W:0] present_r;
  logic [SEARCH_POINT_W:0] present;
  logic [SEARCH_POINT_W:0] held_r;
  logic [SEARCH_POINT_W:0] held;
  logic [SEARCH_POINT_W:0] missing_r;
  logic [SEARCH_POINT_W:0] missing;
  logic [SEARCH_POINT_W+SEARCH_MISSING_LOG:0] missing_share;
  logic run_done;
  logic run_full;
  logic run_sparse;
  logic run_open;
  logic write_buffer_r;
  logic generation_r;

  // Replay
  logic replay_busy_r;
  logic replay_buffer_r;
  logic [SEARCH_REPLAY_W-1:0] replay_r;
  logic [SEARCH_POINT_W-1:0] replay_point_r;
  job_t job_r;
  lane_ctl_t issue;
  lane_ctl_t [4:1] lane_r;
  cpoint_t store_rdata;
  cpoint_t point_q_r;

  // Lanes
  turn_t [SEARCH_LANES-1:0] phase_r;
  trig_t [SEARCH_LANES-1:0] cos_r;
  trig_t [SEARCH_LANES-1:0] sin_r;
  prod_t [SEARCH_LANES-1:0] prod_rc_r;
  prod_t [SEARCH_LANES-1:0] prod_is_r;
  prod_t [SEARCH_LANES-1:0] prod_ic_r;
  prod_t [SEARCH_LANES-1:0] prod_rs_r;
  lane_t [SEARCH_LANES-1:0] acc_re_r;
  lane_t [SEARCH_LANES-1:0] acc_im_r;
  cx_t [SEARCH_LANES-1:0] hold_r;

  // Powers, one candidate per cycle
  logic burst_busy_r;
  logic [SEARCH_LANE_W-1:0] burst_lane_r;
  logic [SEARCH_REPLAY_W-1:0] burst_replay_r;
  job_t burst_job_r;
  logic last_full;
  logic last_sparse;
  power_ctl_t burst;
  power_ctl_t [3:1] power_pipe_r;
  x_t pick_re;
  x_t pick_im;
  logic [POWER_W-1:0] square_re_r;
  logic [POWER_W-1:0] square_im_r;
  logic [POWER_W-1:0] power_r;
  logic power_we;
  logic [P_W-1:0] p_rdata;
  logic [P_W-1:0] base_r;
  logic [P_W-1:0] new_r;

  // Peak and result
  logic [P_W-1:0] peak_r;
  logic [SEARCH_CAND_W-1:0] peak_at_r;
  logic peak_near;
  logic [TOTAL_W-1:0] total_r;
  logic finish_r;
  logic finish_enough_r;
  logic finish_scaled_r;
  logic finish_parity_r;
  logic finish_generation_r;
  logic done_r;
  logic done_found_r;
  logic done_kept;
  logic done_parity_r;
  logic done_generation_r;
  search_eps_t done_eps_r;
  logic [1:0] slot_found_r;
  search_eps_t [1:0] slot_eps_r;

  // Input beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_first_r <= i_first;
    in_active_r <= i_active;
    in_open_r <= i_open;
    in_clear_r <= i_clear;
    in_index_r <= i_index;
    in_mode_r <= i_mode;
    in_est_r <= i_est;
  end

  // First beat of a new epoch
  assign in_restart = in_valid_r && in_first_r && in_clear_r;

  // Place of the beat: a run holds the first 64 (4K) or 128 (8K) subcarriers of each 512
  always_comb begin
    if (in_mode_r == FFT_8K) begin
      in_run = in_index_r[SEARCH_RUN_LOG-1:SEARCH_POINT_W+1] == '0;
      in_point = in_index_r[SEARCH_POINT_W:1];
      in_closes = in_index_r[0];
      in_last_run = in_index_r[IDX_W-1:SEARCH_RUN_LOG] == '1;
    end else begin
      in_run = in_index_r[SEARCH_RUN_LOG-1:SEARCH_POINT_W] == '0;
      in_point = in_index_r[SEARCH_POINT_W-1:0];
      in_closes = 1'b1;
      in_last_run = in_index_r[IDX_W-2:SEARCH_RUN_LOG] == '1;
    end
  end

  // Points: an 8K point is the sum of the counted ones of an even and an odd estimate. It
  // counts for a full run only when both do, and holds an estimate for a sparse run when
  // either does, since one scattered-pilot phase puts at most one estimate in a pair.
  always_ff @(posedge i_clk) begin
    if (in_valid_r && !in_closes) begin
      even_r <= in_est_r;
    end
  end

  // A restart can leave the channel in the middle of a pair or a run, so their counts start
  // from reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      even_active_r <= 1'b0;
      even_open_r   <= 1'b0;
    end else if (in_valid_r && !in_closes) begin
      even_active_r <= in_active_r;
      even_open_r   <= in_open_r;
    end
  end

  always_comb begin
    if (in_mode_r == FFT_8K) begin
      point_counted = in_active_r && even_active_r;
      point_any = in_active_r || even_active_r;
      point_open = in_open_r && even_open_r;
      point_sum_re = (even_active_r ? sum_t'(even_r.re) : '0)
                     + (in_active_r ? sum_t'(in_est_r.re) : '0);
      point_sum_im = (even_active_r ? sum_t'(even_r.im) : '0)
                     + (in_active_r ? sum_t'(in_est_r.im) : '0);
    end else begin
      point_counted = in_active_r;
      point_any = in_active_r;
      point_open = in_open_r;
      point_sum_re = sum_t'(in_est_r.re);
      point_sum_im = sum_t'(in_est_r.im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      point_we_r <= 1'b0;
    end else begin
      point_we_r <= in_valid_r && in_run && in_closes;
    end
  end

  always_ff @(posedge i_clk) begin
    point_counted_r <= point_counted;
    point_any_r <= point_any;
    point_open_r <= point_open;
    point_end_r <= in_point == '1;
    point_last_run_r <= in_last_run;
    point_addr_r <= in_point;
    point_re_r <= point_any ? point_sum_re : '0;
    point_im_r <= point_any ? point_sum_im : '0;
  end

  assign point_scaled.re = scale(point_re_r, shift_r);
  assign point_scaled.im = scale(point_im_r, shift_r);

  // Scale of each symbol from every counted estimate of the one before, one bit more in 8K
  // for the pair. A symbol without any keeps the scale.
  assign part_lead = lead(SUM_W'(part_or_r)) + LEAD_W'(in_mode_r == FFT_8K);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      shift_r   <= SHIFT_MAX;
      scaled_r  <= 1'b0;
      part_or_r <= '0;
    end else if (in_valid_r && in_first_r) begin
      if (in_clear_r) begin
        shift_r  <= SHIFT_MAX;
        scaled_r <= 1'b0;
      end else if (part_or_r != '0) begin
        shift_r  <= SHIFT_W'(fit_shift(part_lead, LEAD_W'(POINT_TOP)));
        scaled_r <= 1'b1;
      end
      part_or_r <= in_active_r ? parts(in_est_r) : '0;
    end else if (in_valid_r && in_active_r) begin
      part_or_r <= part_or_r | parts(in_est_r);
    end
  end

  // Runs: counted points, and points outside the exclusions that are still missing. Only the
  // missing ones count against a run, so a narrow channel or a wide exclusion band still
  // qualifies its runs once the store has filled.
  assign present = ((point_addr_r == '0) ? '0 : present_r) + (SEARCH_POINT_W + 1)'(point_counted_r);
  assign held = ((point_addr_r == '0) ? '0 : held_r) + (SEARCH_POINT_W + 1)'(point_any_r);
  assign missing = ((point_addr_r == '0) ? '0 : missing_r)
                   + (SEARCH_POINT_W + 1)'(point_open_r && !point_counted_r);
  assign missing_share = {missing, SEARCH_MISSING_LOG'(0)}
                         - (SEARCH_POINT_W + SEARCH_MISSING_LOG + 1)'(missing);
  assign run_done = point_we_r && point_end_r;
  assign run_full = present >= (SEARCH_POINT_W + 1)'(SEARCH_PRESENT_MIN)
                         && missing_share <= (SEARCH_POINT_W + SEARCH_MISSING_LOG + 1)'(present);
  assign run_sparse = held >= (SEARCH_POINT_W + 1)'(SEARCH_SPARSE_MIN);
  assign run_open = present + missing >= (SEARCH_POINT_W + 1)'(SEARCH_PRESENT_MIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      present_r <= '0;
      held_r <= '0;
      missing_r <= '0;
    end else if (point_we_r) begin
      present_r <= present;
      held_r <= held;
      missing_r <= missing;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      parity_r <= 1'b0;
      fresh_r <= 1'b0;
      runs_r <= '0;
      sparse_runs_r <= '0;
      open_runs_r <= '0;
      write_buffer_r <= 1'b0;
    end else begin
      if (in_valid_r && in_first_r) begin
        parity_r <= !parity_r;
        fresh_r <= 1'b1;
        runs_r <= '0;
        sparse_runs_r <= '0;
        open_runs_r <= '0;
      end
      if (run_done) begin
        write_buffer_r <= !write_buffer_r;
        if (run_full) begin
          runs_r <= runs_r + 1'b1;
        end
        if (run_sparse) begin
          fresh_r <= 1'b0;
          sparse_runs_r <= sparse_runs_r + 1'b1;
        end
        if (run_open) begin
          open_runs_r <= open_runs_r + 1'b1;
        end
      end
    end
  end

  // A new epoch flips the generation, and a result of an older one is dropped as it finishes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      generation_r <= 1'b0;
    end else if (in_restart) begin
      generation_r <= !generation_r;
    end
  end

  jdb_rf_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(STORE_DEPTH)
  ) u_points (
      .i_clk  (i_clk),
      .i_we   (point_we_r),
      .i_waddr(STORE_ADDR_W'({write_buffer_r, point_addr_r})),
      .i_wdata(point_scaled),
      .i_re   (replay_busy_r),
      .i_raddr(STORE_ADDR_W'({replay_buffer_r, replay_point_r})),
      .i_drop (1'b0),
      .o_rdata(store_rdata)
  );

  // Replay of a finished run, eight lanes at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      replay_busy_r <= 1'b0;
      replay_r <= '0;
      replay_point_r <= '0;
    end else if (run_done) begin
      replay_busy_r <= 1'b1;
      replay_r <= '0;
      replay_point_r <= '0;
    end else if (replay_busy_r) begin
      replay_point_r <= replay_point_r + 1'b1;
      if (replay_point_r == '1) begin
        replay_r <= replay_r + 1'b1;
        replay_busy_r <= replay_r != '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_buffer_r <= 1'b0;
      job_r <= '0;
    end else if (run_done) begin
      replay_buffer_r <= write_buffer_r;
      job_r.added <= run_sparse;
      job_r.last <= point_last_run_r;
      job_r.fresh <= fresh_r;
      job_r.scaled <= scaled_r;
      job_r.parity <= parity_r;
      job_r.generation <= generation_r;
      job_r.mode <= in_mode_r;
      job_r.runs <= runs_r + RUNS_W'(run_full);
      job_r.sparse <= sparse_runs_r + RUNS_W'(run_sparse);
      job_r.open <= open_runs_r + RUNS_W'(run_open);
    end
  end

  assign issue = '{
          valid: replay_busy_r,
          first: replay_point_r == '0,
          last: replay_point_r == '1,
          replay: replay_r,
          job: job_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      lane_r <= '0;
    end else begin
      lane_r <= {lane_r[3:1], issue};
    end
  end

  // Lanes: phase index of point i is i times the candidate's step, modulo a turn
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SEARCH_LANES; l++) begin
      if (issue.first) begin
        phase_r[l] <= '0;
      end else begin
        phase_r[l] <= phase_r[l] + turn_t'(candidate_step({replay_r, SEARCH_LANE_W'(l)}));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    point_q_r <= store_rdata;
    for (int l = 0; l < SEARCH_LANES; l++) begin
      cos_r[l] <= trig(phase_r[l]);
      sin_r[l] <= trig(phase_r[l] - turn_t'(TURN / 4));
    end
  end

  // X = sum of x exp(-j theta), formed as (re cos + im sin) + j (im cos - re sin)
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SEARCH_LANES; l++) begin
      prod_rc_r[l] <= prod_t'(point_q_r.re) * prod_t'(cos_r[l]);
      prod_is_r[l] <= prod_t'(point_q_r.im) * prod_t'(sin_r[l]);
      prod_ic_r[l] <= prod_t'(point_q_r.im) * prod_t'(cos_r[l]);
      prod_rs_r[l] <= prod_t'(point_q_r.re) * prod_t'(sin_r[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < SEARCH_LANES; l++) begin
      if (lane_r[3].first) begin
        acc_re_r[l] <= lane_t'(prod_rc_r[l]) + lane_t'(prod_is_r[l]);
        acc_im_r[l] <= lane_t'(prod_ic_r[l]) - lane_t'(prod_rs_r[l]);
      end else begin
        acc_re_r[l] <= acc_re_r[l] + lane_t'(prod_rc_r[l]) + lane_t'(prod_is_r[l]);
        acc_im_r[l] <= acc_im_r[l] + lane_t'(prod_ic_r[l]) - lane_t'(prod_rs_r[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lane_r[4].valid && lane_r[4].last) begin
      for (int l = 0; l < SEARCH_LANES; l++) begin
        hold_r[l].re <= x_t'(acc_re_r[l] >>> X_SHIFT);
        hold_r[l].im <= x_t'(acc_im_r[l] >>> X_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_replay_r <= '0;
      burst_job_r <= '0;
    end else if (lane_r[4].valid && lane_r[4].last) begin
      burst_replay_r <= lane_r[4].replay;
      burst_job_r <= lane_r[4].job;
    end
  end

  // Powers of the eight lanes through one squarer, into the sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      burst_busy_r <= 1'b0;
      burst_lane_r <= '0;
    end else if (lane_r[4].valid && lane_r[4].last) begin
      burst_busy_r <= 1'b1;
      burst_lane_r <= '0;
    end else if (burst_busy_r) begin
      burst_lane_r <= burst_lane_r + 1'b1;
      burst_busy_r <= burst_lane_r != '1;
    end
  end

  assign burst = '{
          valid: burst_busy_r,
          candidate: {burst_replay_r, burst_lane_r},
          job: burst_job_r
      };
  assign pick_re = hold_r[burst_lane_r].re;
  assign pick_im = hold_r[burst_lane_r].im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      power_pipe_r <= '0;
    end else begin
      power_pipe_r <= {power_pipe_r[2:1], burst};
    end
  end

  always_ff @(posedge i_clk) begin
    square_re_r <= POWER_W'((2 * X_W)'(pick_re) * (2 * X_W)'(pick_re));
    square_im_r <= POWER_W'((2 * X_W)'(pick_im) * (2 * X_W)'(pick_im));
    power_r <= square_re_r + square_im_r;
    base_r <= power_pipe_r[1].job.fresh ? '0 : p_rdata;
    new_r <= base_r + (power_pipe_r[2].job.added ? P_W'(power_r) : '0);
  end

  // A run without enough points leaves the sums alone, except that the last run of a symbol
  // always writes them back, because the peak is found as they are written
  assign power_we = power_pipe_r[3].valid
                    && (power_pipe_r[3].job.added || power_pipe_r[3].job.last);

  jdb_rf_1r1w #(
      .WIDTH(P_W),
      .DEPTH(SEARCH_CANDIDATES)
  ) u_powers (
      .i_clk  (i_clk),
      .i_we   (power_we),
      .i_waddr(power_pipe_r[3].candidate),
      .i_wdata(new_r),
      .i_re   (burst.valid),
      .i_raddr(burst.candidate),
      .i_drop (1'b0),
      .o_rdata(p_rdata)
  );

  // Peak and total of the last run's sums. Candidates arrive nearest to zero first, so a
  // later equal power does not take the peak, and a sparse symbol stops taking candidates at
  // N/256. The total always covers all 64.
  assign peak_near = power_pipe_r[3].job.mode == FFT_8K
                     ? power_pipe_r[3].candidate < SEARCH_CAND_W'(NEAR_8K)
                     : power_pipe_r[3].candidate < SEARCH_CAND_W'(NEAR_4K);

  always_ff @(posedge i_clk) begin
    if (power_pipe_r[3].valid && power_pipe_r[3].job.last) begin
      if (power_pipe_r[3].candidate == '0) begin
        peak_r <= new_r;
        peak_at_r <= '0;
        total_r <= TOTAL_W'(new_r);
      end else begin
        if (new_r > peak_r && (last_full || peak_near)) begin
          peak_r <= new_r;
          peak_at_r <= power_pipe_r[3].candidate;
        end
        total_r <= total_r + TOTAL_W'(new_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      finish_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      finish_r <= power_pipe_r[3].valid && power_pipe_r[3].job.last
          && power_pipe_r[3].candidate == '1;
      done_r   <= finish_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_enough_r <= 1'b0;
      finish_scaled_r <= 1'b0;
      finish_parity_r <= 1'b0;
      finish_generation_r <= 1'b0;
    end else if (power_pipe_r[3].valid) begin
      finish_enough_r <= last_full || last_sparse;
      finish_scaled_r <= power_pipe_r[3].job.scaled;
      finish_parity_r <= power_pipe_r[3].job.parity;
      finish_generation_r <= power_pipe_r[3].job.generation;
    end
  end

  // A result needs a scale, at least half of the open runs full or sparse, and a decisive peak
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_found_r <= 1'b0;
      done_parity_r <= 1'b0;
      done_generation_r <= 1'b0;
    end else if (finish_r) begin
      done_found_r <= finish_scaled_r
                      && finish_enough_r
                      && peak_r != '0
                      && (TOTAL_W'(peak_r) << SEARCH_DECISIVE_LOG) >= total_r;
      done_parity_r <= finish_parity_r;
      done_generation_r <= finish_generation_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish_r) begin
      done_eps_r <= candidate_step(peak_at_r) <<< SEARCH_SPACING_LOG;
    end
  end

  assign done_kept = done_found_r && done_generation_r == generation_r;

  // One result per symbol parity. A symbol clears its own slot as it starts, so a symbol
  // that never finished leaves none. The first beat of a new epoch clears both, and it wins
  // over a result written in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      slot_found_r <= '0;
      slot_eps_r   <= '0;
    end else begin
      if (in_valid_r && in_first_r) begin
        slot_found_r[!parity_r] <= 1'b0;
      end
      if (done_r) begin
        slot_found_r[done_parity_r] <= done_kept;
        slot_eps_r[done_parity_r]   <= done_kept ? done_eps_r : '0;
      end
      if (in_restart) begin
        slot_found_r <= '0;
        slot_eps_r   <= '0;
      end
    end
  end

  assign o_found = slot_found_r[!parity_r];
  assign o_eps   = slot_eps_r[!parity_r];

  // At least one and at least half of the open runs qualified
  function automatic logic enough(input logic [RUNS_W-1:0] qualified,
                                  input logic [RUNS_W-1:0] open);
    return qualified != '0 && {qualified, 1'b0} >= (RUNS_W + 1)'(open);
  endfunction

  assign last_full   = enough(power_pipe_r[3].job.runs, power_pipe_r[3].job.open);
  assign last_sparse = enough(power_pipe_r[3].job.sparse, power_pipe_r[3].job.open);

  function automatic point_t scale(input sum_t value, input logic [SHIFT_W-1:0] shift);
    sum_t shifted;
    shifted = value >>> shift;
    if (shifted > sum_t'(POINT_MAX)) begin
      return point_t'(POINT_MAX);
    end else if (shifted < -sum_t'(POINT_MAX)) begin
      return -point_t'(POINT_MAX);
    end
    return point_t'(shifted);
  endfunction

  // Ones' complement magnitudes of both parts, enough to place the leading one
  function automatic logic [EST_W-1:0] parts(input iq18_t value);
    return (value.re[EST_W-1] ? ~value.re : value.re) | (value.im[EST_W-1] ? ~value.im : value.im);
  endfunction

  function automatic logic [LEAD_W-1:0] lead(input logic [SUM_W-1:0] value);
    return LEAD_W'(leading_one(LEAD_VALUE_W'(value)));
  endfunction

  function automatic trig_t trig(input turn_t phase);
    return COS_TABLE[phase*TRIG_W+:TRIG_W];
  endfunction

  // cos(2 pi p / 128) for p = 0 to 127, rounded to TRIG_W bits
  function automatic logic [TURN*TRIG_W-1:0] cos_table();
    logic [TURN*TRIG_W-1:0] table_bits;
    for (int p = 0; p < TURN; p++) begin
      table_bits[p*TRIG_W+:TRIG_W] =
          TRIG_W'(longint'($cos(2.0 * 3.14159265358979323846 * p / TURN) * TRIG_ONE));
    end
    return table_bits;
  endfunction

`ifndef SYNTHESIS
  // With beats back to back a run finishes as the one before issues its last point, and its
  // replay follows without a gap
  a_replay_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
                   run_done |-> !replay_busy_r || (replay_r == '1 && replay_point_r == '1));

  // A run is written into one half of the point store while the other is replayed
  a_buffer_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
                   point_we_r && replay_busy_r |-> write_buffer_r != replay_buffer_r);

  a_burst_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
                   lane_r[4].valid && lane_r[4].last |-> !burst_busy_r);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);

  a_clear_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
                   i_clear |-> i_valid && i_first);

  // A symbol without enough full runs takes its peak within +-N/16 samples
  logic finish_wide_r;
  fft_mode_e finish_mode_r;

  always_ff @(posedge i_clk) begin
    if (power_pipe_r[3].valid) begin
      finish_wide_r <= last_full;
      finish_mode_r <= power_pipe_r[3].job.mode;
    end
  end

  a_sparse_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
                   finish_r && !finish_wide_r |-> peak_at_r < ((finish_mode_r == FFT_8K)
                   ? SEARCH_CAND_W'(NEAR_8K) : SEARCH_CAND_W'(NEAR_4K)));
`endif

endmodule
