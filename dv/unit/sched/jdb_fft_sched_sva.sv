// Checker bound into jdb_fft_sched: admission, framing, data path and progress
module jdb_fft_sched_sva
  import jdb_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic       [NUM_CHANNELS-1:0] i_chan_active,
    input logic       [NUM_CHANNELS-1:0] i_frame_ready,
    input frame_tag_t [NUM_CHANNELS-1:0] i_head_tag,
    input logic       [NUM_CHANNELS-1:0] o_rd_start,
    input logic       [NUM_CHANNELS-1:0] i_rd_valid,
    input iq16_t      [NUM_CHANNELS-1:0] i_rd_sample,
    input logic       [NUM_CHANNELS-1:0] i_rd_cut,
    input logic       [NUM_CHANNELS-1:0] i_bank_avail,
    input logic       [       IDX_W-2:0] i_fft_in_count,
    input logic                          o_fft_valid,
    input logic                          o_fft_first,
    input iq16_t                         o_fft_sample,
    input frame_tag_t                    o_fft_tag,
    input logic                          o_fft_cut
);

  localparam int CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int POS_W = IDX_W - 1;
  localparam logic [POS_W-1:0] DECIDE_POS = POS_W'(FFT_BLOCK - INBUF_RD_LATENCY - 1);
  localparam logic [POS_W-1:0] START_POS = DECIDE_POS + 1'b1;
  localparam int MISS_MAX = 2 * NUM_CHANNELS - 1;
  localparam int BLOCK_TAIL = FFT_BLOCK - int'(DECIDE_POS);

  typedef logic [CH_W-1:0] chan_t;

  logic decide;
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] eligible_r;
  frame_tag_t [NUM_CHANNELS-1:0] head_tag_r;
  chan_t start_chan;

  // Admitted frame
  logic admitted_r;
  chan_t admitted_chan_r;
  frame_tag_t admitted_tag_r;
  logic admitted_gone_r;

  // Frame at the FFT input
  chan_t frame_chan_r;
  chan_t frame_chan;
  logic [IDX_W-1:0] frame_left_r;
  logic frame_gone_r;
  logic blocked;

  // Pick order and progress
  logic [NUM_CHANNELS-1:0] passed_r;
  logic [NUM_CHANNELS-1:0] active_r;
  logic [NUM_CHANNELS-1:0] short_frame;
  logic [NUM_CHANNELS-1:0] preferred;
  logic [NUM_CHANNELS-1:0] preferred_r;
  logic granted_before_r;
  chan_t last_grant_r;
  logic [2:0] miss_r[NUM_CHANNELS];

  assign decide = (i_fft_in_count == DECIDE_POS);
  assign eligible = i_chan_active & i_frame_ready & i_bank_avail;
  // A frame with more cycles left than the rest of this block is an 8K frame in its first block
  assign blocked = frame_left_r > IDX_W'(BLOCK_TAIL);

  always_comb begin
    start_chan = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (o_rd_start[ch]) start_chan = chan_t'(ch);
    end
  end

  function automatic int rr_distance(input chan_t from, input int to);
    return (to - int'(from) - 1 + NUM_CHANNELS) % NUM_CHANNELS;
  endfunction

  // Passed over first, then 4K before 8K. Our passed_r follows the admissions one cycle
  // late, so a channel reset in the cycle before the decision is taken out here.
  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      short_frame[ch] = (i_head_tag[ch].mode == FFT_4K);
    end
    if ((eligible & passed_r & active_r) != '0) begin
      preferred = eligible & passed_r & active_r;
    end else if ((eligible & short_frame) != '0) begin
      preferred = eligible & short_frame;
    end else begin
      preferred = eligible;
    end
  end

  always_ff @(posedge i_clk) begin
    eligible_r <= eligible;
    active_r <= i_chan_active;
    head_tag_r <= i_head_tag;
    preferred_r <= preferred;
  end

  // Admission to frame start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admitted_r <= 1'b0;
      admitted_gone_r <= 1'b0;
    end else if (|o_rd_start) begin
      admitted_r <= 1'b1;
      admitted_chan_r <= start_chan;
      admitted_tag_r <= head_tag_r[start_chan];
      admitted_gone_r <= 1'b0;
    end else if (o_fft_first) begin
      admitted_r <= 1'b0;
    end else if (admitted_r && !i_chan_active[admitted_chan_r]) begin
      admitted_gone_r <= 1'b1;
    end
  end

  // Frame length and cut
  assign frame_chan = o_fft_first ? admitted_chan_r : frame_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_left_r <= '0;
      frame_gone_r <= 1'b0;
    end else begin
      if (o_fft_first) begin
        frame_chan_r <= admitted_chan_r;
        frame_left_r <= (o_fft_tag.mode == FFT_8K) ? IDX_W'(N_MAX - 1) : IDX_W'(N_MIN - 1);
      end else if (frame_left_r != '0) begin
        frame_left_r <= frame_left_r - 1'b1;
      end
      if (o_fft_first) begin
        frame_gone_r <= admitted_gone_r || !i_chan_active[admitted_chan_r]
            || !i_rd_valid[admitted_chan_r];
      end else if (o_fft_valid && (!i_chan_active[frame_chan_r] || !i_rd_valid[frame_chan_r])) begin
        frame_gone_r <= 1'b1;
      end
    end
  end

  // Round robin and misses. A channel reset loses its passed-over place and starts its count
  // of misses again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_before_r <= 1'b0;
      passed_r <= '0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) miss_r[ch] <= '0;
    end else begin
      passed_r <= passed_r & active_r;
      if (|o_rd_start) begin
        passed_r <= (passed_r | eligible_r) & active_r & ~o_rd_start;
        granted_before_r <= 1'b1;
        last_grant_r <= start_chan;
      end
      if (i_fft_in_count == START_POS) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (eligible_r[ch] && !o_rd_start[ch]) miss_r[ch] <= miss_r[ch] + 1'b1;
          else miss_r[ch] <= '0;
        end
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (!i_chan_active[ch]) miss_r[ch] <= '0;
      end
    end
  end

  // Admission
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_start));

  a_start_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_rd_start |-> i_fft_in_count == START_POS);

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    a_start_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_start[ch] |-> eligible_r[ch]);

    a_pick_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_start[ch] |-> preferred_r[ch]);

    // Round robin within the class
    a_round_robin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_start[ch] && granted_before_r |->
        rr_distance(last_grant_r, ch) <= rr_distance(last_grant_r, 0) || !preferred_r[0]);

    a_round_robin_other :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_start[ch] && granted_before_r |->
        rr_distance(last_grant_r, ch) <= rr_distance(last_grant_r, NUM_CHANNELS - 1)
        || !preferred_r[NUM_CHANNELS-1]);

    a_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_r[ch] <= 3'(MISS_MAX));
  end

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && !blocked && |eligible |=> |o_rd_start);

  a_no_start_in_8k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide && blocked |=> !(|o_rd_start));

  // Framing
  a_start_to_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_rd_start |-> ##3 o_fft_first);

  a_first_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_first |-> admitted_r);

  a_first_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_first |-> i_fft_in_count == '0);

  a_first_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_first |-> o_fft_tag == admitted_tag_r);

  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_first |-> o_fft_valid);

  a_frame_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_left_r != '0 |-> o_fft_valid && !o_fft_first);

  a_frame_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fft_valid && !o_fft_first |-> frame_left_r != '0);

  // Data
  a_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fft_valid && !o_fft_cut |-> o_fft_sample == i_rd_sample[frame_chan]);

  a_cut_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_cut |-> o_fft_sample == '0);

  a_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_fft_valid |-> !o_fft_cut && !o_fft_first && o_fft_sample == '0);

  a_cut_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fft_valid && (i_rd_cut[frame_chan] || !i_chan_active[frame_chan] || !i_rd_valid[frame_chan])
      |-> o_fft_cut);

  a_cut_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fft_valid && (o_fft_first ? admitted_gone_r : frame_gone_r) |-> o_fft_cut);

endmodule
