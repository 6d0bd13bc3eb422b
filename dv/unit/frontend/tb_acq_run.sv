// Blind run detector testbench: one lag of jdb_acq_run against the run rule
module tb_acq_run_lag
  import jdb_pkg::*;
#(
    parameter int LAG = N_MIN,
    parameter int SEEDS = 200
) (
    input logic clk,
    output logic done,
    output int failures,
    output int cases
);

  // Rule constants
  localparam int RISE = 64;
  localparam int FALL = 16;
  localparam int HOLD = LAG / 2;
  localparam int CUT_MARGIN = 40;
  localparam int TOLERANCE = 32;
  localparam int MARGIN = 16;
  // Samples that can pass between the end of a run and its hit, at most one per cycle over
  // two walks of the candidate list
  localparam int LATENCY = 32;
  localparam int COUNT_MASK = (1 << COUNT_W) - 1;
  localparam string NAME = (LAG == N_MIN) ? "acq_run_lag4096" : "acq_run_lag8192";

  logic rst_n = 1'b0;
  logic active = 1'b0;
  logic valid = 1'b0;
  logic qual = 1'b0;
  logic firm = 1'b0;
  logic full = 1'b0;
  logic live = 1'b0;
  sample_count_t count = '0;
  logic [3:0] cand_count;
  logic [CAND_MAX-1:0][PREFIX_W-1:0] cand_prefix;
  logic hit;
  logic [PREFIX_W-1:0] hit_prefix;

  jdb_acq_run #(
      .LAG(LAG)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_active     (active),
      .i_valid      (valid),
      .i_qual       (qual),
      .i_firm       (firm),
      .i_full       (full),
      .i_live       (live),
      .i_count      (count),
      .i_cand_count (cand_count),
      .i_cand_prefix(cand_prefix),
      .o_hit        (hit),
      .o_prefix     (hit_prefix)
  );

  // Runs seen by the design
  int dut_runs;

  always @(posedge clk) begin
    if (rst_n && active && u_dut.fall) dut_runs++;
  end

  // Own generator, so that each case depends on its seed alone
  int unsigned rng_state;

  function automatic int draw(input int low, input int high);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return low + int'(rng_state % 32'(high - low + 1));
  endfunction

  // Stimulus of one case
  int candidates[$] = '{192, 256, 512, 768, 1024};
  bit stim_qual[];
  bit stim_firm[];
  int live_at;
  int full_at;
  int count_start;
  int busy_percent;

  task automatic clear_stimulus(input int samples);
    stim_qual = new[samples];
    stim_firm = new[samples];
    live_at = 0;
    full_at = 0;
    count_start = 0;
    busy_percent = 60;
  endtask

  // Qualifying stretch [start, start + length), firm over [start + firm_from, start + firm_to)
  task automatic put_stretch(input int start, input int length, input int firm_from = 0,
                             input int firm_to = 0);
    for (int i = start; i < start + length && i < stim_qual.size(); i++) begin
      if (i < 0) continue;
      stim_qual[i] = 1'b1;
      if ((i - start) >= firm_from && (i - start) < firm_to) stim_firm[i] = 1'b1;
    end
  endtask

  // Model of the run rule
  typedef struct packed {
    int start;
    int stop;
    bit firm;
    bit cut;
  } run_t;

  typedef struct packed {
    bit hit;
    int hit_at;
    int prefix;
    int runs;
  } outcome_t;

  function automatic int distance(input int a, input int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic bit snap(input run_t newer, input run_t older, output int prefix);
    int spacing;
    int offset;
    int best;
    int best_error;
    int second_error;
    int error;
    int listed;

    spacing = ((newer.start + newer.stop) - (older.start + older.stop)) / 2;
    offset = spacing - LAG;
    prefix = 0;
    if (offset < 0 || offset >= 2048 || !(newer.firm || older.firm)) return 1'b0;
    listed = (candidates.size() < CAND_MAX) ? candidates.size() : CAND_MAX;
    best = 0;
    best_error = 1 << 30;
    for (int k = 0; k < listed; k++) begin
      if (candidates[k] == 0) continue;
      error = distance(offset, candidates[k]);
      if (error < best_error) begin
        best_error = error;
        best = candidates[k];
      end
    end
    second_error = 4095;
    for (int k = 0; k < listed; k++) begin
      if (candidates[k] == 0 || candidates[k] == best) continue;
      error = distance(offset, candidates[k]);
      if (error < second_error) second_error = error;
    end
    prefix = best;
    return (best != 0) && (best_error <= TOLERANCE + best / 16)
        && (best_error + MARGIN <= second_error);
  endfunction

  function automatic outcome_t model();
    outcome_t result;
    run_t history[$];
    run_t current;
    bit in_run = 1'b0;
    bit armed = 1'b0;
    bit armed_cut = 1'b0;
    bit firm_seen = 1'b0;
    bit any_run = 1'b0;
    int stretch = 0;
    int closing = 0;
    int blocked_to = -1;
    int prefix;
    bit pass;

    result = '{hit: 1'b0, hit_at: -1, prefix: 0, runs: 0};
    for (int i = 0; i < stim_qual.size(); i++) begin
      if (!stim_qual[i]) begin
        if (!in_run) firm_seen = 1'b0;
        stretch = 0;
        armed = (i >= live_at);
        armed_cut = (i < full_at);
      end else begin
        if (stim_firm[i]) firm_seen = 1'b1;
        if (armed) stretch++;
        if (!armed && !any_run) blocked_to = i + HOLD;
      end

      // Start on the RISE-th qualifying sample of an armed stretch, outside the hold
      if (stim_qual[i] && !in_run && stretch == RISE && i > blocked_to) begin
        in_run = 1'b1;
        current.start = i;
        current.cut = armed_cut;
        closing = 0;
        continue;
      end
      if (!in_run) continue;

      // End on the FALL-th non-qualifying sample, timed from the first
      if (stim_qual[i]) begin
        closing = 0;
        continue;
      end
      closing++;
      if (closing == 1) current.stop = i;
      if (closing < FALL) continue;

      in_run = 1'b0;
      any_run = 1'b1;
      current.firm = firm_seen;
      result.runs++;
      if (current.firm || current.cut) blocked_to = i + HOLD;

      // Cut-run reject, then the last run and the one before it
      pass = 1'b0;
      if (history.size() > 0) begin
        run_t last = history[$];
        if (last.cut && (last.stop - last.start) + CUT_MARGIN + ((current.stop - current.start) >> 4)
            < (current.stop - current.start)) begin
          history.delete();
        end else begin
          pass = snap(current, last, prefix);
          if (!pass && history.size() > 1) pass = snap(current, history[history.size()-2], prefix);
        end
      end
      history.push_back(current);
      if (history.size() > 2) void'(history.pop_front());
      if (pass) begin
        result.hit = 1'b1;
        result.hit_at = i;
        result.prefix = prefix;
        return result;
      end
    end
    return result;
  endfunction

  function automatic string describe(input bit was_hit, input int at, input int prefix);
    if (!was_hit) return "no hit";
    return $sformatf("hit %0d at sample %0d", prefix, at);
  endfunction

  // Drive one case and compare the first hit and the run count with the expectation
  task automatic drive(input outcome_t expect_out, output string error);
    int next;
    int last;
    bit seen;
    int seen_at;
    int seen_prefix;
    int dut_runs_at_hit;

    @(negedge clk);
    rst_n = 1'b0;
    active = 1'b0;
    valid = 1'b0;
    for (int k = 0; k < CAND_MAX; k++) begin
      cand_prefix[k] = (k < candidates.size()) ? PREFIX_W'(candidates[k]) : '0;
    end
    cand_count = 4'(candidates.size());
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    active = 1'b1;
    dut_runs = 0;
    @(negedge clk);

    next = 0;
    last = -1;
    seen = 1'b0;
    seen_at = -1;
    seen_prefix = 0;
    dut_runs_at_hit = 0;
    while (next < stim_qual.size() + LATENCY) begin
      if (hit) begin
        seen = 1'b1;
        seen_at = last;
        seen_prefix = int'(hit_prefix);
        dut_runs_at_hit = dut_runs;
        break;
      end
      if (next < stim_qual.size() && draw(1, 100) <= busy_percent) begin
        valid = 1'b1;
        qual = stim_qual[next];
        firm = stim_firm[next];
        live = (next >= live_at);
        full = (next >= full_at);
        count = sample_count_t'((count_start + next) & COUNT_MASK);
        last = next;
        next++;
      end else begin
        valid = 1'b0;
        qual = 1'($urandom_range(0, 1));
        firm = 1'($urandom_range(0, 1));
        if (next >= stim_qual.size()) next++;
      end
      @(negedge clk);
    end
    valid = 1'b0;
    if (!seen) dut_runs_at_hit = dut_runs;

    error = "";
    if (seen != expect_out.hit) begin
      error = $sformatf("%s, expected %s [hit]", describe(seen, seen_at, seen_prefix),
                        describe(expect_out.hit, expect_out.hit_at, expect_out.prefix));
    end else if (seen && (seen_at < expect_out.hit_at || seen_at > expect_out.hit_at + LATENCY)) begin
      error = $sformatf("%s, expected from the run ending at sample %0d [hit_time]",
                        describe(seen, seen_at, seen_prefix), expect_out.hit_at);
    end else if (seen && seen_prefix != expect_out.prefix) begin
      error = $sformatf("prefix %0d, expected %0d [prefix]", seen_prefix, expect_out.prefix);
    end else if (dut_runs_at_hit != expect_out.runs) begin
      error = $sformatf("%0d runs, expected %0d [runs]", dut_runs_at_hit, expect_out.runs);
    end
  endtask

  // Directed case, checked against the outcome it was built for, by the model and the design
  task automatic directed(input string name, input outcome_t planned);
    outcome_t modelled;
    string error;

    cases++;
    modelled = model();
    if (modelled != planned) begin
      failures++;
      $display("FAIL %s_%s: model gives %s with %0d runs, the case was built for %s with %0d [model]",
               NAME, name, describe(modelled.hit, modelled.hit_at, modelled.prefix), modelled.runs,
               describe(planned.hit, planned.hit_at, planned.prefix), planned.runs);
      return;
    end
    drive(planned, error);
    if (error != "") begin
      failures++;
      $display("FAIL %s_%s: %s", NAME, name, error);
    end else begin
      $display("PASS %s_%s: %s, %0d runs", NAME, name,
               describe(planned.hit, planned.hit_at, planned.prefix), planned.runs);
    end
  endtask

  // True peak shape of the directed cases
  localparam int PREFIX = (LAG == N_MIN) ? 512 : 1024;
  localparam int PERIOD = LAG + PREFIX;
  localparam int PEAK_LEN = 500;
  localparam int FIRST_PEAK = 600;
  localparam int PEAKS = 5;

  function automatic int peak_at(input int k);
    return FIRST_PEAK + k * PERIOD;
  endfunction

  // Index of the sample that ends the run of a stretch
  function automatic int run_end(input int start, input int length);
    return start + length + FALL - 1;
  endfunction

  task automatic put_peaks(input int from = 0);
    for (int k = from; k < PEAKS; k++) put_stretch(peak_at(k), PEAK_LEN, 150, 350);
  endtask

  // Random case: true peaks with jitter, weak bursts and ragged tails anywhere in between
  task automatic random_case(input int seed, output string error, output outcome_t expected);
    int prefix;
    int period;
    int first;
    int length;
    int at;
    int stop;
    int burst;

    rng_state = 32'h2545_F491 ^ (32'(seed) * 32'd2654435761) ^ 32'(LAG);
    if (rng_state == 0) rng_state = 1;
    candidates = '{192, 256, 512, 768, 1024};
    prefix = candidates[draw(0, 4)];
    period = LAG + prefix;
    clear_stimulus(6 * period + 2000);
    live_at = draw(0, 3000);
    full_at = live_at + 128;
    first = live_at + draw(-200, period);
    count_start = (draw(0, 3) == 0) ? COUNT_MASK + 1 - draw(1, 4 * period) : draw(0, 1 << 20);
    busy_percent = draw(40, 100);
    length = draw(160, 700);

    for (int k = 0; k < 6; k++) begin
      at = first + k * period + draw(-6, 6);
      stop = at + length + draw(-12, 12);
      if (draw(0, 9) < 8) begin
        put_stretch(at, stop - at, draw(0, (stop - at) / 2), draw((stop - at) / 2, stop - at));
      end else begin
        put_stretch(at, stop - at);
      end

      // Ragged tail inside the hold
      if (draw(0, 2) == 0) begin
        burst = stop + FALL + draw(0, HOLD - 200);
        put_stretch(burst, draw(20, 200), 0, (draw(0, 3) == 0) ? 200 : 0);
      end

      // Weak bursts before the next peak, most of them in the half symbol ahead of it
      repeat (draw(0, 2)) begin
        burst = (draw(0, 3) == 0) ? stop + FALL + draw(0, period - length)
                                  : first + (k + 1) * period - draw(100, HOLD);
        put_stretch(burst, draw(20, 240), 0, (draw(0, 9) == 0) ? 240 : 0);
      end
    end

    expected = model();
    drive(expected, error);
  endtask

  // Cases
  initial begin
    outcome_t planned;
    int burst;
    int fragment;
    int random_failures;
    int random_hits;
    string error;
    outcome_t expected;

    done = 1'b0;
    failures = 0;
    cases = 0;
    rng_state = 32'h1234_5678 ^ 32'(LAG);

    // A weak run a quarter symbol ahead of the second peak must not hide it
    clear_stimulus(PEAKS * PERIOD + 2000);
    put_peaks();
    burst = peak_at(1) - LAG / 4 - 112;
    put_stretch(burst, 112);
    planned = '{hit: 1'b1, hit_at: run_end(peak_at(1), PEAK_LEN), prefix: PREFIX, runs: 3};
    directed("weak_burst", planned);

    // A weak burst just after the hold of every peak
    clear_stimulus(PEAKS * PERIOD + 2000);
    put_peaks();
    for (int k = 1; k < PEAKS; k++) put_stretch(peak_at(k) - HOLD + 300, 90);
    planned = '{hit: 1'b1, hit_at: run_end(peak_at(1), PEAK_LEN), prefix: PREFIX, runs: 3};
    directed("weak_bursts", planned);

    // A peak's ragged tail, weak and firm fragments inside its hold, counts once
    clear_stimulus(PEAKS * PERIOD + 2000);
    put_peaks();
    for (int k = 0; k < PEAKS; k++) begin
      fragment = peak_at(k) + PEAK_LEN + 40;
      put_stretch(fragment, 90);
      put_stretch(fragment + 200, 150, 60, 80);
      put_stretch(fragment + HOLD - 400, 120);
    end
    planned = '{hit: 1'b1, hit_at: run_end(peak_at(1), PEAK_LEN), prefix: PREFIX, runs: 2};
    directed("ragged_tail", planned);

    // Peaks that dip after a weak first fragment give two runs each. The weak one pairs with
    // the firm fragment of the peak before 140 samples short, between candidates, and the firm
    // one then snaps on its retry.
    clear_stimulus(PEAKS * PERIOD + 2000);
    for (int k = 0; k < PEAKS; k++) begin
      put_stretch(peak_at(k), 80);
      put_stretch(peak_at(k) + 100, 160, 40, 120);
    end
    planned = '{hit: 1'b1, hit_at: run_end(peak_at(1) + 100, 160), prefix: PREFIX, runs: 4};
    directed("weak_first_fragment", planned);

    // Weak runs every N/8 samples, as the 8K pilot comb gives lag 4,096, snap to nothing
    clear_stimulus(PEAKS * PERIOD + 2000);
    for (int at = 300; at < PEAKS * PERIOD; at += N_MAX / 8) put_stretch(at, draw(80, 900));
    planned = model();
    if (!planned.hit && planned.runs > PEAKS) begin
      directed("comb", planned);
    end else begin
      failures++;
      cases++;
      $display("FAIL %s_comb: stimulus gives %0d runs and %s [model]", NAME, planned.runs,
               describe(planned.hit, planned.hit_at, planned.prefix));
    end

    // A weak run cut by the fill still loads the hold, so its tail fragment is no run and the
    // cut-run reject drops it against the second peak. A fragment that counted would pair
    // with the second peak into a false prefix 256 short of the true one.
    clear_stimulus(PEAKS * PERIOD + 2000);
    live_at = FIRST_PEAK - 10;
    full_at = live_at + 128;
    put_stretch(FIRST_PEAK, 300);
    put_stretch(FIRST_PEAK + 446, 120);
    put_peaks(1);
    planned = '{hit: 1'b1, hit_at: run_end(peak_at(2), PEAK_LEN), prefix: PREFIX, runs: 3};
    directed("cut_tail", planned);

    // Counts that wrap inside a case
    clear_stimulus(PEAKS * PERIOD + 2000);
    put_peaks();
    count_start = COUNT_MASK + 1 - peak_at(1) - 100;
    planned = '{hit: 1'b1, hit_at: run_end(peak_at(1), PEAK_LEN), prefix: PREFIX, runs: 2};
    directed("count_wrap", planned);

    // Random timing
    random_failures = 0;
    random_hits = 0;
    for (int seed = 1; seed <= SEEDS; seed++) begin
      random_case(seed, error, expected);
      if (expected.hit) random_hits++;
      if (error != "") begin
        if (random_failures < 10) $display("  %s seed %0d: %s", NAME, seed, error);
        random_failures++;
      end
    end
    cases++;
    if (random_failures != 0) begin
      failures++;
      $display("FAIL %s_random: %0d of %0d seeds differ from the model [random]", NAME,
               random_failures, SEEDS);
    end else begin
      $display("PASS %s_random: %0d seeds, %0d of them with a hit", NAME, SEEDS, random_hits);
    end

    done = 1'b1;
  end

endmodule

module tb_acq_run;
  import jdb_pkg::*;

  logic clk = 1'b0;
  logic done_4k;
  logic done_8k;
  int failures_4k;
  int failures_8k;
  int cases_4k;
  int cases_8k;
  longint unsigned cycles = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycles++;

  tb_acq_run_lag #(
      .LAG(N_MIN)
  ) u_lag_4k (
      .clk     (clk),
      .done    (done_4k),
      .failures(failures_4k),
      .cases   (cases_4k)
  );

  tb_acq_run_lag #(
      .LAG(N_MAX)
  ) u_lag_8k (
      .clk     (clk),
      .done    (done_8k),
      .failures(failures_8k),
      .cases   (cases_8k)
  );

  initial begin
    wait (done_4k && done_8k);
    $display("tb_acq_run: %0d cases, %0d cycles", cases_4k + cases_8k, cycles);
    if (failures_4k + failures_8k == 0) begin
      $display("tb_acq_run: PASS");
      $finish;
    end else begin
      $display("tb_acq_run: FAIL (%0d cases)", failures_4k + failures_8k);
      $fatal(1);
    end
  end

endmodule
