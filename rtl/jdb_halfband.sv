// Half-band low-pass prefilter at the input rate, ahead of the 2:1 resampler. The 119-tap
// line shifts only on a valid input, so gaps in i_valid are never taken for samples. We
// pre-add mirrored taps so that each of the 30 non-zero coefficient pairs costs one multiply,
// take the centre tap of 0.5 as a shift, and sum it all in a registered adder tree.
module jdb_halfband
  import jdb_pkg::*;
  import jdb_halfband_coef_pkg::*;
  import jdb_sample_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  iq16_t i_sample,
    output logic  o_valid,
    output iq16_t o_sample
);

  localparam int RAILS = 2;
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

  // Round to nearest. The extra HB_PAIRS / 2 returns the mean lost by flooring
  // each product to GUARD fraction bits, which would otherwise leave a DC offset.
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (GUARD - 1) + HB_PAIRS / 2);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic line_full;
  logic [LATENCY-1:0] valid_r;
  sample_t [RAILS-1:0] rail_in;
  sample_t [RAILS-1:0] rail_out;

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

  assign rail_in[0] = i_sample.re;
  assign rail_in[1] = i_sample.im;

  // Every array below is packed and indexed by constants only, so synthesis keeps
  // plain flops instead of inferring a many-ported memory.
  for (genvar rail = 0; rail < RAILS; rail++) begin : g_rail
    sample_t [HB_TAPS-1:0] line_r;
    pair_t [HB_PAIRS-1:0] pair_r;
    sample_t centre_r;
    prod_t [HB_PAIRS-1:0] prod_r;
    acc_t centre_term_r;
    acc_t [2*TERMS-1:1] node;
    acc_t [TERMS-1:1] node_r;
    sample_t out_r;

    // Delay line, newest at tap 0
    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        line_r <= {line_r[HB_TAPS-2:0], rail_in[rail]};
      end
    end

    // Pre-add mirrored taps
    always_ff @(posedge i_clk) begin
      for (int pair = 0; pair < HB_PAIRS; pair++) begin
        pair_r[pair] <= PAIR_W'(line_r[CENTRE-2*pair-1]) + PAIR_W'(line_r[CENTRE+2*pair+1]);
      end
      centre_r <= line_r[CENTRE];
    end

    // One multiply per pair
    always_ff @(posedge i_clk) begin
      /* verilator lint_off UNUSEDSIGNAL */  // low product bits dropped
      logic signed [PROD_FULL_W-1:0] full_prod;
      /* verilator lint_on UNUSEDSIGNAL */
      for (int pair = 0; pair < HB_PAIRS; pair++) begin
        full_prod = PROD_FULL_W'(pair_r[pair]) * PROD_FULL_W'(HB_COEF[pair]);
        prod_r[pair] <= full_prod[PROD_FULL_W-1:PROD_SHIFT];
      end
      centre_term_r <= acc_t'(centre_r) <<< (GUARD - 1);
    end

    // Adder tree: node n sums nodes 2n and 2n + 1, leaves from TERMS up
    always_comb begin
      for (int leaf = 0; leaf < TERMS; leaf++) begin
        if (leaf < HB_PAIRS) begin
          node[TERMS+leaf] = acc_t'(prod_r[leaf]);
        end else if (leaf == HB_PAIRS) begin
          node[TERMS+leaf] = centre_term_r;
        end else if (leaf == HB_PAIRS + 1) begin
          node[TERMS+leaf] = ROUND;
        end else begin
          node[TERMS+leaf] = '0;
        end
      end
      node[TERMS-1:1] = node_r;
    end

    always_ff @(posedge i_clk) begin
      for (int index = 1; index < TERMS; index++) begin
        node_r[index] <= node[2*index] + node[2*index+1];
      end
    end

    // Scale and saturate
    always_ff @(posedge i_clk) begin
      out_r <= scale_sample(SCALE_IN_W'(node_r[1]), GUARD);
    end

    assign rail_out[rail] = out_r;
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_sample.re = rail_out[0];
  assign o_sample.im = rail_out[1];

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_valid}));

  // Only a full line of real samples makes an output
  a_output_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> line_full);

  a_fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(HB_TAPS - 1));
`endif

endmodule
