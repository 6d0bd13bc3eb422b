// Acquisition testbench: synthetic prefixed symbols with noise, roll-off and carrier offset
module tb_acq;
  import jdb_pkg::*;

  localparam real PI = 3.14159265358979;
  localparam real LEVEL = 6000.0;
  localparam real NOISE_17DB = 600.0;
  localparam real NOISE_35DB = 75.4;
  localparam int BUDGET = 5;
  localparam int ECHOES = 3;
  localparam int HISTORY = 1024;
  localparam int COMB_PERIOD = N_MAX / 8;
  localparam real COMB_SHARE = 0.36;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  iq16_t sample;
  chan_state_e state;
  live_cfg_t live;
  bank_cfg_t cfg;
  logic found;
  acq_result_t result;
  logic mismatch;

  jdb_acq u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (valid),
      .i_sample  (sample),
      .i_state   (state),
      .i_live    (live),
      .i_cfg     (cfg),
      .o_found   (found),
      .o_result  (result),
      .o_mismatch(mismatch)
  );

  always #1 clk = ~clk;

  // Symbol source
  real body_re[N_MAX];
  real body_im[N_MAX];
  int sym_n;
  int sym_l;
  int sym_roll;
  int sym_pos;
  real cfo;
  real noise;
  int echo_delay[ECHOES];
  real echo_re[ECHOES];
  real echo_im[ECHOES];
  real hist_re[HISTORY];
  real hist_im[HISTORY];
  logic suffix = 1'b0;
  logic comb = 1'b0;
  real comb_re[COMB_PERIOD];
  real comb_im[COMB_PERIOD];
  real tail_re[HISTORY];
  real tail_im[HISTORY];
  longint unsigned sent;
  int failures = 0;
  int cases = 0;
  int sweep_cases = 0;
  int sweep_misses = 0;
  int suffix_cases = 0;
  int suffix_misses = 0;
  real worst_time = 0.0;

  // Candidate list of the next cases, the register reset list unless a case sets its own
  int cand_list[$] = '{192, 256, 512, 768, 1024};

  // Sweep cases draw from their own generator, seeded by the case, because the simulator's
  // generator is also drawn by X assignments in the design and so depends on earlier cases
  logic own_rng = 1'b0;
  int unsigned rng_state;

  function automatic int draw(input int low, input int high);
    int unsigned value;
    if (!own_rng) return int'($urandom_range(low, high));
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    value = rng_state % (32'(high - low) + 32'd1);
    return low + int'(value);
  endfunction

  function automatic real gauss();
    real acc = 0.0;
    for (int i = 0; i < 12; i++) begin
      acc += real'(draw(0, 65535)) / 65536.0;
    end
    return acc - 6.0;
  endfunction

  function automatic logic signed [15:0] clip(input real value);
    if (value > 32767.0) return 16'sd32767;
    if (value < -32767.0) return -16'sd32767;
    return 16'($rtoi(value));
  endfunction

  // The first roll-off samples of the body are kept, because with a suffix they are sent
  // again, tapered down, over the next symbol's prefix
  task automatic new_symbol();
    if (suffix) begin
      for (int i = 0; i < sym_roll; i++) begin
        tail_re[i] = body_re[i];
        tail_im[i] = body_im[i];
      end
    end
    for (int i = 0; i < sym_n; i++) begin
      body_re[i] = LEVEL * gauss() / 1.414;
      body_im[i] = LEVEL * gauss() / 1.414;
    end
    // Scattered pilots every eighth subcarrier of an 8K body repeat every N/8 samples
    if (comb && sym_n == N_MAX) begin
      for (int i = 0; i < COMB_PERIOD; i++) begin
        comb_re[i] = LEVEL * gauss() / 1.414;
        comb_im[i] = LEVEL * gauss() / 1.414;
      end
      for (int i = 0; i < sym_n; i++) begin
        body_re[i] = $sqrt(1.0 - COMB_SHARE) * body_re[i]
            + $sqrt(COMB_SHARE) * comb_re[i % COMB_PERIOD];
        body_im[i] = $sqrt(1.0 - COMB_SHARE) * body_im[i]
            + $sqrt(COMB_SHARE) * comb_im[i % COMB_PERIOD];
      end
    end
    sym_pos = 0;
  endtask

  // Prefix samples inside the roll-off are tapered in and overlap the previous symbol's tail,
  // which is independent data or, with a suffix, the previous body's first samples tapered
  // out as the transmitter sends them. Echoes are added to the clean signal before the
  // carrier offset and the noise.
  task automatic next_sample(output iq16_t value);
    real re;
    real im;
    real phase;
    int  idx;
    int  slot;
    if (sym_pos == sym_n + sym_l) begin
      new_symbol();
    end
    if (sym_pos < sym_l) begin
      idx = sym_n - sym_l + sym_pos;
    end else begin
      idx = sym_pos - sym_l;
    end
    if (sym_pos < sym_roll && suffix) begin
      phase = 0.5 - 0.5 * $cos(PI * (real'(sym_pos) + 0.5) / real'(sym_roll));
      re = phase * body_re[idx] + (1.0 - phase) * tail_re[sym_pos];
      im = phase * body_im[idx] + (1.0 - phase) * tail_im[sym_pos];
    end else if (sym_pos < sym_roll) begin
      phase = 0.5 - 0.5 * $cos(PI * (real'(sym_pos) + 0.5) / real'(sym_roll));
      re = phase * body_re[idx] + (1.0 - phase) * LEVEL * gauss() / 1.414;
      im = phase * body_im[idx] + (1.0 - phase) * LEVEL * gauss() / 1.414;
    end else begin
      re = body_re[idx];
      im = body_im[idx];
    end
    slot = int'(sent % HISTORY);
    hist_re[slot] = re;
    hist_im[slot] = im;
    for (int e = 0; e < ECHOES; e++) begin
      if (echo_delay[e] > 0 && sent >= longint'(echo_delay[e])) begin
        slot = int'((sent - longint'(echo_delay[e])) % HISTORY);
        re += echo_re[e] * hist_re[slot] - echo_im[e] * hist_im[slot];
        im += echo_re[e] * hist_im[slot] + echo_im[e] * hist_re[slot];
      end
    end
    phase = 2.0 * PI * cfo * real'(sent) / real'(sym_n);
    value.re = clip(re * $cos(phase) - im * $sin(phase) + noise * gauss());
    value.im = clip(re * $sin(phase) + im * $cos(phase) + noise * gauss());
    sym_pos++;
  endtask

  task automatic run_case(input fft_mode_e mode, input int prefix, input int rolloff,
                          input real offset, input logic blind, input int start,
                          input int threshold = 32768, input int confirm = 1,
                          input real noise_level = NOISE_17DB, input logic echoes = 1'b0,
                          input string name = "", input logic with_suffix = 1'b0,
                          output logic ok);
    iq16_t value;
    int period;
    int limit;
    int first_sym;
    longint unsigned found_at;
    int phase_err;
    int expect_angle;
    int boundary_err;
    int early_limit;
    real found_time;
    string tags;
    string label;
    string missed;

    sym_n = (mode == FFT_8K) ? N_MAX : N_MIN;
    sym_l = prefix;
    sym_roll = rolloff;
    cfo = offset;
    noise = noise_level;
    if (!echoes) begin
      for (int e = 0; e < ECHOES; e++) echo_delay[e] = 0;
    end
    period = sym_n + sym_l;
    limit = (BUDGET + 2) * period;
    // A late boundary puts the window into the next symbol, an early one only deeper into
    // the prefix, so early is allowed up to a quarter of the clean prefix
    early_limit = 2 + ((prefix > rolloff + 32) ? (prefix - rolloff) / 4 : 8);
    suffix = with_suffix;
    // With a suffix the first prefix overlaps the tail of a symbol sent before the case
    if (suffix) begin
      new_symbol();
    end
    new_symbol();
    sym_pos = start;
    first_sym = period - start;

    live = '0;
    live.enable = 1'b1;
    live.blind = blind;
    live.cand_count = 4'(cand_list.size());
    foreach (cand_list[k]) live.cand_prefix[k] = 11'(cand_list[k]);
    live.acq_threshold = 16'(threshold);
    live.acq_confirm = 4'(confirm);
    cfg = '0;
    cfg.mode = blind ? FFT_4K : mode;
    cfg.prefix = blind ? 11'd192 : 11'(prefix);
    cfg.rolloff = 11'(rolloff);
    state = CH_SEARCH;

    // The case before can end with a sample still scheduled, so the input is cleared one
    // clock later, before the reset
    @(posedge clk);
    valid <= 1'b0;
    rst_n = 1'b0;
    sent = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    found_at = 0;
    while (sent < longint'(limit) && found_at == 0) begin
      @(posedge clk);
      // About one sample every two cycles, with some back-to-back pairs
      if (!valid || (draw(0, 15) == 0)) begin
        next_sample(value);
        sample <= value;
        valid  <= 1'b1;
        sent++;
      end else begin
        valid <= 1'b0;
      end
      if (found) begin
        found_at = sent;
      end
    end

    // Tags go through string variables, because a conditional between string literals
    // prints padded to the longer one
    tags = blind ? "" : "_prog";
    if (with_suffix) tags = {tags, "_sfx"};
    if (comb) tags = {tags, "_comb"};
    label = (name != "") ? name : $sformatf("acq_%0dk_l%0d_r%0d_s%0d_c%0d%s",
        (mode == FFT_8K) ? 8 : 4, prefix, rolloff, start, confirm, tags);
    cases++;
    ok = (found_at != 0);
    if (ok) begin
      found_time = real'(found_at) / real'(period);
      if (found_time > worst_time) worst_time = found_time;
      boundary_err = int'((longint'(result.boundary) - longint'(first_sym)) % longint'(period));
      if (boundary_err > period / 2) boundary_err -= period;
      if (boundary_err < -period / 2) boundary_err += period;
      // The angle wraps at half a subcarrier either way
      expect_angle = $rtoi(offset * 65536.0);
      phase_err = int'(16'(int'($signed(result.cfo_angle)) - expect_angle));
      phase_err = int'($signed(16'(phase_err)));
      ok = (result.mode == mode) && (result.prefix == 11'(prefix))
          && (boundary_err >= -early_limit) && (boundary_err <= 4)
          && (phase_err >= -400) && (phase_err <= 400)
          && (found_at <= longint'(BUDGET * period))
          && (mismatch == ((result.mode != cfg.mode) || (result.prefix != cfg.prefix)));

      // Checks missed, named for the known-failures list
      missed = "";
      if (result.mode != mode) missed = {missed, " [mode]"};
      if (result.prefix != 11'(prefix)) missed = {missed, " [prefix]"};
      if (boundary_err < -early_limit) missed = {missed, " [boundary_early]"};
      if (boundary_err > 4) missed = {missed, " [boundary_late]"};
      if ((phase_err < -400) || (phase_err > 400)) missed = {missed, " [angle]"};
      if (found_at > longint'(BUDGET * period)) missed = {missed, " [search_time]"};
      if (mismatch != ((result.mode != cfg.mode) || (result.prefix != cfg.prefix))) begin
        missed = {missed, " [mismatch]"};
      end
      $display(
          "%s %s mode=%0d L=%0d roll=%0d cfo=%0.3f blind=%0d start=%0d confirm=%0d noise=%0.0f echoes=%0d suffix=%0d: found after %0.2f symbols, mode=%0d L=%0d boundary err=%0d angle err=%0d (of %0d) metric=%0d mismatch=%0d%s",
          ok ? "PASS" : "FAIL", label, mode, prefix, rolloff, offset, blind, start, confirm, noise_level,
          echoes, with_suffix, found_time, result.mode, result.prefix, boundary_err, phase_err, expect_angle,
          result.metric, mismatch, missed);
    end else begin
      $display(
          "FAIL %s mode=%0d L=%0d roll=%0d cfo=%0.3f blind=%0d start=%0d confirm=%0d noise=%0.0f echoes=%0d suffix=%0d: nothing found in %0d samples [not_found]",
          label, mode, prefix, rolloff, offset, blind, start, confirm, noise_level, echoes,
          with_suffix, limit);
    end
    if (!ok) failures++;
  endtask

  task automatic check_case(input fft_mode_e mode, input int prefix, input int rolloff,
                            input real offset, input logic blind, input int start,
                            input int threshold = 32768, input int confirm = 1,
                            input logic with_suffix = 1'b0);
    logic ok;
    run_case(mode, prefix, rolloff, offset, blind, start, threshold, confirm, NOISE_17DB, 1'b0, "",
             with_suffix, ok);
  endtask

  // Sweep case drawn from its seed alone, so a miss can be replayed as a directed case
  // Three echoes inside the prefix at -12, -18 and -24 dB with random phases, 35 dB SNR,
  // register reset values (threshold 0.25, three confirmations).
  task automatic sweep_case(input int seed, input string prefix_name = "acq_sweep",
                            input logic with_suffix = 1'b0);
    fft_mode_e mode;
    int prefix;
    int rolloff;
    int start;
    int room;
    real offset;
    real angle;
    logic ok;
    int candidates[5] = '{192, 256, 512, 768, 1024};
    real echo_db[ECHOES] = '{-12.0, -18.0, -24.0};
    real echo_at[ECHOES] = '{0.15, 0.45, 0.9};

    own_rng = 1'b1;
    rng_state = 32'h9E37_79B9 ^ (32'(seed) * 32'd2654435761);
    if (rng_state == 0) rng_state = 1;
    mode = (draw(0, 1) == 1) ? FFT_8K : FFT_4K;
    prefix = candidates[draw(0, 4)];
    case (draw(0, 7))
      0: rolloff = 0;
      1, 2: rolloff = prefix;
      default: rolloff = draw(0, prefix);
    endcase
    start = draw(0, ((mode == FFT_8K) ? N_MAX : N_MIN) + prefix - 1);
    offset = (real'(draw(0, 100000)) - 50000.0) / 100000.0;
    room = (prefix - rolloff > 4) ? prefix - rolloff : 4;
    for (int e = 0; e < ECHOES; e++) begin
      echo_delay[e] = $rtoi(real'(room) * echo_at[e]);
      if (echo_delay[e] < 1) echo_delay[e] = 1;
      angle = 2.0 * PI * real'(draw(0, 65535)) / 65536.0;
      echo_re[e] = (10.0 ** (echo_db[e] / 20.0)) * $cos(angle);
      echo_im[e] = (10.0 ** (echo_db[e] / 20.0)) * $sin(angle);
    end

    run_case(mode, prefix, rolloff, offset, 1'b1, start, 16384, 3, NOISE_35DB, 1'b1,
             $sformatf("%s_%0d", prefix_name, seed), with_suffix, ok);
    if (prefix_name == "acq_sweep") begin
      sweep_cases++;
      if (!ok) sweep_misses++;
    end
    if (prefix_name == "acq_sfx_sweep") begin
      suffix_cases++;
      if (!ok) suffix_misses++;
    end
  endtask

  int missed_seeds[] = '{209, 245, 261, 275, 297, 340, 420, 427, 445, 515, 523, 579, 1091, 1280,
                         1392, 1457, 1463, 1537, 1644, 1866, 1884, 1928, 1965, 2062, 2209, 2222,
                         2224, 2234, 2254, 2264, 2302, 2490, 2598, 2693, 2720, 3237, 3240, 3472,
                         3512, 3600, 3699, 3875, 3968};

  int missed_suffix_seeds[] = '{1093, 1095, 1106, 1112, 1123, 1145, 1169, 1172, 1185, 1194, 1221,
                                1290, 1323, 1333, 1386, 1404, 1411, 1428, 1430, 1532, 1550, 1554,
                                1570, 1575, 1579, 1655, 1693, 1694, 1717, 1770, 1818, 1833, 1836,
                                1846, 1848, 1977, 1986, 1992, 2006, 2028, 2041, 2056, 2097, 2130,
                                2332, 2340, 2421, 2453, 2469, 2494, 2525, 2543, 2559, 2576, 2673,
                                2678, 2782, 2817, 2826, 2879, 2893, 2947, 2968, 2981, 3028, 3052,
                                3054, 3068, 3110, 3198, 3204, 3239, 3242, 3276, 3281, 3295, 3332,
                                3345, 3363, 3415, 3418, 3444, 3470, 3476, 3488, 3516, 3519, 3533,
                                3538, 3546, 3554, 3576, 3600, 3622, 3656, 3704, 3715, 3730, 3737,
                                3750, 3755, 3798, 3814, 3857, 3896, 3906, 3909, 3920, 3933, 3960};

  initial begin
    int sweep_count;
    int sweep_seed;
    logic comb_ok = 1'b0;

    state  = CH_SEARCH;
    sample = '0;
    if (!$value$plusargs("sweep=%d", sweep_count)) sweep_count = 300;
    if (!$value$plusargs("seed=%d", sweep_seed)) sweep_seed = 1;

    check_case(FFT_4K, 192, 0, 0.10, 1'b1, 100);
    check_case(FFT_8K, 1024, 128, -0.30, 1'b1, 3000);
    check_case(FFT_4K, 512, 64, 0.45, 1'b1, 4000);
    check_case(FFT_8K, 192, 192, -0.05, 1'b1, 50);
    check_case(FFT_4K, 256, 0, 0.20, 1'b0, 1000);
    check_case(FFT_8K, 768, 256, 0.0, 1'b1, 7000);

    // Start phase across a whole symbol at the register reset values (threshold 0.25, three
    // confirmations), with the first and last prefix samples and the first body sample
    check_case(FFT_4K, 192, 64, 0.30, 1'b1, 0, 16384, 3);
    check_case(FFT_4K, 192, 64, 0.30, 1'b1, 1, 16384, 3);
    check_case(FFT_4K, 192, 64, 0.30, 1'b1, 28, 16384, 3);
    check_case(FFT_4K, 192, 64, 0.30, 1'b1, 191, 16384, 3);
    check_case(FFT_4K, 192, 64, 0.30, 1'b1, 192, 16384, 3);
    for (int start = 67; start < 4288; start += 67) begin
      check_case(FFT_4K, 192, 64, 0.30, 1'b1, start, 16384, 3);
    end

    // Roll-off equal to the prefix during the blind search
    for (int start = 0; start < 4288; start += 536) begin
      check_case(FFT_4K, 192, 192, 0.30, 1'b1, start, 16384, 3);
    end
    check_case(FFT_4K, 192, 192, 0.30, 1'b1, 2242, 16384, 3);
    check_case(FFT_8K, 192, 192, -0.20, 1'b1, 5000, 16384, 3);

    // Search time at the 1,024 prefix
    for (int start = 0; start < 5120; start += 640) begin
      check_case(FFT_4K, 1024, 128, 0.30, 1'b1, start, 16384, 3);
    end
    check_case(FFT_4K, 1024, 128, 0.30, 1'b1, 2461, 16384, 3);
    check_case(FFT_8K, 1024, 128, -0.30, 1'b1, 9000, 16384, 3);

    // A prefix that starts at the entry into search, 8K
    check_case(FFT_8K, 192, 64, 0.30, 1'b1, 0, 16384, 3);
    check_case(FFT_8K, 1024, 128, -0.30, 1'b1, 0, 16384, 3);

    // Sweep seeds that missed once, replayed on every run
    foreach (missed_seeds[k]) begin
      sweep_case(missed_seeds[k], "acq_seed");
    end

    // Seeded sweep
    for (int k = 0; k < sweep_count; k++) begin
      sweep_case(sweep_seed + k);
    end

    // Directed cases with the transmitter's cyclic suffix
    check_case(FFT_4K, 192, 0, 0.10, 1'b1, 100, 32768, 1, 1'b1);
    check_case(FFT_8K, 1024, 128, -0.30, 1'b1, 3000, 32768, 1, 1'b1);
    check_case(FFT_4K, 512, 64, 0.45, 1'b1, 4000, 32768, 1, 1'b1);
    check_case(FFT_8K, 192, 192, -0.05, 1'b1, 50, 32768, 1, 1'b1);
    check_case(FFT_4K, 256, 0, 0.20, 1'b0, 1000, 32768, 1, 1'b1);
    check_case(FFT_8K, 768, 256, 0.0, 1'b1, 7000, 32768, 1, 1'b1);
    for (int start = 0; start < 4288; start += 536) begin
      check_case(FFT_4K, 192, 64, 0.30, 1'b1, start, 16384, 3, 1'b1);
      check_case(FFT_4K, 192, 192, 0.30, 1'b1, start, 16384, 3, 1'b1);
    end
    for (int start = 0; start < 5120; start += 640) begin
      check_case(FFT_4K, 1024, 128, 0.30, 1'b1, start, 16384, 3, 1'b1);
    end
    check_case(FFT_8K, 192, 64, 0.30, 1'b1, 0, 16384, 3, 1'b1);
    check_case(FFT_8K, 256, 128, -0.20, 1'b1, 5000, 16384, 3, 1'b1);
    check_case(FFT_8K, 256, 256, 0.20, 1'b1, 2000, 16384, 3, 1'b1);
    check_case(FFT_8K, 1024, 128, -0.30, 1'b1, 0, 16384, 3, 1'b1);

    // Seeded sweep with the suffix, the same cases as the sweep above
    for (int k = 0; k < sweep_count; k++) begin
      sweep_case(sweep_seed + k, "acq_sfx_sweep", 1'b1);
    end

    // Suffix sweep seeds of make sweep-acq that missed, replayed last so that no case above
    // changes
    foreach (missed_suffix_seeds[k]) begin
      sweep_case(missed_suffix_seeds[k], "acq_sfx_seed", 1'b1);
    end

    // 8K with the pilot comb of the top-level tables, which lag 4,096 sees as runs of |P|/R
    // near 0.3. These come last, so that no case above changes, and each reseeds the
    // simulator's generator, so that its stimulus does not depend on the cases before it.
    comb = 1'b1;
    for (int start = 0; start < 9216; start += 768) begin
      void'($urandom(32'(start) + 32'd1));
      run_case(FFT_8K, 1024, 128, -0.30, 1'b1, start, 16384, 3, NOISE_35DB, 1'b0, "", 1'b1,
               comb_ok);
    end
    for (int start = 0; start < 8448; start += 704) begin
      void'($urandom(32'(start) + 32'd2));
      run_case(FFT_8K, 256, 64, 0.20, 1'b1, start, 16384, 3, NOISE_35DB, 1'b0, "", 1'b1, comb_ok);
    end
    comb = 1'b0;

    // Candidate lists with repeats, zeros between entries and any order
    cand_list = '{256, 256};
    void'($urandom(32'd3));
    run_case(FFT_4K, 256, 64, 0.20, 1'b1, 1000, 16384, 3, NOISE_35DB, 1'b0, "acq_cand_repeat_256",
             1'b0, comb_ok);
    cand_list = '{512, 512};
    void'($urandom(32'd4));
    run_case(FFT_4K, 512, 64, -0.10, 1'b1, 2500, 16384, 3, NOISE_35DB, 1'b0, "acq_cand_repeat_512",
             1'b0, comb_ok);
    cand_list = '{256, 192, 256};
    void'($urandom(32'd5));
    run_case(FFT_4K, 256, 64, 0.30, 1'b1, 300, 16384, 3, NOISE_35DB, 1'b0,
             "acq_cand_repeat_split", 1'b0, comb_ok);
    cand_list = '{192, 0, 192, 0, 1024, 1024};
    void'($urandom(32'd6));
    run_case(FFT_8K, 192, 64, -0.20, 1'b1, 5000, 16384, 3, NOISE_35DB, 1'b0,
             "acq_cand_repeat_zeros", 1'b0, comb_ok);
    cand_list = '{0, 1024, 768, 512, 256, 192, 0, 768};
    void'($urandom(32'd7));
    run_case(FFT_4K, 768, 128, 0.10, 1'b1, 2000, 16384, 3, NOISE_35DB, 1'b0,
             "acq_cand_descending", 1'b0, comb_ok);
    cand_list = '{192, 256, 512, 768, 1024};

    $display("tb_acq: %0d cases, worst search %0.3f symbols, sweep %0d cases from seed %0d, %0d missed",
             cases, worst_time, sweep_cases, sweep_seed, sweep_misses);
    $display("tb_acq: suffix sweep %0d cases from seed %0d, %0d missed", suffix_cases, sweep_seed,
             suffix_misses);
    if (failures == 0) begin
      $display("tb_acq: PASS");
      $finish;
    end else begin
      $display("tb_acq: FAIL (%0d cases)", failures);
      $fatal(1);
    end
  end

endmodule
