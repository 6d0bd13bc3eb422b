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

}  // namespace
}  // namespace jdb
