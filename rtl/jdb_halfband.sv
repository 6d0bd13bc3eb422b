// Half-band low-pass prefilter at the input rate, ahead of the 2:1 resampler.
// A 119-tap delay line shifts once per valid input, so gaps in i_valid are never samples.
// Mirrored taps are pre-added, each of the 30 non-zero coefficient pairs takes one multiply,
// and the centre tap of 0.5 is a shift. The products, the centre term and the rounding
// constant go through a five-level registered adder tree.
module jdb_halfband
  import jdb_pkg::*;
  import jdb_halfband_coef_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  iq16_t i_sample,
    output logic  o_valid,
    output iq16_t o_sample
);

  localparam int RAILS = 2;
  localparam int SAMPLE_W = 16;
  localparam int CENTRE = (HB_TAPS - 1) / 2;
  localparam int FILL_W = $clog2(HB_TAPS);
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int GUARD = 8;
  localparam int PROD_FULL_W = PAIR_W + HB_COEF_W;
  localparam int PROD_SHIFT = HB_COEF_FRAC - GUARD;
  localparam int PROD_W = PROD_FULL_W - PROD_SHIFT;
  localparam int TERMS = 2 ** $clog2(HB_PAIRS + 2);
  localparam int TREE_LEVELS = $clog2(TERMS);
  localparam int ACC_W = 26;
  localparam int LATENCY = TREE_LEVELS + 4;
  localparam logic signed [SAMPLE_W-1:0] SAT_HI = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAT_LO = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Round to nearest. The extra HB_PAIRS / 2 returns the mean lost by flooring
  // each product to GUARD fraction bits, which would otherwise leave a DC offset.
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (GUARD - 1) + HB_PAIRS / 2);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Delay line and fill count
  sample_t line_r[RAILS][HB_TAPS];
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic line_full;
  logic [LATENCY-1:0] valid_r;

  // Pre-add, multiply and tree
  logic signed [PAIR_W-1:0] pair_r[RAILS][HB_PAIRS];
  sample_t centre_r[RAILS];
  logic signed [PROD_W-1:0] prod_r[RAILS][HB_PAIRS];
  acc_t centre_term_r[RAILS];
  acc_t node[RAILS][1:2*TERMS-1];
  acc_t node_r[RAILS][1:TERMS-1];

  // Output
  logic signed [ACC_W-GUARD-1:0] scaled[RAILS];
  sample_t out_r[RAILS];

  // Delay line
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      line_r[0][0] <= i_sample.re;
      line_r[1][0] <= i_sample.im;
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int tap = 1; tap < HB_TAPS; tap++) begin
          line_r[rail][tap] <= line_r[rail][tap-1];
        end
      end
    end
  end

  // Outputs start once the line holds HB_TAPS real samples
  assign line_full = (fill_r == FILL_W'(HB_TAPS - 1));

  always_comb begin
    fill_nxt = fill_r;
    if (i_valid && !line_full) begin
      fill_nxt = fill_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r  <= '0;
      valid_r <= '0;
    end else begin
      fill_r  <= fill_nxt;
      valid_r <= {valid_r[LATENCY-2:0], i_valid & line_full};
    end
  end

  // Pre-add mirrored taps
  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int pair = 0; pair < HB_PAIRS; pair++) begin
        pair_r[rail][pair] <= PAIR_W'(line_r[rail][CENTRE-2*pair-1])
            + PAIR_W'(line_r[rail][CENTRE+2*pair+1]);
      end
      centre_r[rail] <= line_r[rail][CENTRE];
    end
  end

  // One multiply per pair
  always_ff @(posedge i_clk) begin
    /* verilator lint_off UNUSEDSIGNAL */  // low product bits are dropped by design
    logic signed [PROD_FULL_W-1:0] full_prod;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int pair = 0; pair < HB_PAIRS; pair++) begin
        full_prod = PROD_FULL_W'(pair_r[rail][pair]) * PROD_FULL_W'(HB_COEF[pair]);
        prod_r[rail][pair] <= full_prod[PROD_FULL_W-1:PROD_SHIFT];
      end
      centre_term_r[rail] <= acc_t'(centre_r[rail]) <<< (GUARD - 1);
    end
  end

  // Adder tree: node n sums nodes 2n and 2n + 1, leaves from TERMS up
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int leaf = 0; leaf < TERMS; leaf++) begin
        if (leaf < HB_PAIRS) begin
          node[rail][TERMS+leaf] = acc_t'(prod_r[rail][leaf]);
        end else if (leaf == HB_PAIRS) begin
          node[rail][TERMS+leaf] = centre_term_r[rail];
        end else if (leaf == HB_PAIRS + 1) begin
          node[rail][TERMS+leaf] = ROUND;
        end else begin
          node[rail][TERMS+leaf] = '0;
        end
      end
      for (int index = 1; index < TERMS; index++) begin
        node[rail][index] = node_r[rail][index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int index = 1; index < TERMS; index++) begin
        node_r[rail][index] <= node[rail][2*index] + node[rail][2*index+1];
      end
    end
  end

  // Scale and saturate
  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      scaled[rail] = node_r[rail][1][ACC_W-1:GUARD];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      if (scaled[rail] > (ACC_W - GUARD)'(SAT_HI)) begin
        out_r[rail] <= SAT_HI;
      end else if (scaled[rail] < (ACC_W - GUARD)'(SAT_LO)) begin
        out_r[rail] <= SAT_LO;
      end else begin
        out_r[rail] <= scaled[rail][SAMPLE_W-1:0];
      end
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_sample.re = out_r[0];
  assign o_sample.im = out_r[1];

`ifndef SYNTHESIS
  fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(HB_TAPS - 1));

  output_follows_full_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid && line_full, LATENCY
  ));
`endif

endmodule
