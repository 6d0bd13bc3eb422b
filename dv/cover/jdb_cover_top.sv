// Traffic in the first cycle after resets, and channel resets against the output streams
module jdb_cover_top #(
    parameter int CHANNELS = 1,
    parameter int STATUS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [CHANNELS-1:0] i_chan_rst_n,
    input logic [CHANNELS-1:0] i_reg_chan_rst,
    input logic [CHANNELS-1:0] i_sample_valid,
    input logic [CHANNELS-1:0] i_axis_tvalid,
    input logic [CHANNELS-1:0] i_axis_tready,
    input logic [CHANNELS-1:0] i_axis_tlast,
    input logic [CHANNELS-1:0][STATUS_W-1:0] i_status,
    input logic i_axil_request
);

  logic rst_n_r;
  logic [CHANNELS-1:0] chan_reset;
  logic [CHANNELS-1:0] chan_reset_r;
  logic [CHANNELS-1:0] reset_start;
  logic [CHANNELS-1:0] reset_end;
  logic [CHANNELS-1:0] inside_r;
  logic [CHANNELS-1:0] windowing;

  // Port or register reset of each channel
  assign chan_reset  = ~i_chan_rst_n | i_reg_chan_rst;
  assign reset_start = chan_reset & ~chan_reset_r;
  assign reset_end = ~chan_reset & chan_reset_r;

  // Out of SEARCH the windows run back to back, so a reset cuts a symbol. The state is the
  // top field of each channel's status, and SEARCH is zero.
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_windowing
    assign windowing[ch] = i_status[ch][STATUS_W-1-:3] != 3'd0;
  end

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    chan_reset_r <= chan_reset;
  end

  // Output inside a symbol: a beat taken, its last not yet
  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (!i_rst_n || chan_reset[ch]) begin
        inside_r[ch] <= 1'b0;
      end else if (i_axis_tvalid[ch] && i_axis_tready[ch]) begin
        inside_r[ch] <= !i_axis_tlast[ch];
      end
    end
  end

  c_axil_after_global_reset :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_r && i_axil_request);

  c_sample_after_global_reset :
  cover property (@(posedge i_clk) i_rst_n && !rst_n_r && (|i_sample_valid));

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    c_axil_after_channel_reset :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) reset_end[ch] && i_axil_request);

    c_sample_after_channel_reset :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) reset_end[ch] && i_sample_valid[ch]);

    c_beat_after_channel_reset :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        reset_end[ch] && i_axis_tvalid[ch] && i_axis_tready[ch]);

    c_reset_mid_symbol :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) reset_start[ch] && windowing[ch]);

    c_reset_mid_output_symbol :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) reset_start[ch] && inside_r[ch]);

    if (CHANNELS > 1) begin : g_other
      c_reset_while_other_streams :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
          reset_start[ch] && windowing[ch] && inside_r[1-ch]);
    end
  end

endmodule

bind jdb_rx_top jdb_cover_top #(
    .CHANNELS (NUM_CHANNELS),
    .STATUS_W ($bits(status) / NUM_CHANNELS)
) u_cover_top (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_chan_rst_n   (i_chan_rst_n),
    .i_reg_chan_rst (reg_chan_rst),
    .i_sample_valid (i_sample_valid),
    .i_axis_tvalid  (o_axis_tvalid),
    .i_axis_tready  (i_axis_tready),
    .i_axis_tlast   (o_axis_tlast),
    .i_status       (status),
    .i_axil_request (i_axil_arvalid || i_axil_awvalid || i_axil_wvalid)
);
