// Frame admission for the shared FFT. The FFT takes a stream of 4,096-sample blocks and a
// frame may start only at a block boundary, so a few cycles before each boundary we admit
// one ready frame, unless an 8K frame still has its second block to send. A channel passed
// over at an earlier admission goes first, then 4K before 8K, round robin within each class.
// The admitted channel's read starts early enough that its first sample meets block position
// 0, and a channel reset during the frame turns the rest of it into zeros with the cut flag,
// so the FFT never waits for a channel.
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

  localparam int CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int POS_W = IDX_W - 1;
  localparam logic [POS_W-1:0] DECIDE_POS = POS_W'(FFT_BLOCK - INBUF_RD_LATENCY - 1);
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(FFT_BLOCK - 1);

  typedef logic [CH_W-1:0] chan_t;

  // Admission
  logic decide;
  logic boundary;
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] short_frame;
  logic [NUM_CHANNELS-1:0] preferred;
  logic [NUM_CHANNELS-1:0] passed_r;
  logic grant_any;
  chan_t grant_chan;
  chan_t last_chan_r;
  logic pend_r;
  chan_t pend_chan_r;
  frame_tag_t pend_tag_r;
  logic pend_drop_r;

  // Feeding
  logic feed_r;
  logic first_r;
  logic second_block_r;
  chan_t feed_chan_r;
  frame_tag_t feed_tag_r;
  logic feed_drop_r;
  logic feed_gone;
  logic feed_cut;

  assign decide   = (i_fft_in_count == DECIDE_POS);
  assign boundary = (i_fft_in_count == LAST_POS);

  // Pick classes
  // A 4K frame goes ahead of an 8K one because its channel's bank is released just before
  // the decision three blocks after its admission, and that decision is its only chance to
  // keep up beside an 8K channel. A channel passed over goes first, so an 8K frame still
  // waits for one 4K frame at most.
  assign eligible = i_chan_active & i_frame_ready & i_bank_avail;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      short_frame[ch] = (i_head_tag[ch].mode == FFT_4K);
    end
    if ((eligible & passed_r) != '0) begin
      preferred = eligible & passed_r;
    end else if ((eligible & short_frame) != '0) begin
      preferred = eligible & short_frame;
    end else begin
      preferred = eligible;
    end
  end

  // Round-robin pick within the class, starting after the last channel granted
  always_comb begin
    int candidate;
    grant_any  = 1'b0;
    grant_chan = last_chan_r;
    for (int step = 1; step <= NUM_CHANNELS; step++) begin
      candidate = int'(last_chan_r) + step;
      if (candidate >= NUM_CHANNELS) begin
        candidate = candidate - NUM_CHANNELS;
      end
      if (!grant_any && preferred[candidate]) begin
        grant_any  = 1'b1;
        grant_chan = chan_t'(candidate);
      end
    end
  end

  // Admit a frame ahead of the boundary
  // A channel in reset gives up its passed-over place, so that it cannot come back ahead of
  // a channel that kept running.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_start <= '0;
      pend_r <= 1'b0;
      pend_drop_r <= 1'b0;
      last_chan_r <= '0;
      passed_r <= '0;
    end else begin
      o_rd_start <= '0;
      passed_r   <= passed_r & i_chan_active;
      if (decide && !(feed_r && second_block_r) && grant_any) begin
        o_rd_start[grant_chan] <= 1'b1;
        passed_r <= (passed_r | eligible) & i_chan_active & ~(NUM_CHANNELS'(1) << grant_chan);
        pend_r <= 1'b1;
        pend_drop_r <= 1'b0;
        last_chan_r <= grant_chan;
      end else if (boundary) begin
        pend_r <= 1'b0;
      end else if (pend_r && !i_chan_active[pend_chan_r]) begin
        pend_drop_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_chan_r <= '0;
      pend_tag_r  <= '0;
    end else if (decide && grant_any) begin
      pend_chan_r <= grant_chan;
      pend_tag_r  <= i_head_tag[grant_chan];
    end
  end

  // Frame in the FFT input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_r <= 1'b0;
      first_r <= 1'b0;
      second_block_r <= 1'b0;
      feed_drop_r <= 1'b0;
    end else begin
      first_r <= 1'b0;
      if (feed_gone) begin
        feed_drop_r <= 1'b1;
      end
      if (boundary) begin
        if (feed_r && second_block_r) begin
          second_block_r <= 1'b0;
        end else if (pend_r) begin
          feed_r <= 1'b1;
          first_r <= 1'b1;
          second_block_r <= (pend_tag_r.mode == FFT_8K);
          feed_drop_r <= pend_drop_r || !i_chan_active[pend_chan_r];
        end else begin
          feed_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_chan_r <= '0;
      feed_tag_r  <= '0;
    end else if (boundary && pend_r && !(feed_r && second_block_r)) begin
      feed_chan_r <= pend_chan_r;
      feed_tag_r  <= pend_tag_r;
    end
  end

  // Forward the samples
  // A channel that is reset or loses its read data mid-frame is padded with zeros.
  assign feed_gone = feed_r && (!i_chan_active[feed_chan_r] || !i_rd_valid[feed_chan_r]);
  assign feed_cut = feed_drop_r || feed_gone || i_rd_cut[feed_chan_r];

  assign o_fft_valid = feed_r;
  assign o_fft_first = first_r;
  assign o_fft_tag = feed_tag_r;
  assign o_fft_cut = feed_r && feed_cut;
  assign o_fft_sample = (feed_r && !feed_cut) ? i_rd_sample[feed_chan_r] : '0;

`ifndef SYNTHESIS
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_start));

  a_block_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_fft_in_count == POS_W'($past(
      i_fft_in_count
  ) + 1'b1));

  // The read started at the decision meets block position 0
  a_start_feeds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   |o_rd_start |-> ##INBUF_RD_LATENCY o_fft_first);

  // An admission is pending only between the decision and the boundary
  a_pend_in_block_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r |-> i_fft_in_count > DECIDE_POS);

  a_start_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_rd_start |-> |($past(
      eligible
  ) & o_rd_start));

  // A channel passed over goes first, then 4K before 8K
  a_start_preferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_rd_start |-> |($past(
      preferred
  ) & o_rd_start));

  a_first_at_block_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_first |-> i_fft_in_count == '0);

  a_read_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fft_first && !feed_drop_r && i_chan_active[feed_chan_r] |-> i_rd_valid[feed_chan_r]);

  // An 8K frame keeps the FFT input for two blocks
  a_8k_two_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fft_first && (o_fft_tag.mode == FFT_8K) |-> ##FFT_BLOCK
                   o_fft_valid && !o_fft_first);
`endif

endmodule
