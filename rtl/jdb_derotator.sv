// Carrier derotator: an NCO phase accumulator and a CORDIC rotator at the OFDM sample
// rate. Each valid sample is turned by minus the phase accumulated before it, and the
// phase then advances by the frequency word and any one-off phase adjustment. The
// NCO generation counts frequency steps and travels down the pipe with each sample.
module jdb_derotator
  import jdb_pkg::*;
#(
    parameter int ANGLE_W = 20,
    parameter int ITER = 18,
    localparam int ROT_LATENCY = (ITER + 1) / 2 + 2,
    localparam int LATENCY = ROT_LATENCY + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input iq16_t i_sample,
    input turn32_t i_freq,
    input logic i_freq_step,
    input logic i_phase_adj_valid,
    input turn32_t i_phase_adj,
    output logic o_valid,
    output iq16_t o_sample,
    output logic [GEN_W-1:0] o_nco_gen
);

  localparam int SAMPLE_W = 16;
  localparam int PHASE_W = 32;

  // Start half an angle LSB up so that taking the top bits rounds to nearest
  localparam turn32_t PHASE_RESET = turn32_t'(1) <<< (PHASE_W - ANGLE_W - 1);

  turn32_t phase_neg_r;
  turn32_t freq_term;
  turn32_t adj_term;
  logic [GEN_W-1:0] gen_r;

  logic valid_r;
  iq16_t sample_r;
  logic signed [ANGLE_W-1:0] angle_r;

  logic [ROT_LATENCY-1:0] valid_pipe_r;
  logic [ROT_LATENCY:0][GEN_W-1:0] gen_pipe_r;
  logic rot_valid;

  // NCO, kept as minus the phase so the rotator turns by its own angle input
  assign freq_term = i_valid ? i_freq : '0;
  assign adj_term  = i_phase_adj_valid ? i_phase_adj : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_neg_r <= PHASE_RESET;
      gen_r <= '0;
      valid_r <= 1'b0;
    end else begin
      phase_neg_r <= phase_neg_r - freq_term - adj_term;
      gen_r <= gen_r + GEN_W'(i_freq_step);
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sample_r <= i_sample;
      angle_r  <= phase_neg_r[PHASE_W-1-:ANGLE_W];
    end
  end

  // Rotator
  jdb_cordic_rot #(
      .WIDTH  (SAMPLE_W),
      .ANGLE_W(ANGLE_W),
      .ITER   (ITER)
  ) u_rotator (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r),
      .i_re   (sample_r.re),
      .i_im   (sample_r.im),
      .i_angle(angle_r),
      .o_valid(rot_valid),
      .o_re   (o_sample.re),
      .o_im   (o_sample.im)
  );

  // Valid and generation beside the rotator
  // The generation shifts every cycle, not with the samples, so o_nco_gen shows the
  // generation in force LATENCY cycles before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe_r <= '0;
      gen_pipe_r   <= '0;
    end else begin
      valid_pipe_r <= {valid_pipe_r[ROT_LATENCY-2:0], valid_r};
      gen_pipe_r   <= {gen_pipe_r[ROT_LATENCY-1:0], gen_r};
    end
  end

  assign o_valid   = valid_pipe_r[ROT_LATENCY-1];
  assign o_nco_gen = gen_pipe_r[ROT_LATENCY];

`ifndef SYNTHESIS
  a_rotator_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == rot_valid);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid ##1 i_rst_n [* LATENCY - 1] |=> o_valid);
`endif

endmodule
