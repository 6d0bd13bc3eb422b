// One component (re or im) of the smoothed estimate. Two groups of eight taps and the last
// tap on its own give the weighted sum of all 17 products, which waits for the reciprocal of
// the weight sum of the same bin. The sum is then scaled by the reciprocal and rounded to
// the estimate, three cycles after the reciprocal.
module jdb_chest_smooth_lane
  import jdb_chest_pkg::*;
#(
    parameter int ACC_DELAY = 2,
    parameter int SHIFT_W   = 6
) (
    input logic i_clk,

    // Weights and estimates of the taps, in step
    input coef_t                   i_weight[NUM_TAPS],
    input logic signed [EST_W-1:0] i_h     [NUM_TAPS],

    // Reciprocal of the weight sum, in step with the delayed sum
    input logic [RECIP_OUT_W-1:0] i_recip_mant,
    input logic [    SHIFT_W-1:0] i_recip_shift,

    output logic signed [EST_W-1:0] o_est
);

  localparam int SPAN = NUM_TAPS - 1;
  localparam int GROUP_TAPS = 8;
  localparam int PROD_W = COEF_W + EST_W;
  localparam int GROUP_W = PROD_W + $clog2(GROUP_TAPS);
  localparam int GROUP_STAGES = $clog2(GROUP_TAPS) + 1;
  localparam int ACC4_W = GROUP_W + 1;
  localparam int ACC_W = PROD_W + $clog2(NUM_TAPS);
  // Scaling by the reciprocal
  localparam int KEEP = 2;
  localparam int SCALED_W = 22;
  localparam int OUT_SHIFT = RECIP_FRAC + KEEP;
  localparam int EST_PROD_W = SCALED_W + RECIP_OUT_W + 1;
  localparam logic signed [EST_W-1:0] EST_MAX = {1'b0, {(EST_W - 1) {1'b1}}};
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = {1'b0, {(SCALED_W - 1) {1'b1}}};

  coef_t low_weight[GROUP_TAPS];
  coef_t high_weight[GROUP_TAPS];
  logic signed [EST_W-1:0] low_h[GROUP_TAPS];
  logic signed [EST_W-1:0] high_h[GROUP_TAPS];
  logic signed [GROUP_W-1:0] low_sum;
  logic signed [GROUP_W-1:0] high_sum;
  logic signed [PROD_W-1:0] last_r[GROUP_STAGES];
  logic signed [ACC4_W-1:0] acc4_r[2];
  logic signed [ACC_W-1:0] acc_r[ACC_DELAY+1];
  logic signed [SCALED_W-1:0] scaled_r;
  logic [RECIP_OUT_W-1:0] mant_r;
  logic signed [EST_PROD_W-1:0] est_r;

  // Two groups of eight taps
  always_comb begin
    for (int t = 0; t < GROUP_TAPS; t++) begin
      low_weight[t] = i_weight[t];
      low_h[t] = i_h[t];
      high_weight[t] = i_weight[GROUP_TAPS+t];
      high_h[t] = i_h[GROUP_TAPS+t];
    end
  end

  jdb_chest_smooth_taps u_low (
      .i_clk   (i_clk),
      .i_weight(low_weight),
      .i_h     (low_h),
      .o_sum   (low_sum)
  );

  jdb_chest_smooth_taps u_high (
      .i_clk   (i_clk),
      .i_weight(high_weight),
      .i_h     (high_h),
      .o_sum   (high_sum)
  );

  // Last tap, delayed beside the group trees
  always_ff @(posedge i_clk) begin
    last_r[0] <= i_weight[SPAN] * i_h[SPAN];
    for (int s = 1; s < GROUP_STAGES; s++) begin
      last_r[s] <= last_r[s-1];
    end
  end

  // Sum of all taps, then its wait for the reciprocal
  always_ff @(posedge i_clk) begin
    acc4_r[0] <= ACC4_W'(low_sum) + ACC4_W'(high_sum);
    acc4_r[1] <= ACC4_W'(last_r[GROUP_STAGES-1]);
    acc_r[0]  <= ACC_W'(acc4_r[0]) + ACC_W'(acc4_r[1]);
    for (int s = 1; s <= ACC_DELAY; s++) begin
      acc_r[s] <= acc_r[s-1];
    end
  end

  // Scale: acc / S = (acc >> (e - 2)) * mant / 2^19, with e the leading one of S
  always_ff @(posedge i_clk) begin
    scaled_r <= scale_down(acc_r[ACC_DELAY], i_recip_shift);
    mant_r   <= i_recip_mant;
  end

  always_ff @(posedge i_clk) begin
    est_r <= scaled_r * $signed({1'b0, mant_r});
  end

  always_ff @(posedge i_clk) begin
    o_est <= round_out(est_r);
  end

  function automatic logic signed [SCALED_W-1:0] scale_down(input logic signed [ACC_W-1:0] acc,
                                                            input logic [SHIFT_W-1:0] shift);
    logic signed [ACC_W-1:0] shifted;
    shifted = acc >>> (shift - SHIFT_W'(KEEP));
    if (shifted > ACC_W'(SCALED_MAX)) begin
      return SCALED_MAX;
    end else if (shifted < -ACC_W'(SCALED_MAX)) begin
      return -SCALED_MAX;
    end
    return shifted[SCALED_W-1:0];
  endfunction

  function automatic logic signed [EST_W-1:0] round_out(input logic signed [EST_PROD_W-1:0] value);
    logic signed [EST_PROD_W-OUT_SHIFT:0] head;
    head = (EST_PROD_W - OUT_SHIFT + 1)'((value + (EST_PROD_W'(1) <<< (OUT_SHIFT - 1)))
                                         >>> OUT_SHIFT);
    if (head > (EST_PROD_W - OUT_SHIFT + 1)'(EST_MAX)) begin
      return EST_MAX;
    end else if (head < -(EST_PROD_W - OUT_SHIFT + 1)'(EST_MAX)) begin
      return -EST_MAX;
    end
    return head[EST_W-1:0];
  endfunction

  if (NUM_TAPS != 2 * GROUP_TAPS + 1) begin : g_bad_taps
    $error("jdb_chest_smooth_lane: built for two groups of eight taps and one more");
  end

  if (ACC_DELAY < 1) begin : g_bad_delay
    $error("jdb_chest_smooth_lane: the sum must wait at least one cycle");
  end

endmodule
