// Formal harness for jdb_fft_sched with two channels on a compressed block counter
module jdb_fft_sched_formal
  import jdb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic       [1:0]     i_chan_active,
    input logic       [1:0]     i_frame_ready,
    input frame_tag_t [1:0]     i_head_tag,
    input logic       [1:0]     i_rd_valid,
    input iq16_t      [1:0]     i_rd_sample,
    input logic       [1:0]     i_rd_cut,
    input logic       [1:0]     i_bank_avail,
    input logic                 i_jump,
    input logic       [IDX_W-2:0] i_target
);

  localparam int POS_W = IDX_W - 1;
  localparam logic [POS_W-1:0] DECIDE_POS = POS_W'(FFT_BLOCK - INBUF_RD_LATENCY - 1);
  localparam logic [POS_W-1:0] START_POS = DECIDE_POS + 1'b1;
  localparam logic [POS_W-1:0] JUMP_MAX = DECIDE_POS - 1'b1;
  localparam int MISS_MAX = 3;

  logic [1:0] rd_start;
  logic fft_valid;
  logic fft_first;
  iq16_t fft_sample;
  frame_tag_t fft_tag;
  logic fft_cut;
  logic [POS_W-1:0] count_r;

  jdb_fft_sched #(
      .NUM_CHANNELS(2)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_chan_active (i_chan_active),
      .i_frame_ready (i_frame_ready),
      .i_head_tag    (i_head_tag),
      .o_rd_start    (rd_start),
      .i_rd_valid    (i_rd_valid),
      .i_rd_sample   (i_rd_sample),
      .i_rd_cut      (i_rd_cut),
      .i_bank_avail  (i_bank_avail),
      .i_fft_in_count(count_r),
      .o_fft_valid   (fft_valid),
      .o_fft_first   (fft_first),
      .o_fft_sample  (fft_sample),
      .o_fft_tag     (fft_tag),
      .o_fft_cut     (fft_cut)
  );

  // Block counter
  // The counter may jump forward anywhere below the decision point, where the scheduler only
  // forwards samples. The real counter, stepping by one, is one of these runs, so a 4,096-cycle
  // block costs a handful of steps and whole sequences of blocks fit in the proof.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_jump && count_r < JUMP_MAX && i_target > count_r && i_target <= JUMP_MAX) begin
      count_r <= i_target;
    end else begin
      count_r <= count_r + 1'b1;
    end
  end

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  logic decide;
  logic [1:0] eligible;
  logic [1:0] eligible_r;
  frame_tag_t [1:0] head_tag_r;
  logic start;
  logic start_chan;
  logic [2:0] start_delay_r;

  assign decide = (count_r == DECIDE_POS);
  assign eligible = i_chan_active & i_frame_ready & i_bank_avail;
  assign start = |rd_start;
  assign start_chan = rd_start[1];

  // Admitted frame
  logic admitted_r;
  logic admitted_chan_r;
  frame_tag_t admitted_tag_r;
  logic admitted_gone_r;

  // Frame at the FFT input, counted in blocks
  logic in_frame_r;
  logic frame_chan_r;
  logic frame_chan;
  logic blocks_left_r;
  logic frame_gone_r;
  logic valid_r;
  logic blocked;
  logic decided_r;
  logic blocked_r;
  logic any_eligible_r;

  // Pick order and progress
  logic [1:0] passed_r;
  logic [1:0] active_r;
  logic [1:0] short_frame;
  logic [1:0] preferred;
  logic [1:0] preferred_r;
  logic granted_before_r;
  logic last_grant_r;
  logic [2:0] miss_r[2];

  assign frame_chan = fft_first ? admitted_chan_r : frame_chan_r;
  assign blocked = in_frame_r && blocks_left_r;

  // Passed over first, then 4K before 8K. A channel reset loses its place, and since our
  // passed_r follows the admissions one cycle late, a reset in the cycle before the decision
  // is taken out here.
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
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
    valid_r <= fft_valid;
    decided_r <= decide;
    blocked_r <= blocked;
    any_eligible_r <= |eligible;
    preferred_r <= preferred;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_delay_r <= '0;
      admitted_r <= 1'b0;
      admitted_gone_r <= 1'b0;
      admitted_chan_r <= 1'b0;
      admitted_tag_r <= '0;
      in_frame_r <= 1'b0;
      frame_chan_r <= 1'b0;
      blocks_left_r <= 1'b0;
      frame_gone_r <= 1'b0;
      passed_r <= '0;
      granted_before_r <= 1'b0;
      last_grant_r <= 1'b0;
      miss_r[0] <= '0;
      miss_r[1] <= '0;
    end else begin
      start_delay_r <= {start_delay_r[1:0], start};
      passed_r <= passed_r & active_r;

      if (start) begin
        admitted_r <= 1'b1;
        admitted_chan_r <= start_chan;
        admitted_tag_r <= head_tag_r[start_chan];
        admitted_gone_r <= 1'b0;
        passed_r <= (passed_r | eligible_r) & active_r & ~rd_start;
        granted_before_r <= 1'b1;
        last_grant_r <= start_chan;
      end else if (fft_first) begin
        admitted_r <= 1'b0;
      end else if (admitted_r && !i_chan_active[admitted_chan_r]) begin
        admitted_gone_r <= 1'b1;
      end

      if (fft_first) begin
        in_frame_r <= 1'b1;
        frame_chan_r <= admitted_chan_r;
        blocks_left_r <= (fft_tag.mode == FFT_8K);
        frame_gone_r <= admitted_gone_r || !i_chan_active[admitted_chan_r]
            || !i_rd_valid[admitted_chan_r];
      end else begin
        if (count_r == '0) begin
          if (blocks_left_r) begin
            blocks_left_r <= 1'b0;
          end else begin
            in_frame_r <= 1'b0;
          end
        end
        if (fft_valid && (!i_chan_active[frame_chan_r] || !i_rd_valid[frame_chan_r])) begin
          frame_gone_r <= 1'b1;
        end
      end

      // A channel reset gives up the passed-over place, so its count starts again
      if (count_r == START_POS) begin
        for (int ch = 0; ch < 2; ch++) begin
          if (eligible_r[ch] && !rd_start[ch]) miss_r[ch] <= miss_r[ch] + 1'b1;
          else miss_r[ch] <= '0;
        end
      end
      for (int ch = 0; ch < 2; ch++) begin
        if (!i_chan_active[ch]) miss_r[ch] <= '0;
      end
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // Admission
      assert (!(rd_start[0] && rd_start[1]));
      assert (!start || count_r == START_POS);
      assert (!rd_start[0] || eligible_r[0]);
      assert (!rd_start[1] || eligible_r[1]);
      assert (!start || preferred_r[start_chan]);
      assert (!(start && granted_before_r && preferred_r[!last_grant_r]) || start_chan != last_grant_r);
      assert (!(count_r == START_POS && decided_r && !blocked_r && any_eligible_r) || start);
      assert (!(count_r == START_POS && decided_r && blocked_r) || !start);
      assert (miss_r[0] <= 3'(MISS_MAX));
      assert (miss_r[1] <= 3'(MISS_MAX));

      // Framing
      assert (!start_delay_r[2] || fft_first);
      assert (!fft_first || admitted_r);
      assert (!fft_first || count_r == '0);
      assert (!fft_first || fft_tag == admitted_tag_r);
      assert (!fft_first || fft_valid);
      assert (count_r == '0 || fft_valid == valid_r);
      assert (!(count_r == '0 && in_frame_r && blocks_left_r) || (fft_valid && !fft_first));
      assert (!(count_r == '0 && !(in_frame_r && blocks_left_r)) || !fft_valid || fft_first);
      assert (!(in_frame_r && count_r != '0) || fft_valid);

      // Data
      assert (!(fft_valid && !fft_cut) || fft_sample == i_rd_sample[frame_chan]);
      assert (!fft_cut || fft_sample == '0);
      assert (fft_valid || (!fft_cut && !fft_first && fft_sample == '0));
      assert (!(fft_valid && (i_rd_cut[frame_chan] || !i_chan_active[frame_chan]
          || !i_rd_valid[frame_chan])) || fft_cut);
      assert (!(fft_valid && (fft_first ? admitted_gone_r : frame_gone_r)) || fft_cut);
    end
  end

endmodule
