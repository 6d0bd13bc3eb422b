// Half-sample phase of the half-band output, ahead of the Farrow. Every valid input n
// completes the pair of input m = n - HALF_PAIRS and the point halfway to m + 1, which a
// short symmetric interpolator makes from the inputs on either side. History before the
// first input after reset counts as zero, so pairs start with input 0.
module jdb_half_phase
  import jdb_pkg::*;
  import jdb_farrow_coef_pkg::*;
  import jdb_sample_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  iq16_t i_sample,
    output logic  o_valid,
    output iq16_t o_whole,
    output iq16_t o_half
);

  localparam int RAILS = 2;
  localparam int LINE_LEN = 2 * HALF_PAIRS;
  localparam int FILL_W = $clog2(HALF_PAIRS + 1);
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int GUARD = 8;
  localparam int PROD_FULL_W = PAIR_W + HALF_COEF_W;
  localparam int PROD_SHIFT = HALF_COEF_FRAC - GUARD;
  localparam int PROD_W = PROD_FULL_W - PROD_SHIFT;
  localparam int ACC_W = 26;
  localparam int LATENCY = 6;

  // Round to nearest. The extra HALF_PAIRS / 2 returns the mean lost by flooring
  // each product to GUARD fraction bits.
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (GUARD - 1) + HALF_PAIRS / 2);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  logic [FILL_W-1:0] fill_r;
  logic line_full;
  logic [LATENCY-1:0] valid_r;
  sample_t [RAILS-1:0] rail_in;
  sample_t [RAILS-1:0] rail_whole;
  sample_t [RAILS-1:0] rail_half;

  // Pairs start once HALF_PAIRS inputs lie ahead of input 0
  assign line_full = (fill_r == FILL_W'(HALF_PAIRS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r  <= '0;
      valid_r <= '0;
    end else begin
      if (i_valid && !line_full) begin
        fill_r <= fill_r + 1'b1;
      end
      valid_r <= {valid_r[LATENCY-2:0], i_valid && line_full};
    end
  end

  assign rail_in[0] = i_sample.re;
  assign rail_in[1] = i_sample.im;

  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    sample_t [LINE_LEN-1:0] line_r;
    pair_t [HALF_PAIRS-1:0] pair_r;
    prod_t [HALF_PAIRS-1:0] prod_r;
    acc_t [1:0] part_r;
    acc_t total_r;
    sample_t half_r;
    sample_t [LATENCY-2:0] whole_r;

    // Line, newest first. It is cleared by reset because the first pairs read the
    // zeros ahead of input 0.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        line_r <= '0;
      end else if (i_valid) begin
        line_r <= {line_r[LINE_LEN-2:0], rail_in[rail]};
      end
    end

    // Pre-add inputs m - k and m + 1 + k, and carry input m alongside
    always_ff @(posedge i_clk) begin
      for (int pair = 0; pair < HALF_PAIRS; pair++) begin
        pair_r[pair] <= PAIR_W'(line_r[HALF_PAIRS-1-pair]) + PAIR_W'(line_r[HALF_PAIRS+pair]);
      end
      whole_r <= {whole_r[LATENCY-3:0], line_r[HALF_PAIRS]};
    end

    // Multiply, two adder levels, then round and saturate
    always_ff @(posedge i_clk) begin
      /* verilator lint_off UNUSEDSIGNAL */  // low product bits dropped
      logic signed [PROD_FULL_W-1:0] full_prod;
      /* verilator lint_on UNUSEDSIGNAL */
      for (int pair = 0; pair < HALF_PAIRS; pair++) begin
        full_prod = PROD_FULL_W'(pair_r[pair]) * PROD_FULL_W'(HALF_COEF[pair]);
        prod_r[pair] <= full_prod[PROD_FULL_W-1:PROD_SHIFT];
      end
      part_r[0] <= acc_t'(prod_r[0]) + acc_t'(prod_r[1]);
      part_r[1] <= acc_t'(prod_r[2]) + acc_t'(prod_r[3]);
      total_r <= part_r[0] + part_r[1];
      half_r <= scale_sample(SCALE_IN_W'(total_r + ROUND), GUARD);
    end

    assign rail_whole[rail] = whole_r[LATENCY-2];
    assign rail_half[rail]  = half_r;
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_whole.re = rail_whole[0];
  assign o_whole.im = rail_whole[1];
  assign o_half.re = rail_half[0];
  assign o_half.im = rail_half[1];

  if (HALF_PAIRS != 4) begin : g_bad_size
    $error("jdb_half_phase: the adder tree is built for four pairs");
  end

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_valid}));

  a_output_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> line_full);

  a_fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(HALF_PAIRS));

  // The whole-sample output of input n is input n - HALF_PAIRS, from a history of valid
  // inputs kept apart from the line
  iq16_t [HALF_PAIRS-1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      history_r <= {history_r[HALF_PAIRS-2:0], i_sample};
    end
  end

  a_whole_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && line_full |-> ##LATENCY
                   o_valid && o_whole == $past(
      history_r[HALF_PAIRS-1], LATENCY
  ));
`endif

endmodule
