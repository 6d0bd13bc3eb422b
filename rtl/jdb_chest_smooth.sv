// Frequency smoothing of the store, eight bins behind the lead. Each bin takes the centre
// set, a one-sided set chosen by its distance from the segment edge or the nearest hole,
// or its own value when neither side of it reaches the programmed half-width. Holes and bins
// outside the segment get zero weight, and the sum is divided by the weight that remains,
// so the weights come from the early validity window and meet the estimates after the
// reciprocal.
module jdb_chest_smooth
  import jdb_pkg::*;
  import jdb_chest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Validity at the lead, six cycles ahead of the entry
    input logic               i_meta_valid,
    input meta_t              i_meta,
    input logic  [HALF_W-1:0] i_meta_half,
    input logic               i_meta_bank,

    // Updated entry at the lead
    input logic  i_lead_valid,
    input lead_t i_lead,

    // Coefficient sets
    output logic                   o_sel_valid,
    output logic                   o_sel_bank,
    output set_kind_e              o_sel_kind,
    output logic      [DIST_W-1:0] o_sel_distance,
    output logic      [HALF_W-1:0] o_sel_half,
    input  coef_t                  i_taps        [NUM_TAPS],

    // Smoothed estimate of the bin EST_HALF_MAX behind the lead
    output p2_beat_t o_beat,
    output sc_info_t o_info,
    output iq18_t    o_est,
    output logic     o_est_valid,
    output noise_t   o_noise
);

  localparam int SPAN = NUM_TAPS - 1;
  localparam int LEAD_GAP = UPDATE_STAGES - UPDATE_META_STAGE;
  // Adder trees, one bit wider per level
  localparam int TREE_LEVELS = $clog2(NUM_TAPS);
  localparam int PROD_W = 2 * COEF_W;
  localparam int ACC1_W = PROD_W + 1;
  localparam int ACC2_W = PROD_W + 2;
  localparam int ACC3_W = PROD_W + 3;
  localparam int ACC4_W = PROD_W + 4;
  localparam int ACC_W = PROD_W + TREE_LEVELS;
  localparam int SUM_W = COEF_W + TREE_LEVELS;
  // Scaling by the reciprocal of the weight sum
  localparam int RECIP_IN_W = 32;
  localparam int RECIP_EXP_W = $clog2(RECIP_IN_W + 1);
  localparam int RECIP_LATENCY = 8;
  localparam int KEEP = 2;
  localparam int SCALED_W = 22;
  localparam int OUT_SHIFT = RECIP_FRAC + KEEP;
  localparam int EST_PROD_W = SCALED_W + RECIP_OUT_W + 1;
  localparam logic signed [EST_W-1:0] EST_MAX = {1'b0, {(EST_W - 1) {1'b1}}};
  localparam logic signed [SCALED_W-1:0] SCALED_MAX = {1'b0, {(SCALED_W - 1) {1'b1}}};
  // A quarter of unit weight
  localparam logic signed [SUM_W-1:0] WEIGHT_MIN = SUM_W'(1 << (COEF_FRAC - 2));
  // Cycle, counted from the window move, in which each result is valid
  localparam int SEL_AT = 2;
  localparam int WEIGHT_AT = 4;
  localparam int SUM_AT = 7;
  localparam int PROD_AT = LEAD_GAP + 2;
  localparam int ACC_AT = PROD_AT + 5;
  localparam int RECIP_AT = SUM_AT + RECIP_LATENCY;
  localparam int OUT_AT = RECIP_AT + 2;
  localparam int WEIGHT_DELAY = PROD_AT - 1 - WEIGHT_AT;
  localparam int ACC_DELAY = RECIP_AT - ACC_AT;
  localparam int CENTRE_DELAY = OUT_AT - PROD_AT + 1;

  typedef struct packed {
    logic present;
    p2_beat_t beat;
    sc_info_t info;
    noise_t noise;
  } centre_t;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC1_W-1:0] acc1_t;
  typedef logic signed [ACC2_W-1:0] acc2_t;
  typedef logic signed [ACC3_W-1:0] acc3_t;
  typedef logic signed [ACC4_W-1:0] acc4_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Validity window, newest at 0
  meta_t [NUM_TAPS-1:0] meta_win_r;
  lead_t [NUM_TAPS-1:0] lead_win_r;

  // Set selection
  logic [NUM_TAPS-1:0] usable;
  logic [NUM_TAPS-1:0] reach;
  logic [DIST_W-1:0] left_run;
  logic [DIST_W-1:0] right_run;
  logic [SUM_AT-1:0] token_r;
  logic [HALF_W-1:0] meta_half_r;
  logic meta_bank_r;
  logic [1:0][NUM_TAPS-1:0] mask_r;
  logic [SUM_AT-1:0] centre_ok_r;

  // Weights and their sum
  coef_t [NUM_TAPS-1:0] weight_r;
  coef_t [WEIGHT_DELAY-1:0][NUM_TAPS-1:0] weight_pipe_r;
  sum_t [4:0] sum_a_r;
  sum_t [1:0] sum_b_r;
  logic signed [SUM_W-1:0] weight_sum_r;
  logic sum_ok;
  logic [RECIP_LATENCY:1] sum_ok_r;

  logic recip_valid;
  logic [RECIP_OUT_W-1:0] recip_mant;
  logic [RECIP_EXP_W-1:0] recip_shift;
  logic recip_zero;

  // Products and their sum
  logic lead_token_r;
  prod_t [NUM_TAPS-1:0] prod_re_r;
  prod_t [NUM_TAPS-1:0] prod_im_r;
  acc1_t [8:0] acc1_re_r;
  acc1_t [8:0] acc1_im_r;
  acc2_t [4:0] acc2_re_r;
  acc2_t [4:0] acc2_im_r;
  acc3_t [2:0] acc3_re_r;
  acc3_t [2:0] acc3_im_r;
  acc4_t [1:0] acc4_re_r;
  acc4_t [1:0] acc4_im_r;
  acc_t [ACC_DELAY:0] acc_re_r;
  acc_t [ACC_DELAY:0] acc_im_r;
  centre_t [CENTRE_DELAY-1:0] centre_r;
  logic [CENTRE_DELAY-1:0] centre_token_r;

  // Scaling by the reciprocal
  logic signed [SCALED_W-1:0] scaled_re_r;
  logic signed [SCALED_W-1:0] scaled_im_r;
  logic [RECIP_OUT_W-1:0] mant_r;
  logic est_ok_r;
  logic est_ok_2_r;
  logic signed [EST_PROD_W-1:0] est_re_r;
  logic signed [EST_PROD_W-1:0] est_im_r;

  // Outputs
  p2_beat_t beat_out_r;
  logic out_valid_r;

  // Windows. A symbol's first beat drops whatever the window still holds.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_TAPS; i++) begin
        meta_win_r[i] <= '0;
      end
    end else if (i_meta_valid) begin
      meta_win_r[0] <= i_meta;
      for (int i = 1; i < NUM_TAPS; i++) begin
        meta_win_r[i] <= meta_win_r[i-1];
        if (i_meta.first) begin
          meta_win_r[i].present <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_TAPS; i++) begin
        lead_win_r[i].meta <= '0;
      end
    end else if (i_lead_valid) begin
      lead_win_r[0] <= i_lead;
      for (int i = 1; i < NUM_TAPS; i++) begin
        lead_win_r[i] <= lead_win_r[i-1];
        if (i_lead.meta.first) begin
          lead_win_r[i].meta.present <= 1'b0;
        end
      end
    end
  end

  // Segment around the centre. Tap t weighs the bin t - CENTRE_TAP from the centre, which
  // sits at window position SPAN - t.
  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      usable[t] = meta_win_r[SPAN-t].present && !meta_win_r[SPAN-t].excluded;
    end
  end

  // Runs that choose the set. Around a valid centre a hole ends the run like an exclusion,
  // because a set renormalized over the taps left is biased on a turning channel. A centre
  // that is itself a hole keeps the runs over the segment and is filled from its neighbours.
  always_comb begin
    logic run;
    for (int t = 0; t < NUM_TAPS; t++) begin
      reach[t] = usable[t] && (meta_win_r[SPAN-t].valid || !meta_win_r[SPAN-CENTRE_TAP].valid);
    end
    left_run = '0;
    run = 1'b1;
    for (int i = 1; i <= EST_HALF_MAX; i++) begin
      run = run && reach[CENTRE_TAP-i];
      if (run) begin
        left_run = DIST_W'(i);
      end
    end
    right_run = '0;
    run = 1'b1;
    for (int i = 1; i <= EST_HALF_MAX; i++) begin
      run = run && reach[CENTRE_TAP+i];
      if (run) begin
        right_run = DIST_W'(i);
      end
    end
  end

  // Beat tokens behind the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r <= '0;
    end else begin
      token_r <= {token_r[SUM_AT-2:0], i_meta_valid};
    end
  end

  // Set choice, registered in the cycle after the window moves
  always_ff @(posedge i_clk) begin
    if (i_meta_valid) begin
      meta_half_r <= (i_meta_half > HALF_W'(EST_HALF_MAX)) ? HALF_W'(EST_HALF_MAX) : i_meta_half;
      meta_bank_r <= i_meta_bank;
    end
  end

  assign o_sel_valid = token_r[SEL_AT-1];

  always_ff @(posedge i_clk) begin
    o_sel_half <= meta_half_r;
    o_sel_bank <= meta_bank_r;
    o_sel_distance <= '0;
    if (!usable[CENTRE_TAP]) begin
      o_sel_kind <= SET_NONE;
    end else if (meta_half_r == '0) begin
      o_sel_kind <= SET_BYPASS;
    end else if (HALF_W'(left_run) >= meta_half_r && HALF_W'(right_run) >= meta_half_r) begin
      o_sel_kind <= SET_CENTRE;
    end else if (HALF_W'(right_run) >= meta_half_r) begin
      o_sel_kind <= SET_LEFT;
      o_sel_distance <= left_run;
    end else if (HALF_W'(left_run) >= meta_half_r) begin
      o_sel_kind <= SET_RIGHT;
      o_sel_distance <= right_run;
    end else begin
      o_sel_kind <= SET_BYPASS;
    end
    for (int t = 0; t < NUM_TAPS; t++) begin
      mask_r[0][t] <= usable[t] && meta_win_r[SPAN-t].valid;
    end
    mask_r[1]   <= mask_r[0];
    centre_ok_r <= {centre_ok_r[SUM_AT-2:0], usable[CENTRE_TAP]};
  end

  // Weights
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      weight_r[t] <= mask_r[1][t] ? i_taps[t] : '0;
    end
  end

  // Weight sum, two adder levels per stage on these narrow words
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < 4; g++) begin
      sum_a_r[g] <= SUM_W'(weight_r[4*g]) + SUM_W'(weight_r[4*g+1])
                  + SUM_W'(weight_r[4*g+2]) + SUM_W'(weight_r[4*g+3]);
    end
    sum_a_r[4]   <= SUM_W'(weight_r[SPAN]);
    sum_b_r[0]   <= sum_a_r[0] + sum_a_r[1] + sum_a_r[2];
    sum_b_r[1]   <= sum_a_r[3] + sum_a_r[4];
    weight_sum_r <= sum_b_r[0] + sum_b_r[1];
  end

  // Reciprocal of the weight sum. Too little weight left means no estimate.
  assign sum_ok = centre_ok_r[SUM_AT-2] && (weight_sum_r >= WEIGHT_MIN);

  jdb_recip #(
      .IN_W (RECIP_IN_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(token_r[SUM_AT-1]),
      .i_x    (sum_ok ? RECIP_IN_W'(weight_sum_r) : '0),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    sum_ok_r[1] <= sum_ok;
    for (int s = 2; s <= RECIP_LATENCY; s++) begin
      sum_ok_r[s] <= sum_ok_r[s-1];
    end
  end

  // Weights wait for the lead entry of the same beat
  always_ff @(posedge i_clk) begin
    weight_pipe_r[0] <= weight_r;
    for (int s = 1; s < WEIGHT_DELAY; s++) begin
      weight_pipe_r[s] <= weight_pipe_r[s-1];
    end
  end

  // Products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_token_r <= 1'b0;
    end else begin
      lead_token_r <= i_lead_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      prod_re_r[t] <= weight_pipe_r[WEIGHT_DELAY-1][t] * lead_win_r[SPAN-t].h.re;
      prod_im_r[t] <= weight_pipe_r[WEIGHT_DELAY-1][t] * lead_win_r[SPAN-t].h.im;
    end
    centre_r[0].present <= lead_win_r[CENTRE_TAP].meta.present;
    centre_r[0].beat <= lead_win_r[CENTRE_TAP].beat;
    centre_r[0].info <= lead_win_r[CENTRE_TAP].info;
    centre_r[0].noise <= lead_win_r[CENTRE_TAP].noise;
  end

  // Sum of products, one adder level per stage, each level one bit wider than its inputs
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 8; j++) begin
      acc1_re_r[j] <= ACC1_W'(prod_re_r[2*j]) + ACC1_W'(prod_re_r[2*j+1]);
      acc1_im_r[j] <= ACC1_W'(prod_im_r[2*j]) + ACC1_W'(prod_im_r[2*j+1]);
    end
    acc1_re_r[8] <= ACC1_W'(prod_re_r[SPAN]);
    acc1_im_r[8] <= ACC1_W'(prod_im_r[SPAN]);
    for (int j = 0; j < 4; j++) begin
      acc2_re_r[j] <= ACC2_W'(acc1_re_r[2*j]) + ACC2_W'(acc1_re_r[2*j+1]);
      acc2_im_r[j] <= ACC2_W'(acc1_im_r[2*j]) + ACC2_W'(acc1_im_r[2*j+1]);
    end
    acc2_re_r[4] <= ACC2_W'(acc1_re_r[8]);
    acc2_im_r[4] <= ACC2_W'(acc1_im_r[8]);
    for (int j = 0; j < 2; j++) begin
      acc3_re_r[j] <= ACC3_W'(acc2_re_r[2*j]) + ACC3_W'(acc2_re_r[2*j+1]);
      acc3_im_r[j] <= ACC3_W'(acc2_im_r[2*j]) + ACC3_W'(acc2_im_r[2*j+1]);
    end
    acc3_re_r[2] <= ACC3_W'(acc2_re_r[4]);
    acc3_im_r[2] <= ACC3_W'(acc2_im_r[4]);
    acc4_re_r[0] <= ACC4_W'(acc3_re_r[0]) + ACC4_W'(acc3_re_r[1]);
    acc4_im_r[0] <= ACC4_W'(acc3_im_r[0]) + ACC4_W'(acc3_im_r[1]);
    acc4_re_r[1] <= ACC4_W'(acc3_re_r[2]);
    acc4_im_r[1] <= ACC4_W'(acc3_im_r[2]);
    acc_re_r[0]  <= ACC_W'(acc4_re_r[0]) + ACC_W'(acc4_re_r[1]);
    acc_im_r[0]  <= ACC_W'(acc4_im_r[0]) + ACC_W'(acc4_im_r[1]);
    for (int s = 1; s <= ACC_DELAY; s++) begin
      acc_re_r[s] <= acc_re_r[s-1];
      acc_im_r[s] <= acc_im_r[s-1];
    end
    for (int s = 1; s < CENTRE_DELAY; s++) begin
      centre_r[s] <= centre_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      centre_token_r <= '0;
    end else begin
      centre_token_r <= {centre_token_r[CENTRE_DELAY-2:0], lead_token_r};
    end
  end

  // Scale: acc / S = (acc >> (e - 2)) * mant / 2^19, with e the leading one of S
  always_ff @(posedge i_clk) begin
    scaled_re_r <= scale_down(acc_re_r[ACC_DELAY], recip_shift);
    scaled_im_r <= scale_down(acc_im_r[ACC_DELAY], recip_shift);
    mant_r <= recip_mant;
    est_ok_r <= sum_ok_r[RECIP_LATENCY] && !recip_zero;
  end

  always_ff @(posedge i_clk) begin
    est_re_r   <= scaled_re_r * $signed({1'b0, mant_r});
    est_im_r   <= scaled_im_r * $signed({1'b0, mant_r});
    est_ok_2_r <= est_ok_r;
  end

  // Outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      o_est_valid <= 1'b0;
    end else begin
      out_valid_r <= centre_token_r[CENTRE_DELAY-1] && centre_r[CENTRE_DELAY-1].present;
      o_est_valid <= centre_token_r[CENTRE_DELAY-1] && centre_r[CENTRE_DELAY-1].present
                     && est_ok_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_est.re <= round_out(est_re_r);
    o_est.im <= round_out(est_im_r);
    o_info <= centre_r[CENTRE_DELAY-1].info;
    o_noise <= centre_r[CENTRE_DELAY-1].noise;
    beat_out_r <= centre_r[CENTRE_DELAY-1].beat;
  end

  always_comb begin
    o_beat = beat_out_r;
    o_beat.valid = out_valid_r;
    o_beat.pad = 1'b0;
  end

  function automatic logic signed [SCALED_W-1:0] scale_down(input logic signed [ACC_W-1:0] acc,
                                                            input logic [RECIP_EXP_W-1:0] shift);
    logic signed [ACC_W-1:0] shifted;
    shifted = acc >>> (shift - RECIP_EXP_W'(KEEP));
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

  if (WEIGHT_DELAY < 1 || ACC_DELAY < 1 || CENTRE_DELAY < 2) begin : g_bad_delay
    $error("jdb_chest_smooth: pipeline delays out of range");
  end

  // The weight and product adder trees are built by hand for 17 taps
  if (NUM_TAPS != 17 || CENTRE_TAP != SPAN / 2) begin : g_bad_taps
    $error("jdb_chest_smooth: the adder trees are built for 17 taps around the centre");
  end

`ifndef SYNTHESIS
  // The reciprocal must meet the sum of the same beat
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    centre_token_r[RECIP_AT-PROD_AT] |-> recip_valid);
  a_meta_lead_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_meta_valid |-> ##LEAD_GAP i_lead_valid);
`endif

endmodule
