// One rail (I or Q) of the cubic Farrow interpolator on the grid of whole and half inputs.
// Every complete pair shifts into a short grid line, and the lag and the first fraction bit
// of the position pick the window. The four sub-filters share pre-added and pre-subtracted
// tap pairs, and Horner's rule in mu combines them. A sample leaves twelve cycles after the
// cycle of its lag, and each Horner multiply takes its mu in the cycle that stage is reached.
module jdb_farrow_rail
  import jdb_farrow_coef_pkg::*;
  import jdb_sample_pkg::*;
#(
    parameter  int LAG_MAX = 3,
    parameter  int MU_W    = 16,
    parameter  int GUARD   = 4,
    parameter  int ACC_W   = 23,
    localparam int LAG_W   = $clog2(LAG_MAX + 1)
) (
    input  logic                       i_clk,
    // Only the assertions read the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_pair_valid,
    input  logic signed [SAMPLE_W-1:0] i_whole,
    input  logic signed [SAMPLE_W-1:0] i_half,
    input  logic        [   LAG_W-1:0] i_lag,
    input  logic                       i_lead,
    input  logic signed [    MU_W-1:0] i_mu3,
    input  logic signed [    MU_W-1:0] i_mu2,
    input  logic signed [    MU_W-1:0] i_mu1,
    output logic signed [SAMPLE_W-1:0] o_sample
);

  localparam int HALF = FARROW_TAPS / 2;
  localparam int SUBFILTERS = FARROW_ORDER + 1;
  localparam int CENTRE = HALF - 1;

  // Newest pair a window can need, counted past floor(P)
  localparam int LAST_PAIR = (CENTRE + FARROW_TAPS) / 2;
  localparam int GRID_LEN = 2 * (LAST_PAIR + 2 ** LAG_W - 1);

  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int PROD_FULL_W = PAIR_W + FARROW_COEF_W;
  localparam int PROD_SHIFT = FARROW_COEF_FRAC - GUARD;
  localparam int HORNER_FULL_W = ACC_W + MU_W;
  localparam int V1_DELAY = 3;
  localparam int V0_DELAY = 5;

  // Round to nearest. The extra 2 returns the mean lost by flooring the four v0
  // products, which would otherwise leave a DC offset of an eighth of an LSB.
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (GUARD - 1) + 2);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Every array below is packed and indexed by constants or by the lag mux only, so
  // synthesis keeps plain flops instead of inferring a many-ported memory.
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
    if (i_pair_valid) begin
      line_r <= {line_r[GRID_LEN-3:0], i_whole, i_half};
    end
  end

  // Window
  // The grid line holds the newest pair's half sample first. Window tap j sits
  // 2 lag + 2 LAST_PAIR - CENTRE + 1 - b - j places down it.
  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < FARROW_TAPS; tap++) begin
      window_r[tap] <= line_r[2*int'(i_lag)+2*LAST_PAIR-CENTRE+1-int'(i_lead)-tap];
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

    prod3 = HORNER_FULL_W'(sub_r[3]) * HORNER_FULL_W'(i_mu3);
    scaled3_r <= prod3[MU_W+ACC_W-1:MU_W];
    horner2_r <= scaled3_r + v2_r;

    prod2 = HORNER_FULL_W'(horner2_r) * HORNER_FULL_W'(i_mu2);
    scaled2_r <= prod2[MU_W+ACC_W-1:MU_W];
    horner1_r <= scaled2_r + v1_r[V1_DELAY-1];

    prod1 = HORNER_FULL_W'(horner1_r) * HORNER_FULL_W'(i_mu1);
    scaled1_r <= prod1[MU_W+ACC_W-1:MU_W];
    horner0_r <= scaled1_r + v0_r[V0_DELAY-1];
  end

  // Round and saturate
  always_ff @(posedge i_clk) begin
    out_r <= scale_sample(SCALE_IN_W'(horner0_r + ROUND), GUARD);
  end

  assign o_sample = out_r;

`ifndef SYNTHESIS
  // The window mux and the line enable must never see X
  a_select_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_pair_valid, i_lag, i_lead}
  ));
`endif

endmodule
