// First FFT stage, a radix-2 delay-feedback stage over a full 4,096-sample block. The
// butterfly runs only while the second block of an 8K frame arrives, so an 8K frame leaves
// as its sums and then its differences, and every other block leaves unchanged one block
// later. Every frame therefore has the same latency and later stages see 4K blocks only.
// Schedule bit 0 halves both blocks of an 8K frame and is ignored for a 4K frame.
module jdb_fft_stage0
  import jdb_pkg::*;
  import jdb_fft_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  fft_sample_t   i_data,
    input  block_pos_t    i_pos,
    input  fft_in_block_t i_block,
    output fft_sample_t   o_data,
    output block_pos_t    o_pos,
    output fft_block_t    o_block
);

  localparam int DELAY = 2 ** FFT_LOG2_BLOCK;
  localparam block_pos_t LAST_POS = block_pos_t'(DELAY - 1);

  logic combine;
  fft_wide_t held;
  fft_wide_t feed;
  fft_wide_t bfly;
  logic signed [FFT_DATA_W-1:0] held_re;
  logic signed [FFT_DATA_W-1:0] held_im;
  logic pair_sat;
  fft_in_block_t prev_block_r;
  fft_block_t block_nxt;
  fft_wide_t bfly_r;
  fft_block_t bfly_block_r;
  logic halve;
  fft_round_t round_re;
  fft_round_t round_im;
  fft_sample_t out_r;
  block_pos_t out_pos_r;
  fft_block_t out_block_r;

  // Butterfly on the second block of an 8K frame
  assign combine  = i_block.valid && i_block.second;
  assign held_re  = held.re[FFT_DATA_W-1:0];
  assign held_im  = held.im[FFT_DATA_W-1:0];
  assign pair_sat = held.sat || i_data.sat;

  always_comb begin
    if (combine) begin
      feed.sat = pair_sat;
      feed.re  = FFT_WIDE_W'(held_re) - FFT_WIDE_W'(i_data.value.re);
      feed.im  = FFT_WIDE_W'(held_im) - FFT_WIDE_W'(i_data.value.im);
      bfly.sat = pair_sat;
      bfly.re  = FFT_WIDE_W'(held_re) + FFT_WIDE_W'(i_data.value.re);
      bfly.im  = FFT_WIDE_W'(held_im) + FFT_WIDE_W'(i_data.value.im);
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

  // What the output block holds: the sums of an 8K frame, its differences, or the block
  // that came in before
  always_comb begin
    block_nxt.valid = 1'b1;
    block_nxt.mode  = FFT_8K;
    block_nxt.odd   = 1'b0;
    block_nxt.scale = i_block.scale;
    if (combine) begin
      block_nxt.odd = 1'b0;
    end else if (prev_block_r.valid && prev_block_r.second) begin
      block_nxt.odd   = 1'b1;
      block_nxt.scale = prev_block_r.scale;
    end else begin
      block_nxt.valid = prev_block_r.valid && (prev_block_r.mode == FFT_4K);
      block_nxt.mode  = FFT_4K;
      block_nxt.scale = prev_block_r.scale;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_block_r <= '0;
      bfly_block_r <= '0;
      out_block_r <= '0;
      out_pos_r <= '0;
    end else begin
      if (i_pos == LAST_POS) begin
        prev_block_r <= i_block;
      end
      if (i_pos == '0) begin
        bfly_block_r <= block_nxt;
      end
      out_block_r <= bfly_block_r;
      out_pos_r   <= i_pos - 1'b1;
    end
  end

  // Scale, round and saturate
  assign halve = (bfly_block_r.mode == FFT_8K) && bfly_block_r.scale[0];
  assign round_re = round_sat(bfly_r.re, halve);
  assign round_im = round_sat(bfly_r.im, halve);

  always_ff @(posedge i_clk) begin
    out_r.sat <= bfly_r.sat || round_re.ovf || round_im.ovf;
    out_r.value.re <= round_re.value;
    out_r.value.im <= round_im.value;
  end

  assign o_data  = out_r;
  assign o_pos   = out_pos_r;
  assign o_block = out_block_r;

`ifndef SYNTHESIS
  // An 8K frame always fills two blocks in a row
  a_second_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pos == '0) && prev_block_r.valid && (prev_block_r.mode == FFT_8K) && !prev_block_r.second
      |-> i_block.valid && i_block.second);
  a_second_is_8k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_block.valid && i_block.second |-> (i_block.mode == FFT_8K));
`endif

endmodule
