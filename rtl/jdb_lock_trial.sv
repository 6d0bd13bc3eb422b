// Integer carrier offset trials over one symbol's pass-2 stream. Bin energies and pilot
// flags run through a window of 2*INT_SEARCH+1 subcarriers, and when the centre is an
// eligible continuous pilot, every trial accumulates the energy at its own offset. A pilot
// with any excluded subcarrier inside the window is left out of every trial. After the
// symbol the trials are scanned for the best one and its ratio over the mean is tested.
module jdb_lock_trial
  import jdb_pkg::*;
#(
    parameter int E_W = 24,
    localparam int THR_W = 16,
    localparam int OFFSET_W = $clog2(INT_SEARCH + 1) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_valid,
    input logic i_end,
    input logic [E_W-1:0] i_energy,
    input logic i_cp,
    input logic i_excluded,
    input logic [THR_W-1:0] i_threshold,
    output logic o_done,
    output logic signed [OFFSET_W-1:0] o_offset,
    output logic o_strong,
    output logic o_zero_strong
);

  localparam int TRIALS = 2 * INT_SEARCH + 1;
  localparam int CENTER = INT_SEARCH;
  localparam int ACC_W = E_W + CP_PTR_W;
  localparam int SUM_W = ACC_W + $clog2(TRIALS);
  localparam int TRIAL_W = $clog2(TRIALS);
  localparam int THR_FRAC = 12;
  localparam int PROD_W = (SUM_W + 1) + (THR_W + 1);
  localparam int LHS_W = ACC_W + $clog2(TRIALS) + THR_FRAC;

  typedef enum logic [2:0] {
    TRIAL_ACC,
    TRIAL_SCAN,
    TRIAL_MUL,
    TRIAL_WAIT,
    TRIAL_DONE
  } trial_state_e;

  // Window
  logic [TRIALS-1:0][E_W-1:0] energy_win_r;
  logic [TRIALS-1:0] cp_win_r;
  logic [TRIALS-1:0] excl_win_r;
  logic win_valid_r;
  logic win_end_r;
  logic eligible;

  // Trials
  logic [TRIALS-1:0][ACC_W-1:0] trial_r;
  trial_state_e state_r;
  logic [TRIAL_W-1:0] scan_r;
  logic [TRIAL_W-1:0] best_idx_r;
  logic [ACC_W-1:0] best_r;
  logic [SUM_W-1:0] sum_r;

  // Ratio test
  logic mul_valid;
  logic prod_valid;
  logic signed [PROD_W-1:0] prod;
  logic [LHS_W-1:0] lhs_best_r;
  logic [LHS_W-1:0] lhs_zero_r;
  logic done_r;
  logic strong_r;
  logic zero_strong_r;

  // Energy and flag window, newest at the top
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_win_r <= '0;
      excl_win_r <= '0;
      win_valid_r <= 1'b0;
      win_end_r <= 1'b0;
    end else begin
      win_valid_r <= i_valid;
      win_end_r   <= i_valid && i_end;
      if (i_start) begin
        cp_win_r   <= '0;
        excl_win_r <= '0;
      end else if (i_valid) begin
        cp_win_r   <= {i_cp, cp_win_r[TRIALS-1:1]};
        excl_win_r <= {i_excluded, excl_win_r[TRIALS-1:1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int t = 0; t < TRIALS; t++) begin
        energy_win_r[t] <= '0;
      end
    end else if (i_valid) begin
      energy_win_r[TRIALS-1] <= i_energy;
      for (int t = 0; t < TRIALS - 1; t++) begin
        energy_win_r[t] <= energy_win_r[t+1];
      end
    end
  end

  assign eligible = win_valid_r && cp_win_r[CENTER] && !(|excl_win_r);

  // Accumulate and scan
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TRIAL_ACC;
      scan_r  <= '0;
    end else begin
      case (state_r)
        TRIAL_ACC: begin
          if (win_end_r) begin
            state_r <= TRIAL_SCAN;
          end
          scan_r <= '0;
        end
        TRIAL_SCAN: begin
          if (scan_r == TRIAL_W'(TRIALS - 1)) begin
            state_r <= TRIAL_MUL;
          end
          scan_r <= scan_r + 1'b1;
        end
        TRIAL_MUL: state_r <= TRIAL_WAIT;
        TRIAL_WAIT: begin
          if (prod_valid) begin
            state_r <= TRIAL_DONE;
          end
        end
        TRIAL_DONE: state_r <= TRIAL_ACC;
        default: state_r <= TRIAL_ACC;
      endcase
      if (i_start) begin
        state_r <= TRIAL_ACC;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int t = 0; t < TRIALS; t++) begin
        trial_r[t] <= '0;
      end
    end else if (eligible && (state_r == TRIAL_ACC)) begin
      for (int t = 0; t < TRIALS; t++) begin
        trial_r[t] <= trial_r[t] + ACC_W'(energy_win_r[t]);
      end
    end
  end

  // Ties keep the zero offset, then the lowest
  always_ff @(posedge i_clk) begin
    if (state_r == TRIAL_ACC) begin
      best_r <= trial_r[CENTER];
      sum_r  <= '0;
    end else if (state_r == TRIAL_SCAN) begin
      if (trial_r[scan_r] > best_r) begin
        best_r <= trial_r[scan_r];
      end
      sum_r <= sum_r + SUM_W'(trial_r[scan_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == TRIAL_ACC)) begin
      best_idx_r <= TRIAL_W'(CENTER);
    end else if ((state_r == TRIAL_SCAN) && (trial_r[scan_r] > best_r)) begin
      best_idx_r <= scan_r;
    end
  end

  // Best over mean against the threshold: best * TRIALS * 2^THR_FRAC > threshold * sum
  assign mul_valid = (state_r == TRIAL_MUL);

  jdb_track_mul #(
      .A_W(SUM_W + 1),
      .B_W(THR_W + 1)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid),
      .i_a    ($signed({1'b0, sum_r})),
      .i_b    ($signed({1'b0, i_threshold})),
      .o_valid(prod_valid),
      .o_p    (prod)
  );

  always_ff @(posedge i_clk) begin
    if (mul_valid) begin
      lhs_best_r <= (LHS_W'(best_r) * LHS_W'(TRIALS)) << THR_FRAC;
      lhs_zero_r <= (LHS_W'(trial_r[CENTER]) * LHS_W'(TRIALS)) << THR_FRAC;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      strong_r <= 1'b0;
      zero_strong_r <= 1'b0;
    end else begin
      done_r <= (state_r == TRIAL_WAIT) && prod_valid;
      if ((state_r == TRIAL_WAIT) && prod_valid) begin
        strong_r <= $signed(PROD_W'(lhs_best_r)) > prod;
        zero_strong_r <= $signed(PROD_W'(lhs_zero_r)) > prod;
      end
    end
  end

  assign o_done = done_r;
  assign o_offset = OFFSET_W'(best_idx_r) - OFFSET_W'(CENTER);
  assign o_strong = strong_r;
  assign o_zero_strong = zero_strong_r;

  if (INT_SEARCH > EST_HALF_MAX) begin : g_window_past_pads
    $error("jdb_lock_trial: the search window must fit in the estimator pads");
  end

`ifndef SYNTHESIS
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> state_r == TRIAL_ACC || state_r == TRIAL_DONE);

  a_scan_in_trials :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TRIAL_SCAN |-> scan_r < TRIAL_W'(TRIALS));
`endif

endmodule
