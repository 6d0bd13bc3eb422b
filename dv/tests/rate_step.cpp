#include "rate_step.h"

#include <cmath>
#include <map>

#include "registry.h"
#include "timing_probe.h"

namespace jdb {

namespace {

// Clock step rule of the Input samples section
constexpr int RECOVERY_4K = 6;
constexpr int RECOVERY_8K = 5;
constexpr double MER_MARGIN_DB = 0.5;
constexpr double TIMING_LIMIT = 0.02;
constexpr double SYMBOL_FLOOR_DB = 20.0;
// The symbols up to the recovery count run partly or wholly at the old rate, and at 8K a
// 20 ppm step leaves them near 19 dB for any receiver. The checker holds them to 15 dB,
// which still catches a corrupted or misnumbered symbol, and this test holds every other
// symbol to the usual 20 dB.
constexpr double STEP_SYMBOL_FLOOR_DB = 15.0;
constexpr int STEP_GEAR_COUNT = 8;
constexpr int OUTPUT_BEFORE_STEP = 5;

// LOCK_THRESHOLD of 1.5 (2^-12 units). With scattered pilots on every 4th subcarrier the true
// trial reads only about 2.1 times the mean of the 17 trials, so the reset value of 2.0 can miss it.
constexpr uint32_t DENSE_LOCK_THRESHOLD = 0x1800;

// Steps the clock once the channel's next sample lies in `point` of a sent symbol, and
// returns that symbol
int64_t step_in_symbol(Env& env, ChannelRig& rig, double ppm, StepPoint point) {
  while (true) {
    const double time = rig.channel.position(rig.channel.produced());
    const int64_t index = rig.tx.symbol_at(time);
    if (index >= 0) {
      const TxSymbol& sent = rig.tx.symbols()[index];
      const double into = (time - sent.start) / (sent.fft_size + sent.prefix);
      if (into >= point.from && into < point.to) {
        rig.channel.set_sco_ppm(ppm);
        note(format("clock to %+.1f ppm at %.2f of sent symbol %lld, cycle %lld", ppm, into, static_cast<long long>(index),
                    static_cast<long long>(env.cycle())));
        return index;
      }
    }
    env.step(1);
  }
}

// Channel 0 on its own tables, with the dense lock threshold and the given gear count
std::unique_ptr<ChannelRig> start_geared_link(Env& env, const LinkSpec& spec, const TableSet& tables, int gear_count) {
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()), &tables);

  LiveSettings live = link_live_settings(tables.fft_size, tables.prefix);
  live.gear = jdb_field(gear_count, 0, JDB_GEAR_COUNT_MASK);
  live.lock = (live.lock & ~JDB_LOCK_THRESHOLD_MASK) |
              jdb_field(DENSE_LOCK_THRESHOLD, JDB_LOCK_THRESHOLD_SHIFT, JDB_LOCK_THRESHOLD_MASK);
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);
  return rig;
}

// Runs to the first output symbol and returns the cycle in which STATE first read lock
int64_t run_to_first_output(Env& env, ChannelRig& rig) {
  int64_t lock_cycle = -1;
  auto watch_lock = [&lock_cycle](Env& bench, ChannelRig& link) {
    trace_state(bench, link);
    const uint32_t state = link.last_state & JDB_STATE_STATE_MASK;
    if (lock_cycle < 0 && link.last_state != 0xffffffffu && (state == JDB_CH_FILL || state == JDB_CH_TRACK)) {
      lock_cycle = bench.cycle();
    }
  };
  run_symbols(env, rig, 1, rig.tables.sp.period + 16 + 8, true, watch_lock);
  check_acquisition(rig);
  if (lock_cycle < 0) fail("no lock seen in STATE before the first output symbol");
  return lock_cycle;
}

// The clock-step rule from sent symbol `step` on, with `first_after` the first report after the
// step and `locked` the state read at the first output
void check_step_rule(Env& env, ChannelRig& rig, const ChannelState& locked, int64_t step, size_t first_after) {
  const int recovery = rig.tables.fft_size == 8192 ? RECOVERY_8K : RECOVERY_4K;
  const int pattern = rig.tables.sp.period;

  // Run past the measured pattern period and one more
  const int64_t period_from = step + recovery + pattern;
  const int64_t end = period_from + 2 * pattern;
  while (rig.reports.back().tx_symbol < end) run_symbols(env, rig, 1, 4);

  std::vector<std::string> misses;
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const ChannelState last = read_state(env, 0);
  const uint32_t drops = dropped_symbols(env, 0);
  const int64_t gaps = symbol_gaps(rig, 0);
  note(format("losses=%u locks=%u epoch %d then %d, dropped=%u missing=%lld", losses, locks, locked.epoch, last.epoch, drops,
              static_cast<long long>(gaps)));
  if (losses || locks != 1 || last.epoch != locked.epoch) misses.push_back("lock not held over the step [lock_lost]");
  if (drops || gaps) misses.push_back(format("%u symbols dropped and %lld missing [symbols_missing]", drops, static_cast<long long>(gaps)));
  check_no_drops(env, 0);

  // Symbols around the step, and the floor outside the recovery from the first output on
  const size_t shown = first_after > 2 ? first_after - 2 : 0;
  std::vector<SymbolReport> period, stretch;
  double lowest = 1e9;
  int64_t lowest_at = -1;
  for (size_t i = 0; i < rig.reports.size(); i++) {
    const SymbolReport& report = rig.reports[i];
    const int64_t after = report.tx_symbol - step;
    if (i >= shown) {
      note(format("sent symbol %lld (step %+lld): MER %.2f dB, ideal %.2f dB", static_cast<long long>(report.tx_symbol),
                  static_cast<long long>(after), symbol_mer(report), ideal_mer(report)));
    }
    if ((after < 0 || after >= recovery) && symbol_mer(report) < lowest) {
      lowest = symbol_mer(report);
      lowest_at = report.tx_symbol;
    }
    if ((after < 0 || after >= recovery) && symbol_mer(report) < SYMBOL_FLOOR_DB) {
      misses.push_back(format("sent symbol %lld at %.2f dB, below the %.0f dB floor [symbol_floor]",
                              static_cast<long long>(report.tx_symbol), symbol_mer(report), SYMBOL_FLOOR_DB));
    }
    if (report.tx_symbol >= period_from) stretch.push_back(report);
    if (report.tx_symbol >= period_from && report.tx_symbol < period_from + pattern) period.push_back(report);
  }

  note(format("sent symbols %lld to %lld outside the recovery: lowest MER %.2f dB (sent symbol %lld), floor %.0f dB",
              static_cast<long long>(rig.reports.front().tx_symbol), static_cast<long long>(rig.reports.back().tx_symbol),
              lowest, static_cast<long long>(lowest_at), SYMBOL_FLOOR_DB));

  // Windows at the FFT input around the step
  std::map<uint16_t, ProbeWindow> windows;
  for (const auto& window : probe_windows(rig.ch)) windows[window.symbol] = window;
  std::string line;
  for (size_t i = shown; i < rig.reports.size(); i++) {
    auto found = windows.find(rig.reports[i].symbol);
    line += found == windows.end() ? " none" : format(" %+.4f", probe_window_error(env, rig, found->second));
  }
  note(format("windows at the FFT input from step %+lld, samples:%s",
              static_cast<long long>(rig.reports[shown].tx_symbol - step), line.c_str()));

  // Timing at the FFT input from the recovery count to the end
  size_t timed_from = first_after;
  while (timed_from < rig.reports.size() && rig.reports[timed_from].tx_symbol < step + recovery) timed_from++;
  if (timed_from == rig.reports.size()) fail("no output symbol from the recovery count on");
  const WindowTiming timing = window_timing(env, rig, timed_from);
  note(format("sent symbols %lld to %lld (step + %d on): timing error at the FFT input %.4f samples rms, peak %.4f, mean %+.4f "
              "over %d symbols",
              static_cast<long long>(rig.reports[timed_from].tx_symbol),
              static_cast<long long>(rig.reports.back().tx_symbol), recovery, timing.rms, timing.peak, timing.mean,
              timing.symbols));
  if (timing.rms >= TIMING_LIMIT) {
    misses.push_back(format("timing %.4f sample rms at the FFT input from sent symbol %lld, limit %.2f [stretch_timing]",
                            timing.rms, static_cast<long long>(rig.reports[timed_from].tx_symbol), TIMING_LIMIT));
  }

  // MER one pattern period after the recovery count, over that period and up to the end
  const MerSummary first_period = summarize(period, 0);
  const MerSummary rest = summarize(stretch, 0);
  note(format("sent symbols %lld to %lld (step + %d + %d): MER %.2f dB, ideal %.2f dB over %d symbols; to the end %.2f dB, "
              "ideal %.2f dB over %d",
              static_cast<long long>(period_from), static_cast<long long>(period_from + pattern - 1), recovery,
              pattern, first_period.dut_db, first_period.ideal_db, first_period.symbols, rest.dut_db, rest.ideal_db,
              rest.symbols));
  if (first_period.symbols != pattern) fail(format("%d symbols in the measured pattern period", first_period.symbols));
  if (first_period.dut_db < first_period.ideal_db - MER_MARGIN_DB) {
    misses.push_back(format("MER %.2f dB against the ideal receiver's %.2f dB over sent symbols %lld to %lld [period_mer]",
                            first_period.dut_db, first_period.ideal_db, static_cast<long long>(period_from),
                            static_cast<long long>(period_from + pattern - 1)));
  }
  if (rest.dut_db < rest.ideal_db - MER_MARGIN_DB) {
    misses.push_back(format("MER %.2f dB against %.2f dB from sent symbol %lld to the end [stretch_mer]", rest.dut_db,
                            rest.ideal_db, static_cast<long long>(period_from)));
  }
  if (!misses.empty()) fail(join_misses(misses));
}

// Steps the clock once the channel's next sample lies in `point` of sent symbol `target`
void step_in_sent_symbol(Env& env, ChannelRig& rig, int64_t target, double ppm, StepPoint point) {
  while (true) {
    const double time = rig.channel.position(rig.channel.produced());
    const int64_t index = rig.tx.symbol_at(time);
    if (index > target) fail(format("sent symbol %lld went by before its step point", static_cast<long long>(target)));
    if (index < target - 1) {
      env.step(256);
      rig.drain(env);
      trace_state(env, rig);
      continue;
    }
    if (index == target) {
      const TxSymbol& sent = rig.tx.symbols()[index];
      const double into = (time - sent.start) / (sent.fft_size + sent.prefix);
      if (into >= point.from && into < point.to) {
        rig.channel.set_sco_ppm(ppm);
        note(format("clock to %+.1f ppm at %.3f of sent symbol %lld, input sample %lld, cycle %lld", ppm, into,
                    static_cast<long long>(index), static_cast<long long>(rig.channel.produced()),
                    static_cast<long long>(env.cycle())));
        return;
      }
    }
    env.step(1);
  }
}

}  // namespace

LinkSpec step_spec(int fft_size, double ppm) {
  LinkSpec spec = clean_link_spec(fft_size);
  spec.ppm = ppm;
  return spec;
}

std::unique_ptr<ChannelRig> start_dense_link(Env& env, const LinkSpec& spec, int gear_count) {
  TableSet tables = link_tables(spec);
  tables.sp.spacing = DENSE_PATTERN;
  tables.sp.period = DENSE_PATTERN;
  auto rig = start_geared_link(env, spec, tables, gear_count);
  note(format("pattern spacing and period %d, GEAR_COUNT %d, %+.1f ppm, %.0f dB", DENSE_PATTERN, gear_count, spec.ppm,
              spec.snr_db));
  return rig;
}

void rate_step(Env& env, int fft_size, double before_ppm, double after_ppm, StepPoint point) {
  reset_and_check_id(env);
  auto rig = start_dense_link(env, step_spec(fft_size, before_ppm), STEP_GEAR_COUNT);
  rig->checker.min_symbol_mer_db = STEP_SYMBOL_FLOOR_DB;
  const int64_t lock_cycle = run_to_first_output(env, *rig);
  const ChannelState locked = read_state(env, 0);

  // Tracking gear, then five output symbols
  const int64_t gear_cycle = lock_cycle + (STEP_GEAR_COUNT + 2) * rig->symbol_cycles();
  while (env.cycle() < gear_cycle) run_symbols(env, *rig, 1, 4);
  run_symbols(env, *rig, OUTPUT_BEFORE_STEP, OUTPUT_BEFORE_STEP + 4);
  const int64_t step = step_in_symbol(env, *rig, after_ppm, point);
  check_step_rule(env, *rig, locked, step, rig->reports.size());
}

void rate_step_after_output(Env& env, const LinkSpec& spec, const TableSet& tables, int gear_count, double after_ppm,
                            int outputs, StepPoint point) {
  reset_and_check_id(env);
  auto rig = start_geared_link(env, spec, tables, gear_count);
  note(format("pattern spacing %d, shift %d and period %d, GEAR_COUNT %d, %+.1f ppm, %.0f dB", tables.sp.spacing,
              tables.sp.shift, tables.sp.period, gear_count, spec.ppm, spec.snr_db));
  rig->checker.min_symbol_mer_db = STEP_SYMBOL_FLOOR_DB;
  const int64_t lock_cycle = run_to_first_output(env, *rig);
  const ChannelState locked = read_state(env, 0);

  // Step in the sent symbol `outputs` after that of the first output symbol
  const SymbolReport first = rig->reports.front();
  const int64_t step = first.tx_symbol + outputs;
  note(format("first output symbol %u (sent symbol %lld), step in output symbol %u", first.symbol,
              static_cast<long long>(first.tx_symbol), static_cast<uint16_t>(first.symbol + outputs)));
  step_in_sent_symbol(env, *rig, step, after_ppm, point);

  // Same start of the tracking gear as rate_step takes
  const int64_t gear_cycle = lock_cycle + (gear_count + 2) * rig->symbol_cycles();
  note(format("step %.2f symbol periods after the lock seen in STATE, tracking gear taken from %d",
              static_cast<double>(env.cycle() - lock_cycle) / rig->symbol_cycles(), gear_count + 2));
  if (env.cycle() < gear_cycle) fail("clock step before the tracking gear");
  check_step_rule(env, *rig, locked, step, rig->reports.size());
}

}  // namespace jdb
