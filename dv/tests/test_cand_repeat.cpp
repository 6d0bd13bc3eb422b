// Blind search with the true prefix named twice in the candidate list
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

void repeated_candidate(Env& env, int prefix) {
  reset_and_check_id(env);
  LinkSpec spec;
  spec.prefix = prefix;
  spec.echoes = false;
  spec.interferer = false;
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));

  // CAND_PREFIX0 = CAND_PREFIX1 = the true prefix, the rest 0, CAND_COUNT 2
  LiveSettings live = link_live_settings(rig->tables.fft_size, rig->tables.prefix);
  live.acq = (live.acq & ~JDB_ACQ_CAND_COUNT_MASK) | jdb_field(2, JDB_ACQ_CAND_COUNT_SHIFT, JDB_ACQ_CAND_COUNT_MASK);
  for (uint32_t i = 0; i < JDB_CAND_PREFIX_COUNT; i++) {
    env.write_ok(chan_addr(0, JDB_CAND_PREFIX(i)), i < 2 ? static_cast<uint32_t>(prefix) : 0u);
  }
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);

  run_symbols(env, *rig, 8, rig->tables.sp.period + 16 + 8);
  check_acquisition(*rig);
  const uint32_t result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  const uint32_t mismatches = read_counter(env, 0, JDB_EV_MODE_MISMATCH);
  const uint32_t found = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  note(format("ACQ_RESULT 0x%08x, ACQ_FOUND %u, MODE_MISMATCH %u", result, found, mismatches));
  if (found_prefix != static_cast<uint32_t>(prefix) || (result & JDB_ACQ_RESULT_MODE)) {
    fail(format("ACQ_RESULT 0x%08x, expected 4K and prefix %d", result, prefix));
  }
  if (found == 0 || mismatches != 0) fail(format("ACQ_FOUND %u and MODE_MISMATCH %u after the search", found, mismatches));
  check_no_drops(env, 0);
}

Register cand_repeat_256("cand_repeat_256", 1, 1200000, [](Env& env) { with_check("acquisition", [&] { repeated_candidate(env, 256); }); });
Register cand_repeat_512("cand_repeat_512", 1, 1200000, [](Env& env) { with_check("acquisition", [&] { repeated_candidate(env, 512); }); });

}  // namespace
}  // namespace jdb
