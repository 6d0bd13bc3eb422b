// Formal harness for jdb_out: the stream register through a channel reset
module jdb_out_formal
  import jdb_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_chan_rst_n,
    input logic     i_valid,
    input eq_beat_t i_beat,
    input logic     i_axis_tready
);

  localparam int OWED_W = 9;

  logic space_ok;
  logic axis_tvalid;
  logic [63:0] axis_tdata;
  logic axis_tlast;
  logic [15:0] axis_tuser;
  logic symbol_out;

  jdb_out u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chan_rst_n (i_chan_rst_n),
      .i_valid      (i_valid),
      .i_beat       (i_beat),
      .o_space_ok   (space_ok),
      .o_axis_tvalid(axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (axis_tdata),
      .o_axis_tlast (axis_tlast),
      .o_axis_tuser (axis_tuser),
      .o_symbol_out (symbol_out)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // The equalizer never pushes into a full store
  always_comb begin
    if (i_rst_n && i_chan_rst_n && i_valid) begin
      assume (u_dut.count_r < 8'(OUT_FIFO_DEPTH) || u_dut.read_go);
    end
  end

  // Previous cycle
  logic checked_r;
  logic chan_rst_n_r;
  logic tvalid_r;
  logic tready_r;
  logic [63:0] tdata_r;
  logic tlast_r;
  logic [15:0] tuser_r;
  logic offer_new;

  always_ff @(posedge i_clk) begin
    checked_r <= started_r && i_rst_n;
    chan_rst_n_r <= i_chan_rst_n;
    tvalid_r <= axis_tvalid;
    tready_r <= i_axis_tready;
    tdata_r <= axis_tdata;
    tlast_r <= axis_tlast;
    tuser_r <= axis_tuser;
  end

  assign offer_new = axis_tvalid && (!tvalid_r || tready_r);

  // Beats pushed since the last channel reset and not yet offered
  logic [OWED_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_chan_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(i_valid) - OWED_W'(checked_r && offer_new);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (checked_r && i_rst_n) begin
      assert (!(tvalid_r && !tready_r) || axis_tvalid);
      assert (!(tvalid_r && !tready_r) || axis_tdata == tdata_r);
      assert (!(tvalid_r && !tready_r) || axis_tlast == tlast_r);
      assert (!(tvalid_r && !tready_r) || axis_tuser == tuser_r);
      assert (chan_rst_n_r || !offer_new);
      assert (!offer_new || owed_r != '0);
    end
  end

endmodule
