#include "timing_probe.h"

#include <algorithm>
#include <cmath>
#include <map>

#include "failure.h"

namespace jdb {

namespace {
constexpr int FRAC_BITS = 30;

std::vector<ProbeWindow>& windows(int ch) {
  static std::vector<ProbeWindow> store[NUM_CHANNELS];
  if (ch < 0 || ch >= NUM_CHANNELS) fail(format("timing probe reports channel %d", ch));
  return store[ch];
}
}  // namespace

const std::vector<ProbeWindow>& probe_windows(int ch) { return windows(ch); }

namespace {
// Input sample m is channel sample m only while every offered sample was taken
void check_samples_taken(const Env& env, const ChannelRig& rig) {
  const SampleSource& src = env.source[rig.ch];
  const int64_t offered = rig.channel.produced() - (src.has_current ? 1 : 0);
  if (src.dropped || src.lost_in_reset || src.accepted_in_reset || src.accepted != offered) {
    fail(format("timing probe: %lld of %lld samples accepted, %lld dropped, %lld lost in reset", static_cast<long long>(src.accepted),
                static_cast<long long>(offered), static_cast<long long>(src.dropped), static_cast<long long>(src.lost_in_reset)));
  }
}

double sampled_time(const ChannelRig& rig, int64_t position) {
  const int64_t whole = position >> FRAC_BITS;
  const double frac = std::ldexp(static_cast<double>(position & ((int64_t{1} << FRAC_BITS) - 1)), -FRAC_BITS);
  return rig.channel.position(whole) + frac * (rig.channel.position(whole + 1) - rig.channel.position(whole));
}
}  // namespace

WindowTiming window_timing(const Env& env, const ChannelRig& rig, size_t skip) {
  check_samples_taken(env, rig);

  // The latest window of each symbol number
  std::map<uint16_t, int64_t> start;
  for (const auto& window : probe_windows(rig.ch)) start[window.symbol] = window.position;

  WindowTiming result;
  double sum = 0.0, square = 0.0;
  for (size_t i = skip; i < rig.reports.size(); i++) {
    const SymbolReport& report = rig.reports[i];
    auto found = start.find(report.symbol);
    if (found == start.end()) fail(format("timing probe saw no window for output symbol %u", report.symbol));
    const double sampled = sampled_time(rig, found->second);

    const TxSymbol& sent = rig.tx.symbols()[report.tx_symbol];
    const double error = sampled - (sent.start + sent.prefix - rig.tables.backoff);
    sum += error;
    square += error * error;
    result.peak = std::max(result.peak, std::fabs(error));
    result.symbols++;
  }
  if (result.symbols == 0) fail("timing probe: no symbols to measure");
  result.mean = sum / result.symbols;
  result.rms = std::sqrt(square / result.symbols);
  result.spread = std::sqrt(std::max(0.0, square / result.symbols - result.mean * result.mean));
  return result;
}

double probe_window_error(const Env& env, const ChannelRig& rig, const ProbeWindow& window) {
  check_samples_taken(env, rig);
  const double sampled = sampled_time(rig, window.position);
  const auto& sent = rig.tx.symbols();
  if (sent.empty()) fail("timing probe: no symbol sent");
  auto ideal = [&](const TxSymbol& symbol) { return static_cast<double>(symbol.start + symbol.prefix - rig.tables.backoff); };
  auto after = std::upper_bound(sent.begin(), sent.end(), sampled,
                                [&](double time, const TxSymbol& symbol) { return time < ideal(symbol); });
  double best = 1e30;
  if (after != sent.end()) best = sampled - ideal(*after);
  if (after != sent.begin() && std::fabs(sampled - ideal(*(after - 1))) < std::fabs(best)) best = sampled - ideal(*(after - 1));
  return best;
}

double acquired_window_error(const Env& env, const ChannelRig& rig) {
  const auto& list = probe_windows(rig.ch);
  if (list.empty()) fail("timing probe: no window after the acquisition");

  // A new schedule breaks the spacing of one symbol (two input samples per tx sample). An
  // alignment step after lock moves one window by up to a sixteenth of the prefix, which is
  // no break, so a break must be larger than that.
  const double spacing = 2.0 * (rig.tables.fft_size + rig.tables.prefix);
  const double largest_step = 2.0 * rig.tables.prefix / 16.0;
  size_t first = 0;
  for (size_t i = 1; i < list.size(); i++) {
    const double step = std::ldexp(static_cast<double>(list[i].position - list[i - 1].position), -FRAC_BITS);
    if (std::fabs(step - spacing) > 64.0 + largest_step) first = i;
  }
  return probe_window_error(env, rig, list[first]);
}

}  // namespace jdb

// Declared here rather than through the model's DPI header, which Verilator writes only for a
// model that has the probe bound in, so that a netlist build without it still compiles
extern "C" void jdb_timing_probe_window(int channel, int symbol, long long position);

void jdb_timing_probe_window(int channel, int symbol, long long position) {
  jdb::windows(channel).push_back(jdb::ProbeWindow{static_cast<uint16_t>(symbol), static_cast<int64_t>(position)});
}
