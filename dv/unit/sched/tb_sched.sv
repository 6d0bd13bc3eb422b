// Two FFT input buffers and the shared scheduler against a behavioural model
module tb_sched;
  import jdb_pkg::*;

  localparam int NUM_CHANNELS = 2;
  localparam int WAIT_BOUND = FFT_BLOCK + N_MAX;
  localparam int READY_SAMPLES_EXTRA = 64;
  localparam int READY_SLACK = 40;
  localparam int FETCH_SLACK = 12;
  localparam int SLOTS = 8;
  localparam int DECIDE_POS = FFT_BLOCK - INBUF_RD_LATENCY - 1;
  localparam int BANK_SKIP_DELAY = 12000;
  // jdb_reorder holds a bank in fill until 8,240 cycles after the frame's last FFT input, and
  // counts a 4K bank free for a new admission from RELEASE_LEAD beats before that
  localparam int BANK_HOLD = 8240;
  localparam int RELEASE_LEAD = 64;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;

  typedef enum {
    RESET_MID_FRAME,
    RESET_BEFORE_START,
    RESET_PASSED_OVER
  } reset_point_e;

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_CHANNELS-1:0] chan_rst_n;
  logic [NUM_CHANNELS-1:0] chan_active;
  logic [NUM_CHANNELS-1:0] bank_avail;
  logic [IDX_W-2:0] fft_in_count;

  // Window writer outputs
  logic [NUM_CHANNELS-1:0] wr_valid;
  iq16_t [NUM_CHANNELS-1:0] wr_sample;
  logic [NUM_CHANNELS-1:0] wr_first;
  logic [NUM_CHANNELS-1:0] wr_last;
  frame_tag_t [NUM_CHANNELS-1:0] wr_tag;
  fft_mode_e [NUM_CHANNELS-1:0] next_mode;

  // Buffer outputs
  logic [NUM_CHANNELS-1:0] room;
  logic [NUM_CHANNELS-1:0] frame_ready;
  frame_tag_t [NUM_CHANNELS-1:0] head_tag;
  logic [NUM_CHANNELS-1:0] rd_start;
  logic [NUM_CHANNELS-1:0] rd_valid;
  iq16_t [NUM_CHANNELS-1:0] rd_sample;
  logic [NUM_CHANNELS-1:0] rd_cut;

  // FFT input
  logic fft_valid;
  logic fft_first;
  iq16_t fft_sample;
  frame_tag_t fft_tag;
  logic fft_cut;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    jdb_fft_inbuf u_inbuf (
        .i_clk        (clk),
        .i_rst_n      (rst_n && chan_rst_n[ch]),
        .i_wr_valid   (wr_valid[ch]),
        .i_wr_sample  (wr_sample[ch]),
        .i_wr_first   (wr_first[ch]),
        .i_wr_last    (wr_last[ch]),
        .i_wr_tag     (wr_tag[ch]),
        .i_next_mode  (next_mode[ch]),
        .i_bank_avail (bank_avail[ch]),
        .o_room       (room[ch]),
        .o_frame_ready(frame_ready[ch]),
        .o_head_tag   (head_tag[ch]),
        .i_rd_start   (rd_start[ch]),
        .o_rd_valid   (rd_valid[ch]),
        .o_rd_sample  (rd_sample[ch]),
        .o_rd_cut     (rd_cut[ch])
    );
  end

  jdb_fft_sched #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_sched (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_chan_active (chan_active),
      .i_frame_ready (frame_ready),
      .i_head_tag    (head_tag),
      .o_rd_start    (rd_start),
      .i_rd_valid    (rd_valid),
      .i_rd_sample   (rd_sample),
      .i_rd_cut      (rd_cut),
      .i_bank_avail  (bank_avail),
      .i_fft_in_count(fft_in_count),
      .o_fft_valid   (fft_valid),
      .o_fft_first   (fft_first),
      .o_fft_sample  (fft_sample),
      .o_fft_tag     (fft_tag),
      .o_fft_cut     (fft_cut)
  );

  always #1 clk = ~clk;

  // FFT block counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_in_count <= '0;
    end else begin
      fft_in_count <= fft_in_count + 1'b1;
    end
  end

  // Scenario settings
  string scenario;
  longint unsigned seed;
  int frames_planned[NUM_CHANNELS];
  fft_mode_e mode[NUM_CHANNELS];
  int prefix[NUM_CHANNELS];
  real ppm[NUM_CHANNELS];
  int bank_delay[NUM_CHANNELS];
  bit drops_allowed[NUM_CHANNELS];
  bit wait_checked[NUM_CHANNELS];
  int underrun_channel;
  int underrun_pause;
  int reset_channel[$];
  int reset_frame[$];
  reset_point_e reset_point[$];
  int reset_hold;
  longint watchdog;

  // Random source, xorshift64 per scenario
  longint unsigned rng_state;

  function automatic longint unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rng_range(input int low, input int high);
    return low + int'(rng_next() % longint'(high - low + 1));
  endfunction

  function automatic real rng_unit();
    return real'(rng_next() >> 11) / 9007199254740992.0;
  endfunction

  // Sample and tag contents, a pure function of where the sample sits
  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic iq16_t sample_value(input int ch, input int epoch, input int symbol,
                                         input int index);
    return iq16_t'(mix({ch[0], epoch[3:0], symbol[10:0], index[15:0]} ^ 32'(seed)));
  endfunction

  function automatic frame_tag_t make_tag(input int ch, input int epoch, input int symbol,
                                          input fft_mode_e frame_mode);
    frame_tag_t tag;
    logic [31:0] bits;
    bits = mix({ch[0], epoch[3:0], symbol[10:0], 16'hfeed});
    tag = '0;
    tag.channel = ch[0];
    tag.epoch = epoch[EPOCH_W-1:0];
    tag.symbol = sym_num_t'(symbol);
    tag.mode = frame_mode;
    tag.scale = bits[SCALE_W-1:0];
    tag.cfg_bank = bits[13];
    tag.backoff = bits[24:14];
    tag.nco_gen = bits[28:25];
    return tag;
  endfunction

  function automatic int size_of(input fft_mode_e frame_mode);
    return (frame_mode == FFT_8K) ? N_MAX : N_MIN;
  endfunction

  // Model of one frame from its first write to its last output
  typedef struct {
    int uid;
    int slot;
    int ch;
    int epoch;
    int symbol;
    int size;
    frame_tag_t tag;
    longint ready_cycle;
    longint admit_cycle;
    longint start_cycle;
    longint reset_cycle;
    bit cut_seen;
    bit underrun_target;
  } frame_t;

  longint write_cycle[NUM_CHANNELS][SLOTS][N_MAX];
  int slot_written[NUM_CHANNELS][SLOTS];
  longint slot_threshold[NUM_CHANNELS][SLOTS];

  frame_t pending[NUM_CHANNELS][$];
  frame_t admitted[$];
  frame_t feeding;
  bit feeding_valid;

  // Writer state
  longint cycle;
  bit writer_on[NUM_CHANNELS];
  int epoch[NUM_CHANNELS];
  longint stream_index[NUM_CHANNELS];
  longint stream_base[NUM_CHANNELS];
  longint next_emit[NUM_CHANNELS];
  real period[NUM_CHANNELS];
  longint window_offset[NUM_CHANNELS];
  bit window_open[NUM_CHANNELS];
  int windows_seen[NUM_CHANNELS];
  int uid_next;
  int slot_next[NUM_CHANNELS];
  int current_slot[NUM_CHANNELS];
  frame_tag_t current_tag[NUM_CHANNELS];
  longint last_admit[NUM_CHANNELS];
  longint pause_until[NUM_CHANNELS];
  bit underrun_done;

  // Channel resets
  int reset_request;
  longint reset_release[NUM_CHANNELS];

  // Bank model
  int banks_free[NUM_CHANNELS];
  longint bank_release[NUM_CHANNELS][$];

  // Arbitration model. lost_place holds the passed-over places that channel resets took
  // away, until the channel is next admitted, to count the decisions they change.
  int last_grant;
  logic [NUM_CHANNELS-1:0] passed;
  logic [NUM_CHANNELS-1:0] lost_place;
  logic [NUM_CHANNELS-1:0] decision_eligible;
  int expect_grant;
  bit grant_checked;

  // Results
  int errors;
  int drops[NUM_CHANNELS];
  int flushed[NUM_CHANNELS];
  int written_frames[NUM_CHANNELS];
  int completed[NUM_CHANNELS];
  int cut_frames[NUM_CHANNELS];
  longint max_wait[NUM_CHANNELS];
  int skips;
  int resets_done;
  int underrun_cuts;
  int lost_place_decisions;
  int total_passed;
  int total_failed;

  function automatic void fail(input string reason);
    if (errors < 8) begin
      $display("  error %0s cycle %0d: %0s", scenario, cycle, reason);
    end
    errors++;
  endfunction

  // Channel reset
  task automatic reset_channel_now(input int ch);
    chan_active[ch] = 1'b0;
    chan_rst_n[ch]  = 1'b0;
    writer_on[ch]   = 1'b0;
    wr_valid[ch]    = 1'b0;
    wr_first[ch]    = 1'b0;
    wr_last[ch]     = 1'b0;
    window_open[ch] = 1'b0;
    lost_place[ch]  = lost_place[ch] | passed[ch];
    flushed[ch] += pending[ch].size();
    pending[ch].delete();
    foreach (admitted[i]) begin
      if (admitted[i].ch == ch && admitted[i].reset_cycle == NEVER) begin
        admitted[i].reset_cycle = cycle;
      end
    end
    if (feeding_valid && feeding.ch == ch && feeding.reset_cycle == NEVER) begin
      feeding.reset_cycle = cycle;
    end
    resets_done++;
  endtask

  task automatic restart_writer(input int ch);
    epoch[ch] = (epoch[ch] + 1) % (1 << EPOCH_W);
    stream_index[ch] = 0;
    stream_base[ch] = cycle + longint'(rng_range(2, 40));
    next_emit[ch] = stream_base[ch];
    window_offset[ch] = longint'(rng_range(0, size_of(mode[ch]) + prefix[ch] - 1));
    windows_seen[ch] = 0;
    window_open[ch] = 1'b0;
    writer_on[ch] = 1'b1;
  endtask

  // Emission time of stream sample k: the ideal time plus up to 1.5 cycles of jitter, at
  // least one cycle after the previous sample, so two samples may land back to back.
  function automatic longint emit_time(input int ch, input longint index, input longint after);
    longint ideal;
    ideal = stream_base[ch] + longint'($floor(real'(index) * period[ch] + 1.5 * rng_unit()));
    return (ideal > after) ? ideal : after + 1;
  endfunction

  // Stimulus, driven at the falling edge from registered outputs
  always @(negedge clk) begin
    if (rst_n) begin
      apply_resets();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        wr_valid[ch] = 1'b0;
        wr_first[ch] = 1'b0;
        wr_last[ch]  = 1'b0;
        while (bank_release[ch].size() > 0 && bank_release[ch][0] <= cycle) begin
          void'(bank_release[ch].pop_front());
          banks_free[ch]++;
        end
        bank_avail[ch] = banks_free[ch] > 0;
        if (writer_on[ch] && cycle >= pause_until[ch] && cycle >= next_emit[ch]) begin
          write_sample(ch);
        end
      end
    end
  end

  task automatic write_sample(input int ch);
    longint rel;
    int position;
    int window;
    int size;
    frame_t frame;
    size = size_of(mode[ch]);
    rel = stream_index[ch] - window_offset[ch];
    stream_index[ch]++;
    next_emit[ch] = emit_time(ch, stream_index[ch], cycle);

    if (rel < 0) return;
    window = int'(rel / longint'(size + prefix[ch]));
    position = int'(rel % longint'(size + prefix[ch]));
    if (position == 0) begin
      windows_seen[ch] = window + 1;
      window_open[ch] = 1'b0;
      if (window >= frames_planned[ch]) begin
        writer_on[ch] = 1'b0;
        return;
      end
      if (!room[ch]) begin
        drops[ch]++;
        if (!drops_allowed[ch]) fail($sformatf("channel %0d window %0d dropped", ch, window));
        return;
      end
      frame.uid = uid_next;
      frame.slot = slot_next[ch];
      frame.ch = ch;
      frame.epoch = epoch[ch];
      frame.symbol = window;
      frame.size = size;
      frame.tag = make_tag(ch, epoch[ch], window, mode[ch]);
      frame.ready_cycle = NEVER;
      frame.admit_cycle = NEVER;
      frame.start_cycle = NEVER;
      frame.reset_cycle = NEVER;
      frame.cut_seen = 1'b0;
      frame.underrun_target = 1'b0;
      uid_next++;
      slot_next[ch] = (slot_next[ch] + 1) % SLOTS;
      current_slot[ch] = frame.slot;
      current_tag[ch] = frame.tag;
      slot_written[ch][frame.slot] = 0;
      slot_threshold[ch][frame.slot] = NEVER;
      pending[ch].push_back(frame);
      written_frames[ch]++;
      window_open[ch] = 1'b1;
    end
    if (!window_open[ch] || position >= size) return;

    wr_valid[ch] = 1'b1;
    wr_first[ch] = (position == 0);
    wr_last[ch] = (position == size - 1);
    wr_sample[ch] = sample_value(ch, epoch[ch], window, position);
    wr_tag[ch] = current_tag[ch];
    write_cycle[ch][current_slot[ch]][position] = cycle;
    slot_written[ch][current_slot[ch]] = position + 1;
    if (position + 1 == size / 2 + READY_SAMPLES_EXTRA) begin
      slot_threshold[ch][current_slot[ch]] = cycle;
    end
  endtask

  // Monitor and model, at the rising edge on settled outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      check_ready();
      check_admission();
      check_output();
      trigger_resets();
      cycle <= cycle + 1;
    end
  end

  // A frame may be reported ready once N/2 + 64 samples are written, and must be soon after
  function automatic longint head_ready_cycle(input int ch);
    longint threshold;
    threshold = slot_threshold[ch][pending[ch][0].slot];
    if (threshold == NEVER) return NEVER;
    return (threshold > last_admit[ch] + 1) ? threshold : last_admit[ch] + 1;
  endfunction

  function automatic void check_ready();
    longint ready_at;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!chan_rst_n[ch]) continue;
      ready_at = (pending[ch].size() > 0) ? head_ready_cycle(ch) : NEVER;
      if (ready_at != NEVER && !frame_ready[ch] && cycle > ready_at + READY_SLACK) begin
        fail($sformatf("channel %0d symbol %0d not ready %0d cycles after its threshold", ch,
                       pending[ch][0].symbol, cycle - ready_at));
      end
      if (frame_ready[ch] && ready_at == NEVER) begin
        fail($sformatf("channel %0d ready before N/2 + 64 samples were written", ch));
      end
    end
  endfunction

  // Among active channels with a ready frame and a bank, one passed over at an earlier
  // admission first, then 4K before 8K, round robin within the class. None while an 8K frame
  // still has its second block to send. A channel loses its passed-over place when it is reset.
  function automatic int pick(input logic [NUM_CHANNELS-1:0] eligible,
                              input logic [NUM_CHANNELS-1:0] short_frame,
                              input logic [NUM_CHANNELS-1:0] first_class);
    logic [NUM_CHANNELS-1:0] preferred;
    int grant;
    preferred = eligible & first_class;
    if (preferred == '0) preferred = eligible & short_frame;
    if (preferred == '0) preferred = eligible;
    grant = -1;
    for (int step = 1; step <= NUM_CHANNELS; step++) begin
      int candidate;
      candidate = ((last_grant < 0 ? 0 : last_grant) + step) % NUM_CHANNELS;
      if (grant < 0 && preferred[candidate]) grant = candidate;
    end
    return grant;
  endfunction

  function automatic void check_admission();
    logic [NUM_CHANNELS-1:0] eligible;
    logic [NUM_CHANNELS-1:0] short_frame;
    bit blocked;
    int grant;

    if (fft_in_count == (IDX_W - 1)'(DECIDE_POS)) begin
      eligible = chan_active & frame_ready & bank_avail;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) short_frame[ch] = (head_tag[ch].mode == FFT_4K);
      decision_eligible = eligible;
      blocked = feeding_valid && (feeding.start_cycle + feeding.size - 1 >= cycle + 4);
      grant = -1;
      if (!blocked) begin
        grant = pick(eligible, short_frame, passed);
        if (grant >= 0 && pick(eligible, short_frame, passed | lost_place) != grant) begin
          lost_place_decisions++;
        end
        if (last_grant < 0 && eligible != 0) grant = -2;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          if (chan_active[ch] && frame_ready[ch] && !bank_avail[ch] && grant >= 0 && grant != ch)
            skips++;
        end
      end
      expect_grant = grant;
      grant_checked = 1'b0;
    end else if (!grant_checked) begin
      grant_checked = 1'b1;
      if (expect_grant == -2) begin
        if (!$onehot(rd_start)) fail("no admission after reset with a ready channel");
      end else if (expect_grant >= 0) begin
        if (rd_start != NUM_CHANNELS'(1 << expect_grant))
          fail($sformatf("admission %b, channel %0d expected", rd_start, expect_grant));
      end else if (rd_start != '0) begin
        fail($sformatf("admission %b, none expected", rd_start));
      end
    end else if (rd_start != '0) begin
      fail($sformatf("admission %b away from block position %0d", rd_start, DECIDE_POS + 1));
    end

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (rd_start[ch]) admit(ch);
    end
    passed &= chan_active;
  endfunction

  function automatic void admit(input int ch);
    frame_t frame;
    longint wait_cycles;
    last_grant = ch;
    passed = (passed | decision_eligible) & ~(NUM_CHANNELS'(1) << ch);
    lost_place[ch] = 1'b0;
    if (banks_free[ch] <= 0) fail($sformatf("channel %0d admitted without a free bank", ch));
    banks_free[ch]--;
    if (pending[ch].size() == 0) begin
      fail($sformatf("channel %0d admitted with no frame written", ch));
      return;
    end
    frame = pending[ch][0];
    frame.ready_cycle = head_ready_cycle(ch);
    void'(pending[ch].pop_front());
    last_admit[ch] = cycle;
    frame.admit_cycle = cycle;
    frame.start_cycle = cycle + INBUF_RD_LATENCY;
    wait_cycles = cycle - frame.ready_cycle;
    if (frame.ready_cycle == NEVER) fail($sformatf("channel %0d admitted before ready", ch));
    else if (wait_cycles > max_wait[ch]) max_wait[ch] = wait_cycles;
    if (wait_checked[ch] && frame.ready_cycle != NEVER && wait_cycles > WAIT_BOUND)
      fail($sformatf("channel %0d symbol %0d waited %0d cycles", ch, frame.symbol, wait_cycles));

    // A pause that lets the reader overtake the writer in this frame
    if (ch == underrun_channel && !underrun_done && frame.symbol >= 3
        && slot_written[ch][frame.slot] < frame.size / 2 + 250) begin
      underrun_done = 1'b1;
      frame.underrun_target = 1'b1;
      pause_until[ch] = cycle + underrun_pause;
      stream_base[ch] += underrun_pause;
      next_emit[ch] += underrun_pause;
    end
    admitted.push_back(frame);
  endfunction

  // Whole frames at block position 0, the right samples, zeros where cut, bubbles between
  function automatic void check_output();
    int index;
    int word;
    longint fetch;
    longint written_at;
    bit absent;
    bit present;
    iq16_t expected;

    if (admitted.size() > 0 && admitted[0].start_cycle == cycle) begin
      if (feeding_valid) fail("admitted frame starts before the previous one ended");
      feeding = admitted.pop_front();
      feeding_valid = 1'b1;
    end

    if (!feeding_valid) begin
      if (fft_valid || fft_first || fft_cut || fft_sample != '0)
        fail("output during a bubble");
      return;
    end

    index = int'(cycle - feeding.start_cycle);
    if (!fft_valid) fail($sformatf("valid low at sample %0d", index));
    if (fft_first != (index == 0)) fail($sformatf("first flag at sample %0d", index));
    if (index == 0 && fft_in_count != '0) fail("frame starts off block position 0");
    if (fft_tag != feeding.tag) begin
      fail($sformatf("tag channel %0d symbol %0d, channel %0d symbol %0d expected",
                     fft_tag.channel, fft_tag.symbol, feeding.ch, feeding.symbol));
    end

    // Underrun is certain when the word is fetched before its second sample was written,
    // and excluded once the word has had time to pass the packing FIFO
    word = index / 2;
    fetch = feeding.admit_cycle + 2 * word;
    written_at = (slot_written[feeding.ch][feeding.slot] > 2 * word + 1)
        ? write_cycle[feeding.ch][feeding.slot][2*word+1] : NEVER;
    if (feeding.reset_cycle != NEVER && feeding.reset_cycle < feeding.admit_cycle) begin
      written_at = NEVER;
    end
    absent = (written_at == NEVER) || (fetch <= written_at);
    present = (written_at != NEVER) && (fetch > written_at + FETCH_SLACK);

    if (fft_cut) begin
      if (fft_sample != '0) fail($sformatf("cut sample %0d not zero", index));
      if (!feeding.cut_seen && cycle < feeding.reset_cycle && present) begin
        fail($sformatf("channel %0d symbol %0d cut at sample %0d, which was written at cycle %0d",
                       feeding.ch, feeding.symbol, index, written_at));
      end
      feeding.cut_seen = 1'b1;
    end else begin
      expected = sample_value(feeding.ch, feeding.epoch, feeding.symbol, index);
      if (feeding.cut_seen) fail($sformatf("cut dropped at sample %0d", index));
      else if (cycle >= feeding.reset_cycle) fail($sformatf("sample %0d not cut after reset", index));
      else if (absent) fail($sformatf("channel %0d symbol %0d sample %0d sent before written",
                                      feeding.ch, feeding.symbol, index));
      else if (fft_sample != expected) begin
        fail($sformatf("channel %0d symbol %0d sample %0d is %h, %h expected", feeding.ch,
                       feeding.symbol, index, fft_sample, expected));
      end
    end

    if (index == feeding.size - 1) begin
      completed[feeding.ch]++;
      if (feeding.cut_seen) cut_frames[feeding.ch]++;
      if (feeding.underrun_target) begin
        if (!feeding.cut_seen) fail("paused frame came out uncut");
        else underrun_cuts++;
      end
      if (bank_delay[feeding.ch] >= 0) begin
        bank_release[feeding.ch].push_back(cycle + bank_delay[feeding.ch]);
      end else if (feeding.size == N_MIN) begin
        bank_release[feeding.ch].push_back(cycle + BANK_HOLD - RELEASE_LEAD);
      end else begin
        bank_release[feeding.ch].push_back(cycle + BANK_HOLD);
      end
      feeding_valid = 1'b0;
    end
  endfunction

  // Channel resets in mid-frame, between an admission and the frame's start, or just after
  // another channel was admitted ahead of this one
  function automatic void trigger_resets();
    int ch;
    bit now;
    if (reset_channel.size() == 0) return;
    ch = reset_channel[0];
    case (reset_point[0])
      RESET_BEFORE_START: begin
        now = admitted.size() > 0 && admitted[0].ch == ch && admitted[0].symbol >= reset_frame[0]
            && admitted[0].admit_cycle == cycle;
      end
      RESET_PASSED_OVER: begin
        now = passed[ch] && completed[ch] >= reset_frame[0] && admitted.size() > 0
            && admitted[$].ch != ch && admitted[$].admit_cycle == cycle;
      end
      default: begin
        now = feeding_valid && feeding.ch == ch && feeding.symbol >= reset_frame[0]
            && cycle - feeding.start_cycle == longint'(feeding.size / 3);
      end
    endcase
    if (now) begin
      void'(reset_channel.pop_front());
      void'(reset_frame.pop_front());
      void'(reset_point.pop_front());
      reset_request = ch;
    end
  endfunction

  task automatic apply_resets();
    if (reset_request >= 0) begin
      reset_channel_now(reset_request);
      reset_release[reset_request] = cycle + reset_hold;
      reset_request = -1;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!chan_rst_n[ch] && cycle >= reset_release[ch]) begin
        chan_rst_n[ch]  = 1'b1;
        chan_active[ch] = 1'b1;
        banks_free[ch]  = 2;
        foreach (admitted[i]) if (admitted[i].ch == ch) banks_free[ch]--;
        if (feeding_valid && feeding.ch == ch) banks_free[ch]--;
        bank_release[ch].delete();
        restart_writer(ch);
      end
    end
  endtask

  // Scenario runner
  task automatic clear_model();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      pending[ch].delete();
      bank_release[ch].delete();
      banks_free[ch] = 2;
      drops[ch] = 0;
      flushed[ch] = 0;
      written_frames[ch] = 0;
      completed[ch] = 0;
      cut_frames[ch] = 0;
      max_wait[ch] = 0;
      epoch[ch] = 0;
      slot_next[ch] = 0;
      pause_until[ch] = 0;
      reset_release[ch] = 0;
      last_admit[ch] = -2;
      writer_on[ch] = 1'b0;
      drops_allowed[ch] = 1'b0;
      wait_checked[ch] = 1'b1;
      bank_delay[ch] = -1;
      ppm[ch] = 10.0;
      prefix[ch] = 192;
    end
    admitted.delete();
    reset_channel.delete();
    reset_frame.delete();
    reset_point.delete();
    reset_request = -1;
    reset_hold = 40;
    feeding_valid = 1'b0;
    last_grant = -1;
    passed = '0;
    lost_place = '0;
    lost_place_decisions = 0;
    decision_eligible = '0;
    expect_grant = -1;
    grant_checked = 1'b1;
    uid_next = 0;
    errors = 0;
    skips = 0;
    resets_done = 0;
    underrun_cuts = 0;
    underrun_channel = -1;
    underrun_pause = 600;
    underrun_done = 1'b0;
  endtask

  task automatic run_scenario();
    longint limit;
    bit idle;
    rng_state = seed;

    rst_n = 1'b0;
    chan_rst_n = '1;
    chan_active = '1;
    bank_avail = '1;
    wr_valid = '0;
    wr_first = '0;
    wr_last = '0;
    wr_tag = '0;
    wr_sample = '0;
    repeat (8) @(negedge clk);

    limit = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      longint span;
      next_mode[ch] = mode[ch];
      period[ch] = 2.0 / (1.0 + ppm[ch] * 1.0e-6);
      epoch[ch] = -1;
      span = longint'(frames_planned[ch] + 2) * 2 * longint'(size_of(mode[ch]) + prefix[ch]);
      if (span > limit) limit = span;
    end
    watchdog = limit * 3 / 2 + 100000;

    rst_n = 1'b1;
    @(negedge clk);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (frames_planned[ch] > 0) restart_writer(ch);
    end

    forever begin
      @(posedge clk);
      idle = !feeding_valid && admitted.size() == 0 && reset_request < 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        idle &= !writer_on[ch] && pending[ch].size() == 0 && chan_rst_n[ch];
      end
      if (idle) break;
      if (cycle > watchdog) begin
        fail($sformatf("watchdog after %0d cycles", cycle));
        break;
      end
      if (errors > 50) break;
    end
    repeat (2 * FFT_BLOCK) @(posedge clk);

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (completed[ch] != written_frames[ch] - flushed[ch]) begin
        fail($sformatf("channel %0d: %0d frames written, %0d flushed by reset, %0d came out", ch,
                       written_frames[ch], flushed[ch], completed[ch]));
      end
      $display("NOTE %0s ch%0d: %0d windows, %0d frames out, %0d dropped, %0d cut, max wait %0d",
               scenario, ch, windows_seen[ch], completed[ch], drops[ch], cut_frames[ch],
               max_wait[ch]);
    end
    $display("NOTE %0s: %0d cycles, %0d skips for a missing bank, %0d resets, %0d underruns",
             scenario, cycle, skips, resets_done, underrun_cuts);
  endtask

  task automatic finish_scenario(input bit extra_ok, input string extra_reason);
    if (!extra_ok) fail(extra_reason);
    if (errors == 0) begin
      $display("PASS %0s", scenario);
      total_passed++;
    end else begin
      $display("FAIL %0s: %0d errors", scenario, errors);
      total_failed++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    chan_rst_n = '1;
    chan_active = '1;
    total_passed = 0;
    total_failed = 0;

    // Worst load, both channels 8K at the 192 prefix and +10 ppm, two alignments
    for (int run = 0; run < 2; run++) begin
      clear_model();
      scenario = $sformatf("sched_load_8k_cp192_%0d", run);
      seed = 64'h5eed_0000_0008_0192 + 64'(run);
      mode = '{FFT_8K, FFT_8K};
      frames_planned = '{72, 72};
      bank_delay = '{N_MAX + 1500, N_MAX + 2500};
      run_scenario();
      finish_scenario(drops[0] + drops[1] == 0, "windows dropped");
    end

    // Both channels 4K at the 192 prefix and +10 ppm, two alignments
    for (int run = 0; run < 2; run++) begin
      clear_model();
      scenario = $sformatf("sched_load_4k_cp192_%0d", run);
      seed = 64'h5eed_0000_0004_0192 + 64'(run);
      mode = '{FFT_4K, FFT_4K};
      frames_planned = '{96, 96};
      run_scenario();
      finish_scenario(drops[0] + drops[1] == 0, "windows dropped");
    end

    // 4K beside 8K, opposite clock offsets
    clear_model();
    scenario = "sched_mixed_4k_8k";
    seed = 64'h5eed_0000_0048_0192;
    mode = '{FFT_4K, FFT_8K};
    ppm = '{10.0, -10.0};
    frames_planned = '{96, 48};
    run_scenario();
    finish_scenario(drops[0] + drops[1] == 0, "windows dropped");

    // 4K at the 192 prefix beside 8K at the 1,024 prefix and at the 192 prefix, two alignments
    // each, where the 4K channel keeps up only if its bank is released before the decision
    // three blocks after its admission and its frame goes ahead of the 8K one
    for (int run = 0; run < 4; run++) begin
      clear_model();
      scenario = $sformatf("sched_mixed_4k_8k_cp%0d_%0d", (run < 2) ? 1024 : 192, run % 2);
      seed = 64'h5eed_0000_0048_1024 + 64'(run);
      mode = '{FFT_4K, FFT_8K};
      prefix = '{192, (run < 2) ? 1024 : 192};
      ppm = '{0.0, 0.0};
      frames_planned = '{160, (run < 2) ? 72 : 80};
      run_scenario();
      finish_scenario(drops[0] + drops[1] == 0, "windows dropped");
    end

    // Writer pause after the frame was admitted
    clear_model();
    scenario = "sched_underrun";
    seed = 64'h5eed_0000_0000_0600;
    mode = '{FFT_4K, FFT_4K};
    prefix = '{192, 1024};
    frames_planned = '{30, 20};
    underrun_channel = 0;
    run_scenario();
    finish_scenario(underrun_cuts == 1, "no underrun reached");

    // Channel resets mid-frame and between admission and start
    clear_model();
    scenario = "sched_chan_reset";
    seed = 64'h5eed_0000_0000_0de5;
    mode = '{FFT_8K, FFT_4K};
    frames_planned = '{24, 40};
    reset_channel = '{0, 1, 1, 0};
    reset_frame = '{4, 6, 4, 3};
    reset_point = '{RESET_MID_FRAME, RESET_MID_FRAME, RESET_BEFORE_START, RESET_BEFORE_START};
    run_scenario();
    finish_scenario(resets_done == 4, "not every reset was reached");

    // The 8K channel reset each time the 4K one was admitted ahead of it. Had it kept its
    // passed-over place, it would go ahead of the 4K frame when next ready.
    clear_model();
    scenario = "sched_reset_passed_over";
    seed = 64'h5eed_0000_0000_0a55;
    mode = '{FFT_4K, FFT_8K};
    ppm = '{10.0, -10.0};
    frames_planned = '{120, 60};
    reset_channel = '{1, 1, 1, 1};
    reset_frame = '{4, 12, 20, 28};
    reset_point = '{RESET_PASSED_OVER, RESET_PASSED_OVER, RESET_PASSED_OVER, RESET_PASSED_OVER};
    run_scenario();
    $display("NOTE %0s: %0d decisions changed by a lost place", scenario, lost_place_decisions);
    finish_scenario(resets_done == 4 && lost_place_decisions > 0,
                    "not every reset was reached, or no decision depended on a lost place");

    // Channel 1 short of banks now and then
    clear_model();
    scenario = "sched_bank_skip";
    seed = 64'h5eed_0000_0000_0ba4;
    mode = '{FFT_4K, FFT_4K};
    frames_planned = '{40, 40};
    bank_delay = '{-1, BANK_SKIP_DELAY};
    drops_allowed = '{0, 1};
    wait_checked = '{1, 0};
    run_scenario();
    finish_scenario(skips > 0, "no admission skipped a channel without a bank");

    // Channel 1 held without a bank for longer than the admission bound
    clear_model();
    scenario = "sched_bank_starved";
    seed = 64'h5eed_0000_0000_0ba5;
    mode = '{FFT_4K, FFT_4K};
    frames_planned = '{40, 40};
    bank_delay = '{-1, 30000};
    drops_allowed = '{0, 1};
    wait_checked = '{1, 0};
    run_scenario();
    finish_scenario(skips > 0, "no admission skipped a channel without a bank");

    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "test-sched failed");
    $finish;
  end

endmodule
