// Output stream under backpressure, and resets in mid-traffic
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

Register axis_backpressure("axis_backpressure", 1, 4000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  // The stalls outlast the default age limit, which would age every estimate out as
  // specified; aging itself is covered by the estimator's unit test
  TableSet tables = link_tables(spec);
  tables.est_age_limit = 64;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()), &tables);
  const int period = rig->tables.sp.period;
  run_symbols(env, *rig, 4, period + 24);

  // Random TREADY with occasional stalls of up to two symbols
  ReadyPolicy& policy = env.monitor[0].policy;
  policy.probability = 0.6;
  policy.stall_chance = 2e-5;
  policy.stall_min = 1000;
  policy.stall_max = 20000;
  run_symbols(env, *rig, 24, 120);

  // One stall of 24 symbols, so that whole symbols are dropped at the window
  policy = ReadyPolicy();
  policy.stall_until = env.cycle() + 24 * rig->symbol_cycles();
  env.step(24 * rig->symbol_cycles());
  rig->drain(env);
  run_symbols(env, *rig, 16, 60);

  const int64_t gaps = symbol_gaps(*rig, 0);
  const uint32_t drops = dropped_symbols(env, 0);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  note(format("symbols %zu, gaps %lld, dropped %u, stability checks %lld", rig->reports.size(),
              static_cast<long long>(gaps), drops, static_cast<long long>(env.monitor[0].stable_checks)));
  if (env.monitor[0].stable_checks == 0) fail("TREADY never held a beat, so the stall rule went unchecked");
  if (gaps == 0) fail("a 24-symbol stall dropped no symbol, so the stall never reached the window");
  if (gaps != drops) fail(format("%lld symbol numbers missing from the stream but %u drops counted", static_cast<long long>(gaps), drops));
  if (losses) fail(format("backpressure cost lock %u times", losses));
  check_no_drops(env, 0);
});

Register reset_under_traffic("reset_under_traffic", 1, 4000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  const int period = rig->tables.sp.period;
  env.monitor[0].policy.probability = 0.8;
  run_symbols(env, *rig, 4, period + 24);

  // Global reset at a random point of a symbol, with a read in flight
  env.write_ok(JDB_GLOBAL_BASE + JDB_SCRATCH, 0x5a5a1234);
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  env.start_read(chan_addr(0, JDB_STATE));
  env.step(1);
  rig->drain(env);
  reset_and_check_id(env);
  const uint32_t scratch = env.read_ok(JDB_GLOBAL_BASE + JDB_SCRATCH);
  const uint32_t ctrl = env.read_ok(chan_addr(0, JDB_CTRL));
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  ChannelState state = read_state(env, 0);
  if (scratch != 0 || ctrl != JDB_CTRL_RESET_VALUE || locks != 0 || state.state != JDB_CH_SEARCH || state.epoch != 1) {
    fail(format("after global reset: SCRATCH 0x%x, CTRL 0x%x, LOCK count %u, state %d, epoch %d", scratch, ctrl, locks,
                state.state, state.epoch));
  }
  rig->checker.restart();
  bring_up(env, 0, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  run_symbols(env, *rig, 4, period + 24);

  // Port reset mid-symbol while a beat is held by TREADY low
  env.run_until([&] { return env.dut().tvalid(0); }, 4 * rig->symbol_cycles(), "a beat to hold");
  env.monitor[0].policy.probability = 0.0;
  env.step(env.rng().range(1, 40));
  const ChannelState before = read_state(env, 0);
  const uint32_t locks_before = read_counter(env, 0, JDB_EV_LOCK);
  env.run_until([&] { return env.dut().tvalid(0); }, 4 * rig->symbol_cycles(), "a beat to hold");
  env.set_channel_reset_port(0, true);
  env.step(40);
  env.monitor[0].policy.probability = 1.0;
  env.step(20);
  env.axil.random_delays = false;
  env.set_channel_reset_port(0, false);
  state = read_state(env, 0);
  env.axil.random_delays = true;
  if (state.state != JDB_CH_SEARCH || state.epoch != ((before.epoch + 1) & 0xf)) {
    fail(format("after channel reset: state %d epoch %d, expected SEARCH and epoch %d", state.state, state.epoch,
                (before.epoch + 1) & 0xf));
  }
  if (read_counter(env, 0, JDB_EV_LOCK) != locks_before) fail("a channel reset changed the LOCK counter");
  rig->drain(env);
  rig->checker.restart();
  env.monitor[0].policy.probability = 0.8;
  run_symbols(env, *rig, 4, period + 24);

  // Register reset mid-symbol, then an access right after it ends
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  rig->drain(env);
  const int epoch = read_state(env, 0).epoch;
  state = pulse_channel_reset_register(env, 0, 300);
  if (state.state != JDB_CH_SEARCH || state.epoch != ((epoch + 1) & 0xf)) {
    fail(format("after register reset: state %d epoch %d, expected SEARCH and epoch %d", state.state, state.epoch, (epoch + 1) & 0xf));
  }
  const uint32_t status = commit_status(env, 0);
  if (status & (JDB_COMMIT_STATUS_PENDING | JDB_COMMIT_STATUS_SHADOW_LOCKED)) {
    fail(format("COMMIT_STATUS 0x%x after a channel reset", status));
  }
  rig->checker.restart();
  run_symbols(env, *rig, 4, period + 24);

  note(format("symbols cut by resets %lld", static_cast<long long>(env.monitor[0].truncated_by_reset)));
  check_no_drops(env, 0);
});

}  // namespace
}  // namespace jdb
