// Table commits while locked, before lock and under held output
#include <algorithm>
#include <cmath>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

std::unique_ptr<ChannelRig> locked(Env& env, int symbols) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  run_symbols(env, *rig, symbols, rig->tables.sp.period + 16 + symbols + 8);
  return rig;
}

void wait_shadow_free(Env& env, ChannelRig& rig, int64_t symbols) {
  const int64_t limit = env.cycle() + symbols * rig.symbol_cycles();
  while (true) {
    uint32_t status = commit_status(env, 0);
    if (!(status & (JDB_COMMIT_STATUS_PENDING | JDB_COMMIT_STATUS_SHADOW_LOCKED))) return;
    if (env.cycle() > limit) fail(format("shadow still locked after %lld symbols: COMMIT_STATUS 0x%x", static_cast<long long>(symbols), status));
    env.step(512);
    rig.drain(env);
  }
}

// Commits tables at a symbol far enough ahead of the output, in the DUT and the model
int64_t commit_ahead(Env& env, ChannelRig& rig, const TableSet& tables) {
  program_shadow(env, 0, tables);
  rig.drain(env);
  const int64_t at = rig.checker.last_symbol() + 8;
  schedule_change(rig, at, tables);
  commit(env, 0, static_cast<uint16_t>(at));
  return at;
}

Register commit_shadow_busy("commit_shadow_busy", 1, 3000000, [](Env& env) {
  auto rig = locked(env, 4);
  TableSet changed = rig->tables;
  changed.exclude_range(3000, 3040);
  changed.cp_list.erase(std::remove_if(changed.cp_list.begin(), changed.cp_list.end(),
                                       [&](int k) { return changed.is_excluded(k); }),
                        changed.cp_list.end());
  const int64_t at = commit_ahead(env, *rig, changed);

  // Writes while pending, then while the old bank holds symbols behind the
  // output, which is held from the moment the commit applies
  const uint32_t backoff = static_cast<uint32_t>(rig->tables.backoff);
  if (env.write(chan_addr(0, JDB_BACKOFF), backoff + 1) != JDB_RESP_SLVERR) fail("shadow write accepted while the commit is pending");
  const int64_t limit = env.cycle() + 30 * rig->symbol_cycles();
  while (!(commit_status(env, 0) & JDB_COMMIT_STATUS_APPLIED)) {
    if (env.cycle() > limit) fail(format("commit at symbol %lld never applied", static_cast<long long>(at)));
    env.step(64);
    rig->drain(env);
  }
  env.monitor[0].policy.probability = 0.0;
  if (env.write(chan_addr(0, JDB_BACKOFF), backoff + 1) != JDB_RESP_SLVERR) fail("shadow write accepted while the old bank holds symbols");
  if (env.read_ok(chan_addr(0, JDB_BACKOFF)) != backoff) fail("a refused shadow write changed the shadow");

  env.monitor[0].policy.probability = 1.0;
  wait_shadow_free(env, *rig, 40);
  const uint32_t status = commit_status(env, 0);
  if (status & JDB_COMMIT_STATUS_LATE) fail(format("commit at symbol %lld flagged late", static_cast<long long>(at)));
  env.write_ok(chan_addr(0, JDB_BACKOFF), backoff);
  rig->drain(env);
  if (rig->checker.last_symbol() < at) run_symbols(env, *rig, 4, 30);
  if (rig->checker.last_symbol() < at) fail("no symbol with the new tables was checked");
});

Register commit_cp_list_locked("commit_cp_list_locked", 1, 5000000, [](Env& env) {
  auto rig = locked(env, 4);
  const size_t first = rig->reports.size();
  TableSet tables = rig->tables;

  // Add a pilot low in the list, remove three, then re-seed the CP generator
  for (int step = 0; step < 3; step++) {
    if (step == 0) {
      int k = tables.cp_list[1] + 3;
      while (tables.is_cp(k) || tables.is_excluded(k) || tables.is_plc(k)) k++;
      tables.cp_list.push_back(k);
      std::sort(tables.cp_list.begin(), tables.cp_list.end());
    } else if (step == 1) {
      tables.cp_list.erase(tables.cp_list.begin() + 5, tables.cp_list.begin() + 8);
    } else {
      tables.cp_lfsr.seed = 0x2b3;
    }
    const int64_t at = commit_ahead(env, *rig, tables);
    wait_shadow_free(env, *rig, 30);
    run_symbols(env, *rig, 8, 30);
    if (rig->checker.last_symbol() < at + 4) fail(format("output stopped after the commit at %lld", static_cast<long long>(at)));
    expect_state(env, 0, JDB_CH_TRACK, format("after CP change %d", step + 1));
  }
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock lost over CP list changes");
  if (symbol_gaps(*rig, first)) fail("symbols dropped over CP list changes");
  check_mer(*rig, first, 0.5);
});

Register commit_rules("commit_rules", 1, 3000000, [](Env& env) {
  auto rig = locked(env, 4);

  // The commit made before lock was pending in SEARCH, so it is late
  uint32_t status = commit_status(env, 0);
  const uint32_t late_count = read_counter(env, 0, JDB_EV_LATE_COMMIT);
  if (!(status & JDB_COMMIT_STATUS_APPLIED) || !(status & JDB_COMMIT_STATUS_LATE) || late_count != 1) {
    fail(format("commit before lock: COMMIT_STATUS 0x%x, LATE_COMMIT %u", status, late_count));
  }
  const uint32_t bank = status & JDB_COMMIT_STATUS_ACTIVE_BANK;

  // Symbols already passed, by a little and by more than half the range
  const int64_t offsets[2] = {-10, 40000};
  for (int i = 0; i < 2; i++) {
    wait_shadow_free(env, *rig, 30);
    program_shadow(env, 0, rig->tables);
    rig->drain(env);
    commit(env, 0, static_cast<uint16_t>(rig->checker.last_symbol() + offsets[i]));
    wait_shadow_free(env, *rig, 30);
    status = commit_status(env, 0);
    if (!(status & JDB_COMMIT_STATUS_APPLIED) || !(status & JDB_COMMIT_STATUS_LATE)) {
      fail(format("commit %+lld symbols from the output: COMMIT_STATUS 0x%x", static_cast<long long>(offsets[i]), status));
    }
  }
  if (read_counter(env, 0, JDB_EV_LATE_COMMIT) != 3) fail(format("LATE_COMMIT reads %u after three late commits", read_counter(env, 0, JDB_EV_LATE_COMMIT)));
  const uint32_t bank_now = commit_status(env, 0) & JDB_COMMIT_STATUS_ACTIVE_BANK;
  if (bank_now != bank) fail("two commits did not bring the active bank back");

  // A commit far ahead, then cancelled: nothing changes
  TableSet changed = rig->tables;
  changed.exclude_range(3100, 3130);
  program_shadow(env, 0, changed);
  rig->drain(env);
  commit(env, 0, static_cast<uint16_t>(rig->checker.last_symbol() + 30000));
  env.step(2 * rig->symbol_cycles());
  status = commit_status(env, 0);
  if (!(status & JDB_COMMIT_STATUS_PENDING)) fail(format("commit 30000 symbols ahead not pending: 0x%x", status));
  cancel(env, 0);
  env.step(4);
  status = commit_status(env, 0);
  if (status & (JDB_COMMIT_STATUS_PENDING | JDB_COMMIT_STATUS_APPLIED | JDB_COMMIT_STATUS_SHADOW_LOCKED)) {
    fail(format("after cancel: COMMIT_STATUS 0x%x", status));
  }
  if ((status & JDB_COMMIT_STATUS_ACTIVE_BANK) != bank) fail("a cancelled commit changed the active bank");
  run_symbols(env, *rig, 6, 20);
});

Register commit_on_lock_symbol("commit_on_lock_symbol", 1, 4000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));
  const LiveSettings live = link_live_settings(rig->tables.fft_size, rig->tables.prefix);
  const int period = rig->tables.sp.period;

  // Windows are numbered from 0 after the reset, and every symbol of the first NCO generation
  // counts towards lock from COARSE on, so with no integer correction the lock symbol is
  // the LOCK_CONFIRM-th window
  const int confirm = static_cast<int>(jdb_get(live.lock, JDB_LOCK_CONFIRM_SHIFT, JDB_LOCK_CONFIRM_MASK));
  const int64_t lock_symbol = confirm - 1;

  // The tables go in with the usual commit, which applies at the first windowed symbol.
  // The new map is then written to the freed bank and committed for the lock symbol.
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_LOCK);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);
  const int64_t limit = env.cycle() + 20 * rig->symbol_cycles();
  while (true) {
    const uint32_t status = commit_status(env, 0);
    if ((status & JDB_COMMIT_STATUS_APPLIED) && !(status & JDB_COMMIT_STATUS_SHADOW_LOCKED)) break;
    if (env.cycle() > limit) fail(format("first commit never applied: 0x%x", status));
    env.step(64);
  }
  TableSet changed = rig->tables;
  changed.exclude_range(2200, 2231);
  program_shadow(env, 0, changed);
  rig->banks.apply_at(lock_symbol, changed);
  commit(env, 0, static_cast<uint16_t>(lock_symbol));

  // o_irq rises two cycles after the LOCK event, which ends the lock symbol's pass 2
  const int64_t lock_limit = env.cycle() + (period + 40) * rig->symbol_cycles();
  while (!env.dut().top.o_irq) {
    if (env.cycle() > lock_limit) fail("no lock interrupt");
    env.step(1);
  }
  const int64_t lock_cycle = env.cycle() - 2;
  run_symbols(env, *rig, 12, period + 40);

  const uint32_t status = commit_status(env, 0);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  if (!(status & JDB_COMMIT_STATUS_APPLIED)) fail(format("commit at the lock symbol never applied: 0x%x", status));
  if (status & JDB_COMMIT_STATUS_LATE) fail(format("commit for symbol %lld applied late", static_cast<long long>(lock_symbol)));
  if (locks != 1 || read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock disturbed by a map switch at the lock symbol");
  if (read_counter(env, 0, JDB_EV_INT_CORRECTION)) fail("an integer correction moved the lock symbol");
  check_no_drops(env, 0);
  check_mer(*rig, period, 0.5);
  check_no_gaps(*rig, 0);

  // Which window ended its pass 2 at the LOCK event, from the sent symbols. The checker's
  // pairing gives the sent symbol of every number, the channel model the cycle in which its
  // window ends at the input, and the output symbols the delay from there to the last beat.
  auto window_end = [&](int64_t number) {
    const TxSymbol& sent = rig->tx.symbols().at(number + rig->checker.tx_offset());
    const double end = sent.start + sent.prefix - rig->tables.backoff + sent.fft_size;
    return rig->first_sample_cycle + rig->channel.rx_index_at(end);
  };
  std::vector<double> delays;
  for (const auto& report : rig->reports) delays.push_back(report.end_cycle - window_end(report.symbol));
  std::sort(delays.begin(), delays.end());
  const double delay = delays[delays.size() / 2];
  const double symbol_cycles = static_cast<double>(rig->symbol_cycles());
  const double found = (lock_cycle - delay - window_end(0)) / symbol_cycles;
  const int64_t declared = std::llround(found);
  note(format("lock symbol %lld by the specification; LOCK event at cycle %lld, %.2f symbols after the end of window 0 "
              "less the %.0f cycles from a window's end to its last output beat",
              static_cast<long long>(lock_symbol), static_cast<long long>(lock_cycle), found, delay));
  if (std::fabs(found - declared) > 0.25) fail(format("LOCK event %.2f symbols from the end of any window's pass 2", found - declared));
  if (declared != lock_symbol) {
    fail(format("lock declared by the pass 2 of symbol %lld, the lock symbol is %lld", static_cast<long long>(declared),
                static_cast<long long>(lock_symbol)));
  }
});

}  // namespace
}  // namespace jdb
