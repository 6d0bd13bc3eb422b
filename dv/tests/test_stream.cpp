// Output stream under backpressure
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

}  // namespace
}  // namespace jdb
