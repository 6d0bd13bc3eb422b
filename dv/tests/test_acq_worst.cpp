// Acquisition worst case: 4K beside 8K from reset, each channel needing an integer correction
#include <algorithm>
#include <cmath>
#include <memory>
#include <string>
#include <vector>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

LinkSpec link_4k(double cfo) {
  LinkSpec spec;
  spec.cfo = cfo;
  return spec;
}

// The acq_first_valid_8k_cp1024 link
LinkSpec link_8k(double cfo) {
  LinkSpec spec;
  spec.fft_size = 8192;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  spec.snr_db = 35.0;
  spec.cfo = cfo;
  return spec;
}

// MER of output symbols [first, first + count) against the ideal receiver, named check in a miss
void check_mer_span(const ChannelRig& rig, size_t first, size_t count, const std::string& what, const char* check,
                    std::vector<std::string>& misses) {
  if (rig.reports.size() < first + count) {
    misses.push_back(format("%s: %zu output symbols, %zu needed for the MER of the %s [%s_%s]", rig.label.c_str(),
                            rig.reports.size(), first + count, what.c_str(), rig.label.c_str(), check));
    return;
  }
  const std::vector<SymbolReport> span(rig.reports.begin() + first, rig.reports.begin() + first + count);
  const MerSummary mer = summarize(span, 0);
  note(format("%s MER %.2f dB, ideal %.2f dB over the %s (output symbols %zu to %zu)", rig.label.c_str(), mer.dut_db,
              mer.ideal_db, what.c_str(), first, first + count - 1));
  if (mer.symbols == 0 || mer.dut_db < mer.ideal_db - 0.5) {
    misses.push_back(format("%s: MER %.2f dB against %.2f dB over the %s [%s_%s]", rig.label.c_str(), mer.dut_db, mer.ideal_db,
                            what.c_str(), rig.label.c_str(), check));
  }
}

void check_channel(Env& env, const ChannelRig& rig, const LinkSpec& spec, std::vector<std::string>& misses) {
  const int ch = rig.ch;
  const char* label = rig.label.c_str();
  const int period = rig.tables.sp.period;

  // Mode and prefix found blindly
  const uint32_t result = env.read_ok(chan_addr(ch, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  const bool found_8k = (result & JDB_ACQ_RESULT_MODE) != 0;
  const uint32_t mismatches = read_counter(env, ch, JDB_EV_MODE_MISMATCH);
  if (found_prefix != static_cast<uint32_t>(spec.prefix) || found_8k != (spec.fft_size == 8192)) {
    misses.push_back(format("%s: ACQ_RESULT 0x%08x, expected %dK and prefix %d [%s_acq_result]", label, result,
                            spec.fft_size / 1024, spec.prefix, label));
  }
  if (mismatches != 0) misses.push_back(format("%s: MODE_MISMATCH count %u [%s_mode_mismatch]", label, mismatches, label));

  // The acquisition takes out the fraction of the offset, so the pilots sit at the nearest
  // whole subcarrier, which must be corrected once
  const int expected_offset = static_cast<int>(std::lround(spec.cfo));
  const uint32_t corrections = read_counter(env, ch, JDB_EV_INT_CORRECTION);
  const uint32_t locks = read_counter(env, ch, JDB_EV_LOCK);
  const ChannelState state = read_state(env, ch);
  const uint32_t cfo_word = env.read_ok(chan_addr(ch, JDB_ACQ_CFO));
  const int angle = static_cast<int16_t>(jdb_get(cfo_word, JDB_ACQ_CFO_ANGLE_SHIFT, JDB_ACQ_CFO_ANGLE_MASK));
  note(format("%s: carrier %+.2f subcarriers, ACQ_CFO angle %d of 2^16, corrections %u, locks %u, integer offset %+d", label,
              spec.cfo, angle, corrections, locks, state.int_offset));
  if (corrections != 1 || state.int_offset != expected_offset) {
    misses.push_back(format("%s: %u integer corrections summing to %+d, expected one of %+d [%s_correction]", label,
                            corrections, state.int_offset, expected_offset, label));
  }
  if (locks != 1) misses.push_back(format("%s: lock declared %u times [%s_lock]", label, locks, label));

  // First output beat
  const double first = acquisition_symbols(rig);
  const double limit = period + 16;
  note(format("%s first output after %.2f symbol periods (limit %.0f)", label, first, limit));
  if (first < 0 || first > limit) {
    misses.push_back(format("%s: first output after %.2f symbols against %.0f [%s_first_output]", label, first, limit, label));
  }

  check_mer_span(rig, 0, period, "first pattern period", "first_mer", misses);
  check_mer_span(rig, period, period, "second pattern period", "second_mer", misses);

  // Nothing lost to the shared FFT's load
  const uint32_t drops = dropped_symbols(env, ch);
  std::string missing;
  for (size_t i = 1; i < rig.reports.size(); i++) {
    if (static_cast<uint16_t>(rig.reports[i].symbol - rig.reports[i - 1].symbol) != 1) {
      const uint16_t first_missing = static_cast<uint16_t>(rig.reports[i - 1].symbol + 1);
      missing += format("%s%u", missing.empty() ? "" : ", ", static_cast<unsigned>(first_missing));
    }
  }
  note(format("%s: %zu output symbols, %u dropped, gaps from symbol numbers %s", label, rig.reports.size(), drops,
              missing.empty() ? "none" : missing.c_str()));
  if (drops != 0 || !missing.empty()) {
    misses.push_back(format("%s: %u symbols dropped and %lld symbol numbers missing from the output [%s_stream]", label,
                            drops, static_cast<long long>(symbol_gaps(rig, 0)), label));
  }
  if (env.source[ch].dropped != 0) {
    misses.push_back(format("%s: %lld input samples refused outside reset [%s_input]", label,
                            static_cast<long long>(env.source[ch].dropped), label));
  }
}

// Both channels programmed, then enabled and fed back to back, so that the two searches
// and fills share the FFT from the first sample on
void worst_pair(Env& env, double cfo_4k, double cfo_8k) {
  reset_and_check_id(env);
  const LinkSpec specs[2] = {link_4k(cfo_4k), link_8k(cfo_8k)};
  std::unique_ptr<ChannelRig> rigs[2];
  LiveSettings live[2];
  for (int ch = 0; ch < 2; ch++) {
    rigs[ch] = make_rig(format("ch%d", ch), specs[ch], seed_from_name(format("%s/%d", env.name().c_str(), ch)));
    live[ch] = link_live_settings(rigs[ch]->tables.fft_size, rigs[ch]->tables.prefix);
    program_shadow(env, ch, rigs[ch]->tables);
    commit(env, ch, 0);
    program_live(env, ch, live[ch]);
  }
  for (int ch = 0; ch < 2; ch++) {
    enable_channel(env, ch, live[ch]);
    rigs[ch]->attach(env, ch);
  }

  // Two pattern periods of output on both, or the first-output limit and 2P + 8 symbols
  int64_t end = env.cycle();
  for (const auto& rig : rigs) {
    const int period = rig->tables.sp.period;
    end = std::max(end, env.cycle() + (3 * period + 16 + 8) * rig->symbol_cycles());
  }
  auto done = [&] {
    for (const auto& rig : rigs) {
      if (rig->reports.size() < static_cast<size_t>(2 * rig->tables.sp.period)) return false;
    }
    return true;
  };
  while (!done() && env.cycle() < end) {
    env.step(256);
    for (auto& rig : rigs) rig->drain(env);
  }

  std::vector<std::string> misses;
  for (int ch = 0; ch < 2; ch++) check_channel(env, *rigs[ch], specs[ch], misses);

  // The sources call into the rigs, which end here
  for (int ch = 0; ch < 2; ch++) {
    env.source[ch].enabled = false;
    env.source[ch].generator = nullptr;
    env.monitor[ch].symbols.clear();
  }

  if (!misses.empty()) {
    for (int ch = 0; ch < 2; ch++) dump_status(env, ch);
    std::string text;
    for (const auto& miss : misses) text += (text.empty() ? "" : "; ") + miss;
    fail(text);
  }
}

Register acq_worst_4k_p1_8k_m1("acq_worst_4k_p1_8k_m1", 2, 1500000, [](Env& env) { worst_pair(env, 1.3, -1.3); }, Set::Long);
Register acq_worst_4k_m1_8k_p1("acq_worst_4k_m1_8k_p1", 2, 1500000, [](Env& env) { worst_pair(env, -1.3, 1.3); }, Set::Long);

}  // namespace
}  // namespace jdb
