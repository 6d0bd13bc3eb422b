// One radix-2 delay-feedback stage of the FFT, for stages 1 to 12. During the first half of
// each sub-block we park the input in the delay line and send out the differences left there
// by the previous sub-block, and during the second half we send out sums and park the
// differences. Even stages close a radix-2^2 pair and turn the last quarter of each pair
// block by -j on the way in. Results are halved as the frame's schedule asks, then rounded
// and saturated.
module jdb_fft_stage
  import jdb_pkg::*;
  import jdb_fft_pkg::*;
#(
    parameter int STAGE = 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  fft_sample_t i_data,
    input  block_pos_t  i_pos,
    input  fft_block_t  i_block,
    output fft_sample_t o_data,
    output block_pos_t  o_pos,
    output fft_block_t  o_block
);

  localparam int LOG2_DELAY = FFT_LOG2_BLOCK - STAGE;
  localparam int DELAY = 2 ** LOG2_DELAY;
  localparam bit PAIR_SECOND = (STAGE % 2 == 0);
  localparam block_pos_t OUT_START = block_pos_t'(DELAY);
  localparam block_pos_t POS_LAG = block_pos_t'(DELAY + 1);

  logic phase;
  logic rotate;
  fft_wide_t held;
  fft_wide_t feed;
  fft_wide_t bfly;
  logic signed [FFT_DATA_W-1:0] held_re;
  logic signed [FFT_DATA_W-1:0] held_im;
  logic signed [FFT_DATA_W-1:0] in_re;
  logic signed [FFT_DATA_W-1:0] in_im;
  logic signed [FFT_WIDE_W-1:0] add_re;
  logic signed [FFT_WIDE_W-1:0] sub_re;
  logic signed [FFT_WIDE_W-1:0] add_im;
  logic signed [FFT_WIDE_W-1:0] sub_im;
  logic pair_sat;
  fft_wide_t bfly_r;
  fft_block_t bfly_block_r;
  fft_round_t round_re;
  fft_round_t round_im;
  fft_sample_t out_r;
  block_pos_t out_pos_r;
  fft_block_t out_block_r;

  // Sub-block phase and the -j turn
  assign phase = i_pos[LOG2_DELAY];

  if (PAIR_SECOND) begin : g_turn
    assign rotate = phase && i_pos[LOG2_DELAY+1];
  end else begin : g_no_turn
    assign rotate = 1'b0;
  end

  // Butterfly. In the second half the delay line holds inputs of the first half, which
  // never exceed the datapath width, so only their low bits take part.
  assign held_re = held.re[FFT_DATA_W-1:0];
  assign held_im = held.im[FFT_DATA_W-1:0];
  assign in_re = rotate ? i_data.value.im : i_data.value.re;
  assign in_im = rotate ? i_data.value.re : i_data.value.im;
  assign add_re = FFT_WIDE_W'(held_re) + FFT_WIDE_W'(in_re);
  assign sub_re = FFT_WIDE_W'(held_re) - FFT_WIDE_W'(in_re);
  assign add_im = FFT_WIDE_W'(held_im) + FFT_WIDE_W'(in_im);
  assign sub_im = FFT_WIDE_W'(held_im) - FFT_WIDE_W'(in_im);
  assign pair_sat = held.sat || i_data.sat;

  always_comb begin
    if (phase) begin
      feed.sat = pair_sat;
      feed.re  = sub_re;
      feed.im  = rotate ? add_im : sub_im;
      bfly.sat = pair_sat;
      bfly.re  = add_re;
      bfly.im  = rotate ? sub_im : add_im;
    end else begin
      feed.sat = i_data.sat;
      feed.re = FFT_WIDE_W'(i_data.value.re);
      feed.im = FFT_WIDE_W'(i_data.value.im);
      bfly = held;
    end
  end

  jdb_fft_delay #(
      .WIDTH($bits(fft_wide_t)),
      .DELAY(DELAY)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (feed),
      .o_data (held)
  );

  always_ff @(posedge i_clk) begin
    bfly_r <= bfly;
  end

  // Output blocks start with the first sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bfly_block_r <= '0;
      out_block_r <= '0;
      out_pos_r <= '0;
    end else begin
      if (i_pos == OUT_START) begin
        bfly_block_r <= i_block;
      end
      out_block_r <= bfly_block_r;
      out_pos_r   <= i_pos - POS_LAG;
    end
  end

  // Scale, round and saturate
  assign round_re = round_sat(bfly_r.re, bfly_block_r.scale[STAGE]);
  assign round_im = round_sat(bfly_r.im, bfly_block_r.scale[STAGE]);

  always_ff @(posedge i_clk) begin
    out_r.sat <= bfly_r.sat || round_re.ovf || round_im.ovf;
    out_r.value.re <= round_re.value;
    out_r.value.im <= round_im.value;
  end

  assign o_data  = out_r;
  assign o_pos   = out_pos_r;
  assign o_block = out_block_r;

`ifndef SYNTHESIS
  // Parked inputs come back unchanged in the second half of a valid block
  a_held_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase && i_block.valid |->
      (held.re == FFT_WIDE_W'(held_re)) && (held.im == FFT_WIDE_W'(held_im)));
`endif

endmodule
