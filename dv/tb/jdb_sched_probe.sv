// Admission probe on the shared FFT scheduler, bound into both builds
module jdb_sched_probe
  import jdb_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic       [NUM_CHANNELS-1:0] i_chan_active,
    input logic       [NUM_CHANNELS-1:0] i_frame_ready,
    input logic       [NUM_CHANNELS-1:0] i_bank_avail,
    input frame_tag_t [NUM_CHANNELS-1:0] i_head_tag,
    input logic       [NUM_CHANNELS-1:0] i_rd_start,
    input logic       [       IDX_W-2:0] i_fft_in_count
);

  import "DPI-C" function void jdb_sched_probe_decision(
    input longint cycle,
    input int eligible,
    input int short_frames
  );

  import "DPI-C" function void jdb_sched_probe_start(
    input longint cycle,
    input int channels
  );

  import "DPI-C" function void jdb_sched_probe_reset(
    input longint cycle,
    input int channel
  );

  localparam logic [IDX_W-2:0] DECIDE_POS = (IDX_W - 1)'(FFT_BLOCK - INBUF_RD_LATENCY - 1);

  longint cycle_r;
  logic [NUM_CHANNELS-1:0] active_r;
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] short_frames;

  assign eligible = i_chan_active & i_frame_ready & i_bank_avail;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      short_frames[ch] = (i_head_tag[ch].mode == FFT_4K);
    end
  end

  // A start is reported ahead of a reset seen in the same cycle, because the admission it
  // carries out was decided a cycle earlier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r  <= 0;
      active_r <= '1;
    end else begin
      cycle_r  <= cycle_r + 1;
      active_r <= i_chan_active;

      if (i_rd_start != '0) begin
        jdb_sched_probe_start(cycle_r, int'(i_rd_start));
      end

      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (active_r[ch] && !i_chan_active[ch]) begin
          jdb_sched_probe_reset(cycle_r, ch);
        end
      end

      if (i_fft_in_count == DECIDE_POS) begin
        jdb_sched_probe_decision(cycle_r, int'(eligible), int'(short_frames));
      end
    end
  end

endmodule

bind jdb_fft_sched jdb_sched_probe #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_sched_probe (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_chan_active (i_chan_active),
    .i_frame_ready (i_frame_ready),
    .i_bank_avail  (i_bank_avail),
    .i_head_tag    (i_head_tag),
    .i_rd_start    (o_rd_start),
    .i_fft_in_count(i_fft_in_count)
);
