#include "timing_probe.h"

#include <algorithm>
#include <cmath>
#include <map>

#include "failure.h"
#include "firmware.h"
#include "registry.h"

namespace jdb {

namespace {
constexpr int FRAC_BITS = 30;

std::vector<ProbeWindow>& windows(int ch) {
  static std::vector<ProbeWindow> store[NUM_CHANNELS];
  if (ch < 0 || ch >= NUM_CHANNELS) fail(format("timing probe reports channel %d", ch));
  return store[ch];
}

void record_window(std::vector<ProbeWindow>& list, int symbol, int epoch, bool after_reset, int64_t position) {
  const int resets = list.empty() ? 0 : list.back().resets + (after_reset ? 1 : 0);
  list.push_back(ProbeWindow{static_cast<uint16_t>(symbol), static_cast<uint8_t>(epoch), resets, position});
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

size_t schedule_start(const std::vector<ProbeWindow>& list) {
  if (list.empty()) fail("timing probe: no window after the acquisition");
  size_t first = 0;
  for (size_t i = 1; i < list.size(); i++) {
    const ProbeWindow& before = list[i - 1];
    const ProbeWindow& window = list[i];
    if (window.resets != before.resets || window.epoch != before.epoch) {
      first = i;
      continue;
    }

    // Symbol numbers grow by one a window, dropped windows included, and never go back
    const uint16_t advance = static_cast<uint16_t>(window.symbol - before.symbol);
    if (advance == 0 || advance >= 0x8000) {
      fail(format("timing probe: window %u follows window %u in epoch %u", window.symbol, before.symbol, window.epoch));
    }
  }
  return first;
}

double acquired_window_error(const Env& env, const ChannelRig& rig) {
  const auto& list = probe_windows(rig.ch);
  const size_t first = schedule_start(list);

  // Once locked, the channel has windowed symbols of its present epoch. We take STATE as the
  // test last polled it rather than read it here, which would run the model on.
  constexpr uint32_t NOT_POLLED = 0xffffffffu;
  const uint32_t state = jdb_get(rig.last_state, JDB_STATE_STATE_SHIFT, JDB_STATE_STATE_MASK);
  const uint32_t epoch = jdb_get(rig.last_state, JDB_STATE_EPOCH_SHIFT, JDB_STATE_EPOCH_MASK);
  if (rig.last_state != NOT_POLLED && state >= JDB_CH_PILOT_LOCK && epoch != list.back().epoch) {
    fail(format("timing probe: last window in epoch %u, STATE read epoch %u", list.back().epoch, epoch));
  }
  return probe_window_error(env, rig, list[first]);
}

namespace {

// Windows of one schedule in input samples (two a 204.8 Msps sample), each with the move it
// has taken since the schedule began
struct Schedule {
  int epoch;
  bool after_reset;
  int first_symbol;
  int symbols;
  double start;    // input samples
  double spacing;  // input samples, 2 (N + L)
  int move_symbol;
  double move;     // 204.8 Msps samples, positive when the windows move late
  int dropped;     // a symbol whose window had no room, or -1
};

void add(std::vector<ProbeWindow>& list, const Schedule& schedule) {
  for (int k = 0; k < schedule.symbols; k++) {
    const int symbol = schedule.first_symbol + k;
    if (symbol == schedule.dropped) continue;
    double position = schedule.start + schedule.spacing * k;
    if (symbol >= schedule.move_symbol) position += 2.0 * schedule.move;
    record_window(list, symbol & 0xFFFF, schedule.epoch, k == 0 && schedule.after_reset,
                  std::llround(std::ldexp(position, FRAC_BITS)));
  }
}

void expect_start(const std::vector<ProbeWindow>& list, size_t expected, const char* what) {
  const size_t found = schedule_start(list);
  if (found != expected) {
    fail(format("%s: schedule starts at window %zu (symbol %u), expected %zu", what, found, list[found].symbol, expected));
  }
  note(format("%s: schedule starts at window %zu, symbol %u, epoch %u", what, found, list[found].symbol, list[found].epoch));
}

}  // namespace

// The windows of each case are written down by hand from the Acquisition page (Window
// schedule) and the Interface specification (States), and so is the window a new schedule
// starts at.
Register timing_probe_schedule("timing_probe_schedule", 1, 1000, [](Env&) {
  constexpr int NO_MOVE = 1 << 30;
  constexpr double SPACING_4K_512 = 2.0 * (4096 + 512);
  constexpr double SPACING_8K_1024 = 2.0 * (8192 + 1024);
  constexpr double SPACING_4K_192 = 2.0 * (4096 + 192);
  std::vector<ProbeWindow> list;

  // 4K at the 512 prefix: lock in epoch 1 and a 150-sample late move landing before symbol 6
  add(list, Schedule{1, true, 0, 12, 20000.5, SPACING_4K_512, 6, 150.0, -1});
  expect_start(list, 0, "late move of 150 samples");

  // Loss of lock, epoch 2: numbers run on from 12, symbol 14 dropped, a 900-sample early move
  // before symbol 17. Epoch 1 holds windows 0 to 11.
  add(list, Schedule{2, false, 12, 9, 150000.25, SPACING_4K_512, 17, -900.0, 14});
  expect_start(list, 12, "relock, then an early move of 900 samples");

  // Loss of lock again, epoch 3, with the new schedule on the old one's grid. Epoch 2 holds
  // the eight windows 12 to 19.
  add(list, Schedule{3, false, 21, 4, 150000.25 - 1800.0 + 9 * SPACING_4K_512, SPACING_4K_512, NO_MOVE, 0.0, -1});
  expect_start(list, 20, "relock on the same grid");

  // Channel reset, epoch 4: counts and numbers restart, 8K at the 1,024 prefix, and the
  // largest early move of the alignment before symbol 3
  add(list, Schedule{4, true, 0, 7, 30000.0, SPACING_8K_1024, 3, -2047.0, -1});
  expect_start(list, 24, "channel reset, then an early move of 2,047 samples");

  // A commit to 4K at the 192 prefix applies at symbol 6, the last window of epoch 4, and
  // the channel acquires again in epoch 5 from symbol 7
  add(list, Schedule{5, false, 7, 5, 140000.75, SPACING_4K_192, 9, 40.0, -1});
  expect_start(list, 31, "mode-changing commit");

  // A global reset with the epoch at 1 on both sides and the schedule where it was
  std::vector<ProbeWindow> global;
  add(global, Schedule{1, true, 0, 10, 5000.0, SPACING_4K_192, 4, -300.0, -1});
  add(global, Schedule{1, true, 0, 5, 5000.0, SPACING_4K_192, NO_MOVE, 0.0, -1});
  expect_start(global, 10, "global reset, same epoch");

  // Symbol numbers wrap within a schedule
  std::vector<ProbeWindow> wrap;
  add(wrap, Schedule{7, true, 65530, 12, 9000.0, SPACING_8K_1024, 65534, 500.0, -1});
  expect_start(wrap, 0, "symbol numbers through the wrap");

  // A window numbered as the one before it, or lower, in the same schedule is refused
  for (const int repeat : {0, 1}) {
    std::vector<ProbeWindow> wrong;
    add(wrong, Schedule{2, true, 0, 5, 1000.0, SPACING_4K_192, NO_MOVE, 0.0, -1});
    record_window(wrong, 4 - repeat, 2, false, wrong.back().position + std::llround(std::ldexp(SPACING_4K_192, FRAC_BITS)));
    bool refused = false;
    try {
      schedule_start(wrong);
    } catch (const TestFailure& failure) {
      refused = true;
      note(format("refused: %s", failure.what()));
    }
    if (!refused) fail(format("window %d after window 4 in one epoch taken", 4 - repeat));
  }
});

}  // namespace jdb

// Declared here rather than through the model's DPI header, which Verilator writes only for a
// model that has the probe bound in, so that a netlist build without it still compiles
extern "C" void jdb_timing_probe_window(int channel, int symbol, int epoch, unsigned char after_reset, long long position);

void jdb_timing_probe_window(int channel, int symbol, int epoch, unsigned char after_reset, long long position) {
  jdb::record_window(jdb::windows(channel), symbol, epoch, after_reset != 0, static_cast<int64_t>(position));
}
