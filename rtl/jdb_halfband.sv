// Half-band low-pass prefilter at the input rate, ahead of the 2:1 resampler. Each rail is
// its own 119-tap filter (jdb_halfband_rail) whose line shifts only on a valid input, so gaps
// in i_valid are never taken for samples. Here we count the line full after reset, and the
// rails carry the output valid through their own stages.
module jdb_halfband
  import jdb_pkg::*;
  import jdb_halfband_coef_pkg::*;
  import jdb_sample_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_valid,
    input  iq16_t i_sample,
    output logic  o_valid,
    output iq16_t o_sample
);

  localparam int FILL_W = $clog2(HB_TAPS);

  // Datapath format of both rails
  localparam int GUARD = 8;
  localparam int ACC_W = 26;

  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic line_full;
  logic valid_im;

  // Outputs start once the line holds HB_TAPS real samples
  assign line_full = (fill_r == FILL_W'(HB_TAPS - 1));

  always_comb begin
    fill_nxt = fill_r;
    if (i_valid && !line_full) begin
      fill_nxt = fill_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      fill_r <= fill_nxt;
    end
  end

  // Rails
  jdb_halfband_rail #(
      .GUARD(GUARD),
      .ACC_W(ACC_W)
  ) u_rail_re (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_emit  (line_full),
      .i_sample(i_sample.re),
      .o_valid (o_valid),
      .o_sample(o_sample.re)
  );

  jdb_halfband_rail #(
      .GUARD(GUARD),
      .ACC_W(ACC_W)
  ) u_rail_im (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_emit  (line_full),
      .i_sample(i_sample.im),
      .o_valid (valid_im),
      .o_sample(o_sample.im)
  );

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_valid}));

  // Only a full line of real samples makes an output
  a_output_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> line_full);

  a_fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(HB_TAPS - 1));

  a_rails_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_im == o_valid);
`endif

endmodule
