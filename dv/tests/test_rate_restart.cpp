// Estimator averages across a change of sample rate: a clock step in the tracking gear, and a
// gear change before the pulled-in step lands
#include <algorithm>
#include <cmath>

#include "rate_step.h"
#include "registry.h"

namespace jdb {
namespace {

constexpr double MER_MARGIN_DB = 0.5;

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

// The clock step half-way through a symbol
Register rate_step_4k_up("rate_step_4k_up", 1, 3000000, [](Env& env) { rate_step(env, 4096, -10.0, 10.0, StepPoint()); });
Register rate_step_4k_down("rate_step_4k_down", 1, 3000000, [](Env& env) { rate_step(env, 4096, 10.0, -10.0, StepPoint()); });
Register rate_step_8k_up("rate_step_8k_up", 1, 6000000, [](Env& env) { rate_step(env, 8192, -10.0, 10.0, StepPoint()); });
Register rate_step_8k_down("rate_step_8k_down", 1, 6000000, [](Env& env) { rate_step(env, 8192, 10.0, -10.0, StepPoint()); });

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
  run_symbols(env, *rig, 1, DENSE_PATTERN + 16 + 8);
  check_acquisition(*rig);
  std::vector<double> register_db(1, -1.0);
  const size_t register_end = 4 * DENSE_PATTERN;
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
  for (size_t i = DENSE_PATTERN; i < register_end; i++) {
    const double difference = register_db[i] - symbol_mer(rig->reports[i]);
    if (std::fabs(difference) > std::fabs(worst)) {
      worst = difference;
      worst_at = i;
    }
  }
  note(format("MER register less the data cells' MER over output symbols %d to %zu: worst %+.2f dB at output symbol %zu "
              "(register %.2f dB, data cells %.2f dB)",
              DENSE_PATTERN, register_end - 1, worst, worst_at, register_db[worst_at], symbol_mer(rig->reports[worst_at])));
  if (std::fabs(worst) > MER_REGISTER_TOLERANCE_DB) {
    misses.push_back(format("MER register %.2f dB against the data cells' %.2f dB at output symbol %zu, tolerance %.1f dB "
                            "[mer_register]",
                            register_db[worst_at], symbol_mer(rig->reports[worst_at]), worst_at, MER_REGISTER_TOLERANCE_DB));
  }

  // Steady state: every subcarrier's updates in the tracking gear, which comes before output
  const size_t skip = STEADY_UPDATES * DENSE_PATTERN + EARLY_GEAR_COUNT;
  run_symbols(env, *rig, static_cast<int>(skip + MEASURED_SYMBOLS - rig->reports.size()),
              skip + MEASURED_SYMBOLS + DENSE_PATTERN, false);
  check_no_drops(env, 0);
  for (size_t i = 0; i < skip; i += 2 * DENSE_PATTERN) {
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
