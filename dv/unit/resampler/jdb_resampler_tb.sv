// Half-band filter and resampler chained as in a channel, with the half-band output brought out
module jdb_resampler_tb
  import jdb_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  iq16_t              i_sample,
    input  logic        [31:0] i_step,
    input  logic               i_phase_adj_valid,
    input  logic signed [31:0] i_phase_adj,
    input  logic               i_skip_valid,
    input  logic signed [12:0] i_skip,
    output logic               o_hb_valid,
    output iq16_t              o_hb_sample,
    output logic               o_valid,
    output iq16_t              o_sample
);

  jdb_halfband u_halfband (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid & i_rst_n),
      .i_sample(i_sample),
      .o_valid (o_hb_valid),
      .o_sample(o_hb_sample)
  );

  jdb_resampler u_resampler (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (o_hb_valid),
      .i_sample         (o_hb_sample),
      .i_step           (i_step),
      .i_phase_adj_valid(i_phase_adj_valid),
      .i_phase_adj      (i_phase_adj),
      .i_skip_valid     (i_skip_valid),
      .i_skip           (i_skip),
      .o_valid          (o_valid),
      .o_sample         (o_sample)
  );

endmodule
