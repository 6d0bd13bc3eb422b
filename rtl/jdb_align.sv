// Fine-timing discriminator. Every valid estimate of a symbol is turned back by the current
// delay estimate d and summed into four nested windows around the band centre, which give
// the windowed impulse response at d and its slope. After the last beat each window yields
// the residual delay of the strongest path it sees, and the finest window in range moves d.
module jdb_align
  import jdb_pkg::*;
  import jdb_align_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  chan_state_e        i_state,
    input  logic               i_p2_start,
    // Only the mode, symbol, beat flags, index and exclusion are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_tag_t         i_p2_tag,
    input  p2_beat_t           i_beat,
    input  sc_info_t           i_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  iq18_t              i_est,
    input  logic               i_est_valid,
    output logic               o_valid,
    output sym_num_t           o_symbol,
    output logic               o_ok,
    output logic        [ 1:0] o_stage,
    output logic signed [31:0] o_offset
);

  localparam int WINDOWS = 1 << WINDOW_W;
  localparam int FINE = WINDOWS - 1;
  localparam int WEIGHT_W = 17;
  localparam int WEIGHT_FRAC = 16;
  localparam int TERM_W = 20;
  localparam int F_W = IDX_W + 1;
  localparam int G_W = 19;
  localparam int ANGLE_W = 18;
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_AT = 3;
  localparam int G_AT = CORDIC_AT + (CORDIC_ITER + 1) / 2 + 2;
  localparam int WEIGHT_AT = G_AT - 4;
  localparam int ACC_AT = G_AT + 3;
  localparam int PHASE_DROP = 5;
  localparam int PHASE_W = 32;
  localparam int SQ_W = 2 * IDX_W;
  localparam int PROD_W = WEIGHT_W + G_W + 1;
  localparam int WX_W = WEIGHT_W + 1;
  localparam logic signed [PROD_W-1:0] TERM_ROUND = PROD_W'(1) <<< (WEIGHT_FRAC - 1);

  // Stage rules in Q8.24 samples: move to the next finer window when the residual of the
  // window in use is at most STEP_IN, fall back when it is above HOLD
  localparam logic signed [31:0] STEP_IN_0 = 32'sd8 <<< 24;
  localparam logic signed [31:0] STEP_IN_1 = 32'sd2 <<< 24;
  localparam logic signed [31:0] STEP_IN_2 = 32'sd1 <<< 23;
  localparam logic signed [31:0] HOLD_1 = 32'sd16 <<< 24;
  localparam logic signed [31:0] HOLD_2 = 32'sd4 <<< 24;
  localparam logic signed [31:0] HOLD_3 = 32'sd1 <<< 24;
  localparam logic signed [31:0] CONVERGED = 32'sd1 <<< 20;
  localparam logic signed [32:0] OFFSET_MAX = 33'sd127 <<< 24;

  typedef logic signed [F_W-1:0] freq_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic signed [WX_W-1:0] wx_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;

  typedef struct packed {
    logic valid;
    logic active;
    logic first;
    logic last;
    freq_t f;
    fft_mode_e mode;
  } ctx_t;

  logic running;

  // Beat context, carried beside the rotation
  ctx_t ctx_in;
  ctx_t [ACC_AT-1:1] ctx_q;
  iq18_t [CORDIC_AT:1] est_q;

  // Rotation by exp(-j 2 pi f d / N)
  logic signed [31:0] offset_r;
  logic signed [31-PHASE_DROP:0] offset_top;
  // Bits below the rounding bit of the angle drop out
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PHASE_W-1:0] phase_prod_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] angle_8k;
  logic [ANGLE_W-1:0] angle_4k;
  logic [ANGLE_W-1:0] angle_r;
  logic rot_valid;
  logic signed [G_W-1:0] g_re;
  logic signed [G_W-1:0] g_im;

  // Window weights
  logic [SQ_W-1:0] f_sq_r;
  weight_t [WINDOWS-1:0] base_r;
  weight_t [WINDOWS-1:0] weight_r;
  weight_t [WINDOWS-1:0] weight_13_r;
  wx_t [WINDOWS-1:0] wx_r;
  weight_t [WINDOWS-1:0] weight_14_r;
  wx_t [WINDOWS-1:0] wx_14_r;
  weight_t [WINDOWS-1:0] wx2_14_r;

  // Terms and sums
  prod_t [WINDOWS-1:0] prod_a_re_r;
  prod_t [WINDOWS-1:0] prod_a_im_r;
  prod_t [WINDOWS-1:0] prod_b_re_r;
  prod_t [WINDOWS-1:0] prod_b_im_r;
  term_t [WINDOWS-1:0] term_a_re_r;
  term_t [WINDOWS-1:0] term_a_im_r;
  term_t [WINDOWS-1:0] term_b_re_r;
  term_t [WINDOWS-1:0] term_b_im_r;
  weight_t [WINDOWS-1:0] weight_15_r;
  wx_t [WINDOWS-1:0] wx_15_r;
  weight_t [WINDOWS-1:0] wx2_15_r;
  align_sums_t [WINDOWS-1:0] sums_r;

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
  logic signed [31:0] solve_delta;
  logic signed [31:0] delta_r[WINDOWS];
  logic [WINDOWS-1:0] window_ok_r;
  logic [WINDOWS-1:0] fall_r;
  logic [WINDOWS-1:0] rise_r;
  logic [WINDOWS-1:0] settled_r;
  logic decide_r;
  logic [WINDOW_W-1:0] stage_r;
  window_t pick;
  window_t pick_r;
  logic signed [31:0] pick_delta_r;
  logic pick_ok_r;
  logic converged_r;
  logic apply_r;
  logic signed [32:0] offset_sum;

  assign running = i_state == CH_FILL || i_state == CH_TRACK;

  // Input
  always_comb begin
    ctx_in.valid = i_beat.valid && !i_beat.pad;
    ctx_in.active = i_beat.valid && !i_beat.pad && !i_info.excluded && i_est_valid;
    ctx_in.first = i_beat.first;
    ctx_in.last = i_beat.last;
    ctx_in.mode = i_p2_tag.mode;
    if (i_p2_tag.mode == FFT_8K) begin
      ctx_in.f = freq_t'({1'b0, i_beat.index}) - freq_t'(N_MAX / 2);
    end else begin
      ctx_in.f = freq_t'({1'b0, i_beat.index}) - freq_t'(N_MIN / 2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_q <= '0;
    end else begin
      ctx_q <= {ctx_q[ACC_AT-2:1], ctx_in};
    end
  end

  always_ff @(posedge i_clk) begin
    est_q <= {est_q[CORDIC_AT-1:1], i_est};
  end

  // Rotation angle -f d / N in turns, rounded to 18 bits. The low bits of d move the angle
  // by less than a quarter of its LSB, so they are left out of the product.
  assign offset_top = offset_r[31:PHASE_DROP];

  always_ff @(posedge i_clk) begin
    phase_prod_r <= PHASE_W'(ctx_q[1].f) * PHASE_W'(offset_top);
  end

  assign angle_8k = phase_prod_r[31:14] + ANGLE_W'(phase_prod_r[13]);
  assign angle_4k = phase_prod_r[30:13] + ANGLE_W'(phase_prod_r[12]);

  always_ff @(posedge i_clk) begin
    angle_r <= (ctx_q[2].mode == FFT_8K) ? -angle_8k : -angle_4k;
  end

  jdb_cordic_rot #(
      .WIDTH  (G_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (CORDIC_ITER)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_valid(ctx_q[CORDIC_AT].valid),
      .i_re   (G_W'(est_q[CORDIC_AT].re)),
      .i_im   (G_W'(est_q[CORDIC_AT].im)),
      .i_angle(angle_r),
      .o_valid(rot_valid),
      .o_re   (g_re),
      .o_im   (g_im)
  );

  // Weights: (1 - x^2)^2 with x = f/F in the first three windows, 1 - x^2 in the fine one
  always_ff @(posedge i_clk) begin
    f_sq_r <= SQ_W'(magnitude(ctx_q[WEIGHT_AT].f)) * SQ_W'(magnitude(ctx_q[WEIGHT_AT].f));
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      base_r[w] <= ctx_q[WEIGHT_AT+1].active
                   ? base_weight(f_sq_r, window_log(window_t'(w), ctx_q[WEIGHT_AT+1].mode)) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < FINE; w++) begin
      weight_r[w] <= weight_t'(((2 * WEIGHT_W)'(base_r[w]) * (2 * WEIGHT_W)'(base_r[w])
                                + (2 * WEIGHT_W)'(1 << (WEIGHT_FRAC - 1))) >> WEIGHT_FRAC);
    end
    weight_r[FINE] <= base_r[FINE];
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      weight_13_r[w] <= weight_r[w];
      wx_r[w] <= scale_by_f(weight_r[w], ctx_q[G_AT-1].f,
                            window_log(window_t'(w), ctx_q[G_AT-1].mode));
    end
  end

  // Terms w G and w x G, and the moments
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      prod_a_re_r[w] <= prod_t'($signed({1'b0, weight_13_r[w]})) * prod_t'(g_re);
      prod_a_im_r[w] <= prod_t'($signed({1'b0, weight_13_r[w]})) * prod_t'(g_im);
      prod_b_re_r[w] <= prod_t'(wx_r[w]) * prod_t'(g_re);
      prod_b_im_r[w] <= prod_t'(wx_r[w]) * prod_t'(g_im);
      weight_14_r[w] <= weight_13_r[w];
      wx_14_r[w] <= wx_r[w];
      wx2_14_r[w] <= weight_t'(scale_by_f_signed(wx_r[w], ctx_q[G_AT].f,
                                                 window_log(window_t'(w), ctx_q[G_AT].mode)));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WINDOWS; w++) begin
      term_a_re_r[w] <= term_t'((prod_a_re_r[w] + TERM_ROUND) >>> WEIGHT_FRAC);
      term_a_im_r[w] <= term_t'((prod_a_im_r[w] + TERM_ROUND) >>> WEIGHT_FRAC);
      term_b_re_r[w] <= term_t'((prod_b_re_r[w] + TERM_ROUND) >>> WEIGHT_FRAC);
      term_b_im_r[w] <= term_t'((prod_b_im_r[w] + TERM_ROUND) >>> WEIGHT_FRAC);
      weight_15_r[w] <= weight_14_r[w];
      wx_15_r[w] <= wx_14_r[w];
      wx2_15_r[w] <= wx2_14_r[w];
    end
  end

  // Sums, loaded by the first beat of a symbol
  always_ff @(posedge i_clk) begin
    if (ctx_q[ACC_AT-1].valid) begin
      for (int w = 0; w < WINDOWS; w++) begin
        if (ctx_q[ACC_AT-1].first) begin
          sums_r[w].a_re <= acc_t'(term_a_re_r[w]);
          sums_r[w].a_im <= acc_t'(term_a_im_r[w]);
          sums_r[w].b_re <= acc_t'(term_b_re_r[w]);
          sums_r[w].b_im <= acc_t'(term_b_im_r[w]);
          sums_r[w].s0 <= moment_t'({1'b0, weight_15_r[w]});
          sums_r[w].s1 <= moment_t'(wx_15_r[w]);
          sums_r[w].s2 <= moment_t'({1'b0, wx2_15_r[w]});
        end else begin
          sums_r[w].a_re <= sums_r[w].a_re + acc_t'(term_a_re_r[w]);
          sums_r[w].a_im <= sums_r[w].a_im + acc_t'(term_a_im_r[w]);
          sums_r[w].b_re <= sums_r[w].b_re + acc_t'(term_b_re_r[w]);
          sums_r[w].b_im <= sums_r[w].b_im + acc_t'(term_b_im_r[w]);
          sums_r[w].s0 <= sums_r[w].s0 + moment_t'({1'b0, weight_15_r[w]});
          sums_r[w].s1 <= sums_r[w].s1 + moment_t'(wx_15_r[w]);
          sums_r[w].s2 <= sums_r[w].s2 + moment_t'({1'b0, wx2_15_r[w]});
        end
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
      solve_start_r <= ctx_q[ACC_AT-1].valid && ctx_q[ACC_AT-1].last && pending_r;
      if (ctx_q[ACC_AT-1].valid && ctx_q[ACC_AT-1].last && pending_r) begin
        sym_ok_r <= 1'b0;
        live_r <= 1'b1;
      end
      if (apply_r) begin
        pending_r <= 1'b0;
        live_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_in.valid && ctx_in.last) begin
      symbol_r <= i_p2_tag.symbol;
    end
    if (ctx_q[ACC_AT-1].valid && ctx_q[ACC_AT-1].last) begin
      solve_mode_r <= ctx_q[ACC_AT-1].mode;
    end
  end

  // Window solve, one window after the other
  jdb_align_solve u_solve (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (solve_start_r),
      .i_mode  (solve_mode_r),
      .i_sums  (sums_r),
      .o_valid (solve_valid),
      .o_window(solve_window),
      .o_ok    (solve_ok),
      .o_delta (solve_delta)
  );

  // Each result is compared with its window's limits as it arrives
  always_ff @(posedge i_clk) begin
    if (solve_valid) begin
      delta_r[solve_window] <= solve_delta;
      window_ok_r[solve_window] <= solve_ok;
      fall_r[solve_window] <= !solve_ok || above(solve_delta, hold_limit(solve_window));
      rise_r[solve_window] <= solve_ok ? !above(solve_delta, step_limit(solve_window))
                                       : solve_window == '0;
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
      if (pick != '0 && fall_r[pick]) begin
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
      apply_r <= 1'b0;
    end else begin
      decide_r <= solve_valid && solve_window == window_t'(FINE) && live_r;
      apply_r <= decide_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_r <= pick;
    pick_delta_r <= delta_r[pick];
    pick_ok_r <= window_ok_r[pick];
    converged_r <= pick == window_t'(FINE) && settled_r[FINE];
  end

  // Update and outputs
  assign offset_sum = 33'(offset_r) + (pick_ok_r ? 33'(pick_delta_r) : 33'sd0);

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
      if (apply_r) begin
        if (offset_sum > OFFSET_MAX) begin
          offset_r <= 32'(OFFSET_MAX);
        end else if (offset_sum < -OFFSET_MAX) begin
          offset_r <= 32'(-OFFSET_MAX);
        end else begin
          offset_r <= 32'(offset_sum);
        end
        if (pick_ok_r) begin
          stage_r <= pick_r;
          o_stage <= stage_code(pick_r);
        end else begin
          o_stage <= stage_code(stage_r);
        end
        o_symbol <= symbol_r;
        o_ok <= converged_r;
      end
    end
  end

  assign o_offset = offset_r;

  function automatic logic [IDX_W-1:0] magnitude(input freq_t f);
    return f[F_W-1] ? IDX_W'(-f) : IDX_W'(f);
  endfunction

  // (F^2 - f^2) / F^2 in Q1.16, zero outside the window
  function automatic weight_t base_weight(input logic [SQ_W-1:0] f_sq, input logic [3:0] log_half);
    logic [SQ_W-1:0] half_sq;
    logic [SQ_W-1:0] room;
    half_sq = SQ_W'(1) << (2 * log_half);
    room = half_sq - f_sq;
    if (f_sq >= half_sq) begin
      return '0;
    end else if (2 * log_half >= WEIGHT_FRAC) begin
      return weight_t'(room >> (2 * log_half - WEIGHT_FRAC));
    end
    return weight_t'(room << (WEIGHT_FRAC - 2 * log_half));
  endfunction

  // w f / F and wx f / F, rounded down
  function automatic wx_t scale_by_f(input weight_t weight, input freq_t f,
                                     input logic [3:0] log_half);
    logic signed [WEIGHT_W+F_W:0] product;
    product = (WEIGHT_W + F_W + 1)'($signed({1'b0, weight})) * (WEIGHT_W + F_W + 1)'(f);
    return wx_t'(product >>> log_half);
  endfunction

  function automatic wx_t scale_by_f_signed(input wx_t wx, input freq_t f,
                                            input logic [3:0] log_half);
    logic signed [WX_W+F_W-1:0] product;
    product = (WX_W + F_W)'(wx) * (WX_W + F_W)'(f);
    return wx_t'(product >>> log_half);
  endfunction

  // Both middle windows report as mid
  function automatic logic [1:0] stage_code(input window_t window);
    if (window == '0) begin
      return 2'd0;
    end else if (window == window_t'(FINE)) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

  function automatic logic above(input logic signed [31:0] delta, input logic signed [31:0] limit);
    return delta > limit || delta < -limit;
  endfunction

  function automatic logic signed [31:0] step_limit(input window_t window);
    case (window)
      2'd0: return STEP_IN_0;
      2'd1: return STEP_IN_1;
      default: return STEP_IN_2;
    endcase
  endfunction

  function automatic logic signed [31:0] hold_limit(input window_t window);
    case (window)
      2'd1: return HOLD_1;
      2'd2: return HOLD_2;
      default: return HOLD_3;
    endcase
  endfunction

`ifndef SYNTHESIS
  a_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid);

  a_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stage != 2'd3);

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   33'(offset_r) <= OFFSET_MAX && 33'(offset_r) >= -OFFSET_MAX);

  // The next symbol must not start before the solve has moved d
  a_symbol_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ctx_in.valid && ctx_in.first |-> !pending_r);

  a_first_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ctx_in.valid && ctx_in.first |-> i_beat.index == '0);

  a_rotation_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_q[G_AT].valid |-> rot_valid);
`endif

endmodule
