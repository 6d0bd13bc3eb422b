// Frequency smoothing of the store, eight bins behind the lead. Each bin takes the centre
// set, a one-sided set chosen by its distance from the segment edge or the nearest hole,
// or its own value when neither side of it reaches the programmed half-width. Holes and bins
// outside the segment get zero weight, and each lane (re and im) divides its weighted sum by
// the weight that remains, so the weights come from the early validity window and meet the
// estimates in the lanes after the reciprocal. A hole whose set keeps too little weight is
// filled instead by linear interpolation between the nearest valid entries of its segment.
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
    output logic     o_est_filled,
    output noise_t   o_noise
);

  localparam int SPAN = NUM_TAPS - 1;
  localparam int LEAD_GAP = UPDATE_STAGES - UPDATE_META_STAGE;
  localparam int SUM_W = COEF_W + $clog2(NUM_TAPS);
  // Reciprocal of the weight sum
  localparam int RECIP_IN_W = 32;
  localparam int RECIP_EXP_W = $clog2(RECIP_IN_W + 1);
  localparam int RECIP_LATENCY = 8;
  // A quarter of unit weight
  localparam logic signed [SUM_W-1:0] WEIGHT_MIN = SUM_W'(1 << (COEF_FRAC - 2));
  // Fill weight per bin of distance, so that a distance of 8 weighs one
  localparam int FILL_SHIFT = COEF_FRAC - 3;
  // Cycle, counted from the window move, in which each result is valid. The lanes take
  // their operands at PROD_AT and have the sum of all taps five cycles later.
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
  localparam int FILL_DELAY = SUM_AT - SEL_AT - 1;

  typedef struct packed {
    p2_beat_t beat;
    sc_info_t info;
    noise_t   noise;
  } centre_t;

  typedef logic signed [SUM_W-1:0] sum_t;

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

  // Fill of a hole from the nearest valid entries
  logic [DIST_W-1:0] near_left;
  logic [DIST_W-1:0] near_right;
  logic near_left_found;
  logic near_right_found;
  logic [FILL_DELAY-1:0][DIST_W-1:0] near_left_r;
  logic [FILL_DELAY-1:0][DIST_W-1:0] near_right_r;
  logic [FILL_DELAY-1:0] near_left_found_r;
  logic [FILL_DELAY-1:0] near_right_found_r;
  logic [FILL_DELAY-1:0] centre_hole_r;
  coef_t [NUM_TAPS-1:0] fill_weight_r;
  sum_t fill_sum_r;
  sum_t fill_sum_2_r;
  logic fill_ready_r;
  logic fill_select;
  logic fill_ok_r;
  sum_t weight_sum;

  // Weights and their sum
  coef_t [NUM_TAPS-1:0] weight_r;
  coef_t [WEIGHT_DELAY-1:0][NUM_TAPS-1:0] weight_pipe_r;
  sum_t [4:0] sum_a_r;
  sum_t [1:0] sum_b_r;
  logic signed [SUM_W-1:0] weight_sum_r;
  logic sum_ok;
  logic [RECIP_LATENCY:1] sum_ok_r;
  logic [RECIP_LATENCY:1] filled_r;

  logic recip_valid;
  logic [RECIP_OUT_W-1:0] recip_mant;
  logic [RECIP_EXP_W-1:0] recip_shift;
  logic recip_zero;

  // Lanes and the centre bin beside them
  coef_t tap_weight[NUM_TAPS];
  logic signed [EST_W-1:0] tap_re[NUM_TAPS];
  logic signed [EST_W-1:0] tap_im[NUM_TAPS];
  logic lead_token_r;
  centre_t [CENTRE_DELAY-1:0] centre_r;
  logic [CENTRE_DELAY-1:0] centre_present_r;
  logic [CENTRE_DELAY-1:0] centre_token_r;
  logic est_ok_r;
  logic est_ok_2_r;
  logic est_filled_r;
  logic est_filled_2_r;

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

  // Nearest valid entry on each side, within the segment and the window
  always_comb begin
    logic run;
    near_left = '0;
    near_left_found = 1'b0;
    run = 1'b1;
    for (int i = 1; i <= EST_HALF_MAX; i++) begin
      run = run && usable[CENTRE_TAP-i];
      if (run && !near_left_found && meta_win_r[SPAN-(CENTRE_TAP-i)].valid) begin
        near_left = DIST_W'(i);
        near_left_found = 1'b1;
      end
    end
    near_right = '0;
    near_right_found = 1'b0;
    run = 1'b1;
    for (int i = 1; i <= EST_HALF_MAX; i++) begin
      run = run && usable[CENTRE_TAP+i];
      if (run && !near_right_found && meta_win_r[SPAN-(CENTRE_TAP+i)].valid) begin
        near_right = DIST_W'(i);
        near_right_found = 1'b1;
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
    if (!i_rst_n) begin
      meta_half_r <= '0;
      meta_bank_r <= 1'b0;
    end else if (i_meta_valid) begin
      meta_half_r <= (i_meta_half > HALF_W'(EST_HALF_MAX)) ? HALF_W'(EST_HALF_MAX) : i_meta_half;
      meta_bank_r <= i_meta_bank;
    end
  end

  assign o_sel_valid = token_r[SEL_AT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sel_half <= '0;
      o_sel_bank <= 1'b0;
      o_sel_distance <= '0;
      o_sel_kind <= SET_NONE;
      mask_r <= '0;
      centre_ok_r <= '0;
    end else begin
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
  end

  // Fill distances wait for the weight sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_left_found_r <= '0;
      near_right_found_r <= '0;
      centre_hole_r <= '0;
      fill_ready_r <= 1'b0;
      fill_ok_r <= 1'b0;
    end else begin
      near_left_found_r[0] <= near_left_found;
      near_right_found_r[0] <= near_right_found;
      centre_hole_r[0] <= usable[CENTRE_TAP] && !meta_win_r[SPAN-CENTRE_TAP].valid;
      for (int s = 1; s < FILL_DELAY; s++) begin
        near_left_found_r[s] <= near_left_found_r[s-1];
        near_right_found_r[s] <= near_right_found_r[s-1];
        centre_hole_r[s] <= centre_hole_r[s-1];
      end
      fill_ready_r <= centre_hole_r[FILL_DELAY-1]
                      && (near_left_found_r[FILL_DELAY-1] || near_right_found_r[FILL_DELAY-1]);
      fill_ok_r <= fill_select;
    end
  end

  always_ff @(posedge i_clk) begin
    near_left_r[0]  <= near_left;
    near_right_r[0] <= near_right;
    for (int s = 1; s < FILL_DELAY; s++) begin
      near_left_r[s]  <= near_left_r[s-1];
      near_right_r[s] <= near_right_r[s-1];
    end
  end

  // Fill weights. Each side weighs the distance to the other, and a lone side weighs one.
  always_ff @(posedge i_clk) begin
    logic [DIST_W-1:0] left_share;
    logic [DIST_W-1:0] right_share;
    left_share  = near_right_found_r[FILL_DELAY-1] ? near_right_r[FILL_DELAY-1] : DIST_W'(1);
    right_share = near_left_found_r[FILL_DELAY-1] ? near_left_r[FILL_DELAY-1] : DIST_W'(1);
    for (int t = 0; t < NUM_TAPS; t++) begin
      fill_weight_r[t] <= '0;
      if (near_left_found_r[FILL_DELAY-1] && t == CENTRE_TAP - int'(near_left_r[FILL_DELAY-1])) begin
        fill_weight_r[t] <= coef_t'(left_share) <<< FILL_SHIFT;
      end
      if (near_right_found_r[FILL_DELAY-1] && t == CENTRE_TAP + int'(near_right_r[FILL_DELAY-1])) begin
        fill_weight_r[t] <= coef_t'(right_share) <<< FILL_SHIFT;
      end
    end
    fill_sum_r <= (SUM_W'(near_left_found_r[FILL_DELAY-1] ? left_share : '0)
                   + SUM_W'(near_right_found_r[FILL_DELAY-1] ? right_share : '0)) <<< FILL_SHIFT;
    fill_sum_2_r <= fill_sum_r;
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
    weight_sum_r <= weight_sum;
  end

  assign weight_sum = sum_b_r[0] + sum_b_r[1];

  // The weight sum's test a cycle early, so that the fill weights replace the set in the
  // last weight stage and the lanes still take their weights straight from flops
  assign fill_select = fill_ready_r && (weight_sum < WEIGHT_MIN);

  // Reciprocal of the weight sum. A hole with too little weight left takes the fill, and
  // any other bin with too little weight has no estimate.
  assign sum_ok = centre_ok_r[SUM_AT-2] && (weight_sum_r >= WEIGHT_MIN);

  jdb_recip #(
      .IN_W (RECIP_IN_W),
      .OUT_W(RECIP_OUT_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(token_r[SUM_AT-1]),
      .i_x    (fill_ok_r ? RECIP_IN_W'(fill_sum_2_r) : (sum_ok ? RECIP_IN_W'(weight_sum_r) : '0)),
      .o_valid(recip_valid),
      .o_mant (recip_mant),
      .o_shift(recip_shift),
      .o_zero (recip_zero)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_ok_r <= '0;
      filled_r <= '0;
    end else begin
      sum_ok_r[1] <= sum_ok || fill_ok_r;
      filled_r[1] <= fill_ok_r;
      for (int s = 2; s <= RECIP_LATENCY; s++) begin
        sum_ok_r[s] <= sum_ok_r[s-1];
        filled_r[s] <= filled_r[s-1];
      end
    end
  end

  // Weights wait for the lead entry of the same beat
  always_ff @(posedge i_clk) begin
    weight_pipe_r[0] <= weight_r;
    for (int s = 1; s < WEIGHT_DELAY - 1; s++) begin
      weight_pipe_r[s] <= weight_pipe_r[s-1];
    end
    weight_pipe_r[WEIGHT_DELAY-1] <= fill_select ? fill_weight_r : weight_pipe_r[WEIGHT_DELAY-2];
  end

  // Lanes, one per component
  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      tap_weight[t] = weight_pipe_r[WEIGHT_DELAY-1][t];
      tap_re[t] = lead_win_r[SPAN-t].h.re;
      tap_im[t] = lead_win_r[SPAN-t].h.im;
    end
  end

  jdb_chest_smooth_lane #(
      .ACC_DELAY(ACC_DELAY),
      .SHIFT_W  (RECIP_EXP_W)
  ) u_lane_re (
      .i_clk        (i_clk),
      .i_weight     (tap_weight),
      .i_h          (tap_re),
      .i_recip_mant (recip_mant),
      .i_recip_shift(recip_shift),
      .o_est        (o_est.re)
  );

  jdb_chest_smooth_lane #(
      .ACC_DELAY(ACC_DELAY),
      .SHIFT_W  (RECIP_EXP_W)
  ) u_lane_im (
      .i_clk        (i_clk),
      .i_weight     (tap_weight),
      .i_h          (tap_im),
      .i_recip_mant (recip_mant),
      .i_recip_shift(recip_shift),
      .o_est        (o_est.im)
  );

  // Centre bin beside the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_token_r <= 1'b0;
    end else begin
      lead_token_r <= i_lead_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    centre_r[0].beat  <= lead_win_r[CENTRE_TAP].beat;
    centre_r[0].info  <= lead_win_r[CENTRE_TAP].info;
    centre_r[0].noise <= lead_win_r[CENTRE_TAP].noise;
    for (int s = 1; s < CENTRE_DELAY; s++) begin
      centre_r[s] <= centre_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      centre_token_r   <= '0;
      centre_present_r <= '0;
    end else begin
      centre_token_r <= {centre_token_r[CENTRE_DELAY-2:0], lead_token_r};
      centre_present_r <= {centre_present_r[CENTRE_DELAY-2:0], lead_win_r[CENTRE_TAP].meta.present};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_ok_r <= 1'b0;
      est_ok_2_r <= 1'b0;
      est_filled_r <= 1'b0;
      est_filled_2_r <= 1'b0;
    end else begin
      est_ok_r <= sum_ok_r[RECIP_LATENCY] && !recip_zero;
      est_ok_2_r <= est_ok_r;
      est_filled_r <= filled_r[RECIP_LATENCY];
      est_filled_2_r <= est_filled_r;
    end
  end

  // Outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      o_est_valid  <= 1'b0;
      o_est_filled <= 1'b0;
    end else begin
      out_valid_r <= centre_token_r[CENTRE_DELAY-1] && centre_present_r[CENTRE_DELAY-1];
      o_est_valid <= centre_token_r[CENTRE_DELAY-1] && centre_present_r[CENTRE_DELAY-1]
                     && est_ok_2_r;
      o_est_filled <= centre_token_r[CENTRE_DELAY-1] && centre_present_r[CENTRE_DELAY-1]
                      && est_ok_2_r && est_filled_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_info <= centre_r[CENTRE_DELAY-1].info;
    o_noise <= centre_r[CENTRE_DELAY-1].noise;
    beat_out_r <= centre_r[CENTRE_DELAY-1].beat;
  end

  always_comb begin
    o_beat = beat_out_r;
    o_beat.valid = out_valid_r;
    o_beat.pad = 1'b0;
  end

  if (WEIGHT_DELAY < 2 || ACC_DELAY < 1 || CENTRE_DELAY < 2 || FILL_DELAY < 1
      || PROD_AT - 1 != SUM_AT) begin : g_bad_delay
    $error("jdb_chest_smooth: pipeline delays out of range");
  end

  // The weight sum is built by hand for 17 taps
  if (NUM_TAPS != 17 || CENTRE_TAP != SPAN / 2) begin : g_bad_taps
    $error("jdb_chest_smooth: the weight sum is built for 17 taps around the centre");
  end

`ifndef SYNTHESIS
  // The reciprocal must meet the sum of the same beat
  a_recip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    centre_token_r[RECIP_AT-PROD_AT] |-> recip_valid);
  // The fill only ever replaces a hole's own set
  a_fill_hole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_ok_r |-> !sum_ok && centre_ok_r[SUM_AT-2]);
  a_meta_lead_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_meta_valid |-> ##LEAD_GAP i_lead_valid);
`endif

endmodule
