// Register paths that no other test reaches, found by make coverage
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Every candidate prefix written with random data and read back through its field mask
Register cand_prefix_access("cand_prefix_access", 1, 200000, [](Env& env) {
  reset_and_check_id(env);

  std::vector<uint32_t> written(JDB_CAND_PREFIX_COUNT);
  for (uint32_t i = 0; i < JDB_CAND_PREFIX_COUNT; i++) {
    written[i] = static_cast<uint32_t>(env.rng().bits());
    env.write_ok(chan_addr(0, JDB_CAND_PREFIX(i)), written[i]);
  }

  std::string faults;
  for (uint32_t i = 0; i < JDB_CAND_PREFIX_COUNT; i++) {
    const uint32_t seen = env.read_ok(chan_addr(0, JDB_CAND_PREFIX(i)));
    const uint32_t want = written[i] & JDB_CAND_PREFIX_MASK;
    if (seen != want) faults += format(" CAND_PREFIX%u read 0x%x, wrote 0x%x;", i, seen, written[i]);
  }
  if (!faults.empty()) fail("candidate prefix read-back:" + faults);
});

}  // namespace
}  // namespace jdb
