// Reliability field against the channel model's |H|^2 over the noise variance
#include <cmath>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Accuracy of the mean, Output stream section of the specification
constexpr double MEAN_LOW_DB = -0.9;
constexpr double MEAN_HIGH_DB = 0.6;
// Steady state: scattered-pilot updates of every subcarrier in the tracking gear
constexpr int STEADY_UPDATES = 16;
// Symbols from lock to the tracking gear (GEAR_COUNT reset value), and the fill before output
constexpr int GEAR_SYMBOLS = 16;
constexpr int MEASURED_SYMBOLS = 24;

void reliability_link(Env& env, const LinkSpec& spec) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));

  // True SNR of each data cell: the noise variance of a data cell is the average channel
  // power over the link's SNR, and the cell sees its own |H_k|^2
  double echo_power = 0.0;
  for (const auto& echo : rig->channel.config().echoes) echo_power += std::norm(echo.gain);
  ChannelRig* raw = rig.get();
  const double snr_db = spec.snr_db;
  rig->checker.true_snr_db = [raw, echo_power, snr_db](int k) {
    return snr_db + db10(std::norm(raw->channel.channel_gain(k, raw->tables.fft_size)) / echo_power);
  };

  // Output starts at most one pattern period after the tracking gear, so this many
  // output symbols gives every subcarrier its updates
  const int period = rig->tables.sp.period;
  const int skip = STEADY_UPDATES * period + GEAR_SYMBOLS;
  run_symbols(env, *rig, skip + MEASURED_SYMBOLS, period + 16 + skip + MEASURED_SYMBOLS + 8);
  check_no_drops(env, 0);

  double error = 0.0, low = 1e9, high = -1e9;
  int cells = 0, zero = 0;
  for (size_t i = skip; i < rig->reports.size(); i++) {
    const SymbolReport& report = rig->reports[i];
    error += report.reliability_error * report.reliability_cells;
    cells += report.reliability_cells;
    zero += report.reliability_zero;
    if (report.reliability_cells) {
      low = std::min(low, report.reliability_error);
      high = std::max(high, report.reliability_error);
    }
  }
  const double mean = cells ? error / cells : 0.0;
  note(format("reliability less the true SNR: mean %+.2f dB over %d data cells of %zu symbols, symbol means %+.2f to "
              "%+.2f dB, %d cells at 0 (limits %+.1f and %+.1f dB)",
              mean, cells, rig->reports.size() - skip, low, high, zero, MEAN_LOW_DB, MEAN_HIGH_DB));
  if (cells == 0) fail("no data cells with a reliability in the steady state");
  if (zero != 0) fail(format("%d data cells in the steady state have reliability 0", zero));
  if (mean < MEAN_LOW_DB || mean > MEAN_HIGH_DB) {
    fail(format("reliability mean %+.2f dB off the true SNR, outside %+.1f to %+.1f dB", mean, MEAN_LOW_DB, MEAN_HIGH_DB));
  }
}

LinkSpec link(int fft_size, double snr_db) {
  LinkSpec spec = clean_link_spec(fft_size);
  spec.snr_db = snr_db;
  return spec;
}

Register reliability_4k_45db("reliability_4k_45db", 1, 8000000, [](Env& env) { reliability_link(env, link(4096, 45.0)); });
Register reliability_4k_35db("reliability_4k_35db", 1, 8000000, [](Env& env) { reliability_link(env, link(4096, 35.0)); });
// The 8K links take about twice the cycles of the 4K ones, so they run in the long set
Register reliability_8k_45db("reliability_8k_45db", 1, 16000000, [](Env& env) { reliability_link(env, link(8192, 45.0)); },
                             Set::Long);
Register reliability_8k_35db("reliability_8k_35db", 1, 16000000, [](Env& env) { reliability_link(env, link(8192, 35.0)); },
                             Set::Long);

}  // namespace
}  // namespace jdb
