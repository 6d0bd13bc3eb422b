// MER of the first output symbols after a lock, with the window timing that led to them
#include <cmath>
#include <map>

#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

constexpr int FRAC_BITS = 30;
constexpr size_t FIRST_SYMBOLS = 8;

// Window start less the ideal start, for the windows up to the first output symbol. The
// pulled-in step shows where the drift per symbol stops.
void note_window_course(const ChannelRig& rig) {
  std::map<uint16_t, int64_t> start;
  for (const auto& window : probe_windows(rig.ch)) start[window.symbol] = window.position;
  const SymbolReport& first = rig.reports.front();
  for (int back = static_cast<int>(first.symbol); back >= 0; back--) {
    auto found = start.find(static_cast<uint16_t>(first.symbol - back));
    const int64_t tx = first.tx_symbol - back;
    if (found == start.end() || tx < 0) continue;
    const int64_t whole = found->second >> FRAC_BITS;
    const double frac = std::ldexp(static_cast<double>(found->second & ((int64_t{1} << FRAC_BITS) - 1)), -FRAC_BITS);
    const double sampled = rig.channel.position(whole) + frac * (rig.channel.position(whole + 1) - rig.channel.position(whole));
    const TxSymbol& sent = rig.tx.symbols()[tx];
    note(format("window %u starts %+.4f samples from the ideal", found->first, sampled - (sent.start + sent.prefix - rig.tables.backoff)));
  }
}

// MER of the first output symbols of a link from a global reset, against the ideal receiver
void check_first_symbols(Env& env, const LinkSpec& spec, const std::string& stimulus, uint32_t corrections) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(stimulus));
  run_symbols(env, *rig, FIRST_SYMBOLS, rig->tables.sp.period + 16 + FIRST_SYMBOLS + 8);
  check_acquisition(*rig);
  const uint32_t counted = read_counter(env, 0, JDB_EV_INT_CORRECTION);
  if (counted != corrections) fail(format("%u integer corrections before lock, the link needs %u", counted, corrections));
  note_window_course(*rig);

  for (const auto& report : rig->reports) {
    note(format("symbol %u: MER %.2f dB, ideal %.2f dB", report.symbol, db10(report.signal_power / report.error_power),
                db10(report.ideal_signal / report.ideal_error)));
  }
  if (rig->reports.size() < FIRST_SYMBOLS) fail(format("%zu symbols for the MER check", rig->reports.size()));
  const std::vector<SymbolReport> early(rig->reports.begin(), rig->reports.begin() + FIRST_SYMBOLS);
  const MerSummary first = summarize(early, 0);
  note(format("first %zu symbols after lock: MER %.2f dB, ideal %.2f dB", FIRST_SYMBOLS, first.dut_db, first.ideal_db));
  if (first.dut_db < first.ideal_db - 0.5) fail(format("MER %.2f dB over the first symbols, ideal %.2f dB [first_mer]", first.dut_db, first.ideal_db));
}

// The relock_after_fade link from its first lock. The other MER checks skip the first
// pattern period, so these are the ones that see the store as output starts.
Register first_symbols_after_lock("first_symbols_after_lock", 1, 3000000, [](Env& env) {
  check_first_symbols(env, LinkSpec(), "relock_after_fade", 0);
});

// The int_offset_edge link at -0.5 subcarrier, which locks after one integer correction
Register first_symbols_after_correction("first_symbols_after_correction", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  spec.cfo = -0.5;
  check_first_symbols(env, spec, "int_offset_edgecfo-0.50", 1);
});

}  // namespace
}  // namespace jdb
