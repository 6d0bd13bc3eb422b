// Checkers bound into the units under test
bind jdb_fifo jdb_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .o_ready(o_ready),
    .i_data (i_data),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_data (o_data),
    .o_count(o_count)
);

bind jdb_fft_sched jdb_fft_sched_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_sched_sva (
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
