// Qualifying test and refine scores on the correlator sums. We scale the sums down by their
// window scale to 16 bits and square them, and a lag qualifies where its window is live and
// |P'|^2 clears (threshold R')^2. Each lag also gets a firm flag for |P'|^2 >= 3/8 R'^2, which
// the blind pass asks of every run it times. The selected lag gets three refine scores against
// the energies R' of the newest and Q' of the delayed samples (|P'|^2 - max(R', Q')^2,
// |P'|^2 - R'^2 and |P'|^2 - R' Q') and a strong flag for |P'|^2 >= R'^2 / 2.
module jdb_acq_metric
  import jdb_pkg::*;
#(
    parameter int SUM_W = 26,
    parameter int SUM_SCALE_W = 4,
    parameter int RED_W = 16,
    localparam int SQ_W = 2 * RED_W,
    localparam int LAGS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input fft_mode_e i_lag,
    input logic [15:0] i_threshold,
    input logic i_valid,
    input sample_count_t i_count,
    input logic [LAGS-1:0] i_full,
    input logic [LAGS-1:0] i_live,
    input logic signed [SUM_W-1:0] i_p4_re,
    input logic signed [SUM_W-1:0] i_p4_im,
    input logic signed [SUM_W-1:0] i_p8_re,
    input logic signed [SUM_W-1:0] i_p8_im,
    input logic [SUM_W-1:0] i_energy,
    input logic [SUM_W-1:0] i_energy_old,
    input logic [SUM_SCALE_W-1:0] i_scale,
    output logic o_valid,
    output sample_count_t o_count,
    output logic [LAGS-1:0] o_full,
    output logic [LAGS-1:0] o_live,
    output logic [LAGS-1:0] o_qual,
    output logic [LAGS-1:0] o_firm,
    output logic o_strong,
    output logic signed [SQ_W:0] o_score,
    output logic signed [SQ_W:0] o_newest_score,
    output logic signed [SQ_W:0] o_coh_score,
    output logic signed [SUM_W-1:0] o_p_re,
    output logic signed [SUM_W-1:0] o_p_im,
    output logic [SUM_W-1:0] o_energy,
    output logic [SUM_SCALE_W-1:0] o_scale
);

  localparam int DEPTH = 4;

  // Scale stage
  logic s_valid_r;
  logic signed [RED_W-1:0] s_p4_re_r;
  logic signed [RED_W-1:0] s_p4_im_r;
  logic signed [RED_W-1:0] s_p8_re_r;
  logic signed [RED_W-1:0] s_p8_im_r;
  logic [RED_W-1:0] s_level_r;
  logic [RED_W-1:0] s_old_level_r;
  sample_count_t s_count_r;
  logic [LAGS-1:0] s_full_r;
  logic [LAGS-1:0] s_live_r;
  logic signed [SUM_W-1:0] s_p_re_r;
  logic signed [SUM_W-1:0] s_p_im_r;
  logic [SUM_W-1:0] s_energy_r;
  logic [SUM_SCALE_W-1:0] s_scale_r;

  // Square, sum and compare stages
  logic [DEPTH-1:0] q_valid_r;
  sample_count_t [DEPTH-1:0] q_count_r;
  logic [DEPTH-1:0][LAGS-1:0] q_full_r;
  logic [DEPTH-1:0][LAGS-1:0] q_live_r;
  logic [DEPTH-1:0][SUM_W-1:0] q_p_re_r;
  logic [DEPTH-1:0][SUM_W-1:0] q_p_im_r;
  logic [DEPTH-1:0][SUM_W-1:0] q_energy_r;
  logic [DEPTH-1:0][SUM_SCALE_W-1:0] q_scale_r;
  logic [LAGS-1:0][SQ_W-1:0] q_sq_re_r;
  logic [LAGS-1:0][SQ_W-1:0] q_sq_im_r;
  logic [SQ_W-1:0] q_scaled_r;
  logic [2:0][SQ_W-1:0] q_rsq_r;
  logic [SQ_W-1:0] q_osq_r;
  logic [2:0][SQ_W-1:0] q_cross_r;
  logic [1:0][SQ_W-1:0] q_msq_r;
  logic [LAGS-1:0][SQ_W-1:0] q_psq2_r;
  logic [RED_W-1:0] q_level_r;
  logic [LAGS-1:0][SQ_W-1:0] q_psq3_r;
  logic [SQ_W-1:0] q_tsq_r;
  logic [SQ_W-1:0] q_firm_sq;
  logic [SQ_W-1:0] q_psq_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
      q_valid_r <= '0;
    end else begin
      s_valid_r <= i_valid;
      q_valid_r <= {q_valid_r[DEPTH-2:0], s_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    // Scale
    if (i_valid) begin
      s_p4_re_r <= RED_W'(i_p4_re >>> i_scale);
      s_p4_im_r <= RED_W'(i_p4_im >>> i_scale);
      s_p8_re_r <= RED_W'(i_p8_re >>> i_scale);
      s_p8_im_r <= RED_W'(i_p8_im >>> i_scale);
      s_level_r <= RED_W'(i_energy >> i_scale);
      s_old_level_r <= RED_W'(i_energy_old >> i_scale);
      s_count_r <= i_count;
      s_full_r <= i_full;
      s_live_r <= i_live;
      s_p_re_r <= (i_lag == FFT_8K) ? i_p8_re : i_p4_re;
      s_p_im_r <= (i_lag == FFT_8K) ? i_p8_im : i_p4_im;
      s_energy_r <= i_energy;
      s_scale_r <= i_scale;
    end

    // Square
    if (s_valid_r) begin
      q_sq_re_r[0] <= SQ_W'(SQ_W'(s_p4_re_r) * SQ_W'(s_p4_re_r));
      q_sq_im_r[0] <= SQ_W'(SQ_W'(s_p4_im_r) * SQ_W'(s_p4_im_r));
      q_sq_re_r[1] <= SQ_W'(SQ_W'(s_p8_re_r) * SQ_W'(s_p8_re_r));
      q_sq_im_r[1] <= SQ_W'(SQ_W'(s_p8_im_r) * SQ_W'(s_p8_im_r));
      q_scaled_r <= SQ_W'(i_threshold) * SQ_W'(s_level_r);
      q_rsq_r[0] <= SQ_W'(s_level_r) * SQ_W'(s_level_r);
      q_osq_r <= SQ_W'(s_old_level_r) * SQ_W'(s_old_level_r);
      q_cross_r[0] <= SQ_W'(s_level_r) * SQ_W'(s_old_level_r);
      q_count_r[0] <= s_count_r;
      q_full_r[0] <= s_full_r;
      q_live_r[0] <= s_live_r;
      q_p_re_r[0] <= s_p_re_r;
      q_p_im_r[0] <= s_p_im_r;
      q_energy_r[0] <= s_energy_r;
      q_scale_r[0] <= s_scale_r;
    end

    // Sum of squares
    if (q_valid_r[0]) begin
      for (int g = 0; g < LAGS; g++) begin
        q_psq2_r[g] <= q_sq_re_r[g] + q_sq_im_r[g];
      end
      q_level_r  <= q_scaled_r[SQ_W-1:RED_W];
      q_msq_r[0] <= (q_osq_r > q_rsq_r[0]) ? q_osq_r : q_rsq_r[0];
    end

    // Threshold level squared
    if (q_valid_r[1]) begin
      q_psq3_r <= q_psq2_r;
      q_tsq_r <= SQ_W'(q_level_r) * SQ_W'(q_level_r);
      q_msq_r[1] <= q_msq_r[0];
    end

    // Compare
    if (q_valid_r[2]) begin
      for (int g = 0; g < LAGS; g++) begin
        o_qual[g] <= q_live_r[2][g] && (q_psq3_r[g] >= q_tsq_r);
        o_firm[g] <= q_live_r[2][g] && (q_psq3_r[g] >= q_firm_sq);
      end
      o_score <= (SQ_W + 1)'(q_psq_sel) - (SQ_W + 1)'(q_msq_r[1]);
      o_newest_score <= (SQ_W + 1)'(q_psq_sel) - (SQ_W + 1)'(q_rsq_r[2]);
      o_coh_score <= (SQ_W + 1)'(q_psq_sel) - (SQ_W + 1)'(q_cross_r[2]);
      o_strong <= q_psq_sel >= (q_rsq_r[2] >> 1);
    end

    for (int s = 1; s < 3; s++) begin
      if (q_valid_r[s-1]) begin
        q_rsq_r[s]   <= q_rsq_r[s-1];
        q_cross_r[s] <= q_cross_r[s-1];
      end
    end

    for (int s = 1; s < DEPTH; s++) begin
      if (q_valid_r[s-1]) begin
        q_count_r[s]  <= q_count_r[s-1];
        q_full_r[s]   <= q_full_r[s-1];
        q_live_r[s]   <= q_live_r[s-1];
        q_p_re_r[s]   <= q_p_re_r[s-1];
        q_p_im_r[s]   <= q_p_im_r[s-1];
        q_energy_r[s] <= q_energy_r[s-1];
        q_scale_r[s]  <= q_scale_r[s-1];
      end
    end
  end

  assign q_psq_sel = (i_lag == FFT_8K) ? q_psq3_r[1] : q_psq3_r[0];
  assign q_firm_sq = (q_rsq_r[2] >> 2) + (q_rsq_r[2] >> 3);

  assign o_valid = q_valid_r[DEPTH-1];
  assign o_count = q_count_r[DEPTH-1];
  assign o_full = q_full_r[DEPTH-1];
  assign o_live = q_live_r[DEPTH-1];
  assign o_p_re = q_p_re_r[DEPTH-1];
  assign o_p_im = q_p_im_r[DEPTH-1];
  assign o_energy = q_energy_r[DEPTH-1];
  assign o_scale = q_scale_r[DEPTH-1];

  // The threshold product keeps its upper half
  logic unused_ok;
  assign unused_ok = &{1'b0, q_scaled_r[RED_W-1:0]};

`ifndef SYNTHESIS
  a_scaled_energy_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> ((i_energy >> i_scale) >> RED_W) == '0);

  a_scaled_old_energy_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> ((i_energy_old >> i_scale) >> RED_W) == '0);

  a_qual_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_qual & ~o_live) == '0);
`endif

endmodule
