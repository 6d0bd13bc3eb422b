// Seeded blind-acquisition cases at the top level
#include <algorithm>
#include <cmath>
#include <string>
#include <vector>

#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

struct AcqDraw {
  uint64_t seed = 0;
  int fft_size = 4096;
  int prefix = 192;
  int rolloff = 0;
  int backoff = 0;
  double cfo = 0.0;
  double ppm = 0.0;
  double snr_db = 45.0;
  std::vector<int> echo_delays;
};

// The draw has its own generator, so a seed gives the same case under any name
AcqDraw draw_case(uint64_t seed, int force_fft_size = 0) {
  Rng rng(seed_from_name(format("acq_set/%llu", static_cast<unsigned long long>(seed))));
  static const int prefixes[] = {192, 256, 512, 768, 1024};
  AcqDraw draw;
  draw.seed = seed;
  draw.fft_size = rng.range(0, 1) ? 8192 : 4096;
  if (force_fft_size) draw.fft_size = force_fft_size;
  draw.prefix = prefixes[rng.range(0, 4)];

  // Roll-off zero in one case of eight and equal to the prefix in one of eight
  const int pick = rng.range(0, 7);
  draw.rolloff = pick == 0 ? 0 : pick == 1 ? draw.prefix : rng.range(1, draw.prefix - 1);
  const int clean = draw.prefix - draw.rolloff;
  draw.backoff = rng.range(0, std::min(64, clean / 2));

  // Echoes within the prefix less roll-off and backoff, so neither receiver sees them as ISI
  const int room = std::max(3, clean - draw.backoff);
  for (int i = 0; i < 3; i++) draw.echo_delays.push_back(rng.range(1, room));
  std::sort(draw.echo_delays.begin(), draw.echo_delays.end());

  draw.cfo = rng.uniform() - 0.5;
  draw.ppm = 20.0 * rng.uniform() - 10.0;
  draw.snr_db = rng.range(0, 1) ? 45.0 : 35.0;
  return draw;
}

std::string describe(const AcqDraw& draw) {
  return format("seed %llu: %dK, prefix %d, roll-off %d, backoff %d, carrier %+.3f, clock %+.2f ppm, echoes %d/%d/%d, %.0f dB",
                static_cast<unsigned long long>(draw.seed), draw.fft_size / 1024, draw.prefix, draw.rolloff, draw.backoff,
                draw.cfo, draw.ppm, draw.echo_delays[0], draw.echo_delays[1], draw.echo_delays[2], draw.snr_db);
}

LinkSpec draw_spec(const AcqDraw& draw) {
  LinkSpec spec;
  spec.fft_size = draw.fft_size;
  spec.prefix = draw.prefix;
  spec.rolloff = draw.rolloff;
  spec.backoff = draw.backoff;
  spec.snr_db = draw.snr_db;
  spec.cfo = draw.cfo;
  spec.ppm = draw.ppm;
  spec.echoes = true;
  spec.echo_delays = draw.echo_delays;
  spec.interferer = false;
  return spec;
}

// Output symbols the checks need: one pattern period for MER, one more for the window
int symbols_needed(int period) { return 2 * period; }

// Every check runs and every miss goes into the one failure line
void check_case(Env& env, const ChannelRig& rig, const AcqDraw& draw, std::vector<std::string>& misses) {
  const int period = rig.tables.sp.period;

  // Mode and prefix found blindly
  const uint32_t result = env.read_ok(chan_addr(rig.ch, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  const bool found_8k = (result & JDB_ACQ_RESULT_MODE) != 0;
  const uint32_t mismatches = read_counter(env, rig.ch, JDB_EV_MODE_MISMATCH);
  if (found_prefix != static_cast<uint32_t>(draw.prefix) || found_8k != (draw.fft_size == 8192)) {
    misses.push_back(format("found %dK prefix %u", found_8k ? 8 : 4, found_prefix));
  }
  if (mismatches) misses.push_back(format("MODE_MISMATCH count %u", mismatches));

  // First valid symbol
  const double first = acquisition_symbols(rig);
  const double limit = period + 16;
  if (first < 0 || first > limit) misses.push_back(format("first output after %.2f symbols against %.0f", first, limit));

  // MER of the first pattern period of output
  const std::vector<SymbolReport> opening(rig.reports.begin(), rig.reports.begin() + period);
  const MerSummary mer = summarize(opening, 0);
  if (mer.symbols == 0 || mer.dut_db < mer.ideal_db - 0.5) {
    misses.push_back(format("MER %.2f dB against %.2f dB over the first %d symbols", mer.dut_db, mer.ideal_db, period));
  }

  // Window at the FFT input over the next pattern period
  const WindowTiming timing = window_timing(env, rig, period);
  if (timing.rms >= 0.02) {
    misses.push_back(format("window %.4f sample rms from the backoff (mean %+.4f)", timing.rms, timing.mean));
  }
  const WindowTiming whole = window_timing(env, rig, 0);
  const double align = std::ldexp(static_cast<int32_t>(env.read_ok(chan_addr(rig.ch, JDB_WINDOW_ALIGN))), -24);

  note(format("%s | found %dK/%u, mismatches %u | first output %.2f symbols (limit %.0f) | MER %.2f dB, ideal %.2f dB | "
              "window rms %.4f, mean %+.4f, peak %.4f over symbols %d to %d, peak %.4f from the first | WINDOW_ALIGN %+.3f",
              describe(draw).c_str(), found_8k ? 8 : 4, found_prefix, mismatches, first, limit, mer.dut_db, mer.ideal_db,
              timing.rms, timing.mean, timing.peak, period, period + timing.symbols - 1, whole.peak, align));
}

void report(const AcqDraw& draw, const std::vector<std::string>& misses) {
  if (misses.empty()) return;
  std::string text;
  for (const auto& miss : misses) text += (text.empty() ? "" : "; ") + miss;
  fail(format("%dK prefix %d roll-off %d: %s", draw.fft_size / 1024, draw.prefix, draw.rolloff, text.c_str()));
}

void one_channel(Env& env, const AcqDraw& draw) {
  note(describe(draw));
  reset_and_check_id(env);
  const LinkSpec spec = draw_spec(draw);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(format("acq_set/rig/%llu", static_cast<unsigned long long>(draw.seed))));
  const int period = rig->tables.sp.period;
  run_symbols(env, *rig, symbols_needed(period), 3 * period + 16 + 40);
  check_no_drops(env, 0);

  std::vector<std::string> misses;
  check_case(env, *rig, draw, misses);
  report(draw, misses);
}

// Channel 1 locks first and streams at the 192 prefix, then channel 0 acquires its draw
void beside_load(Env& env, const AcqDraw& draw, int load_fft_size) {
  note(describe(draw));
  reset_and_check_id(env);
  LinkSpec load;
  load.fft_size = load_fft_size;
  load.interferer = false;
  load.cfo = -0.35;
  auto busy = start_link(env, 1, "ch1", load, seed_from_name(format("acq_set/load/%llu", static_cast<unsigned long long>(draw.seed))));
  run_symbols(env, *busy, 1, busy->tables.sp.period + 40);
  const size_t busy_before = busy->reports.size();

  auto rig = start_link(env, 0, "ch0", draw_spec(draw),
                        seed_from_name(format("acq_set/rig/%llu", static_cast<unsigned long long>(draw.seed))));
  const int period = rig->tables.sp.period;
  const int64_t end = env.cycle() + (3 * period + 16 + 40) * rig->symbol_cycles();
  while (rig->reports.size() < static_cast<size_t>(symbols_needed(period))) {
    if (env.cycle() > end) {
      dump_status(env, 0);
      fail(format("ch0: %zu of %d symbols checked beside the load", rig->reports.size(), symbols_needed(period)));
    }
    env.step(256);
    busy->drain(env);
    rig->drain(env);
  }

  std::vector<std::string> misses;
  check_case(env, *rig, draw, misses);

  // The loaded channel goes on undisturbed
  for (int ch = 0; ch < 2; ch++) check_no_drops(env, ch);
  const uint32_t drops = dropped_symbols(env, 1);
  const int64_t gaps = symbol_gaps(*busy, 0);
  const uint32_t losses = read_counter(env, 1, JDB_EV_LOSS_OF_LOCK);
  note(format("ch1 %zu symbols while ch0 acquired, %u dropped, %lld missing, %u losses of lock", busy->reports.size() - busy_before,
              drops, static_cast<long long>(gaps), losses));
  if (drops || gaps || losses) misses.push_back(format("ch1 dropped %u, missing %lld, lost lock %u times", drops,
                                                       static_cast<long long>(gaps), losses));
  const MerSummary busy_mer = summarize(busy->reports, busy->tables.sp.period);
  note(format("ch1 MER %.2f dB, ideal %.2f dB over %d symbols", busy_mer.dut_db, busy_mer.ideal_db, busy_mer.symbols));
  if (busy_mer.symbols == 0 || busy_mer.dut_db < busy_mer.ideal_db - 0.5) {
    misses.push_back(format("ch1 MER %.2f dB against %.2f dB", busy_mer.dut_db, busy_mer.ideal_db));
  }

  // The sources call into the rigs, which end here
  for (int ch = 0; ch < 2; ch++) {
    env.source[ch].enabled = false;
    env.source[ch].generator = nullptr;
    env.monitor[ch].symbols.clear();
  }
  report(draw, misses);
}

int64_t one_channel_watchdog(const AcqDraw& draw) { return 2 * (draw.fft_size + draw.prefix) * 80; }

// Seeds of the long set, and seeds that missed, replayed under their own names
constexpr int SET_SEEDS = 24;
constexpr int SET_LOAD_SEEDS = 3;
const std::vector<int> directed_seeds = {1, 2, 6, 9, 11, 13, 14, 16, 17, 18, 22, 24};
const std::vector<int> directed_load_seeds = {};

struct SetRegistration {
  SetRegistration() {
    for (int seed = 1; seed <= SET_SEEDS; seed++) {
      const AcqDraw draw = draw_case(seed);
      Register(format("acq_set_%d", seed).c_str(), 1, one_channel_watchdog(draw),
               [draw](Env& env) { one_channel(env, draw); }, Set::Long);
    }
    for (int seed : directed_seeds) {
      const AcqDraw draw = draw_case(seed);
      Register(format("acq_set_seed_%d", seed).c_str(), 1, one_channel_watchdog(draw),
               [draw](Env& env) { one_channel(env, draw); }, Set::Long);
    }
    for (int seed = 1; seed <= SET_LOAD_SEEDS; seed++) {
      const AcqDraw draw = draw_case(1000 + seed);
      Register(format("acq_set_load_%d", 1000 + seed).c_str(), 2, one_channel_watchdog(draw) + 2 * (8192 + 192) * 40,
               [draw](Env& env) { beside_load(env, draw, 8192); }, Set::Long);
    }
    for (int seed : directed_load_seeds) {
      const AcqDraw draw = draw_case(seed);
      Register(format("acq_set_load_seed_%d", seed).c_str(), 2, one_channel_watchdog(draw) + 2 * (8192 + 192) * 40,
               [draw](Env& env) { beside_load(env, draw, 8192); }, Set::Long);
    }

    // CI cases with the FFT size pinned and the rest drawn
    const AcqDraw ci_4k = draw_case(9001, 4096);
    Register("acq_set_ci_4k", 1, one_channel_watchdog(ci_4k), [ci_4k](Env& env) { one_channel(env, ci_4k); });
    const AcqDraw ci_8k = draw_case(9002, 8192);
    Register("acq_set_ci_8k", 1, one_channel_watchdog(ci_8k), [ci_8k](Env& env) { one_channel(env, ci_8k); });
    const AcqDraw ci_load = draw_case(9003, 4096);
    Register("acq_set_ci_load", 2, one_channel_watchdog(ci_load) + 2 * (4096 + 192) * 40,
             [ci_load](Env& env) { beside_load(env, ci_load, 4096); });
  }
};

SetRegistration registration;

}  // namespace
}  // namespace jdb
