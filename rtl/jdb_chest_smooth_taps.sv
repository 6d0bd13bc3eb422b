// Eight weighted taps of one smoothing lane. Each tap multiplies its weight by one component
// of its estimate, and three adder levels, one a stage, sum the eight products. The sum
// comes out four cycles after its operands.
module jdb_chest_smooth_taps
  import jdb_chest_pkg::*;
#(
    localparam int GROUP_TAPS = 8,
    localparam int PROD_W = COEF_W + EST_W,
    localparam int SUM_W = PROD_W + $clog2(GROUP_TAPS)
) (
    input logic i_clk,

    input coef_t                   i_weight[GROUP_TAPS],
    input logic signed [EST_W-1:0] i_h     [GROUP_TAPS],

    output logic signed [SUM_W-1:0] o_sum
);

  localparam int ACC1_W = PROD_W + 1;
  localparam int ACC2_W = PROD_W + 2;

  logic signed [PROD_W-1:0] prod_r[  GROUP_TAPS];
  logic signed [ACC1_W-1:0] acc1_r[GROUP_TAPS/2];
  logic signed [ACC2_W-1:0] acc2_r[GROUP_TAPS/4];

  // Products
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < GROUP_TAPS; t++) begin
      prod_r[t] <= i_weight[t] * i_h[t];
    end
  end

  // Adder tree, each level one bit wider than its inputs
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < GROUP_TAPS / 2; j++) begin
      acc1_r[j] <= ACC1_W'(prod_r[2*j]) + ACC1_W'(prod_r[2*j+1]);
    end
    for (int j = 0; j < GROUP_TAPS / 4; j++) begin
      acc2_r[j] <= ACC2_W'(acc1_r[2*j]) + ACC2_W'(acc1_r[2*j+1]);
    end
    o_sum <= SUM_W'(acc2_r[0]) + SUM_W'(acc2_r[1]);
  end

endmodule
