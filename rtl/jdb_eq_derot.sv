// Pass-2 derotation of every bin. At the start of a pass we capture the symbol's common
// phase, its delay slope and the window backoff, and each bin k is then turned by
// -(phase + delay f / N) + backoff f / N turns, where f = k - N/2. The angle is formed
// from the bin's own index with two narrow multiplies, so gaps and pads in the beat
// stream need no bookkeeping, and a CORDIC does the rotation. The slope wraps modulo
// 8,192 samples with the delay, which changes the angle by whole turns only.
module jdb_eq_derot
  import jdb_pkg::*;
#(
    parameter int ANGLE_W = 20,
    parameter int ITER = 18,
    localparam int ROT_LATENCY = (ITER + 1) / 2 + 2,
    localparam int LATENCY = ROT_LATENCY + 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_p2_start,
    // Only the mode, backoff, phase and delay are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_tag_t i_p2_tag,
    input fit_t i_fit,
    /* verilator lint_on UNUSEDSIGNAL */
    input p2_beat_t i_beat,
    input sc_info_t i_info,
    output p2_beat_t o_beat,
    output sc_info_t o_info
);

  // Angles are held in turns x 2^32, which keeps the Q13.19 slope over an 8K symbol exact
  localparam int ACC_W = $bits(turn32_t);
  localparam int DELAY_FRAC = 19;
  localparam int FREQ_W = IDX_W;
  localparam int LOW_W = 18;
  localparam int HIGH_W = ACC_W - LOW_W;
  localparam int LOW_PROD_W = LOW_W + FREQ_W + 1;
  localparam int BIN_W = $bits(iq18_t) / 2;

  // Half an angle LSB and the one that completes the phase negation
  localparam logic [ACC_W-1:0] OFFSET_ROUND = (ACC_W'(1) << (ACC_W - ANGLE_W - 1)) + ACC_W'(1);

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic pad;
    logic first;
    logic last;
    sc_index_t index;
  } beat_side_t;

  // Per-symbol terms
  acc_t slope_r;
  acc_t offset_r;
  fft_mode_e mode_r;

  // Input stage
  logic valid_in_r;
  beat_side_t side_in_r;
  iq18_t bin_in_r;
  sc_info_t info_in_r;
  logic signed [FREQ_W-1:0] freq;

  // Angle stages
  logic signed [LOW_PROD_W-1:0] low_prod_r;
  logic [HIGH_W-1:0] high_prod_r;
  acc_t offset_s1_r;
  logic [ANGLE_W-1:0] low_sum_r;
  logic [HIGH_W-1:0] high_prod_s2_r;
  logic signed [ANGLE_W-1:0] angle_r;
  iq18_t bin_s1_r;
  iq18_t bin_s2_r;
  iq18_t bin_s3_r;

  // Only the low bits of the high partial product reach the angle
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [HIGH_W+FREQ_W-1:0] high_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  // Side pipe
  logic [LATENCY-2:0] valid_pipe_r;
  beat_side_t [LATENCY-2:0] side_pipe_r;
  sc_info_t [LATENCY-2:0] info_pipe_r;
  logic rot_valid;

  // Capture at pass start
  always_ff @(posedge i_clk) begin
    if (i_p2_start) begin
      slope_r  <= acc_t'({i_p2_tag.backoff, DELAY_FRAC'(0)}) - acc_t'(i_fit.delay);
      offset_r <= acc_t'(~i_fit.phase) + OFFSET_ROUND;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= FFT_4K;
    end else if (i_p2_start) begin
      mode_r <= i_p2_tag.mode;
    end
  end

  // Input register, so a beat in the cycle of i_p2_start already sees the new terms.
  // Pads enter the rotator as zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_in_r <= 1'b0;
    end else begin
      valid_in_r <= i_beat.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    side_in_r <= '{pad: i_beat.pad, first: i_beat.first, last: i_beat.last, index: i_beat.index};
    bin_in_r  <= i_beat.pad ? '0 : i_beat.bin;
    info_in_r <= i_info;
  end

  // Signed frequency, doubled in 4K so both modes share the 8K slope scale
  assign freq = (mode_r == FFT_8K) ? {~side_in_r.index[IDX_W-1], side_in_r.index[IDX_W-2:0]} :
      {~side_in_r.index[IDX_W-2], side_in_r.index[IDX_W-3:0], 1'b0};

  // Stage 1: slope times frequency, split so that each multiply stays narrow
  assign high_prod = $signed(slope_r[ACC_W-1-:HIGH_W]) * freq;

  always_ff @(posedge i_clk) begin
    low_prod_r <= $signed({1'b0, slope_r[LOW_W-1:0]}) * freq;
    high_prod_r <= high_prod[HIGH_W-1:0];
    offset_s1_r <= offset_r;
    bin_s1_r <= bin_in_r;
  end

  // Stage 2: add the phase
  always_ff @(posedge i_clk) begin
    low_sum_r <= ANGLE_W'((offset_s1_r + acc_t'(low_prod_r)) >>> (ACC_W - ANGLE_W));
    high_prod_s2_r <= high_prod_r;
    bin_s2_r <= bin_s1_r;
  end

  // Stage 3: add the upper partial product to the angle bits only
  always_ff @(posedge i_clk) begin
    angle_r  <= low_sum_r + {high_prod_s2_r, (LOW_W - ACC_W + ANGLE_W)'(0)};
    bin_s3_r <= bin_s2_r;
  end

  // Rotator
  jdb_cordic_rot #(
      .WIDTH  (BIN_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (ITER)
  ) u_rotator (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_pipe_r[2]),
      .i_re   (bin_s3_r.re),
      .i_im   (bin_s3_r.im),
      .i_angle(angle_r),
      .o_valid(rot_valid),
      .o_re   (o_beat.bin.re),
      .o_im   (o_beat.bin.im)
  );

  // Beat fields and subcarrier info beside the angle and rotator stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[LATENCY-3:0], valid_in_r};
    end
  end

  always_ff @(posedge i_clk) begin
    side_pipe_r[0] <= side_in_r;
    info_pipe_r[0] <= info_in_r;
    for (int s = 1; s < LATENCY - 1; s++) begin
      side_pipe_r[s] <= side_pipe_r[s-1];
      info_pipe_r[s] <= info_pipe_r[s-1];
    end
  end

  assign o_beat.valid = valid_pipe_r[LATENCY-2];
  assign o_beat.pad = side_pipe_r[LATENCY-2].pad;
  assign o_beat.first = side_pipe_r[LATENCY-2].first;
  assign o_beat.last = side_pipe_r[LATENCY-2].last;
  assign o_beat.index = side_pipe_r[LATENCY-2].index;
  assign o_info = info_pipe_r[LATENCY-2];

`ifndef SYNTHESIS
  a_rotator_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat.valid |-> rot_valid);

  a_pad_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_beat.valid && o_beat.pad |-> o_beat.bin == '0);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beat.valid ##1 i_rst_n [* LATENCY - 1] |=> o_beat.valid);
`endif

endmodule
