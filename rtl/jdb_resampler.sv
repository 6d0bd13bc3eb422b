// Cubic Farrow resampler from the 2x input to the OFDM rate, steered by a Q2.30 position.
// Output k interpolates input position P(k) + 3, and every output adds i_step and any pending
// phase adjustment to P. The input first gains a half-sample phase, and the Farrow works on
// the grid of whole and half inputs, so its cubic spans half an input sample. An output
// issues once the pairs under its window are held, and a few spare pairs in the line serve
// outputs that need no new input.
module jdb_resampler
  import jdb_pkg::*;
  import jdb_farrow_coef_pkg::*;
  import jdb_sample_pkg::*;
#(
    parameter int LAG_MAX = 3
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  iq16_t                        i_sample,
    input  logic        [RES_WORD_W-1:0] i_step,
    input  logic                         i_phase_adj_valid,
    input  logic signed [RES_WORD_W-1:0] i_phase_adj,
    output logic                         o_valid,
    output iq16_t                        o_sample
);

  localparam int RAILS = 2;
  localparam int HALF = FARROW_TAPS / 2;
  localparam int SUBFILTERS = FARROW_ORDER + 1;
  localparam int LAG_W = $clog2(LAG_MAX + 1);
  localparam int CENTRE = HALF - 1;

  // Window tap j is grid sample 2 floor(P) + CENTRE + b + j, b the first fraction bit of P,
  // so the newest pair it can need is floor(P) + LAST_PAIR
  localparam int LAST_PAIR = (CENTRE + FARROW_TAPS) / 2;
  localparam int GRID_LEN = 2 * (LAST_PAIR + 2 ** LAG_W - 1);

  // Position: 30 fraction bits, up to ADV_MAX samples advance per output
  localparam int POS_W = RES_WORD_W;
  localparam int FRAC_W = 30;
  localparam int SUM_W = POS_W + 2;
  localparam int ADV_W = 3;
  localparam int ADV_MAX = 4;
  localparam int LAG_COUNT_W = 6;
  localparam logic signed [SUM_W-1:0] ADV_LIMIT = SUM_W'(ADV_MAX + 1) <<< FRAC_W;

  // Datapath widths: GUARD fraction bits below the sample LSB throughout
  localparam int MU_W = 16;
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int GUARD = 4;
  localparam int ACC_W = 23;
  localparam int PROD_FULL_W = PAIR_W + FARROW_COEF_W;
  localparam int PROD_SHIFT = FARROW_COEF_FRAC - GUARD;
  localparam int HORNER_FULL_W = ACC_W + MU_W;
  localparam int LATENCY = 12;
  localparam int MU_DELAY = 9;
  localparam int V1_DELAY = 3;
  localparam int V0_DELAY = 5;

  // Round to nearest. The extra 2 returns the mean lost by flooring the four v0
  // products, which would otherwise leave a DC offset of an eighth of an LSB.
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (GUARD - 1) + 2);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [ACC_W-1:0] acc_t;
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
  logic issue;
  logic update;
  logic [LAG_W-1:0] lag;
  logic signed [SUM_W-1:0] position_sum;
  logic [LATENCY-1:0] valid_r;

  // Half phase
  logic pair_valid;
  iq16_t pair_whole;
  iq16_t pair_half;

  // Shared mu delay and rail ends
  logic lead;
  mu_t [MU_DELAY-1:0] mu_r;
  sample_t [RAILS-1:0] rail_whole;
  sample_t [RAILS-1:0] rail_half;
  sample_t [RAILS-1:0] rail_out;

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

  always_comb begin
    count_nxt = count_r + LAG_COUNT_W'(pair_valid);
    if (issue) begin
      count_nxt = count_nxt - LAG_COUNT_W'(advance_r);
    end
  end

  // Adjustments add up until the next accumulator update takes them
  always_comb begin
    adjust_nxt = update ? '0 : adjust_r;
    if (i_phase_adj_valid) begin
      adjust_nxt = adjust_nxt + i_phase_adj;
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
  // The grid line holds the newest pair's half sample first. Window tap j sits
  // 2 lag + 2 LAST_PAIR - CENTRE + 1 - b - j places down it. mu is the grid fraction less
  // one half, so the sub-filters are centred between taps 3 and 4.
  assign lead = frac_cur_r[FRAC_W-1];

  always_ff @(posedge i_clk) begin
    mu_r <= {mu_r[MU_DELAY-2:0], {~frac_cur_r[FRAC_W-2], frac_cur_r[FRAC_W-3-:MU_W-1]}};
  end

  assign rail_whole[0] = pair_whole.re;
  assign rail_whole[1] = pair_whole.im;
  assign rail_half[0]  = pair_half.re;
  assign rail_half[1]  = pair_half.im;

  // Every array below is packed and indexed by constants or by the lag mux only, so
  // synthesis keeps plain flops instead of inferring a many-ported memory.
  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    sample_t [GRID_LEN-1:0] line_r;
    sample_t [FARROW_TAPS-1:0] window_r;
    pair_t [HALF-1:0] sum_r;
    pair_t [HALF-1:0] diff_r;
    acc_t [SUBFILTERS-1:0][HALF-1:0] prod_r;
    acc_t [SUBFILTERS-1:0][1:0] part_r;
    acc_t [SUBFILTERS-1:0] sub_r;
    acc_t [V0_DELAY-1:0] v0_r;
    acc_t [V1_DELAY-1:0] v1_r;
    acc_t v2_r;
    acc_t scaled3_r;
    acc_t horner2_r;
    acc_t scaled2_r;
    acc_t horner1_r;
    acc_t scaled1_r;
    acc_t horner0_r;
    sample_t out_r;

    // Grid line, newest first
    always_ff @(posedge i_clk) begin
      if (pair_valid) begin
        line_r <= {line_r[GRID_LEN-3:0], rail_whole[rail], rail_half[rail]};
      end
    end

    always_ff @(posedge i_clk) begin
      for (int tap = 0; tap < FARROW_TAPS; tap++) begin
        window_r[tap] <= line_r[2*int'(lag)+2*LAST_PAIR-CENTRE+1-int'(lead)-tap];
      end
    end

    // Pre-add mirrored taps
    always_ff @(posedge i_clk) begin
      for (int pair = 0; pair < HALF; pair++) begin
        sum_r[pair]  <= PAIR_W'(window_r[HALF+pair]) + PAIR_W'(window_r[HALF-1-pair]);
        diff_r[pair] <= PAIR_W'(window_r[HALF+pair]) - PAIR_W'(window_r[HALF-1-pair]);
      end
    end

    // Sub-filter products, even orders on sums and odd orders on differences
    always_ff @(posedge i_clk) begin
      /* verilator lint_off UNUSEDSIGNAL */  // low product bits dropped
      logic signed [PROD_FULL_W-1:0] full_prod;
      /* verilator lint_on UNUSEDSIGNAL */
      for (int order = 0; order < SUBFILTERS; order++) begin
        for (int pair = 0; pair < HALF; pair++) begin
          if (order % 2 == 0) begin
            full_prod = PROD_FULL_W'(sum_r[pair]) * PROD_FULL_W'(FARROW_COEF[order][pair]);
          end else begin
            full_prod = PROD_FULL_W'(diff_r[pair]) * PROD_FULL_W'(FARROW_COEF[order][pair]);
          end
          prod_r[order][pair] <= full_prod[PROD_SHIFT+ACC_W-1:PROD_SHIFT];
        end
      end
    end

    // Sub-filter sums in two levels
    always_ff @(posedge i_clk) begin
      for (int order = 0; order < SUBFILTERS; order++) begin
        part_r[order][0] <= prod_r[order][0] + prod_r[order][1];
        part_r[order][1] <= prod_r[order][2] + prod_r[order][3];
        sub_r[order] <= part_r[order][0] + part_r[order][1];
      end
    end

    // Horner: ((v3 mu + v2) mu + v1) mu + v0, one multiply or one add per stage
    always_ff @(posedge i_clk) begin
      /* verilator lint_off UNUSEDSIGNAL */  // products keep only the bits above mu's fraction
      logic signed [HORNER_FULL_W-1:0] prod3;
      logic signed [HORNER_FULL_W-1:0] prod2;
      logic signed [HORNER_FULL_W-1:0] prod1;
      /* verilator lint_on UNUSEDSIGNAL */
      v2_r <= sub_r[2];
      v1_r <= {v1_r[V1_DELAY-2:0], sub_r[1]};
      v0_r <= {v0_r[V0_DELAY-2:0], sub_r[0]};

      prod3 = HORNER_FULL_W'(sub_r[3]) * HORNER_FULL_W'(mu_r[4]);
      scaled3_r <= prod3[MU_W+ACC_W-1:MU_W];
      horner2_r <= scaled3_r + v2_r;

      prod2 = HORNER_FULL_W'(horner2_r) * HORNER_FULL_W'(mu_r[6]);
      scaled2_r <= prod2[MU_W+ACC_W-1:MU_W];
      horner1_r <= scaled2_r + v1_r[V1_DELAY-1];

      prod1 = HORNER_FULL_W'(horner1_r) * HORNER_FULL_W'(mu_r[8]);
      scaled1_r <= prod1[MU_W+ACC_W-1:MU_W];
      horner0_r <= scaled1_r + v0_r[V0_DELAY-1];
    end

    // Round and saturate
    always_ff @(posedge i_clk) begin
      out_r <= scale_sample(SCALE_IN_W'(horner0_r + ROUND), GUARD);
    end

    assign rail_out[rail] = out_r;
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_sample.re = rail_out[0];
  assign o_sample.im = rail_out[1];

`ifndef SYNTHESIS
  a_lag_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= LAG_COUNT_W'(LAG_MAX));

  a_advance_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update |-> position_sum >= 0 && position_sum < ADV_LIMIT);

  a_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r >= LAG_COUNT_W'(-(LAST_PAIR + 1) - ADV_MAX));
`endif

endmodule
