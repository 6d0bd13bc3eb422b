// Per-channel events and a beat held across a channel reset
module jdb_cover_channel (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_reset,
    input logic i_axis_tvalid,
    input logic i_axis_tready,
    input logic i_window_drop,
    input logic i_frame_cut
);

  logic chan_reset_r;

  always_ff @(posedge i_clk) begin
    chan_reset_r <= i_chan_reset;
  end

  c_beat_held_over_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chan_reset && !chan_reset_r && i_axis_tvalid && !i_axis_tready);

  c_window_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_window_drop);

  c_frame_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_cut);

endmodule

bind jdb_channel jdb_cover_channel u_cover_channel (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_chan_reset  (!i_chan_rst_n || i_reg_chan_rst),
    .i_axis_tvalid (o_axis_tvalid),
    .i_axis_tready (i_axis_tready),
    .i_window_drop (o_events.window_drop),
    .i_frame_cut   (o_events.frame_cut)
);
