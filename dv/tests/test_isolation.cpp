// Two channels: one is disturbed while the other must stream on unchanged
#include "registry.h"
#include "scenario.h"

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

}  // namespace
}  // namespace jdb
