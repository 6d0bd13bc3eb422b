// End-to-end links on one channel
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

void e2e(Env& env, const LinkSpec& spec, int symbols) {
  reset_and_check_id(env);
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_LOCK);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  bring_up(env, 0, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  rig->attach(env, 0);

  check_clean_link(env, *rig, spec, symbols);
}

Register e2e_4k_cp192("e2e_4k_cp192", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  e2e(env, spec, 120);
});

Register e2e_4k_cp1024("e2e_4k_cp1024", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  spec.snr_db = 35.0;
  e2e(env, spec, 100);
});

// Scattered pilots on every second subcarrier, so the residue-class sums of the phase search
// are read and written on the same class in one cycle
Register e2e_4k_sp2("e2e_4k_sp2", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  TableSet tables = link_tables(spec);
  tables.sp.spacing = 2;
  tables.sp.shift = 1;
  tables.sp.offset = 0;
  tables.sp.period = 2;

  // Half the subcarriers are boosted pilots, so a wrong carrier trial still meets a boosted
  // cell at about half the continuous pilots. We lock at 1.25 times the mean of the trials.
  LiveSettings live = link_live_settings(tables.fft_size, tables.prefix);
  live.lock = (live.lock & ~JDB_LOCK_THRESHOLD_MASK) | jdb_field(0x1400, JDB_LOCK_THRESHOLD_SHIFT, JDB_LOCK_THRESHOLD_MASK);

  reset_and_check_id(env);
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()), &tables);
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);

  // The estimator has 16 updates of every subcarrier after 32 symbols
  const int symbols = 64;
  run_symbols(env, *rig, symbols, rig->tables.sp.period + 16 + symbols + 8);
  check_acquisition(*rig);
  check_no_drops(env, 0);
  check_no_gaps(*rig, 0);
  check_mer(*rig, 32, 0.5);
});

}  // namespace
}  // namespace jdb
