// One rail (I or Q) of the half-band prefilter. The 119-tap line shifts on every valid input,
// mirrored taps are pre-added so that each of the 30 non-zero coefficient pairs costs one
// multiply, and the centre tap of 0.5 is a shift. A registered adder tree sums it all, and
// the output is rounded and saturated a fixed number of cycles after the sample enters.
module jdb_halfband_rail
  import jdb_halfband_coef_pkg::*;
  import jdb_sample_pkg::*;
#(
    parameter int GUARD = 8,
    parameter int ACC_W = 26
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic                       i_emit,
    input  logic signed [SAMPLE_W-1:0] i_sample,
    output logic                       o_valid,
    output logic signed [SAMPLE_W-1:0] o_sample
);

  localparam int CENTRE = (HB_TAPS - 1) / 2;
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int PROD_FULL_W = PAIR_W + HB_COEF_W;
  localparam int PROD_SHIFT = HB_COEF_FRAC - GUARD;
  localparam int PROD_W = PROD_FULL_W - PROD_SHIFT;
  localparam int TERMS = 2 ** $clog2(HB_PAIRS + 2);
  localparam int TREE_LEVELS = $clog2(TERMS);

  // Round to nearest. The extra HB_PAIRS / 2 returns the mean lost by flooring
  // each product to GUARD fraction bits, which would otherwise leave a DC offset.
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(2 ** (GUARD - 1) + HB_PAIRS / 2);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Every array below is packed and indexed by constants only, so synthesis keeps
  // plain flops instead of inferring a many-ported memory.
  sample_t [HB_TAPS-1:0] line_r;
  pair_t [HB_PAIRS-1:0] pair_r;
  sample_t centre_r;
  prod_t [HB_PAIRS-1:0] prod_r;
  acc_t centre_term_r;
  acc_t [2*TERMS-1:1] node;
  acc_t [TERMS-1:1] node_r;
  sample_t out_r;

  // Output valid, one flag per stage
  logic line_valid_r;
  logic pair_valid_r;
  logic prod_valid_r;
  logic [TREE_LEVELS-1:0] tree_valid_r;
  logic out_valid_r;

  // Delay line, newest at tap 0
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      line_r <= {line_r[HB_TAPS-2:0], i_sample};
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

  assign o_sample = out_r;

  // A sample taken with i_emit leaves the scale stage with o_valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      pair_valid_r <= 1'b0;
      prod_valid_r <= 1'b0;
      tree_valid_r <= '0;
      out_valid_r  <= 1'b0;
    end else begin
      line_valid_r <= i_valid && i_emit;
      pair_valid_r <= line_valid_r;
      prod_valid_r <= pair_valid_r;
      tree_valid_r <= {tree_valid_r[TREE_LEVELS-2:0], prod_valid_r};
      out_valid_r  <= tree_valid_r[TREE_LEVELS-1];
    end
  end

  assign o_valid = out_valid_r;

`ifndef SYNTHESIS
  // An unknown shift enable would smear X along the whole line
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
`endif

endmodule
