// Cubic Farrow resampler from the 2x input to the OFDM rate, steered by a Q2.30 position.
// Output k interpolates input position P(k) + 3, and every output adds i_step and any pending
// phase adjustment to P. The input first gains a half-sample phase, and the Farrow works on
// the grid of whole and half inputs, so its cubic spans half an input sample. Here we issue
// an output once the pairs under its window are held, and the two rails (jdb_farrow_rail)
// keep a few spare pairs in their lines for outputs that need no new input. A whole-sample
// skip moves the position by whole inputs outside the accumulator: forward by waiting for
// more pairs, back by advancing one pair per output instead of two for a run of outputs.
module jdb_resampler
  import jdb_pkg::*;
  import jdb_farrow_coef_pkg::*;
  import jdb_sample_pkg::*;
#(
    parameter int LAG_MAX = 3,
    parameter int SKIP_W  = 13
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  iq16_t                        i_sample,
    input  logic        [RES_WORD_W-1:0] i_step,
    input  logic                         i_phase_adj_valid,
    input  logic signed [RES_WORD_W-1:0] i_phase_adj,
    input  logic                         i_skip_valid,
    input  logic signed [    SKIP_W-1:0] i_skip,
    output logic                         o_valid,
    output iq16_t                        o_sample
);

  localparam int HALF = FARROW_TAPS / 2;
  localparam int LAG_W = $clog2(LAG_MAX + 1);
  localparam int CENTRE = HALF - 1;

  // Window tap j is grid sample 2 floor(P) + CENTRE + b + j, b the first fraction bit of P,
  // so the newest pair it can need is floor(P) + LAST_PAIR
  localparam int LAST_PAIR = (CENTRE + FARROW_TAPS) / 2;

  // Position: 30 fraction bits, up to ADV_MAX samples advance per output
  localparam int POS_W = RES_WORD_W;
  localparam int FRAC_W = 30;
  localparam int SUM_W = POS_W + 2;
  localparam int ADV_W = 3;
  localparam int ADV_MAX = 4;
  localparam logic signed [SUM_W-1:0] ADV_LIMIT = SUM_W'(ADV_MAX + 1) <<< FRAC_W;

  // The pairs count also holds a forward skip of up to 2^(SKIP_W-1) pairs
  localparam int LAG_COUNT_W = SKIP_W + 1;
  localparam logic signed [POS_W-1:0] ONE_BACK = -(POS_W'(1) <<< FRAC_W);

  // Datapath format of both rails: GUARD fraction bits below the sample LSB throughout
  localparam int MU_W = 16;
  localparam int GUARD = 4;
  localparam int ACC_W = 23;

  // The rail takes 12 cycles from issue to output and reaches its three Horner multiplies
  // in cycles 6, 8 and 10
  localparam int LATENCY = 12;
  localparam int MU_DELAY = 9;

  typedef logic signed [MU_W-1:0] mu_t;

  // Position control
  logic signed [LAG_COUNT_W-1:0] count_r;
  logic signed [LAG_COUNT_W-1:0] count_nxt;
  logic [FRAC_W-1:0] frac_cur_r;
  logic [FRAC_W-1:0] frac_next_r;
  logic [ADV_W-1:0] advance_r;
  logic signed [POS_W-1:0] adjust_r;
  logic signed [POS_W-1:0] adjust_nxt;
  logic prime_r;
  logic [SKIP_W-1:0] back_left_r;
  logic skip_forward;
  logic skip_back;
  logic issue;
  logic update;
  logic [LAG_W-1:0] lag;
  logic signed [SUM_W-1:0] position_sum;
  logic [LATENCY-1:0] valid_r;

  // Half phase
  logic pair_valid;
  iq16_t pair_whole;
  iq16_t pair_half;

  // Window select and mu, shared by both rails
  logic lead;
  mu_t [MU_DELAY-1:0] mu_r;

  jdb_half_phase u_half_phase (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_sample(i_sample),
      .o_valid (pair_valid),
      .o_whole (pair_whole),
      .o_half  (pair_half)
  );

  // Issue control
  // count_r is the number of pairs held past the newest pair the pending output's window
  // can need, negative while pairs are still missing. The first cycle out of reset
  // primes the accumulator with P(1) and issues nothing.
  assign issue = !prime_r && !count_r[LAG_COUNT_W-1];
  assign update = issue || prime_r;
  assign lag = count_r[LAG_W-1:0];

  // Position of the output after the pending one, relative to the pending one's window
  assign position_sum = SUM_W'(frac_next_r) + SUM_W'(i_step) + SUM_W'(adjust_r);

  // A forward skip takes its pairs off the count at once
  assign skip_forward = i_skip_valid && !i_skip[SKIP_W-1];
  assign skip_back = i_skip_valid && i_skip[SKIP_W-1];

  always_comb begin
    count_nxt = count_r + LAG_COUNT_W'(pair_valid);
    if (issue) begin
      count_nxt = count_nxt - LAG_COUNT_W'(advance_r);
    end
    if (skip_forward) begin
      count_nxt = count_nxt - LAG_COUNT_W'(i_skip);
    end
  end

  // Adjustments add up until the next accumulator update takes them. A backward skip of K
  // makes each of the next K updates take a further -1.0, which restarts the sum after
  // every update of the run.
  always_comb begin
    adjust_nxt = update ? '0 : adjust_r;
    if (update && (back_left_r != '0)) begin
      adjust_nxt = ONE_BACK;
    end
    if (skip_back) begin
      adjust_nxt = adjust_nxt + ONE_BACK;
    end
    if (i_phase_adj_valid) begin
      adjust_nxt = adjust_nxt + i_phase_adj;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_left_r <= '0;
    end else if (skip_back) begin
      back_left_r <= -i_skip - 1'b1;
    end else if (update && (back_left_r != '0)) begin
      back_left_r <= back_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= LAG_COUNT_W'(-(LAST_PAIR + 1));
      frac_cur_r  <= '0;
      frac_next_r <= '0;
      advance_r   <= '0;
      adjust_r    <= '0;
      prime_r     <= 1'b1;
      valid_r     <= '0;
    end else begin
      count_r  <= count_nxt;
      adjust_r <= adjust_nxt;
      prime_r  <= 1'b0;
      valid_r  <= {valid_r[LATENCY-2:0], issue};
      if (update) begin
        frac_cur_r  <= frac_next_r;
        frac_next_r <= position_sum[FRAC_W-1:0];
        advance_r   <= position_sum[FRAC_W+ADV_W-1:FRAC_W];
      end
    end
  end

  // Window and mu
  // mu is the grid fraction less one half, so the sub-filters are centred between taps
  // 3 and 4.
  assign lead = frac_cur_r[FRAC_W-1];

  always_ff @(posedge i_clk) begin
    mu_r <= {mu_r[MU_DELAY-2:0], {~frac_cur_r[FRAC_W-2], frac_cur_r[FRAC_W-3-:MU_W-1]}};
  end

  // Rails
  jdb_farrow_rail #(
      .LAG_MAX(LAG_MAX),
      .MU_W   (MU_W),
      .GUARD  (GUARD),
      .ACC_W  (ACC_W)
  ) u_rail_re (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pair_valid(pair_valid),
      .i_whole     (pair_whole.re),
      .i_half      (pair_half.re),
      .i_lag       (lag),
      .i_lead      (lead),
      .i_mu3       (mu_r[4]),
      .i_mu2       (mu_r[6]),
      .i_mu1       (mu_r[8]),
      .o_sample    (o_sample.re)
  );

  jdb_farrow_rail #(
      .LAG_MAX(LAG_MAX),
      .MU_W   (MU_W),
      .GUARD  (GUARD),
      .ACC_W  (ACC_W)
  ) u_rail_im (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pair_valid(pair_valid),
      .i_whole     (pair_whole.im),
      .i_half      (pair_half.im),
      .i_lag       (lag),
      .i_lead      (lead),
      .i_mu3       (mu_r[4]),
      .i_mu2       (mu_r[6]),
      .i_mu1       (mu_r[8]),
      .o_sample    (o_sample.im)
  );

  assign o_valid = valid_r[LATENCY-1];

`ifndef SYNTHESIS
  a_lag_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= LAG_COUNT_W'(LAG_MAX));

  a_advance_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update |-> position_sum >= 0 && position_sum < ADV_LIMIT);

  a_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r >= LAG_COUNT_W'(-(LAST_PAIR + 1) - ADV_MAX - (2 ** (SKIP_W - 1) - 1)));

  // A skip waits for the run of the last one, and comes apart from any adjustment
  a_skip_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_skip_valid |-> (back_left_r == '0) && !i_phase_adj_valid && (i_skip != '0));

  a_skip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_skip_valid |-> i_skip != {1'b1, {(SKIP_W - 1) {1'b0}}});
`endif

endmodule
