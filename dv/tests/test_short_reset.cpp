// Global reset held for a single cycle
#include <string>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

constexpr int POWER_UPS = 64;
constexpr int FIRST_RANDOM_SEED = 1;

// From power-up, i_rst_n low for exactly one edge
std::string one_cycle_power_up(Env& env, int random_seed, bool first_access,
                               const std::function<void(Env&)>& after = nullptr) {
  return run_on_new_model(env, random_seed, seed_from_name(env.name()) + random_seed, [&](Env& local) {
    if (first_access) {
      reset_and_check_id(local, 1);
    } else {
      local.global_reset(1);
      local.step(400);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) wait_tables_idle(local, ch);
    }
    if (after) after(local);
  });
}

void power_ups(Env& env, bool first_access) {
  std::string faults;
  int failed = 0;
  for (int i = 0; i < POWER_UPS; i++) {
    const std::string fault = one_cycle_power_up(env, FIRST_RANDOM_SEED + i, first_access);
    if (fault.empty()) continue;
    failed++;
    if (failed <= 4) faults += (faults.empty() ? " " : "; ") + fault + " [one_cycle_reset]";
  }
  note(format("%d of %d power-up states failed after a one-cycle reset", failed, POWER_UPS));
  if (failed) fail(format("%d of %d power-up states failed after a one-cycle reset:%s", failed, POWER_UPS, faults.c_str()));
}

// No access and no sample after the reset
Register reset_one_cycle_idle("reset_one_cycle_idle", 1, 1000, [](Env& env) { power_ups(env, false); });

// ID read in the first cycle after the reset
Register reset_one_cycle_access("reset_one_cycle_access", 1, 1000, [](Env& env) { power_ups(env, true); });

// A link brought up as usual after a one-cycle reset from power-up, every symbol checked
Register reset_one_cycle_bring_up("reset_one_cycle_bring_up", 1, 1000, [](Env& env) {
  const std::string fault = one_cycle_power_up(env, FIRST_RANDOM_SEED, false, [](Env& local) {
    LinkSpec spec;
    auto rig = start_link(local, 0, "ch0", spec, seed_from_name(local.name()));
    run_symbols(local, *rig, 8, rig->tables.sp.period + 16 + 12);
    check_acquisition(*rig);
    check_no_drops(local, 0);
  });
  if (!fault.empty()) fail(fault + " [one_cycle_reset]");
});

// A one-cycle reset while a link runs, with a write in flight and a read in the first cycle after it
void one_cycle_traffic(Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  run_symbols(env, *rig, 4, rig->tables.sp.period + 24);

  env.write_ok(JDB_GLOBAL_BASE + JDB_SCRATCH, 0x5a5a1234);
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  env.start_write(chan_addr(0, JDB_MER_THRESHOLD), 0x77);
  env.step(1);
  rig->drain(env);
  reset_and_check_id(env, 1);
  env.monitor[0].symbols.clear();
  const int64_t sent = rig->tx.symbol_at(rig->channel.position(rig->channel.produced() - 1));
  rig->checker.restart(sent);

  // Reset values
  const uint32_t scratch = env.read_ok(JDB_GLOBAL_BASE + JDB_SCRATCH);
  const uint32_t threshold = env.read_ok(chan_addr(0, JDB_MER_THRESHOLD));
  const uint32_t ctrl = env.read_ok(chan_addr(0, JDB_CTRL));
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const ChannelState state = read_state(env, 0);
  if (scratch || threshold || ctrl != JDB_CTRL_RESET_VALUE || locks || state.state != JDB_CH_SEARCH || state.epoch != 1) {
    fail(format("after a one-cycle reset: SCRATCH 0x%x, MER_THRESHOLD 0x%x, CTRL 0x%x, LOCK count %u, state %d, epoch %d",
                scratch, threshold, ctrl, locks, state.state, state.epoch));
  }

  bring_up(env, 0, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  run_symbols(env, *rig, 4, rig->tables.sp.period + 24);
  check_no_drops(env, 0);
}

Register reset_one_cycle_traffic("reset_one_cycle_traffic", 1, 1500000,
                                 [](Env& env) { with_check("one_cycle_reset", [&] { one_cycle_traffic(env); }); });

}  // namespace
}  // namespace jdb
