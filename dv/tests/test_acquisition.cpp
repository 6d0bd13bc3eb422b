// First valid symbol after a blind search, at the register reset values
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// The invented tables have a scattered-pilot period of 8 symbols, their longest, so the
// first output beat must arrive within 8 + 16 symbol periods of the first input sample.
void first_valid(Env& env, const LinkSpec& spec) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  run_symbols(env, *rig, 4, rig->tables.sp.period + 16 + 12);
  check_acquisition(*rig);

  const uint32_t result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  const bool found_8k = (result & JDB_ACQ_RESULT_MODE) != 0;
  if (found_prefix != static_cast<uint32_t>(spec.prefix) || found_8k != (spec.fft_size == 8192)) {
    fail(format("ACQ_RESULT 0x%08x, expected %dK and prefix %d", result, spec.fft_size / 1024, spec.prefix));
  }
  const uint32_t mismatches = read_counter(env, 0, JDB_EV_MODE_MISMATCH);
  const uint32_t found = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  note(format("ACQ_FOUND count %u, MODE_MISMATCH count %u", found, mismatches));
  if (mismatches != 0) fail(format("MODE_MISMATCH count %u after a blind search", mismatches));
  if (found == 0) fail("output after a blind search with no ACQ_FOUND counted");
}

Register acq_first_valid_8k_cp1024("acq_first_valid_8k_cp1024", 1, 1500000, [](Env& env) {
  LinkSpec spec;
  spec.fft_size = 8192;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  spec.snr_db = 35.0;
  first_valid(env, spec);
});

Register acq_first_valid_4k_cp192("acq_first_valid_4k_cp192", 1, 1000000, [](Env& env) {
  LinkSpec spec;
  first_valid(env, spec);
});

}  // namespace
}  // namespace jdb
