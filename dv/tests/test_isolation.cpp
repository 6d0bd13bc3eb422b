// Two channels: one is disturbed while the other must stream on unchanged
#include <algorithm>

#include "registry.h"
#include "scenario.h"
#include "verilated.h"

namespace jdb {
namespace {

struct Pair {
  std::unique_ptr<ChannelRig> steady;
  std::unique_ptr<ChannelRig> disturbed;
};

Pair start_pair(Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  Pair pair;
  pair.steady = start_link(env, 0, "ch0", spec, seed_from_name(env.name() + "/0"));
  spec.cfo = -0.2;
  spec.ppm = -7.0;
  pair.disturbed = start_link(env, 1, "ch1", spec, seed_from_name(env.name() + "/1"));
  const int period = pair.steady->tables.sp.period;
  run_symbols(env, *pair.steady, 4, period + 24);
  run_symbols(env, *pair.disturbed, 2, period + 24);
  return pair;
}

// Runs for `symbols` periods, checking the steady channel and discarding the other's output
void stream(Env& env, Pair& pair, int symbols) {
  const int64_t end = env.cycle() + symbols * pair.steady->symbol_cycles();
  while (env.cycle() < end) {
    env.step(256);
    pair.steady->drain(env);
    env.monitor[1].symbols.clear();
  }
}

void finish(Env& env, Pair& pair) {
  run_symbols(env, *pair.steady, 4, 30);
  const int64_t gaps = symbol_gaps(*pair.steady, 0);
  const uint32_t drops = dropped_symbols(env, 0);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  note(format("ch0 symbols %zu, gaps %lld, drops %u, losses %u", pair.steady->reports.size(), static_cast<long long>(gaps), drops, losses));
  if (gaps || drops || losses) fail(format("channel 0 disturbed: %lld symbols missing, %u dropped, %u losses of lock", static_cast<long long>(gaps), drops, losses));
  check_mer(*pair.steady, pair.steady->tables.sp.period, 0.5);
  check_no_drops(env, 0);
}

Register two_channel_isolation("two_channel_isolation", 2, 8000000, [](Env& env) {
  Pair pair = start_pair(env);
  const int64_t symbol = pair.steady->symbol_cycles();

  // Channel 1 reset mid-symbol
  stream(env, pair, 2);
  env.step(env.rng().range(0, static_cast<int>(symbol)));
  pulse_channel_reset_port(env, 1, 50);
  stream(env, pair, 4);

  // Channel 1 reprogrammed and committed while channel 0 streams
  TableSet changed = pair.disturbed->tables;
  changed.exclude_range(2500, 2531);
  program_shadow(env, 1, changed);
  commit(env, 1, 0);
  stream(env, pair, 6);

  // Channel 1 loses lock: input stopped, then a fade
  env.source[1].enabled = false;
  stream(env, pair, 12);
  env.source[1].enabled = true;
  pair.disturbed->channel.set_muted(true);
  stream(env, pair, 12);
  pair.disturbed->channel.set_muted(false);
  stream(env, pair, 6);

  // Register reset of channel 1
  pulse_channel_reset_register(env, 1, 500);
  stream(env, pair, 4);
  finish(env, pair);
});

Register reset_burst_isolation("reset_burst_isolation", 2, 6000000, [](Env& env) {
  Pair pair = start_pair(env);
  const ChannelState before = read_state(env, 1);

  // Eight resets of channel 1 within one FFT latency, at random spacing
  int resets = 0;
  for (int i = 0; i < 8; i++) {
    env.step(env.rng().range(50, 700));
    pulse_channel_reset_port(env, 1, env.rng().range(2, 6));
    resets++;
    pair.steady->drain(env);
  }
  const ChannelState after = read_state(env, 1);
  if (after.epoch != ((before.epoch + resets) & 0xf)) {
    fail(format("channel 1 epoch %d after %d resets from %d", after.epoch, resets, before.epoch));
  }
  stream(env, pair, 10);

  // Channel 1 must come back with clean symbols
  env.monitor[1].symbols.clear();
  pair.disturbed->checker.restart();
  run_symbols(env, *pair.disturbed, 4, pair.disturbed->tables.sp.period + 30);
  finish(env, pair);
});

// Channel 0 runs the same stimulus twice, once with channel 1 idle and once with channel 1
// loading the FFT and then disturbed in every way we know. Every action falls between the
// same cycle marks in both runs, so channel 0 must deliver the same beats.
struct CompareRun {
  std::vector<std::vector<Beat>> beats;
  size_t symbols = 0;
  int64_t gaps = 0;
  uint32_t drops = 0;
  uint32_t losses = 0;
  uint64_t digest = 0;
  int64_t other_beats = 0;  // channel 1 beats taken, which show that it used the FFT
};

constexpr int COMPARE_MARKS = 8;
constexpr int MARK_SYMBOLS = 14;

CompareRun compare_run(Env& env, bool disturb) {
  CompareRun run;
  reset_and_check_id(env);
  LinkSpec spec;
  auto steady = start_link(env, 0, "ch0", spec, seed_from_name(env.name() + "/0"));
  run_symbols(env, *steady, 4, steady->tables.sp.period + 24);

  const int64_t origin = env.cycle();
  const int64_t mark_cycles = MARK_SYMBOLS * steady->symbol_cycles();
  std::unique_ptr<ChannelRig> other;
  auto collect = [&] {
    for (const auto& symbol : env.monitor[0].symbols) {
      run.beats.push_back(symbol.beats);
    }
    steady->drain(env);
    env.monitor[1].symbols.clear();
  };
  auto run_to_mark = [&](int mark, const char* action) {
    const int64_t end = origin + mark * mark_cycles;
    if (env.cycle() > end) fail(format("%s ran past mark %d", action, mark));
    while (env.cycle() < end) {
      env.step(std::min<int64_t>(256, end - env.cycle()));
      collect();
    }
  };

  // Channel 1 comes up and loads the FFT
  if (disturb) {
    LinkSpec busy;
    busy.cfo = -0.2;
    busy.ppm = -7.0;
    other = start_link(env, 1, "ch1", busy, seed_from_name(env.name() + "/1"));
  }
  run_to_mark(1, "bring-up");

  // Eight resets mid-symbol
  if (disturb) {
    for (int i = 0; i < 8; i++) {
      env.step(env.rng().range(50, 700));
      pulse_channel_reset_port(env, 1, env.rng().range(2, 6));
    }
  }
  run_to_mark(2, "reset burst");

  // A commit that changes the mode
  if (disturb) {
    TableSet changed = link_tables(LinkSpec{8192});
    program_shadow(env, 1, changed);
    commit(env, 1, 0);
  }
  run_to_mark(3, "mode change");

  // Back to 4K and locked again, then starved of input
  if (disturb) {
    program_shadow(env, 1, other->tables);
    commit(env, 1, 0);
  }
  run_to_mark(4, "mode restore");
  if (disturb) env.source[1].enabled = false;
  run_to_mark(5, "starve");
  if (disturb) {
    env.source[1].enabled = true;
    other->channel.set_muted(true);
  }
  run_to_mark(6, "fade");
  if (disturb) {
    other->channel.set_muted(false);
    pulse_channel_reset_register(env, 1, 500);
  }
  run_to_mark(COMPARE_MARKS, "register reset");

  run.symbols = steady->reports.size();
  run.gaps = symbol_gaps(*steady, 0);
  run.drops = dropped_symbols(env, 0);
  run.losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  run.digest = env.monitor[0].digest;
  note(format("%s run: ch0 %zu symbols, %lld beats, digest %016llx, gaps %lld, drops %u, losses %u",
              disturb ? "disturbed" : "quiet", run.symbols, static_cast<long long>(env.monitor[0].beats),
              static_cast<unsigned long long>(run.digest), static_cast<long long>(run.gaps), run.drops, run.losses));
  if (disturb) {
    const ChannelState state = read_state(env, 1);
    run.other_beats = env.monitor[1].beats;
    note(format("ch1 state %d epoch %d at the end, %u losses of lock, %lld beats", state.state, state.epoch,
                read_counter(env, 1, JDB_EV_LOSS_OF_LOCK), static_cast<long long>(run.other_beats)));
  }
  check_mer(*steady, steady->tables.sp.period, 0.5);
  check_no_drops(env, 0);

  // The sources call into the rigs, which end here
  for (int ch = 0; ch < NUM_CHANNELS; ch++) {
    env.source[ch].enabled = false;
    env.source[ch].generator = nullptr;
  }
  return run;
}

Register isolation_compare("isolation_compare", 2, 12000000, [](Env& env) {
  const CompareRun quiet = compare_run(env, false);
  // Verilator adds a second model to the context only at time zero
  Verilated::defaultContextp()->time(0);
  Env second(env.name(), seed_from_name(env.name()), 12000000);
  const CompareRun disturbed = compare_run(second, true);
  if (second.violations()) {
    fail(format("disturbed run: %lld port timing faults, first: %s", static_cast<long long>(second.violations()),
                second.first_violation().c_str()));
  }

  if (quiet.symbols < COMPARE_MARKS * MARK_SYMBOLS - 8) fail(format("only %zu symbols in the quiet run", quiet.symbols));
  if (disturbed.other_beats == 0) fail("channel 1 gave no output in the disturbed run, so its load on the FFT is unproven");
  for (const CompareRun* run : {&quiet, &disturbed}) {
    if (run->gaps || run->drops || run->losses) {
      fail(format("channel 0 lost symbols: %lld missing, %u dropped, %u losses of lock", static_cast<long long>(run->gaps),
                  run->drops, run->losses));
    }
  }
  // The last symbol may still be in the FFT in one run and out in the other
  const size_t common = std::min(quiet.beats.size(), disturbed.beats.size());
  if (quiet.beats.size() > common + 1 || disturbed.beats.size() > common + 1) {
    fail(format("channel 0 gave %zu symbols quiet and %zu disturbed", quiet.beats.size(), disturbed.beats.size()));
  }
  int64_t compared = 0;
  for (size_t s = 0; s < common; s++) {
    const std::vector<Beat>& a = quiet.beats[s];
    const std::vector<Beat>& b = disturbed.beats[s];
    if (a.size() != b.size()) fail(format("channel 0 symbol %zu has %zu beats quiet and %zu disturbed", s, a.size(), b.size()));
    for (size_t i = 0; i < a.size(); i++) {
      if (a[i].data != b[i].data || a[i].last != b[i].last || a[i].user != b[i].user) {
        fail(format("channel 0 symbol %zu beat %zu differs: %016llx at cycle %lld quiet, %016llx at cycle %lld disturbed", s, i,
                    static_cast<unsigned long long>(a[i].data), static_cast<long long>(a[i].cycle),
                    static_cast<unsigned long long>(b[i].data), static_cast<long long>(b[i].cycle)));
      }
      compared++;
    }
  }
  note(format("channel 0 identical over %zu symbols and %lld beats", common, static_cast<long long>(compared)));
});

}  // namespace
}  // namespace jdb
