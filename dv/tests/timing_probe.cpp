#include "timing_probe.h"

#include <algorithm>
#include <cmath>
#include <map>

#include "Vjdb_rx_top__Dpi.h"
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

WindowTiming window_timing(const Env& env, const ChannelRig& rig, size_t skip) {
  // Input sample m is channel sample m only while every offered sample was taken
  const SampleSource& src = env.source[rig.ch];
  const int64_t offered = rig.channel.produced() - (src.has_current ? 1 : 0);
  if (src.dropped || src.lost_in_reset || src.accepted_in_reset || src.accepted != offered) {
    fail(format("timing probe: %lld of %lld samples accepted, %lld dropped, %lld lost in reset", static_cast<long long>(src.accepted),
                static_cast<long long>(offered), static_cast<long long>(src.dropped), static_cast<long long>(src.lost_in_reset)));
  }

  // The latest window of each symbol number
  std::map<uint16_t, int64_t> start;
  for (const auto& window : probe_windows(rig.ch)) start[window.symbol] = window.position;

  WindowTiming result;
  double sum = 0.0, square = 0.0;
  for (size_t i = skip; i < rig.reports.size(); i++) {
    const SymbolReport& report = rig.reports[i];
    auto found = start.find(report.symbol);
    if (found == start.end()) fail(format("timing probe saw no window for output symbol %u", report.symbol));
    const int64_t whole = found->second >> FRAC_BITS;
    const double frac = std::ldexp(static_cast<double>(found->second & ((int64_t{1} << FRAC_BITS) - 1)), -FRAC_BITS);
    const double sampled = rig.channel.position(whole) + frac * (rig.channel.position(whole + 1) - rig.channel.position(whole));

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

}  // namespace jdb

void jdb_timing_probe_window(int channel, int symbol, long long position) {
  jdb::windows(channel).push_back(jdb::ProbeWindow{static_cast<uint16_t>(symbol), static_cast<int64_t>(position)});
}
