// FFT input buffer for one channel: a circular buffer of 10,240 samples in single-port RAM,
// two samples per 64-bit word. Frames are stored back to back and queued in order. The
// reader fetches one word every other cycle from the cycle of its start, so a frame streams
// out at one sample per cycle while the writer drains its small word FIFO in the cycles
// between. A word not yet in the RAM when its read comes is an underrun, and the rest of
// that frame is sent as zeros with the cut flag.
module jdb_fft_inbuf
  import jdb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    input iq16_t i_wr_sample,
    input logic i_wr_first,
    input logic i_wr_last,
    input frame_tag_t i_wr_tag,
    input fft_mode_e i_next_mode,
    input logic i_bank_avail,
    output logic o_room,
    output logic o_frame_ready,
    output frame_tag_t o_head_tag,
    input logic i_rd_start,
    output logic o_rd_valid,
    output iq16_t o_rd_sample,
    output logic o_rd_cut
);

  localparam int SAMPLE_W = $bits(iq16_t);
  localparam int WORD_W = 2 * SAMPLE_W;
  localparam int ADMIT_BOUND = 3 * FFT_BLOCK;
  localparam int ROOM_GUARD = 32;
  // Half an 8K frame before it is ready, then the longest admission wait at half rate
  localparam int CAP_SAMPLES = (N_MAX + ADMIT_BOUND) / 2;
  localparam int CAP_WORDS = CAP_SAMPLES / 2;
  localparam int ADDR_W = $clog2(CAP_WORDS);
  localparam int SEQ_W = ADDR_W + 2;
  localparam int ROOM_W = SEQ_W + 1;
  localparam int WFIFO_DEPTH = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int TAG_W = $bits(frame_tag_t);
  localparam int READY_MARGIN_WORDS = 32;
  // Head wait count, one spare bit above the deadline
  localparam int WAIT_W = $clog2(ADMIT_BOUND + ROOM_GUARD) + 1;
  localparam int SLACK_W = WAIT_W + 2;
  localparam int WORDS_4K = N_MIN / 2;
  localparam int WORDS_8K = N_MAX / 2;
  localparam int WORDS_LEFT_W = $clog2(WORDS_8K);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // Word packing
  iq16_t low_r;
  logic wfifo_ready;
  logic wfifo_valid;
  logic [WORD_W-1:0] wfifo_data;
  logic [$clog2(WFIFO_DEPTH+1)-1:0] wfifo_count;
  logic wfifo_push;
  logic high_half_r;

  // RAM port
  logic ram_en;
  logic ram_we;
  addr_t ram_addr;
  logic [WORD_W-1:0] ram_rdata;
  logic wr_slot;

  // Write side
  seq_t wr_seq_r;
  addr_t wr_addr_r;
  seq_t alloc_seq_r;

  // Frame queue
  logic queue_ready;
  logic queue_valid;
  frame_tag_t queue_head;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  // Read side
  logic rd_active_r;
  logic rd_issue;
  logic rd_phase_r;
  seq_t rd_seq_r;
  addr_t rd_addr_r;
  logic [WORDS_LEFT_W-1:0] rd_words_left_r;
  logic rd_cut_r;
  seq_t committed;
  logic word_present;
  logic issue_cut;
  logic head_ready;
  seq_t rd_end_r;
  seq_t head_base;
  seq_t head_written;
  seq_t head_words;

  // Read pipeline
  logic fetch_r;
  logic fetch_cut_r;
  logic word_valid_r;
  logic rd_sample_high_r;
  logic word_cut_r;
  logic [WORD_W-1:0] word_r;

  // Room
  seq_t unread;
  logic [ROOM_W-1:0] free_words;
  seq_t new_words;
  seq_t head_unread;
  logic [WAIT_W-1:0] head_wait_r;
  logic head_eligible;
  logic [SLACK_W-1:0] deadline_slack;
  logic fits_plain;
  logic fits_head;
  logic head_in_time;

  function automatic seq_t frame_words(input fft_mode_e mode);
    return (mode == FFT_8K) ? seq_t'(WORDS_8K) : seq_t'(WORDS_4K);
  endfunction

  function automatic addr_t next_addr(input addr_t addr);
    return (addr == addr_t'(CAP_WORDS - 1)) ? '0 : addr + 1'b1;
  endfunction

  // Pack pairs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_half_r <= 1'b0;
    end else if (i_wr_valid) begin
      high_half_r <= i_wr_first ? 1'b1 : !high_half_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      low_r <= i_wr_sample;
    end
  end

  assign wfifo_push = i_wr_valid && high_half_r && !i_wr_first;

  jdb_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WFIFO_DEPTH)
  ) u_wfifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wfifo_push),
      .o_ready(wfifo_ready),
      .i_data ({i_wr_sample, low_r}),
      .o_valid(wfifo_valid),
      .i_ready(wr_slot),
      .o_data (wfifo_data),
      .o_count(wfifo_count)
  );

  // Frame queue
  jdb_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wr_valid && i_wr_first),
      .o_ready(queue_ready),
      .i_data (i_wr_tag),
      .o_valid(queue_valid),
      .i_ready(i_rd_start),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  assign o_head_tag = queue_head;

  // RAM schedule
  // A read takes the start cycle and every second cycle after it, and writes use the rest.
  assign rd_issue = i_rd_start || (rd_active_r && rd_phase_r);
  assign wr_slot = wfifo_valid && !rd_issue;
  assign ram_en = i_rst_n && (rd_issue || wr_slot);
  assign ram_we = !rd_issue;
  assign ram_addr = rd_issue ? rd_addr_r : wr_addr_r;

  jdb_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(CAP_WORDS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(wfifo_data),
      .o_rdata(ram_rdata)
  );

  // Write pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_seq_r <= '0;
      wr_addr_r <= '0;
      alloc_seq_r <= '0;
    end else begin
      if (wr_slot) begin
        wr_seq_r  <= wr_seq_r + 1'b1;
        wr_addr_r <= next_addr(wr_addr_r);
      end
      if (i_wr_valid && i_wr_first) begin
        alloc_seq_r <= alloc_seq_r + frame_words(i_wr_tag.mode);
      end
    end
  end

  // Head frame progress
  // Frames lie back to back, so the head frame starts where the frame being read ends. It
  // may be reported ready while that frame is still read, because the scheduler only
  // starts it at the next block boundary.
  assign head_words = frame_words(queue_head.mode);
  assign head_base = rd_active_r ? rd_end_r : rd_seq_r;
  assign head_written = wr_seq_r - head_base;
  assign head_ready = queue_valid && !head_written[SEQ_W-1]
      && (head_written >= (head_words >> 1) + seq_t'(READY_MARGIN_WORDS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_frame_ready <= 1'b0;
    end else begin
      o_frame_ready <= head_ready && !i_rd_start;
    end
  end

  // Read pointers
  assign committed = wr_seq_r - rd_seq_r;
  assign word_present = !committed[SEQ_W-1] && (committed != '0);
  assign issue_cut = (rd_cut_r && !i_rd_start) || !word_present;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_phase_r <= 1'b0;
      rd_seq_r <= '0;
      rd_addr_r <= '0;
      rd_words_left_r <= '0;
      rd_end_r <= '0;
      rd_cut_r <= 1'b0;
    end else begin
      rd_phase_r <= rd_issue ? 1'b0 : 1'b1;
      if (rd_issue) begin
        rd_seq_r  <= rd_seq_r + 1'b1;
        rd_addr_r <= next_addr(rd_addr_r);
        rd_cut_r  <= issue_cut;
      end
      // The count reaches zero at the frame's last word
      if (i_rd_start) begin
        rd_active_r <= 1'b1;
        rd_end_r <= rd_seq_r + head_words;
        rd_words_left_r <= WORDS_LEFT_W'(head_words - 2'd2);
      end else if (rd_issue) begin
        rd_words_left_r <= rd_words_left_r - 1'b1;
        if (rd_words_left_r == '0) begin
          rd_active_r <= 1'b0;
        end
      end
    end
  end

  // Read pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r <= 1'b0;
      word_valid_r <= 1'b0;
      rd_sample_high_r <= 1'b0;
      o_rd_valid <= 1'b0;
    end else begin
      fetch_r <= rd_issue;
      word_valid_r <= fetch_r;
      rd_sample_high_r <= word_valid_r;
      o_rd_valid <= word_valid_r || rd_sample_high_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_cut_r <= issue_cut;
    if (fetch_r) begin
      word_r <= fetch_cut_r ? '0 : ram_rdata;
      word_cut_r <= fetch_cut_r;
    end
    if (word_valid_r) begin
      o_rd_sample <= word_r[SAMPLE_W-1:0];
      o_rd_cut <= word_cut_r;
    end else if (rd_sample_high_r) begin
      o_rd_sample <= word_r[WORD_W-1:SAMPLE_W];
    end else begin
      o_rd_sample <= '0;
      o_rd_cut <= 1'b0;
    end
  end

  // Room for the next window
  // The new frame may overwrite the head frame's start only where the reader is sure to have
  // passed it: it is reading now, or it was admitted within the scheduler's bound. The bound
  // only runs while the channel has a free symbol bank, because without one the scheduler
  // skips the channel for as long as the output is held off.
  assign head_eligible = o_frame_ready && i_bank_avail;
  assign unread = alloc_seq_r - rd_seq_r;
  assign free_words = ROOM_W'(CAP_WORDS) - ROOM_W'(unread);
  assign new_words = frame_words(i_next_mode);
  assign head_unread = rd_active_r ? seq_t'(rd_words_left_r) + 1'b1 : head_words;
  assign fits_plain = ROOM_W'(new_words) <= free_words;
  assign fits_head = ROOM_W'(new_words) <= free_words + ROOM_W'(head_unread);

  // A free word lasts four cycles at the writer's average rate of one sample every two cycles
  assign deadline_slack = SLACK_W'(head_wait_r) + SLACK_W'({free_words, 2'b00});
  assign head_in_time = rd_active_r
      || (head_eligible && (deadline_slack >= SLACK_W'(ADMIT_BOUND + ROOM_GUARD)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= '0;
      o_room <= 1'b0;
    end else begin
      if (!head_eligible) begin
        head_wait_r <= '0;
      end else if (!(&head_wait_r)) begin
        head_wait_r <= head_wait_r + 1'b1;
      end
      o_room <= fits_plain || (fits_head && head_in_time);
    end
  end

  // Queue fill unused, last flag read only by an assertion
  logic unused_ok;
  assign unused_ok = &{1'b0, queue_count, i_wr_last};

`ifndef SYNTHESIS
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_start |-> o_frame_ready);

  a_start_after_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_start |-> !rd_active_r);

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_slot |-> ((wr_seq_r - rd_seq_r) < seq_t'(CAP_WORDS))
        || (wr_seq_r - rd_seq_r) >= seq_t'(1 << (SEQ_W - 1)));

  a_word_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wfifo_push |-> wfifo_ready);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && i_wr_first |-> queue_ready);

  a_first_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && i_wr_first |-> !high_half_r);

  a_last_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && i_wr_last |-> high_half_r);

  a_frames_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && i_wr_first |-> alloc_seq_r == wr_seq_r + seq_t'(wfifo_count));
`endif

endmodule
