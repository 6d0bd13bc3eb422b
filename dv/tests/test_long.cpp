// Long runs for the timing, loop and load targets, outside CI
#include <algorithm>
#include <climits>
#include <cmath>
#include <map>
#include <vector>

#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

LinkSpec long_spec() {
  LinkSpec spec;
  spec.fft_size = 8192;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  spec.snr_db = 35.0;
  return spec;
}

void check_tracking(const ChannelRig& rig, size_t skip, double max_phase) {
  double worst = 0.0;
  for (size_t i = skip; i < rig.reports.size(); i++) worst = std::max(worst, std::fabs(rig.reports[i].phase));
  MerSummary summary = summarize(rig.reports, skip);
  note(format("rms timing error %.4f samples, worst common phase %.4f rad over %d symbols", summary.rms_delay, worst, summary.symbols));
  if (summary.rms_delay >= 0.02) fail(format("RMS timing error %.4f samples, limit 0.02", summary.rms_delay));
  if (worst > max_phase) fail(format("common phase error reached %.4f rad, bound %.2f", worst, max_phase));
}

// Window starts from the bound probe against the channel model, the target's own quantity
WindowTiming note_window_timing(const Env& env, const ChannelRig& rig, size_t skip) {
  const WindowTiming timing = window_timing(env, rig, skip);
  note(format("timing error at the FFT input %.4f samples rms, peak %.4f, mean %+.4f, rms about the mean %.4f over %d symbols",
              timing.rms, timing.peak, timing.mean, timing.spread, timing.symbols));
  return timing;
}

void check_window_timing(const Env& env, const ChannelRig& rig, size_t skip) {
  const WindowTiming timing = note_window_timing(env, rig, skip);
  if (timing.rms >= 0.02) fail(format("RMS timing error at the FFT input %.4f samples, limit 0.02 [run_timing]", timing.rms));
}

Register timing_8k_2000("timing_8k_2000", 1, 45000000, [](Env& env) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", long_spec(), seed_from_name(env.name()));
  run_symbols(env, *rig, 2000, 2000 + rig->tables.sp.period + 40);
  check_acquisition(*rig);
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  check_mer(*rig, rig->tables.sp.period, 0.5);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock lost");
  if (symbol_gaps(*rig, 0)) fail("symbols missing from the stream");
  check_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

// Guarantee across an instant sample-clock step (Interface specification, Input
// samples). The symbols from the one in which the step falls up to the recovery count may
// read below the per-symbol floor, as in the rate_step tests, which is stricter than the
// specification. From the fifth 8K symbol after it the windows are back within 0.02 sample
// rms of their place, and from one pattern period later the MER is back within 0.5 dB of the
// ideal receiver, each until the next step.
constexpr int STEP_RECOVERY_8K = 5;
constexpr double SYMBOL_FLOOR_DB = 20.0;
// Still catches a corrupted or misnumbered symbol while the step symbol is checked here
constexpr double STEP_SYMBOL_FLOOR_DB = 15.0;
constexpr int FRAC_BITS = 30;

// The tx symbol in which a step from the channel's next sample on falls
int64_t step_symbol(const ChannelRig& rig) {
  const double time = rig.channel.position(rig.channel.produced());
  const auto& sent = rig.tx.symbols();
  int64_t found = -1;
  for (size_t i = 0; i < sent.size(); i++) {
    if (sent[i].start <= time) found = static_cast<int64_t>(i);
  }
  if (found < 0) fail("clock step before the first symbol");
  return found;
}

// Window start against the channel model for every output symbol, as window_timing
// measures it over the run
std::vector<double> window_errors(const ChannelRig& rig) {
  std::map<uint16_t, int64_t> start;
  for (const auto& window : probe_windows(rig.ch)) start[window.symbol] = window.position;
  std::vector<double> errors;
  for (const auto& report : rig.reports) {
    auto found = start.find(report.symbol);
    if (found == start.end()) fail(format("timing probe saw no window for output symbol %u", report.symbol));
    const int64_t whole = found->second >> FRAC_BITS;
    const double frac = std::ldexp(static_cast<double>(found->second & ((int64_t{1} << FRAC_BITS) - 1)), -FRAC_BITS);
    const double sampled = rig.channel.position(whole) + frac * (rig.channel.position(whole + 1) - rig.channel.position(whole));
    const TxSymbol& sent = rig.tx.symbols()[report.tx_symbol];
    errors.push_back(sampled - (sent.start + sent.prefix - rig.tables.backoff));
  }
  return errors;
}

// +10 to -10 ppm and back, each step instant, with the step symbols for the rule
std::vector<int64_t> run_clock_steps(Env& env, ChannelRig& rig) {
  std::vector<int64_t> steps;
  rig.checker.min_symbol_mer_db = STEP_SYMBOL_FLOOR_DB;
  run_symbols(env, rig, 300, 300 + rig.tables.sp.period + 40);
  steps.push_back(step_symbol(rig));
  rig.channel.set_sco_ppm(-10.0);
  run_symbols(env, rig, 250, 270);
  steps.push_back(step_symbol(rig));
  rig.channel.set_sco_ppm(10.0);
  run_symbols(env, rig, 250, 270);
  return steps;
}

// The rule over the run: lock, no symbol lost, the floor outside the recoveries, and the
// timing and MER of the stretch before the first step and of the stretch after each step.
// Every figure is noted first, and the failure line names every miss.
void check_clock_steps(Env& env, const ChannelRig& rig, const std::vector<int64_t>& steps) {
  std::vector<std::string> misses;
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) misses.push_back("lock lost over the clock step [lock_lost]");
  if (symbol_gaps(rig, 0)) misses.push_back("symbols missing over the clock step [symbols_missing]");
  if (rig.reports.empty()) fail("no output symbols");

  const std::vector<double> errors = window_errors(rig);
  for (size_t i = 0; i < rig.reports.size(); i++) {
    const SymbolReport& report = rig.reports[i];
    const double mer = db10(report.signal_power / report.error_power);
    const bool recovering = std::any_of(steps.begin(), steps.end(), [&](int64_t k) {
      return report.tx_symbol >= k && report.tx_symbol < k + STEP_RECOVERY_8K;
    });
    for (int64_t k : steps) {
      if (report.tx_symbol >= k - 1 && report.tx_symbol <= k + STEP_RECOVERY_8K + 1) {
        note(format("tx symbol %lld (step symbol %+lld): MER %.2f dB, window %+.4f sample", static_cast<long long>(report.tx_symbol),
                    static_cast<long long>(report.tx_symbol - k), mer, errors[i]));
      }
    }
    if (!recovering && mer < SYMBOL_FLOOR_DB) {
      misses.push_back(format("symbol %lld at %.2f dB, below the %.0f dB floor outside the recovery [symbol_floor]",
                              static_cast<long long>(report.tx_symbol), mer, SYMBOL_FLOOR_DB));
    }
  }

  const int64_t period = rig.tables.sp.period;
  const int64_t first_tx = rig.reports.front().tx_symbol;
  std::vector<int64_t> from = {first_tx + period};
  for (int64_t step : steps) from.push_back(step + STEP_RECOVERY_8K);
  for (size_t s = 0; s < from.size(); s++) {
    const int64_t to = s < steps.size() ? steps[s] : INT64_MAX;
    const int64_t mer_from = s == 0 ? from[s] : from[s] + period;
    double square = 0.0, peak = 0.0;
    int timed = 0;
    std::vector<SymbolReport> stretch;
    for (size_t i = 0; i < rig.reports.size(); i++) {
      const int64_t tx = rig.reports[i].tx_symbol;
      if (tx < from[s] || tx >= to) continue;
      square += errors[i] * errors[i];
      peak = std::max(peak, std::fabs(errors[i]));
      timed++;
      if (tx >= mer_from) stretch.push_back(rig.reports[i]);
    }
    if (timed == 0 || stretch.empty()) fail(format("no output symbols in stretch %zu", s));
    const double rms = std::sqrt(square / timed);
    const MerSummary mer = summarize(stretch, 0);
    note(format("stretch %zu from tx symbol %lld: timing %.4f sample rms (peak %.4f) over %d symbols, MER %.2f dB against %.2f dB over %d",
                s, static_cast<long long>(from[s]), rms, peak, timed, mer.dut_db, mer.ideal_db, mer.symbols));
    if (rms >= 0.02) misses.push_back(format("stretch %zu: timing %.4f sample rms at the FFT input, limit 0.02 [stretch_timing]", s, rms));
    if (mer.dut_db < mer.ideal_db - 0.5) misses.push_back(format("stretch %zu: MER %.2f dB, ideal %.2f dB [stretch_mer]", s, mer.dut_db, mer.ideal_db));
  }

  // The run as a whole carries the transients, so its figure is reported here and checked
  // only where a test asks for it
  note_window_timing(env, rig, rig.tables.sp.period);
  std::string text;
  for (const auto& miss : misses) text += (text.empty() ? "" : "; ") + miss;
  if (!misses.empty()) fail(text);
}

Register clock_step_8k("clock_step_8k", 1, 20000000, [](Env& env) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", long_spec(), seed_from_name(env.name()));
  const std::vector<int64_t> steps = run_clock_steps(env, *rig);
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  check_clock_steps(env, *rig, steps);
}, Set::Long);

// The same run with the timing at the FFT input over the whole run, transients included,
// checked against 0.02 sample
Register clock_step_8k_run("clock_step_8k_run", 1, 20000000, [](Env& env) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", long_spec(), seed_from_name(env.name()));
  const std::vector<int64_t> steps = run_clock_steps(env, *rig);
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  check_clock_steps(env, *rig, steps);
  check_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

// The same steps with the step coupled to the carrier frequency. The carrier offset is
// the one the +10 ppm crystal causes at 600 MHz and stays there, because the channel model
// holds it fixed, so after each step the timing integral carries what the coupling misses.
Register clock_step_8k_coupled("clock_step_8k_coupled", 1, 20000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec = long_spec();
  spec.cfo = -10e-6 * 600e6 / (204.8e6 / spec.fft_size);
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));
  LiveSettings live = link_live_settings(rig->tables.fft_size, rig->tables.prefix);
  live.couple = true;
  live.couple_ratio = 0x15D867C4;
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);
  const std::vector<int64_t> steps = run_clock_steps(env, *rig);
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  check_clock_steps(env, *rig, steps);
}, Set::Long);

// Echoes out to 950 samples and several exclusion bands at 45 dB
Register mer_8k("mer_8k", 1, 8000000, [](Env& env) {
  reset_and_check_id(env);
  const LinkSpec spec = mer_8k_spec();
  const TableSet tables = mer_8k_tables(spec);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()), &tables);
  run_symbols(env, *rig, 150, 150 + rig->tables.sp.period + 40);
  check_mer(*rig, rig->tables.sp.period, 0.5);
  // The timing target is for the 35 dB case of timing_8k_2000, so here it is only reported
  note_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

void load_both(Env& env, int symbols, int fft_size = 4096) {
  reset_and_check_id(env);
  LinkSpec spec;
  spec.fft_size = fft_size;
  note(format("both channels %dK at the %d prefix, %+.0f ppm", fft_size / 1024, spec.prefix, spec.ppm));
  auto ch0 = start_link(env, 0, "ch0", spec, seed_from_name(env.name() + "/0"));
  spec.cfo = -0.35;
  auto ch1 = start_link(env, 1, "ch1", spec, seed_from_name(env.name() + "/1"));
  const int64_t end = env.cycle() + (symbols + ch0->tables.sp.period + 24) * ch0->symbol_cycles();
  while (ch0->reports.size() < static_cast<size_t>(symbols) || ch1->reports.size() < static_cast<size_t>(symbols)) {
    if (env.cycle() > end) fail(format("%zu and %zu of %d symbols checked", ch0->reports.size(), ch1->reports.size(), symbols));
    env.step(256);
    ch0->drain(env);
    ch1->drain(env);
  }
  for (int ch = 0; ch < 2; ch++) {
    check_no_drops(env, ch);
    const uint32_t drops = dropped_symbols(env, ch);
    if (drops) fail(format("channel %d dropped %u symbols at full load", ch, drops));
  }
  if (symbol_gaps(*ch0, 0) || symbol_gaps(*ch1, 0)) fail("symbol numbers missing at full load");
  check_mer(*ch0, ch0->tables.sp.period, 0.5);
  check_mer(*ch1, ch1->tables.sp.period, 0.5);

  // The sources call into the rigs, which end here
  for (int ch = 0; ch < 2; ch++) {
    env.source[ch].enabled = false;
    env.source[ch].generator = nullptr;
    env.monitor[ch].symbols.clear();
  }
}

Register two_channel_load("two_channel_load", 2, 4000000, [](Env& env) { load_both(env, 40); });
// The 8K pass is the FFT's heaviest load, about 400 of 409.6 Msps
Register two_channel_load_long("two_channel_load_long", 2, 40000000, [](Env& env) {
  load_both(env, 400);
  load_both(env, 200, 8192);
}, Set::Long);

}  // namespace
}  // namespace jdb
