// Shared 4K/8K FFT, a radix-2^2 single-path delay-feedback pipeline that takes one sample
// and gives one bin every cycle and never stalls. Stage 0 combines the two 4,096-sample
// blocks of an 8K frame or delays a 4K frame by one block, and six radix-2^2 pairs then
// transform each 4K block. Bins leave in bit-reversed order with their bin number, beside
// the frame's tag from a small queue that also collects cut and discard marks.
module jdb_fft
  import jdb_pkg::*;
  import jdb_fft_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic [IDX_W-2:0] o_in_count,
    input logic i_valid,
    input logic i_first,
    input iq16_t i_sample,
    input frame_tag_t i_tag,
    input logic i_cut,
    input logic [NUM_CHANNELS-1:0] i_discard,
    output logic o_valid,
    output logic o_first,
    output logic o_last,
    output sc_index_t o_bin_num,
    output iq18_t o_bin,
    output frame_tag_t o_tag,
    output logic o_discard,
    output logic o_sat
);

  localparam int PAIRS = FFT_LOG2_BLOCK / 2;
  localparam int TAG_DEPTH = 4;
  localparam int TWIDDLE_LATENCY = 3;
  localparam int MULTIPLIERS = PAIRS;
  localparam int STAGE_LATENCY = 2;
  localparam block_pos_t LAST_POS = '1;

  // First input to first output, in cycles: input register, stage 0, the multipliers after
  // stage 0 and after each pair but the last, stages 1 to 12 and the output register
  localparam int LATENCY = 1 + (FFT_BLOCK + STAGE_LATENCY) + (MULTIPLIERS * TWIDDLE_LATENCY) +
      (FFT_BLOCK - 1 + FFT_LOG2_BLOCK * STAGE_LATENCY) + 1;

  // Input
  block_pos_t count_r;
  logic frame_start;
  logic second_due_r;
  logic [SCALE_W-1:0] second_scale_r;
  fft_in_block_t in_block_nxt;
  fft_in_block_t in_block_r;
  fft_sample_t in_data_r;
  block_pos_t in_pos_r;

  // Pipeline
  fft_sample_t stage0_data;
  block_pos_t stage0_pos;
  fft_block_t stage0_block;
  fft_sample_t pair_data[PAIRS+1];
  block_pos_t pair_pos[PAIRS+1];
  fft_block_t pair_block[PAIRS+1];

  // Output
  fft_sample_t last_data;
  block_pos_t last_pos;
  block_pos_t last_pos_reversed;
  /* verilator lint_off UNUSEDSIGNAL */
  // The schedule is spent by the time a block leaves stage 12
  fft_block_t last_block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_valid;
  logic out_first;
  logic out_last;
  sc_index_t out_bin_num;
  logic frame_sat;
  logic sat_acc_r;
  frame_tag_t head_tag;
  logic head_discard;
  logic tag_empty;
  logic valid_r;
  logic first_r;
  logic last_r;
  logic sat_r;
  sc_index_t bin_num_r;
  iq18_t bin_r;
  frame_tag_t tag_r;
  logic discard_r;

  // Block counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 1'b1;
    end
  end

  assign o_in_count  = count_r;
  assign frame_start = i_valid && i_first && (count_r == '0);

  // Block entering stage 0. The second block of an 8K frame carries no i_first, so we
  // remember it is due.
  always_comb begin
    in_block_nxt = '0;
    if (second_due_r) begin
      in_block_nxt.valid  = 1'b1;
      in_block_nxt.mode   = FFT_8K;
      in_block_nxt.second = 1'b1;
      in_block_nxt.scale  = second_scale_r;
    end else if (frame_start) begin
      in_block_nxt.valid = 1'b1;
      in_block_nxt.mode  = i_tag.mode;
      in_block_nxt.scale = i_tag.scale;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_due_r <= 1'b0;
      second_scale_r <= '0;
      in_block_r <= '0;
      in_pos_r <= LAST_POS;
    end else begin
      if (count_r == '0) begin
        second_due_r <= frame_start && (i_tag.mode == FFT_8K);
        second_scale_r <= i_tag.scale;
        in_block_r <= in_block_nxt;
      end
      in_pos_r <= count_r;
    end
  end

  // Samples enter sign-extended, two bits below the datapath's top
  always_ff @(posedge i_clk) begin
    in_data_r.sat <= 1'b0;
    in_data_r.value.re <= FFT_DATA_W'(i_sample.re);
    in_data_r.value.im <= FFT_DATA_W'(i_sample.im);
  end

  // Stage 0 and its W8192 multiplier
  jdb_fft_stage0 u_stage0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (in_data_r),
      .i_pos  (in_pos_r),
      .i_block(in_block_r),
      .o_data (stage0_data),
      .o_pos  (stage0_pos),
      .o_block(stage0_block)
  );

  jdb_fft_twiddle #(
      .LOG2_SIZE(FFT_LOG2_BLOCK + 1)
  ) u_twiddle0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (stage0_data),
      .i_pos  (stage0_pos),
      .i_block(stage0_block),
      .o_data (pair_data[0]),
      .o_pos  (pair_pos[0]),
      .o_block(pair_block[0])
  );

  // Six radix-2^2 pairs, each but the last followed by its twiddle multiplier
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    fft_sample_t mid_data;
    block_pos_t  mid_pos;
    fft_block_t  mid_block;
    fft_sample_t end_data;
    block_pos_t  end_pos;
    fft_block_t  end_block;

    jdb_fft_stage #(
        .STAGE(2 * p + 1)
    ) u_first (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (pair_data[p]),
        .i_pos  (pair_pos[p]),
        .i_block(pair_block[p]),
        .o_data (mid_data),
        .o_pos  (mid_pos),
        .o_block(mid_block)
    );

    jdb_fft_stage #(
        .STAGE(2 * p + 2)
    ) u_second (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (mid_data),
        .i_pos  (mid_pos),
        .i_block(mid_block),
        .o_data (end_data),
        .o_pos  (end_pos),
        .o_block(end_block)
    );

    if (p < PAIRS - 1) begin : g_twiddle
      jdb_fft_twiddle #(
          .LOG2_SIZE(FFT_LOG2_BLOCK - 2 * p)
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_data (end_data),
          .i_pos  (end_pos),
          .i_block(end_block),
          .o_data (pair_data[p+1]),
          .o_pos  (pair_pos[p+1]),
          .o_block(pair_block[p+1])
      );
    end else begin : g_last
      assign pair_data[p+1]  = end_data;
      assign pair_pos[p+1]   = end_pos;
      assign pair_block[p+1] = end_block;
    end
  end

  // Frame boundaries and bin numbers
  assign last_data = pair_data[PAIRS];
  assign last_pos = pair_pos[PAIRS];
  assign last_block = pair_block[PAIRS];
  assign out_valid = last_block.valid;
  assign out_first = out_valid && (last_pos == '0) && !last_block.odd;
  assign out_last = out_valid && (last_pos == LAST_POS) &&
                    ((last_block.mode == FFT_4K) || last_block.odd);
  assign last_pos_reversed = bit_reverse(last_pos);
  assign out_bin_num = (last_block.mode == FFT_8K) ? {last_pos_reversed, last_block.odd}
                                                    : {1'b0, last_pos_reversed};
  assign frame_sat = (sat_acc_r && !out_first) || last_data.sat;

  // Tags
  jdb_fft_tagq #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .DEPTH       (TAG_DEPTH)
  ) u_tagq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (frame_start),
      .i_tag    (i_tag),
      .i_cut    (i_cut),
      .i_discard(i_discard),
      .i_pop    (out_last),
      .o_tag    (head_tag),
      .o_discard(head_discard),
      .o_empty  (tag_empty)
  );

  // Output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      first_r <= 1'b0;
      last_r <= 1'b0;
      sat_r <= 1'b0;
      sat_acc_r <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      valid_r <= out_valid;
      first_r <= out_first;
      last_r  <= out_last;
      sat_r   <= out_last && frame_sat;
      if (out_valid) begin
        sat_acc_r <= frame_sat;
      end
      discard_r <= head_discard;
    end
  end

  always_ff @(posedge i_clk) begin
    bin_num_r <= out_bin_num;
    bin_r <= last_data.value;
    tag_r <= head_tag;
  end

  assign o_valid = valid_r;
  assign o_first = first_r;
  assign o_last = last_r;
  assign o_bin_num = bin_num_r;
  assign o_bin = bin_r;
  assign o_tag = tag_r;
  assign o_discard = discard_r;
  assign o_sat = sat_r;

`ifndef SYNTHESIS
  logic block_busy_r;
  logic block_busy;

  // Input framing
  assign block_busy = (count_r == '0) ? (frame_start || second_due_r) : block_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_busy_r <= 1'b0;
    end else begin
      block_busy_r <= block_busy;
    end
  end

  a_first_at_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_first |-> i_valid && (count_r == '0) && !second_due_r);
  a_valid_whole_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid == block_busy);

  // Every output frame has its tag, of its own size
  a_tag_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid |-> !tag_empty);
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_first |-> (count_r == block_pos_t'(LATENCY - 1)));
  a_tag_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_first |-> (head_tag.mode == last_block.mode));
`endif

endmodule
