// RTL ports around the synthesized scheduler, so the unit testbench and its bound
// checkers see the netlist where they expect jdb_fft_sched
module jdb_fft_sched
  import jdb_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_CHANNELS-1:0] i_chan_active,
    input logic [NUM_CHANNELS-1:0] i_frame_ready,
    input frame_tag_t [NUM_CHANNELS-1:0] i_head_tag,
    output logic [NUM_CHANNELS-1:0] o_rd_start,
    input logic [NUM_CHANNELS-1:0] i_rd_valid,
    input iq16_t [NUM_CHANNELS-1:0] i_rd_sample,
    input logic [NUM_CHANNELS-1:0] i_rd_cut,
    input logic [NUM_CHANNELS-1:0] i_bank_avail,
    input logic [IDX_W-2:0] i_fft_in_count,
    output logic o_fft_valid,
    output logic o_fft_first,
    output iq16_t o_fft_sample,
    output frame_tag_t o_fft_tag,
    output logic o_fft_cut
);

  // The netlist is synthesized with the default of two channels
  if (NUM_CHANNELS != 2) begin : g_channels
    $error("the scheduler netlist has two channels");
  end

  jdb_fft_sched_netlist u_netlist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_chan_active (i_chan_active),
      .i_frame_ready (i_frame_ready),
      .i_head_tag    (i_head_tag),
      .o_rd_start    (o_rd_start),
      .i_rd_valid    (i_rd_valid),
      .i_rd_sample   (i_rd_sample),
      .i_rd_cut      (i_rd_cut),
      .i_bank_avail  (i_bank_avail),
      .i_fft_in_count(i_fft_in_count),
      .o_fft_valid   (o_fft_valid),
      .o_fft_first   (o_fft_first),
      .o_fft_sample  (o_fft_sample),
      .o_fft_tag     (o_fft_tag),
      .o_fft_cut     (o_fft_cut)
  );

endmodule
