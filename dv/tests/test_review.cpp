// Cases from the design review, each on its own link
#include <algorithm>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Locks, then checks `symbols` more symbols and the MER
std::unique_ptr<ChannelRig> locked_link(Env& env, const LinkSpec& spec, int symbols, const TableSet* tables = nullptr) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()), tables);
  run_symbols(env, *rig, symbols, rig->tables.sp.period + 16 + symbols + 8);
  return rig;
}

// Several transmitter pattern starts, one lock each, from a global reset
Register sp_phase_random("sp_phase_random", 1, 4000000, [](Env& env) {
  for (int run = 0; run < 3; run++) {
    env.source[0].enabled = false;
    reset_and_check_id(env);
    env.monitor[0].symbols.clear();
    LinkSpec spec;
    auto rig = start_link(env, 0, format("run%d", run), spec, seed_from_name(env.name()) + run);
    run_symbols(env, *rig, 20, rig->tables.sp.period + 16 + 28);
    check_acquisition(*rig);
    check_mer(*rig, rig->tables.sp.period, 0.5);
    check_no_gaps(*rig, 0);
    env.source[0].enabled = false;
  }
});

// Carrier offsets at the integer boundary, each from a global reset; every
// case runs and the failures are reported together
Register int_offset_edge("int_offset_edge", 1, 4000000, [](Env& env) {
  std::string failures;
  for (double cfo : {0.49, -0.49, 0.5, -0.5}) {
    env.source[0].enabled = false;
    reset_and_check_id(env);
    env.monitor[0].symbols.clear();
    LinkSpec spec;
    spec.cfo = cfo;
    const std::string label = format("cfo%+.2f", cfo);
    try {
      auto rig = start_link(env, 0, label, spec, seed_from_name(env.name() + label));
      run_symbols(env, *rig, 12, rig->tables.sp.period + 16 + 20);
      const uint32_t corrections = read_counter(env, 0, JDB_EV_INT_CORRECTION);
      const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
      const ChannelState state = read_state(env, 0);
      note(format("%s: corrections %u, locks %u, integer offset %d", label.c_str(), corrections, locks, state.int_offset));
      if (corrections > 1) fail(format("%u integer corrections", corrections));
      if (locks != 1) fail(format("lock declared %u times", locks));
      check_acquisition(*rig);
      check_mer(*rig, rig->tables.sp.period, 0.5);
      check_no_gaps(*rig, 0);
    } catch (const TestFailure& failure) {
      failures += (failures.empty() ? "" : "; ") + label + ": " + failure.what();
    }
    env.source[0].enabled = false;
  }
  if (!failures.empty()) fail(failures);
});

// A tone 25 dB above data, off the grid, four subcarriers from a continuous
// pilot that sits just outside its exclusion band
Register interferer_beside_cp("interferer_beside_cp", 1, 2000000, [](Env& env) {
  LinkSpec spec;
  spec.interferer = false;
  TableSet tables = link_tables(spec);
  const int pilot = tables.cp_list[tables.cp_list.size() / 3];
  tables.exclude_range(pilot - 12, pilot - 1);
  tables.cp_list.erase(std::remove_if(tables.cp_list.begin(), tables.cp_list.end(),
                                      [&](int k) { return tables.is_excluded(k); }),
                       tables.cp_list.end());
  reset_and_check_id(env);
  Rng rng(seed_from_name(env.name()));
  ChannelConfig config = link_channel(spec, tables, rng);
  config.interferer_db = 25.0;
  config.interferer_index = pilot - 4 + 0.3;
  auto rig = std::make_unique<ChannelRig>("ch0", tables, config, seed_from_name(env.name()), rng.range(0, tables.sp.period - 1));
  note(format("pilot %d, band %d..%d, tone at %.1f", pilot, pilot - 12, pilot - 1, config.interferer_index));
  bring_up(env, 0, tables, link_live_settings(tables.fft_size, tables.prefix));
  rig->attach(env, 0);
  run_symbols(env, *rig, 12, tables.sp.period + 16 + 20);
  const ChannelState state = read_state(env, 0);
  if (state.int_offset != 0) fail(format("integer offset reads %d after lock", state.int_offset));
  check_acquisition(*rig);
  check_mer(*rig, tables.sp.period, 0.5);
  check_no_gaps(*rig, 0);
});

// Input valid low for 2,400 cycles, sixteen times at phases 0.37 symbol apart.
// A gap only cuts a frame that the FFT is reading while it is still being
// written, and a frame can wait up to a block for the FFT, which absorbs a
// gap of a few hundred cycles. The gaps are long enough to outlast most waits.
constexpr int64_t kGapCycles = 2400;

Register input_gap_cut("input_gap_cut", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  auto rig = locked_link(env, spec, 4);
  const uint32_t cuts_before = read_counter(env, 0, JDB_EV_FRAME_CUT);
  const uint32_t drops_before = dropped_symbols(env, 0);
  const size_t first = rig->reports.size() - 1;
  for (int gap = 0; gap < 16; gap++) {
    env.source[0].gap_until = env.cycle() + kGapCycles;
    env.step(rig->symbol_cycles() * 137 / 100);
    rig->drain(env);
  }
  run_symbols(env, *rig, 8, 20);
  const uint32_t cuts = read_counter(env, 0, JDB_EV_FRAME_CUT) - cuts_before;
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  const int64_t gaps = symbol_gaps(*rig, first);
  const uint32_t drops = dropped_symbols(env, 0) - drops_before;
  note(format("cuts %u, symbols missing %lld, dropped %u (window %u, collision %u), losses %u", cuts, static_cast<long long>(gaps),
              drops, read_counter(env, 0, JDB_EV_WINDOW_DROP), read_counter(env, 0, JDB_EV_BANK_COLLISION), losses));
  if (cuts == 0) fail("sixteen 2,400-cycle input gaps cut no frame");
  if (losses) fail("lock lost over input gaps");
  if (static_cast<uint32_t>(gaps) != drops) {
    fail(format("%lld symbols missing from the stream, %u dropped", static_cast<long long>(gaps), drops));
  }
  expect_state(env, 0, JDB_CH_TRACK, "after the gaps");
});

// Two commits after a channel reset in mid-traffic: the in-flight counts must clear
Register commit_after_reset("commit_after_reset", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  auto rig = locked_link(env, spec, 4);
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  rig->drain(env);
  pulse_channel_reset_port(env, 0, 20);
  rig->checker.restart();

  // A second commit that the channel ignored would leave APPLIED set from the first, so
  // each commit must also swap the banks
  for (int round = 0; round < 2; round++) {
    const uint32_t bank = commit_status(env, 0) & JDB_COMMIT_STATUS_ACTIVE_BANK;
    program_shadow(env, 0, rig->tables);
    commit(env, 0, 0);
    const int64_t limit = env.cycle() + 40 * rig->symbol_cycles();
    uint32_t status = 0;
    while (true) {
      status = commit_status(env, 0);
      if ((status & JDB_COMMIT_STATUS_APPLIED) && !(status & JDB_COMMIT_STATUS_SHADOW_LOCKED)) break;
      if (env.cycle() > limit) fail(format("commit %d after a channel reset never completed: COMMIT_STATUS 0x%x", round + 1, status));
      env.step(512);
      rig->drain(env);
    }
    if ((status & JDB_COMMIT_STATUS_ACTIVE_BANK) == bank) {
      fail(format("commit %d after a channel reset left the active bank as it was: COMMIT_STATUS 0x%x", round + 1, status));
    }
  }
  run_symbols(env, *rig, 4, rig->tables.sp.period + 30);
});

// Cancel after the commit applied: the shadow stays locked until the old bank drains
Register cancel_after_apply("cancel_after_apply", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  auto rig = locked_link(env, spec, 4);
  const int64_t at = rig->checker.last_symbol() + 8;
  program_shadow(env, 0, rig->tables);
  schedule_change(*rig, at, rig->tables);
  commit(env, 0, static_cast<uint16_t>(at));

  // Output held as soon as the commit applies, so the old bank keeps symbols
  const int64_t limit = env.cycle() + 30 * rig->symbol_cycles();
  while (!(commit_status(env, 0) & JDB_COMMIT_STATUS_APPLIED)) {
    if (env.cycle() > limit) fail("commit never applied");
    env.step(64);
    rig->drain(env);
  }
  env.monitor[0].policy.probability = 0.0;
  cancel(env, 0);
  uint32_t status = commit_status(env, 0);
  if (!(status & JDB_COMMIT_STATUS_APPLIED) || !(status & JDB_COMMIT_STATUS_SHADOW_LOCKED)) {
    fail(format("COMMIT_STATUS 0x%x after a cancel of an applied commit with the output held", status));
  }
  const int resp = env.write(chan_addr(0, JDB_BACKOFF), rig->tables.backoff);
  if (resp != JDB_RESP_SLVERR) fail(format("shadow write while the old bank holds symbols answered %d", resp));
  env.monitor[0].policy.probability = 1.0;
  run_symbols(env, *rig, 6, 30);
  status = commit_status(env, 0);
  if (status & JDB_COMMIT_STATUS_SHADOW_LOCKED) fail(format("shadow still locked after the old bank drained: 0x%x", status));
  env.write_ok(chan_addr(0, JDB_BACKOFF), rig->tables.backoff);
});

// A 5-subcarrier segment between two single excluded subcarriers
Register short_segment("short_segment", 1, 2000000, [](Env& env) {
  LinkSpec spec;
  TableSet tables = link_tables(spec);
  const int first = 2600;
  tables.exclude_range(first, first);
  tables.exclude_range(first + 6, first + 6);
  auto rig = locked_link(env, spec, 24, &tables);
  check_mer(*rig, tables.sp.period, 0.5);
  check_no_gaps(*rig, 0);
});

// Fade long enough to lose lock with symbols in flight, then re-lock
Register relock_after_fade("relock_after_fade", 1, 4000000, [](Env& env) {
  LinkSpec spec;
  auto rig = locked_link(env, spec, 4);
  rig->drain(env);

  // Symbols caught by the fade before lock is lost are not checked
  rig->channel.set_muted(true);
  const int64_t limit = env.cycle() + 40 * rig->symbol_cycles();
  while (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK) == 0) {
    if (env.cycle() > limit) fail("no loss of lock during a 40-symbol fade");
    env.step(1024);
    env.monitor[0].symbols.clear();
  }
  rig->channel.set_muted(false);
  env.step(rig->symbol_cycles());
  env.monitor[0].symbols.clear();
  rig->checker.resync();
  const size_t first = rig->reports.size();
  run_symbols(env, *rig, 8, rig->tables.sp.period + 40);
  MerSummary fresh = summarize(std::vector<SymbolReport>(rig->reports.begin() + first, rig->reports.end()), 0);
  note(format("first symbols after re-lock: MER %.2f dB, ideal %.2f dB", fresh.dut_db, fresh.ideal_db));
  if (fresh.dut_db < fresh.ideal_db - 0.5) fail(format("MER %.2f dB after re-lock, ideal %.2f dB", fresh.dut_db, fresh.ideal_db));
});

// Roll-off as long as the prefix while blind search runs
Register rolloff_eq_prefix("rolloff_eq_prefix", 1, 2000000, [](Env& env) {
  LinkSpec spec;
  spec.rolloff = 192;
  spec.backoff = 0;
  spec.echoes = false;
  auto rig = locked_link(env, spec, 8);
  const uint32_t result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
  if ((result & JDB_ACQ_RESULT_PREFIX_MASK) != 192 || (result & JDB_ACQ_RESULT_MODE)) {
    fail(format("blind search found ACQ_RESULT 0x%x", result));
  }
  check_acquisition(*rig);
  check_no_gaps(*rig, 0);
});

// Exclusion bands touching continuous pilots, one outside the band edge and one on it
Register band_edge_cp("band_edge_cp", 1, 2000000, [](Env& env) {
  LinkSpec spec;
  TableSet tables = link_tables(spec);
  const int outside = tables.cp_list[tables.cp_list.size() / 4];
  const int inside = tables.cp_list[3 * tables.cp_list.size() / 4];
  tables.exclude_range(outside + 1, outside + 40);
  tables.exclude_range(inside, inside + 40);
  note(format("pilot %d beside a band, pilot %d on a band edge", outside, inside));
  auto rig = locked_link(env, spec, 20, &tables);
  check_mer(*rig, tables.sp.period, 0.5);
  check_no_gaps(*rig, 0);
});

}  // namespace
}  // namespace jdb
