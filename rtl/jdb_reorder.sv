// Symbol banks and pass sequencer of one channel. An admission to the shared FFT takes a
// reservation, and the frame's first bin claims a bank that is free by then, because the
// FFT latency leaves time for the running pass to end, or for a 4K bank in its last beats of
// fill to run its whole pass. Complete frames, written at the subcarrier index of their
// bins, queue for pass 1 (continuous-pilot fit, random reads) and then pass 2 (every
// subcarrier in ascending order plus pad beats, paced by the output space). A bank is freed
// once the pass-2 pipeline behind us has drained.
module jdb_reorder
  import jdb_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input chan_state_e i_state,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic i_fft_valid,
    input logic i_fft_first,
    input logic i_fft_last,
    input sc_index_t i_fft_bin_num,
    input iq18_t i_fft_bin,
    input frame_tag_t i_fft_tag,
    input logic i_fft_discard,
    input logic i_fft_sat,
    input logic i_admit,
    output logic o_bank_avail,
    output logic o_p1_start,
    output frame_tag_t o_p1_tag,
    input logic i_p1_done,
    input logic i_p1_rd_en,
    input sc_index_t i_p1_rd_addr,
    output iq18_t o_p1_rd_data,
    output logic o_p2_start,
    output frame_tag_t o_p2_tag,
    output logic o_p2_emit,
    output p2_beat_t o_p2_issue,
    output p2_beat_t o_p2_beat,
    input logic i_p2_space_ok,
    output logic o_p2_done,
    output logic o_pass_busy,
    output logic o_sym_done,
    output logic o_sym_done_bank,
    output logic o_bank_collision,
    output logic o_frame_cut,
    output logic o_fft_saturation
);

  localparam int BANKS = 2;
  localparam int BANK_COUNT_W = $clog2(BANKS + 1);
  localparam int BEAT_W = IDX_W + 1;
  localparam int DRAIN_W = $clog2(P2_PIPE_MAX + 1);
  localparam int SETUP_W = $clog2(P2_SETUP_CYCLES + 1);
  localparam int RELEASE_LEAD = 64;
  localparam int BIN_W = $bits(iq18_t);

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_FILL,
    BANK_QUEUED,
    BANK_PASS
  } bank_state_e;

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_ONE,
    PASS_TWO,
    PASS_DRAIN
  } pass_state_e;

  // Bank bookkeeping
  bank_state_e [BANKS-1:0] bank_state_r;
  bank_state_e [BANKS-1:0] bank_state_nxt;
  frame_tag_t [BANKS-1:0] bank_tag_r;
  logic [BANK_COUNT_W-1:0] waiting_banks;
  logic [IDX_W-1:0] fill_left_r;
  logic fill_lead;

  // Reservations and pass queue
  logic [BANK_COUNT_W-1:0] res_count_r;
  logic res_valid;
  logic res_pop;
  logic res_bank;
  logic bank_free;
  logic pass_push;
  logic pass_ready;
  logic pass_valid;
  logic pass_pop;
  logic pass_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the assertions
  logic [BANK_COUNT_W-1:0] pass_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // FFT side
  logic take_first;
  logic take_beat;
  logic collision;
  logic frame_on_r;
  logic frame_bank_r;
  logic beat_bank;
  fft_mode_e beat_mode;
  logic wr_en_r;
  logic wr_bank_r;
  sc_index_t wr_addr_r;
  iq18_t wr_data_r;
  logic wr_last_r;
  logic wr_sat_r;
  logic wr_cut;
  logic [EPOCH_W-1:0] wr_epoch;
  logic wr_cfg_bank;
  logic frame_end;
  logic frame_free;
  logic collision_r;
  logic collision_bank_r;
  logic frame_done_evt;
  logic frame_done_bank;

  // Pass sequencer
  pass_state_e pass_state_r;
  pass_state_e pass_state_nxt;
  logic pass_bank_r;
  frame_tag_t pass_tag;
  frame_tag_t p1_tag_r;
  frame_tag_t p2_tag_r;
  logic p1_start_r;
  logic [SETUP_W-1:0] setup_r;
  logic p2_start_r;
  logic p2_emit_r;
  logic [BEAT_W-1:0] beat_count_r;
  logic [BEAT_W-1:0] sym_len;
  logic [BEAT_W-1:0] beat_end;
  logic [DRAIN_W-1:0] drain_r;
  logic pass_skip;
  logic pass_end;
  p2_beat_t issue;

  // Bank reads
  logic rd_en;
  sc_index_t rd_addr;
  logic [BANKS-1:0] ram_en;
  logic [BANKS-1:0] ram_we;
  sc_index_t ram_addr[BANKS];
  logic [BIN_W-1:0] ram_rdata[BANKS];
  logic rd_bank_r;
  iq18_t rd_data_r;
  p2_beat_t issue_d1_r;
  p2_beat_t issue_d2_r;
  p2_beat_t beat_r;
  iq18_t p1_rd_data_r;

  // Events
  logic sym_done_r;
  logic sym_done_bank_r;
  logic p2_done_r;
  logic collision_out_r;
  logic frame_cut_r;
  logic saturation_r;

  // Reservations. A bank in its pass does not count against a new admission, because the
  // pass ends well inside the FFT latency unless the output holds it off, and a frame that
  // then finds no free bank is dropped as a collision.
  // A 4K bank in its last RELEASE_LEAD beats of fill, with no pass running or queued, does not
  // count either. Its pass starts within those beats and ends long before a frame admitted
  // now reaches us, and without the lead the bank misses the scheduler's decision three
  // blocks after its own admission by 50 cycles. An 8K pass outlasts the time from an
  // admission to that frame's first bin, so an 8K bank gets no lead.
  assign fill_lead = (bank_state_r[frame_bank_r] == BANK_FILL)
      && (bank_tag_r[frame_bank_r].mode == FFT_4K) && (fill_left_r < IDX_W'(RELEASE_LEAD))
      && (pass_state_r == PASS_IDLE) && !pass_valid;

  always_comb begin
    waiting_banks = '0;
    for (int b = 0; b < BANKS; b++) begin
      if ((bank_state_r[b] == BANK_FILL) || (bank_state_r[b] == BANK_QUEUED)) begin
        waiting_banks = waiting_banks + 1'b1;
      end
    end
    if (fill_lead) begin
      waiting_banks = waiting_banks - 1'b1;
    end
  end

  assign o_bank_avail = i_rst_n && ((res_count_r + waiting_banks) < BANK_COUNT_W'(BANKS));
  assign res_valid = (res_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_count_r <= '0;
    end else if (i_admit && !(take_first && res_valid)) begin
      res_count_r <= res_count_r + 1'b1;
    end else if (!i_admit && take_first && res_valid) begin
      res_count_r <= res_count_r - 1'b1;
    end
  end

  // Frames of this channel from the FFT
  assign take_first = i_fft_valid && i_fft_first && !i_fft_discard
      && (i_fft_tag.channel == 1'(CHANNEL));
  assign bank_free = (bank_state_r[0] == BANK_FREE) || (bank_state_r[1] == BANK_FREE);
  assign res_bank = (bank_state_r[0] == BANK_FREE) ? 1'b0 : 1'b1;
  assign res_pop = take_first && res_valid && bank_free;
  assign collision = take_first && !res_pop;
  assign take_beat = i_fft_valid && (i_fft_first ? res_pop : frame_on_r);
  assign beat_bank = i_fft_first ? res_bank : frame_bank_r;
  assign beat_mode = i_fft_first ? i_fft_tag.mode : bank_tag_r[frame_bank_r].mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_on_r <= 1'b0;
      wr_en_r <= 1'b0;
      collision_r <= 1'b0;
    end else begin
      if (take_beat && i_fft_last) begin
        frame_on_r <= 1'b0;
      end else if (res_pop) begin
        frame_on_r <= 1'b1;
      end
      wr_en_r <= take_beat;
      collision_r <= collision;
    end
  end

  // Beats left in the frame after the current one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_left_r <= '1;
    end else if (res_pop) begin
      fill_left_r <= (i_fft_tag.mode == FFT_8K) ? IDX_W'(N_MAX - 1) : IDX_W'(N_MIN - 1);
    end else if (take_beat && (fill_left_r != '0)) begin
      fill_left_r <= fill_left_r - 1'b1;
    end
  end

  // Bank selects and tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_bank_r <= 1'b0;
      wr_bank_r <= 1'b0;
      collision_bank_r <= 1'b0;
      bank_tag_r <= '0;
    end else begin
      if (res_pop) begin
        frame_bank_r <= res_bank;
      end
      if (take_beat) begin
        wr_bank_r <= beat_bank;
      end
      if (collision) begin
        collision_bank_r <= i_fft_tag.cfg_bank;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (res_pop && (res_bank == 1'(b))) begin
          bank_tag_r[b] <= i_fft_tag;
        end
      end
    end
  end

  // Bank write data
  always_ff @(posedge i_clk) begin
    if (take_beat) begin
      wr_addr_r <= bin_to_index(i_fft_bin_num, beat_mode);
      wr_data_r <= i_fft_bin;
      wr_last_r <= i_fft_last;
      wr_sat_r  <= i_fft_sat;
    end
  end

  // Frame complete once its last bin is written
  assign wr_cut = bank_tag_r[wr_bank_r].cut;
  assign wr_epoch = bank_tag_r[wr_bank_r].epoch;
  assign wr_cfg_bank = bank_tag_r[wr_bank_r].cfg_bank;
  assign frame_end = wr_en_r && wr_last_r;
  assign frame_free = frame_end && (wr_cut || (wr_epoch != i_epoch));
  assign pass_push = frame_end && !frame_free;
  assign frame_done_evt = collision_r || frame_free;
  assign frame_done_bank = collision_r ? collision_bank_r : wr_cfg_bank;

  jdb_fifo #(
      .WIDTH(1),
      .DEPTH(BANKS)
  ) u_pass_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pass_push),
      .o_ready(pass_ready),
      .i_data (wr_bank_r),
      .o_valid(pass_valid),
      .i_ready(pass_pop),
      .o_data (pass_head),
      .o_count(pass_count)
  );

  // Pass sequencer
  assign pass_tag  = bank_tag_r[pass_head];
  assign pass_pop  = (pass_state_r == PASS_IDLE) && pass_valid && !frame_done_evt;
  assign pass_skip = pass_pop && (pass_tag.epoch != i_epoch);
  assign sym_len   = (p2_tag_r.mode == FFT_8K) ? BEAT_W'(N_MAX) : BEAT_W'(N_MIN);
  assign beat_end  = sym_len + BEAT_W'(EST_HALF_MAX - 1);
  assign pass_end  = (pass_state_r == PASS_DRAIN) && (drain_r == '0) && !frame_done_evt;

  always_comb begin
    issue = '0;
    issue.valid = (pass_state_r == PASS_TWO) && (setup_r == '0) && i_p2_space_ok;
    issue.first = (beat_count_r == '0);
    issue.last = (beat_count_r == sym_len - 1'b1);
    issue.pad = (beat_count_r >= sym_len);
    issue.index = beat_count_r[IDX_W-1:0];
  end

  always_comb begin
    pass_state_nxt = pass_state_r;
    case (pass_state_r)
      PASS_IDLE: begin
        if (pass_pop && !pass_skip) begin
          pass_state_nxt = PASS_ONE;
        end
      end
      PASS_ONE: begin
        if (i_p1_done) begin
          pass_state_nxt = PASS_TWO;
        end
      end
      PASS_TWO: begin
        if (issue.valid && (beat_count_r == beat_end)) begin
          pass_state_nxt = PASS_DRAIN;
        end
      end
      PASS_DRAIN: begin
        if (pass_end) begin
          pass_state_nxt = PASS_IDLE;
        end
      end
      default: pass_state_nxt = PASS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_state_r <= PASS_IDLE;
      p1_start_r <= 1'b0;
      p2_start_r <= 1'b0;
      beat_count_r <= '0;
      drain_r <= '0;
      setup_r <= '0;
    end else begin
      pass_state_r <= pass_state_nxt;
      p1_start_r   <= pass_pop && !pass_skip;
      p2_start_r   <= (pass_state_r == PASS_ONE) && i_p1_done;
      if (pass_state_r == PASS_ONE) begin
        beat_count_r <= '0;
      end else if (issue.valid) begin
        beat_count_r <= beat_count_r + 1'b1;
      end
      // The first beat waits for the estimator's coefficient load and the map's pilot phase
      if ((pass_state_r == PASS_ONE) && i_p1_done) begin
        setup_r <= SETUP_W'(P2_SETUP_CYCLES);
      end else if (setup_r != '0) begin
        setup_r <= setup_r - 1'b1;
      end
      if (pass_state_r == PASS_TWO) begin
        drain_r <= DRAIN_W'(P2_PIPE_MAX);
      end else if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_bank_r <= 1'b0;
      p1_tag_r <= '0;
    end else if (pass_pop) begin
      pass_bank_r <= pass_head;
      p1_tag_r <= pass_tag;
    end
  end

  // Tag and emit flag held for the whole of pass 2 and until the next one starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_tag_r  <= '0;
      p2_emit_r <= 1'b0;
    end else if ((pass_state_r == PASS_ONE) && i_p1_done) begin
      p2_tag_r  <= p1_tag_r;
      p2_emit_r <= (i_state == CH_TRACK);
    end
  end

  // Bank state
  always_comb begin
    bank_state_nxt = bank_state_r;
    for (int b = 0; b < BANKS; b++) begin
      if (res_pop && (res_bank == 1'(b))) begin
        bank_state_nxt[b] = BANK_FILL;
      end
      if (frame_end && (wr_bank_r == 1'(b))) begin
        bank_state_nxt[b] = frame_free ? BANK_FREE : BANK_QUEUED;
      end
      if (pass_pop && (pass_head == 1'(b))) begin
        bank_state_nxt[b] = pass_skip ? BANK_FREE : BANK_PASS;
      end
      if (pass_end && (pass_bank_r == 1'(b))) begin
        bank_state_nxt[b] = BANK_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_state_r <= {BANKS{BANK_FREE}};
    end else begin
      bank_state_r <= bank_state_nxt;
    end
  end

  // Bank ports: the filling bank takes writes, the pass bank takes reads
  assign rd_en   = ((pass_state_r == PASS_ONE) && i_p1_rd_en) || (issue.valid && !issue.pad);
  assign rd_addr = (pass_state_r == PASS_ONE) ? i_p1_rd_addr : issue.index;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign ram_we[b]   = wr_en_r && (wr_bank_r == 1'(b));
    assign ram_en[b]   = ram_we[b] || (rd_en && (pass_bank_r == 1'(b)));
    assign ram_addr[b] = ram_we[b] ? wr_addr_r : rd_addr;

    jdb_ram_sp #(
        .WIDTH(BIN_W),
        .DEPTH(N_MAX)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(wr_data_r),
        .o_rdata(ram_rdata[b])
    );
  end

  // Read pipeline, three cycles from request to output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_d1_r <= '0;
      issue_d2_r <= '0;
      beat_r <= '0;
    end else begin
      issue_d1_r <= issue;
      issue_d2_r <= issue_d1_r;
      beat_r <= issue_d2_r;
      if (issue_d2_r.pad) begin
        beat_r.bin <= '0;
      end else begin
        beat_r.bin <= rd_data_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bank_r <= 1'b0;
    end else begin
      rd_bank_r <= pass_bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= ram_rdata[rd_bank_r];
    p1_rd_data_r <= rd_data_r;
  end

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_done_r <= 1'b0;
      sym_done_bank_r <= 1'b0;
      p2_done_r <= 1'b0;
      collision_out_r <= 1'b0;
      frame_cut_r <= 1'b0;
      saturation_r <= 1'b0;
    end else begin
      sym_done_r <= frame_done_evt || pass_skip || pass_end;
      if (frame_done_evt) begin
        sym_done_bank_r <= frame_done_bank;
      end else if (pass_skip) begin
        sym_done_bank_r <= pass_tag.cfg_bank;
      end else begin
        sym_done_bank_r <= p2_tag_r.cfg_bank;
      end
      p2_done_r <= pass_end;
      collision_out_r <= collision;
      frame_cut_r <= frame_end && wr_cut;
      saturation_r <= frame_end && wr_sat_r;
    end
  end

  assign o_p1_start = p1_start_r;
  assign o_p1_tag = p1_tag_r;
  assign o_p1_rd_data = p1_rd_data_r;
  assign o_p2_start = p2_start_r;
  assign o_p2_tag = p2_tag_r;
  assign o_p2_emit = p2_emit_r;
  assign o_p2_issue = issue;
  assign o_p2_beat = beat_r;
  assign o_p2_done = p2_done_r;
  assign o_pass_busy = (pass_state_r != PASS_IDLE);
  assign o_sym_done = sym_done_r;
  assign o_sym_done_bank = sym_done_bank_r;
  assign o_bank_collision = collision_out_r;
  assign o_frame_cut = frame_cut_r;
  assign o_fft_saturation = saturation_r;

`ifndef SYNTHESIS
  a_admit_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> o_bank_avail);

  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit |-> res_count_r < BANK_COUNT_W'(BANKS));

  a_pass_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_push |-> pass_ready);

  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_first |-> !frame_on_r);

  a_write_fill_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en_r |-> bank_state_r[wr_bank_r] == BANK_FILL);

  a_read_pass_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en |-> bank_state_r[pass_bank_r] == BANK_PASS && !ram_we[pass_bank_r]);

  a_p1_done_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p1_done |-> pass_state_r == PASS_ONE);

  a_p1_reads_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p1_rd_en |-> pass_state_r == PASS_ONE);

  a_beat_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_p2_issue.valid |-> ##P2_RD_LATENCY o_p2_beat.valid);

  a_frame_events_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(collision_r && frame_free));

  // Bank census
  logic [BANK_COUNT_W-1:0] census_fill;
  logic [BANK_COUNT_W-1:0] census_queued;
  logic [BANK_COUNT_W-1:0] census_pass;

  always_comb begin
    census_fill   = '0;
    census_queued = '0;
    census_pass   = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_state_r[b] == BANK_FILL) begin
        census_fill = census_fill + 1'b1;
      end
      if (bank_state_r[b] == BANK_QUEUED) begin
        census_queued = census_queued + 1'b1;
      end
      if (bank_state_r[b] == BANK_PASS) begin
        census_pass = census_pass + 1'b1;
      end
    end
  end

  // A 4K bank in its lead, or queued with the sequencer idle, is about to start its pass and
  // may carry one reservation more
  logic bank_leaving;

  assign bank_leaving = fill_lead
      || (pass_valid && (pass_state_r == PASS_IDLE) && (bank_tag_r[pass_head].mode == FFT_4K));

  a_res_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(res_count_r) + int'(census_fill) + int'(census_queued) <= BANKS + int'(bank_leaving));

  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) census_fill <= BANK_COUNT_W'(1));

  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) census_pass <= BANK_COUNT_W'(1));

  a_frame_in_fill_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_on_r |-> bank_state_r[frame_bank_r] == BANK_FILL);

  a_queue_census :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_count == census_queued);

  a_queue_head_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_valid |-> bank_state_r[pass_head] == BANK_QUEUED);

  a_pass_owns_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_state_r != PASS_IDLE |-> bank_state_r[pass_bank_r] == BANK_PASS);

  a_idle_no_pass_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_state_r == PASS_IDLE |-> census_pass == '0);
`endif

endmodule
