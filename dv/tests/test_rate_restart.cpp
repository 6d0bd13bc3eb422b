// Estimator averages across a change of sample rate: a clock step in the tracking gear, and a
// gear change before the pulled-in step lands
#include <algorithm>
#include <cmath>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Clock step rule of the Input samples section
constexpr int RECOVERY_4K = 6;
constexpr int RECOVERY_8K = 5;
constexpr double MER_MARGIN_DB = 0.5;
constexpr double SYMBOL_FLOOR_DB = 20.0;
// The symbols up to the recovery count run partly or wholly at the old rate, and at 8K a
// 20 ppm step leaves them near 19 dB for any receiver. The checker holds them to 15 dB,
// which still catches a corrupted or misnumbered symbol, and this test holds every other
// symbol to the usual 20 dB.
constexpr double STEP_SYMBOL_FLOOR_DB = 15.0;
constexpr int STEP_GEAR_COUNT = 8;
constexpr int OUTPUT_BEFORE_STEP = 5;

// Reliability range and steady state of the Output stream section
constexpr double RELIABILITY_LOW_DB = -0.9;
constexpr double RELIABILITY_HIGH_DB = 0.6;
constexpr int STEADY_UPDATES = 16;
constexpr int MEASURED_SYMBOLS = 24;
constexpr int EARLY_GEAR_COUNT = 4;

// Tolerance of the Symbol MER section for echoes of -10 dB and weaker, from one pattern
// period after the first output
constexpr double MER_REGISTER_TOLERANCE_DB = 1.5;
// The MER target applies from the first output symbol. It is checked on that symbol alone
// and on the first 8, as in the other first-symbol tests.
constexpr size_t FIRST_SYMBOLS = 8;

constexpr int PATTERN = 4;
// LOCK_THRESHOLD of 1.5 (2^-12 units). With scattered pilots on every 4th subcarrier the true
// trial reads only about 2.1 times the mean of the 17 trials, so the reset value of 2.0 can miss it.
constexpr uint32_t DENSE_LOCK_THRESHOLD = 0x1800;

double symbol_mer(const SymbolReport& report) { return db10(report.signal_power / report.error_power); }
double ideal_mer(const SymbolReport& report) { return db10(report.ideal_signal / report.ideal_error); }

// Link with pattern spacing and period 4 and its own gear count
std::unique_ptr<ChannelRig> start_dense_link(Env& env, const LinkSpec& spec, int gear_count) {
  TableSet tables = link_tables(spec);
  tables.sp.spacing = PATTERN;
  tables.sp.period = PATTERN;
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()), &tables);

  LiveSettings live = link_live_settings(tables.fft_size, tables.prefix);
  live.gear = jdb_field(gear_count, 0, JDB_GEAR_COUNT_MASK);
  live.lock = (live.lock & ~JDB_LOCK_THRESHOLD_MASK) |
              jdb_field(DENSE_LOCK_THRESHOLD, JDB_LOCK_THRESHOLD_SHIFT, JDB_LOCK_THRESHOLD_MASK);
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);
  note(format("pattern spacing and period %d, GEAR_COUNT %d, %+.1f ppm, %.0f dB", PATTERN, gear_count, spec.ppm, spec.snr_db));
  return rig;
}

LinkSpec step_spec(int fft_size, double ppm) {
  LinkSpec spec;
  spec.fft_size = fft_size;
  spec.ppm = ppm;
  spec.interferer = false;
  if (fft_size == 8192) {
    spec.prefix = 1024;
    spec.rolloff = 128;
    spec.backoff = 64;
  }
  return spec;
}

// Steps the clock once the channel's next sample lies in the middle of a sent symbol, and
// returns that symbol
int64_t step_mid_symbol(Env& env, ChannelRig& rig, double ppm) {
  while (true) {
    const double time = rig.channel.position(rig.channel.produced());
    const int64_t index = rig.tx.symbol_at(time);
    if (index >= 0) {
      const TxSymbol& sent = rig.tx.symbols()[index];
      const double into = (time - sent.start) / (sent.fft_size + sent.prefix);
      if (into >= 0.5 && into < 0.6) {
        rig.channel.set_sco_ppm(ppm);
        note(format("clock to %+.1f ppm at %.2f of sent symbol %lld, cycle %lld", ppm, into, static_cast<long long>(index),
                    static_cast<long long>(env.cycle())));
        return index;
      }
    }
    env.step(1);
  }
}

void rate_step(Env& env, int fft_size, double before_ppm, double after_ppm) {
  reset_and_check_id(env);
  auto rig = start_dense_link(env, step_spec(fft_size, before_ppm), STEP_GEAR_COUNT);
  rig->checker.min_symbol_mer_db = STEP_SYMBOL_FLOOR_DB;
  const int recovery = fft_size == 8192 ? RECOVERY_8K : RECOVERY_4K;

  // Lock seen from STATE
  int64_t lock_cycle = -1;
  auto watch_lock = [&lock_cycle](Env& bench, ChannelRig& link) {
    trace_state(bench, link);
    const uint32_t state = link.last_state & JDB_STATE_STATE_MASK;
    if (lock_cycle < 0 && link.last_state != 0xffffffffu && (state == JDB_CH_FILL || state == JDB_CH_TRACK)) {
      lock_cycle = bench.cycle();
    }
  };
  run_symbols(env, *rig, 1, PATTERN + 16 + 8, true, watch_lock);
  check_acquisition(*rig);
  if (lock_cycle < 0) fail("no lock seen in STATE before the first output symbol");
  const ChannelState locked = read_state(env, 0);

  // Tracking gear, then five output symbols
  const int64_t gear_cycle = lock_cycle + (STEP_GEAR_COUNT + 2) * rig->symbol_cycles();
  while (env.cycle() < gear_cycle) run_symbols(env, *rig, 1, 4);
  run_symbols(env, *rig, OUTPUT_BEFORE_STEP, OUTPUT_BEFORE_STEP + 4);
  const int64_t step = step_mid_symbol(env, *rig, after_ppm);
  const size_t first_after = rig->reports.size();

  // Run past the measured pattern period and one more
  const int64_t period_from = step + recovery + PATTERN;
  const int64_t end = period_from + 2 * PATTERN;
  while (rig->reports.back().tx_symbol < end) run_symbols(env, *rig, 1, 4);

  std::vector<std::string> misses;
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const ChannelState last = read_state(env, 0);
  const uint32_t drops = dropped_symbols(env, 0);
  const int64_t gaps = symbol_gaps(*rig, 0);
  note(format("losses=%u locks=%u epoch %d then %d, dropped=%u missing=%lld", losses, locks, locked.epoch, last.epoch, drops,
              static_cast<long long>(gaps)));
  if (losses || locks != 1 || last.epoch != locked.epoch) misses.push_back("lock not held over the step [lock_lost]");
  if (drops || gaps) misses.push_back(format("%u symbols dropped and %lld missing [symbols_missing]", drops, static_cast<long long>(gaps)));
  check_no_drops(env, 0);

  // Symbols around the step, and the floor outside the recovery
  std::vector<SymbolReport> period, stretch;
  for (size_t i = first_after > 2 ? first_after - 2 : 0; i < rig->reports.size(); i++) {
    const SymbolReport& report = rig->reports[i];
    const int64_t after = report.tx_symbol - step;
    note(format("sent symbol %lld (step %+lld): MER %.2f dB, ideal %.2f dB", static_cast<long long>(report.tx_symbol),
                static_cast<long long>(after), symbol_mer(report), ideal_mer(report)));
    if ((after < 0 || after >= recovery) && symbol_mer(report) < SYMBOL_FLOOR_DB) {
      misses.push_back(format("sent symbol %lld at %.2f dB, below the %.0f dB floor [symbol_floor]",
                              static_cast<long long>(report.tx_symbol), symbol_mer(report), SYMBOL_FLOOR_DB));
    }
    if (report.tx_symbol >= period_from) stretch.push_back(report);
    if (report.tx_symbol >= period_from && report.tx_symbol < period_from + PATTERN) period.push_back(report);
  }

  // MER one pattern period after the recovery count, over that period and up to the end
  const MerSummary first_period = summarize(period, 0);
  const MerSummary rest = summarize(stretch, 0);
  note(format("sent symbols %lld to %lld (step + %d + %d): MER %.2f dB, ideal %.2f dB over %d symbols; to the end %.2f dB, "
              "ideal %.2f dB over %d",
              static_cast<long long>(period_from), static_cast<long long>(period_from + PATTERN - 1), recovery, PATTERN,
              first_period.dut_db, first_period.ideal_db, first_period.symbols, rest.dut_db, rest.ideal_db, rest.symbols));
  if (first_period.symbols != PATTERN) fail(format("%d symbols in the measured pattern period", first_period.symbols));
  if (first_period.dut_db < first_period.ideal_db - MER_MARGIN_DB) {
    misses.push_back(format("MER %.2f dB against the ideal receiver's %.2f dB over sent symbols %lld to %lld [period_mer]",
                            first_period.dut_db, first_period.ideal_db, static_cast<long long>(period_from),
                            static_cast<long long>(period_from + PATTERN - 1)));
  }
  if (rest.dut_db < rest.ideal_db - MER_MARGIN_DB) {
    misses.push_back(format("MER %.2f dB against %.2f dB from sent symbol %lld to the end [stretch_mer]", rest.dut_db,
                            rest.ideal_db, static_cast<long long>(period_from)));
  }
  if (!misses.empty()) fail(join_misses(misses));
}

Register rate_step_4k_up("rate_step_4k_up", 1, 3000000, [](Env& env) { rate_step(env, 4096, -10.0, 10.0); });
Register rate_step_4k_down("rate_step_4k_down", 1, 3000000, [](Env& env) { rate_step(env, 4096, 10.0, -10.0); });
Register rate_step_8k_up("rate_step_8k_up", 1, 6000000, [](Env& env) { rate_step(env, 8192, -10.0, 10.0); });
Register rate_step_8k_down("rate_step_8k_down", 1, 6000000, [](Env& env) { rate_step(env, 8192, 10.0, -10.0); });

// Next output symbol, with MER read straight after its last beat. The register then holds
// that symbol's MER, and the next one is a whole pass away.
double next_symbol_mer(Env& env, ChannelRig& rig) {
  env.run_until([&] { return !env.monitor[rig.ch].symbols.empty(); }, 4 * rig.symbol_cycles(), "an output symbol");
  env.axil.random_delays = false;
  const uint32_t raw = env.read_ok(chan_addr(rig.ch, JDB_MER)) & JDB_MER_MASK;
  env.axil.random_delays = true;
  if (rig.drain(env) != 1) fail("more than one symbol completed while MER was read");
  return raw / 4.0;
}

void gear_before_pull(Env& env, double ppm) {
  reset_and_check_id(env);
  LinkSpec spec = step_spec(4096, ppm);
  auto rig = start_dense_link(env, spec, EARLY_GEAR_COUNT);
  set_true_snr(*rig, spec.snr_db);
  std::vector<std::string> misses;

  // First output symbols against the ideal receiver
  run_symbols(env, *rig, 1, PATTERN + 16 + 8);
  check_acquisition(*rig);
  std::vector<double> register_db(1, -1.0);
  const size_t register_end = 4 * PATTERN;
  while (rig->reports.size() < std::max(FIRST_SYMBOLS, register_end)) register_db.push_back(next_symbol_mer(env, *rig));
  for (size_t i = 0; i < FIRST_SYMBOLS; i++) {
    const SymbolReport& report = rig->reports[i];
    note(format("output symbol %zu (number %u): MER %.2f dB, ideal %.2f dB, reliability less the true SNR %+.2f dB", i,
                report.symbol, symbol_mer(report), ideal_mer(report), report.reliability_error));
  }
  const MerSummary first = summarize(std::vector<SymbolReport>(rig->reports.begin(), rig->reports.begin() + FIRST_SYMBOLS), 0);
  note(format("first %zu output symbols: MER %.2f dB, ideal %.2f dB", FIRST_SYMBOLS, first.dut_db, first.ideal_db));
  const SymbolReport& opening = rig->reports.front();
  if (symbol_mer(opening) < ideal_mer(opening) - MER_MARGIN_DB) {
    misses.push_back(format("MER %.2f dB on the first output symbol (number %u), ideal %.2f dB [first_symbol_mer]",
                            symbol_mer(opening), opening.symbol, ideal_mer(opening)));
  }
  if (first.dut_db < first.ideal_db - MER_MARGIN_DB) {
    misses.push_back(format("MER %.2f dB over the first %zu output symbols, ideal %.2f dB [first_mer]", first.dut_db,
                            FIRST_SYMBOLS, first.ideal_db));
  }

  // MER register from one pattern period after the first output
  double worst = 0.0;
  size_t worst_at = 0;
  for (size_t i = PATTERN; i < register_end; i++) {
    const double difference = register_db[i] - symbol_mer(rig->reports[i]);
    if (std::fabs(difference) > std::fabs(worst)) {
      worst = difference;
      worst_at = i;
    }
  }
  note(format("MER register less the data cells' MER over output symbols %d to %zu: worst %+.2f dB at output symbol %zu "
              "(register %.2f dB, data cells %.2f dB)",
              PATTERN, register_end - 1, worst, worst_at, register_db[worst_at], symbol_mer(rig->reports[worst_at])));
  if (std::fabs(worst) > MER_REGISTER_TOLERANCE_DB) {
    misses.push_back(format("MER register %.2f dB against the data cells' %.2f dB at output symbol %zu, tolerance %.1f dB "
                            "[mer_register]",
                            register_db[worst_at], symbol_mer(rig->reports[worst_at]), worst_at, MER_REGISTER_TOLERANCE_DB));
  }

  // Steady state: every subcarrier's updates in the tracking gear, which comes before output
  const size_t skip = STEADY_UPDATES * PATTERN + EARLY_GEAR_COUNT;
  run_symbols(env, *rig, static_cast<int>(skip + MEASURED_SYMBOLS - rig->reports.size()),
              skip + MEASURED_SYMBOLS + PATTERN, false);
  check_no_drops(env, 0);
  for (size_t i = 0; i < skip; i += 2 * PATTERN) {
    note(format("output symbol %zu: reliability less the true SNR %+.2f dB", i, rig->reports[i].reliability_error));
  }
  double low = 1e9, high = -1e9, sum = 0.0;
  size_t low_at = skip, high_at = skip;
  int zero = 0;
  for (size_t i = skip; i < rig->reports.size(); i++) {
    const SymbolReport& report = rig->reports[i];
    zero += report.reliability_zero;
    sum += report.reliability_error;
    if (report.reliability_error < low) {
      low = report.reliability_error;
      low_at = i;
    }
    if (report.reliability_error > high) {
      high = report.reliability_error;
      high_at = i;
    }
  }
  const size_t measured = rig->reports.size() - skip;
  note(format("output symbols %zu to %zu: symbol means of the reliability less the true SNR %+.2f dB (symbol %zu) to %+.2f dB "
              "(symbol %zu), mean %+.2f dB, %d data cells at 0 (range %+.1f to %+.1f dB)",
              skip, rig->reports.size() - 1, low, low_at, high, high_at, sum / measured, zero, RELIABILITY_LOW_DB,
              RELIABILITY_HIGH_DB));
  if (low < RELIABILITY_LOW_DB || high > RELIABILITY_HIGH_DB) {
    const bool below = low < RELIABILITY_LOW_DB;
    misses.push_back(format("output symbol %zu: mean reliability %+.2f dB off the true SNR, range %+.1f to %+.1f dB [reliability]",
                            below ? low_at : high_at, below ? low : high, RELIABILITY_LOW_DB, RELIABILITY_HIGH_DB));
  }
  if (zero) misses.push_back(format("%d data cells in the steady state at reliability 0 [reliability_zero]", zero));
  if (!misses.empty()) fail(join_misses(misses));
}

Register gear_before_pull_4k_up("gear_before_pull_4k_up", 1, 3000000, [](Env& env) { gear_before_pull(env, 9.5); });
Register gear_before_pull_4k_down("gear_before_pull_4k_down", 1, 3000000, [](Env& env) { gear_before_pull(env, -9.5); });

}  // namespace
}  // namespace jdb
