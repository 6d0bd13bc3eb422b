// Directed checks of interface rules that the other tests do not reach
#include <algorithm>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

constexpr uint32_t ALL_EVENTS = (1u << JDB_EV_COUNT) - 1;

std::unique_ptr<ChannelRig> tracking_link(Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  run_symbols(env, *rig, 4, rig->tables.sp.period + 24);
  return rig;
}

uint32_t int_status(Env& env) { return env.read_ok(chan_addr(0, JDB_INT_STATUS)); }

// Counters with a nonzero count, as an event mask
uint32_t counted_events(Env& env) {
  uint32_t mask = 0;
  for (uint32_t e = 0; e < JDB_EV_COUNT; e++) {
    if (read_counter(env, 0, static_cast<int>(e))) mask |= 1u << e;
  }
  return mask;
}

// Stops the output and reports every symbol it has completed
void hold_output(Env& env, ChannelRig& rig) {
  env.monitor[0].policy.probability = 0.0;
  env.step(64);
  rig.drain(env);
}

// INT_STATUS against the counters, enables at both levels, W1C, and the fall of o_irq
Register interrupt_rules("interrupt_rules", 1, 3000000, [](Env& env) {
  auto rig = tracking_link(env);
  std::string faults;

  // Status bits follow events whether or not they are enabled
  const uint32_t counted_before = counted_events(env);
  const uint32_t status = int_status(env);
  const uint32_t counted_after = counted_events(env);
  note(format("INT_STATUS 0x%03x, counters nonzero 0x%03x then 0x%03x", status, counted_before, counted_after));
  if ((counted_before & ~status) || (status & ~counted_after)) {
    faults += format(" INT_STATUS 0x%03x against events counted 0x%03x;", status, counted_before);
  }
  if (!(status & (1u << JDB_EV_LOCK))) faults += " LOCK status not set after lock;";
  if (env.read_ok(JDB_IRQ_STATUS) || env.dut().top.o_irq) faults += " interrupt with INT_ENABLE and IRQ_ENABLE at 0;";

  // Reads leave the status alone
  const uint32_t again = int_status(env);
  if ((status & ~again) & ALL_EVENTS) faults += format(" INT_STATUS 0x%03x, then 0x%03x on a second read;", status, again);

  // Channel enable alone shows in IRQ_STATUS but not on o_irq
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_LOCK);
  env.step(4);
  if (env.read_ok(JDB_IRQ_STATUS) != 1u) faults += " IRQ_STATUS clear with LOCK pending and enabled;";
  if (env.dut().top.o_irq) faults += " o_irq high with IRQ_ENABLE at 0;";
  env.write_ok(JDB_IRQ_ENABLE, 1);
  env.step(4);
  if (!env.dut().top.o_irq) faults += " o_irq low with LOCK pending and both enables set;";

  // Writing 0, and clearing a bit that is not enabled, leave the interrupt standing
  env.write_ok(chan_addr(0, JDB_INT_STATUS), 0);
  if (!(int_status(env) & (1u << JDB_EV_LOCK))) faults += " a write of 0 cleared LOCK status;";
  env.write_ok(chan_addr(0, JDB_INT_STATUS), 1u << JDB_EV_ACQ_FOUND);
  const uint32_t partial = int_status(env);
  if (partial & (1u << JDB_EV_ACQ_FOUND)) faults += " ACQ_FOUND status not cleared by its W1C write;";
  if (!(partial & (1u << JDB_EV_LOCK))) faults += " LOCK status cleared by a write to another bit;";
  env.step(4);
  if (!env.dut().top.o_irq) faults += " o_irq fell when a bit that is not enabled was cleared;";

  // o_irq falls in the cycle after the clearing write's response is first offered
  env.axil.random_delays = false;
  auto clear = env.start_write(chan_addr(0, JDB_INT_STATUS), 1u << JDB_EV_LOCK);
  env.run_until([&] { return env.dut().top.o_axil_bvalid != 0; }, 64, "the response to the LOCK clear");
  const bool irq_at_response = env.dut().top.o_irq;
  env.step(1);
  const bool irq_after = env.dut().top.o_irq;
  env.wait(clear);
  env.axil.random_delays = true;
  note(format("o_irq %d in the cycle the clearing response is first offered, %d in the next", irq_at_response, irq_after));
  if (!irq_at_response || irq_after) faults += format(" o_irq %d then %d around the clearing response;", irq_at_response, irq_after);
  if (env.read_ok(JDB_IRQ_STATUS)) faults += " IRQ_STATUS still set after LOCK was cleared;";

  // A recurring event sets its bit again after a clear
  env.write_ok(chan_addr(0, JDB_INT_STATUS), 1u << JDB_EV_SYMBOL_OUT);
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_SYMBOL_OUT);
  run_symbols(env, *rig, 1, 4);
  env.step(4);
  if (!(int_status(env) & (1u << JDB_EV_SYMBOL_OUT)) || !env.dut().top.o_irq) faults += " SYMBOL_OUT did not set its bit again;";

  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 0);
  env.write_ok(JDB_IRQ_ENABLE, 0);
  if (!faults.empty()) fail("interrupt rules:" + faults);
});

// o_irq rises two cycles after the event, here the tlast handshake that counts SYMBOL_OUT
Register irq_rise("irq_rise", 1, 3000000, [](Env& env) {
  auto rig = tracking_link(env);
  env.monitor[0].policy.probability = 0.0;
  env.step(64);
  env.write_ok(chan_addr(0, JDB_INT_STATUS), ALL_EVENTS);
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_SYMBOL_OUT);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  env.step(4);
  if (env.dut().top.o_irq) fail("o_irq high with the output held and SYMBOL_OUT status cleared");

  // Output released up to the cycle in which the last beat of a symbol is taken
  env.monitor[0].policy.probability = 1.0;
  env.step(1);
  const int64_t limit = env.cycle() + 2 * rig->symbol_cycles();
  while (!(env.dut().tvalid(0) && env.dut().tlast(0) && env.dut().tready(0))) {
    if (env.dut().top.o_irq) fail(format("o_irq high at cycle %lld before any tlast was taken", static_cast<long long>(env.cycle())));
    if (env.cycle() > limit) fail("no tlast beat taken");
    env.step(1);
  }
  const int64_t event = env.cycle();
  std::string levels;
  bool level[3] = {};
  int64_t rise = -1;
  for (int i = 0; i < 64 && rise < 0; i++) {
    const bool high = env.dut().top.o_irq;
    if (i < 3) level[i] = high;
    if (high) rise = env.cycle() - event;
    levels += high ? "1" : "0";
    env.step(1);
  }
  note(format("o_irq from the tlast cycle on: %s (first high %lld cycles after it)", levels.c_str(), static_cast<long long>(rise)));
  if (level[0] || level[1] || !level[2]) fail(format("o_irq %d %d %d from the tlast cycle on, expected 0 0 1; first high %lld cycles after it", level[0], level[1], level[2], static_cast<long long>(rise)));
  rig->drain(env);
  env.write_ok(JDB_IRQ_ENABLE, 0);
});

// A full-strobe write of any value clears one counter, a partial-strobe write is refused
Register counter_clear("counter_clear", 1, 3000000, [](Env& env) {
  auto rig = tracking_link(env);
  std::string faults;

  hold_output(env, *rig);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t found = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  const uint32_t symbols = read_counter(env, 0, JDB_EV_SYMBOL_OUT);
  if (symbols != rig->reports.size()) faults += format(" SYMBOL_OUT %u with %zu symbols seen;", symbols, rig->reports.size());

  int resp = env.write(chan_addr(0, JDB_COUNTER(JDB_EV_SYMBOL_OUT)), 0, 0x1);
  if (resp != JDB_RESP_SLVERR || read_counter(env, 0, JDB_EV_SYMBOL_OUT) != symbols) {
    faults += format(" partial-strobe write to SYMBOL_OUT answered %d and left %u;", resp,
                     read_counter(env, 0, JDB_EV_SYMBOL_OUT));
  }
  env.write_ok(chan_addr(0, JDB_COUNTER(JDB_EV_SYMBOL_OUT)), 0xdeadbeef);
  env.write_ok(chan_addr(0, JDB_COUNTER(JDB_EV_LOCK)), 0xffffffff);
  const uint32_t symbols_cleared = read_counter(env, 0, JDB_EV_SYMBOL_OUT);
  const uint32_t locks_cleared = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t found_kept = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  note(format("SYMBOL_OUT %u to %u, LOCK %u to %u, ACQ_FOUND %u to %u", symbols, symbols_cleared, locks, locks_cleared, found,
              found_kept));
  if (symbols_cleared || locks_cleared) faults += " a full-strobe write did not clear its counter;";
  if (found_kept != found) faults += " clearing two counters changed ACQ_FOUND;";

  // Counting goes on from zero
  const size_t seen = rig->reports.size();
  env.monitor[0].policy.probability = 1.0;
  run_symbols(env, *rig, 6, 10);
  hold_output(env, *rig);
  const uint32_t counted = read_counter(env, 0, JDB_EV_SYMBOL_OUT);
  if (counted != rig->reports.size() - seen) faults += format(" SYMBOL_OUT %u after the clear, %zu symbols seen;", counted, rig->reports.size() - seen);
  env.monitor[0].policy.probability = 1.0;

  if (!faults.empty()) fail("counter clear:" + faults);
});

// ENABLE = 0 returns to SEARCH with an epoch step and no event, the channel idles, and it locks again
Register disable_and_relock("disable_and_relock", 1, 6000000, [](Env& env) {
  auto rig = tracking_link(env);
  const double clock_ppm = rig->channel.config().sco_ppm;
  std::string faults;

  const ChannelState before = read_state(env, 0);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  const uint32_t found = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  const int32_t nco_tracking = static_cast<int32_t>(env.read_ok(chan_addr(0, JDB_NCO_FREQ)));
  const uint32_t ctrl = env.read_ok(chan_addr(0, JDB_CTRL));
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  rig->drain(env);
  env.write_ok(chan_addr(0, JDB_CTRL), ctrl & ~JDB_CTRL_ENABLE);
  const ChannelState off = read_state(env, 0);
  note(format("STATE %d epoch %d before, %d epoch %d after ENABLE was cleared", before.state, before.epoch, off.state, off.epoch));
  if (before.state != static_cast<int>(JDB_CH_TRACK)) faults += " not in TRACK before the disable;";
  if (off.state != static_cast<int>(JDB_CH_SEARCH) || off.epoch != ((before.epoch + 1) & 0xf)) {
    faults += format(" state %d epoch %d after the disable;", off.state, off.epoch);
  }

  // Symbols in flight end or are dropped whole, then nothing is output or counted while disabled
  run_all(env, {rig.get()}, 4 * rig->symbol_cycles());
  const int64_t beats = env.monitor[0].beats;
  uint32_t counts[JDB_EV_COUNT];
  for (uint32_t e = 0; e < JDB_EV_COUNT; e++) counts[e] = read_counter(env, 0, static_cast<int>(e));
  run_all(env, {rig.get()}, 4 * rig->symbol_cycles());
  const ChannelState idle = read_state(env, 0);
  const uint32_t found_idle = read_counter(env, 0, JDB_EV_ACQ_FOUND) - found;
  const int32_t nco_idle = static_cast<int32_t>(env.read_ok(chan_addr(0, JDB_NCO_FREQ)));
  const uint32_t step_idle = env.read_ok(chan_addr(0, JDB_RESAMPLER_STEP));
  note(format("ACQ_FOUND %u while disabled, NCO_FREQ %d, RESAMPLER_STEP 0x%08x", found_idle, nco_idle, step_idle));
  if (found_idle) faults += format(" ACQ_FOUND counted %u while disabled;", found_idle);
  if (nco_idle != 0 || step_idle != 0x80000000u) faults += " NCO_FREQ or RESAMPLER_STEP not nominal while disabled;";
  for (uint32_t e = 0; e < JDB_EV_COUNT; e++) {
    const uint32_t now = read_counter(env, 0, static_cast<int>(e));
    if (now != counts[e]) faults += format(" counter %u went from %u to %u while disabled;", e, counts[e], now);
  }
  if (env.monitor[0].beats != beats) faults += format(" %lld beats while disabled;", static_cast<long long>(env.monitor[0].beats - beats));
  if (!env.monitor[0].partial.beats.empty()) faults += format(" a symbol left open after %zu beats;", env.monitor[0].partial.beats.size());
  if (idle.state != static_cast<int>(JDB_CH_SEARCH)) faults += format(" state %d while disabled;", idle.state);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK) != losses) faults += " the disable counted a loss of lock;";
  check_no_drops(env, 0);
  if (!faults.empty()) fail("disable:" + faults);

  // Enabled again: acquisition, lock and output with no second epoch step
  const size_t seen = rig->reports.size();
  const int64_t last_symbol = rig->checker.last_symbol();
  rig->checker.resync();
  env.write_ok(chan_addr(0, JDB_CTRL), ctrl);
  const int64_t limit = env.cycle() + (rig->tables.sp.period + 24) * rig->symbol_cycles();
  while (read_state(env, 0).state != static_cast<int>(JDB_CH_TRACK)) {
    if (env.cycle() > limit) fail("no TRACK after ENABLE was set again");
    run_all(env, {rig.get()}, 2048);
  }
  const uint32_t step = env.read_ok(chan_addr(0, JDB_RESAMPLER_STEP));
  note(format("TRACK again at cycle %lld, RESAMPLER_STEP 0x%08x (%+.2f ppm from 2.0), the clock needs %+.2f ppm; NCO_FREQ %d, "
              "%d before the disable",
              static_cast<long long>(env.cycle()), step, (step / 2147483648.0 - 1.0) * 1e6, (1.0 / (1.0 + clock_ppm * 1e-6) - 1.0) * 1e6,
              static_cast<int32_t>(env.read_ok(chan_addr(0, JDB_NCO_FREQ))), nco_tracking));
  run_symbols(env, *rig, 6, rig->tables.sp.period + 30);
  const ChannelState on = read_state(env, 0);
  const uint32_t locks_after = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t found_after = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  note(format("after the enable: state %d epoch %d, LOCK %u to %u, ACQ_FOUND %u to %u, output symbol %u after %lld", on.state,
              on.epoch, locks, locks_after, found, found_after, rig->reports[seen].symbol, static_cast<long long>(last_symbol)));
  if (on.state != static_cast<int>(JDB_CH_TRACK) || on.epoch != off.epoch) faults += format(" state %d epoch %d after re-lock;", on.state, on.epoch);
  if (locks_after != locks + 1 || found_after <= found) faults += " the re-lock was not counted once;";
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK) != losses) faults += " a loss of lock was counted;";
  check_no_drops(env, 0);

  if (!faults.empty()) fail("re-lock:" + faults);
});

// A commit that changes the prefix while tracking: loss of lock, then re-acquisition on the new bank
Register prefix_change_relock("prefix_change_relock", 1, 6000000, [](Env& env) {
  auto rig = tracking_link(env);
  std::string faults;
  const ChannelState before = read_state(env, 0);
  const uint32_t bank = commit_status(env, 0) & JDB_COMMIT_STATUS_ACTIVE_BANK;

  // Commit ahead of the output, in the device, the transmitter and the model
  TableSet changed = rig->tables;
  changed.prefix = 256;
  program_shadow(env, 0, changed);
  rig->drain(env);
  const int64_t at = rig->checker.last_symbol() + 8;
  schedule_change(*rig, at, changed);
  commit(env, 0, static_cast<uint16_t>(at));

  // Output stops at the switch; the checker then finds the new stream again
  const int64_t limit = env.cycle() + 16 * rig->symbol_cycles();
  while (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK) == 0) {
    if (env.cycle() > limit) fail(format("no loss of lock within 16 symbols of the commit at %lld", static_cast<long long>(at)));
    run_all(env, {rig.get()}, 1024);
  }
  const ChannelState dropped = read_state(env, 0);
  const int64_t last_old = rig->checker.last_symbol();
  rig->checker.resync();
  const size_t first_new = rig->reports.size();
  run_symbols(env, *rig, rig->tables.sp.period + 24, 2 * rig->tables.sp.period + 24 + 16);

  const ChannelState after = read_state(env, 0);
  const uint32_t status = commit_status(env, 0);
  const uint32_t result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  note(format("commit at %lld: last old symbol %lld, first new %u; epoch %d, %d, %d; COMMIT_STATUS 0x%x; ACQ_RESULT 0x%x; LOSS %u, "
              "LOCK %u",
              static_cast<long long>(at), static_cast<long long>(last_old), rig->reports[first_new].symbol, before.epoch,
              dropped.epoch, after.epoch, status, result, losses, locks));
  if (last_old >= at) faults += " a symbol at or after the switch was output before the re-lock;";
  if (rig->checker.last_symbol() < at) faults += " no symbol after the switch;";
  if (dropped.epoch != ((before.epoch + 1) & 0xf) || after.epoch != dropped.epoch) faults += " epoch not stepped exactly once;";
  if (!(status & JDB_COMMIT_STATUS_APPLIED) || (status & JDB_COMMIT_STATUS_LATE) || (status & JDB_COMMIT_STATUS_ACTIVE_BANK) == bank) {
    faults += format(" COMMIT_STATUS 0x%x after the switch;", status);
  }
  if (found_prefix != 256 || losses != 1 || locks != 2 || after.state != static_cast<int>(JDB_CH_TRACK)) faults += " re-acquisition;";
  check_no_drops(env, 0);
  check_mer(*rig, first_new + rig->tables.sp.period, 0.5);
  if (!faults.empty()) fail("prefix change:" + faults);
});

// What a channel reset keeps and clears, and one epoch step for overlapping resets
Register channel_reset_keeps("channel_reset_keeps", 1, 4000000, [](Env& env) {
  auto rig = tracking_link(env);
  std::string faults;

  // Output held until the banks are full, so that no symbol's MER lands during the reads
  env.monitor[0].policy.probability = 0.0;
  env.step(4 * rig->symbol_cycles());
  const ChannelState before = read_state(env, 0);
  const uint32_t commit_before = commit_status(env, 0);
  const uint32_t mer = env.read_ok(chan_addr(0, JDB_MER));
  const uint32_t status = int_status(env);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  note(format("before: epoch %d, COMMIT_STATUS 0x%x, MER 0x%x, INT_STATUS 0x%03x", before.epoch, commit_before, mer, status));
  if (!(commit_before & JDB_COMMIT_STATUS_APPLIED) || !mer) faults += " no applied commit or no MER before the reset;";

  // Port reset, the register reset written inside it, then the port released first
  env.set_channel_reset_port(0, true);
  env.step(env.rng().range(2, 200));
  env.write_ok(chan_addr(0, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
  env.step(env.rng().range(2, 200));
  env.set_channel_reset_port(0, false);
  env.step(env.rng().range(2, 200));
  env.write_ok(chan_addr(0, JDB_CHAN_RESET), 0);
  const ChannelState first = read_state(env, 0);

  // Register reset, then the port pulled inside it and held past its end
  env.write_ok(chan_addr(0, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
  env.step(env.rng().range(2, 200));
  env.set_channel_reset_port(0, true);
  env.step(env.rng().range(2, 200));
  env.write_ok(chan_addr(0, JDB_CHAN_RESET), 0);
  env.step(env.rng().range(2, 200));
  env.set_channel_reset_port(0, false);
  env.step(2);
  const ChannelState second = read_state(env, 0);

  const uint32_t commit_after = commit_status(env, 0);
  const uint32_t mer_after = env.read_ok(chan_addr(0, JDB_MER));
  const uint32_t status_after = int_status(env);
  note(format("after: epoch %d then %d, COMMIT_STATUS 0x%x, MER 0x%x, INT_STATUS 0x%03x", first.epoch, second.epoch, commit_after,
              mer_after, status_after));
  if (first.epoch != ((before.epoch + 1) & 0xf) || second.epoch != ((before.epoch + 2) & 0xf)) {
    faults += format(" epoch %d, %d and %d over two overlapping pairs of resets;", before.epoch, first.epoch, second.epoch);
  }
  const uint32_t cleared = JDB_COMMIT_STATUS_PENDING | JDB_COMMIT_STATUS_APPLIED | JDB_COMMIT_STATUS_LATE;
  if (commit_after & cleared) faults += format(" COMMIT_STATUS 0x%x keeps PENDING, APPLIED or LATE;", commit_after);
  if ((commit_after ^ commit_before) & JDB_COMMIT_STATUS_ACTIVE_BANK) faults += " ACTIVE_BANK changed;";
  if (mer_after != mer) faults += format(" MER 0x%x became 0x%x;", mer, mer_after);
  if (status & ~status_after) faults += format(" INT_STATUS lost bits 0x%03x;", status & ~status_after);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK) != losses) faults += " a channel reset counted a loss of lock;";

  // The link comes back
  env.monitor[0].policy.probability = 1.0;
  rig->drain(env);
  rig->checker.restart();
  run_symbols(env, *rig, 4, rig->tables.sp.period + 24);

  if (!faults.empty()) fail("channel reset:" + faults);
});

// A commit written while the channel is held in reset, by the port and by the register
Register commit_in_reset("commit_in_reset", 1, 4000000, [](Env& env) {
  auto rig = tracking_link(env);
  std::string faults;
  const uint32_t before = commit_status(env, 0);

  for (int pass = 0; pass < 2; pass++) {
    const bool by_port = pass == 0;
    if (by_port) {
      env.set_channel_reset_port(0, true);
    } else {
      env.write_ok(chan_addr(0, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
    }
    env.step(env.rng().range(2, 100));
    commit(env, 0, static_cast<uint16_t>(env.rng().range(0, 65535)));
    env.step(env.rng().range(2, 100));
    const uint32_t held = commit_status(env, 0);
    if (by_port) {
      env.set_channel_reset_port(0, false);
    } else {
      env.write_ok(chan_addr(0, JDB_CHAN_RESET), 0);
    }
    env.step(2);
    const uint32_t after = commit_status(env, 0);
    note(format("%s reset: COMMIT_STATUS 0x%x before, 0x%x in reset after the commit, 0x%x after", by_port ? "port" : "register",
                before, held, after));
    if ((held | after) & JDB_COMMIT_STATUS_PENDING) faults += format(" commit pending after a %s reset;", by_port ? "port" : "register");
    if ((after ^ before) & JDB_COMMIT_STATUS_ACTIVE_BANK) faults += " ACTIVE_BANK changed;";

    // The link comes back on its own tables, which the checker holds it to
    rig->drain(env);
    rig->checker.restart();
    run_symbols(env, *rig, 4, rig->tables.sp.period + 24);
  }
  const uint32_t last = commit_status(env, 0);
  if ((last ^ before) & JDB_COMMIT_STATUS_ACTIVE_BANK) faults += " ACTIVE_BANK changed after the link came back;";
  if (last & JDB_COMMIT_STATUS_PENDING) faults += " a commit applied or pending at the end;";

  if (!faults.empty()) fail("commit in reset:" + faults);
});

// The 4-bit epoch wraps from 15 to 0 over a run of channel resets, and the link still locks
Register epoch_wrap("epoch_wrap", 1, 4000000, [](Env& env) {
  auto rig = tracking_link(env);
  std::string faults;

  const int start = read_state(env, 0).epoch;
  std::string seen;
  for (int i = 1; i <= 17; i++) {
    env.step(env.rng().range(100, 3000));
    const ChannelState state = pulse_channel_reset_register(env, 0, env.rng().range(2, 50));
    const int want = (start + i) & 0xf;
    seen += format(" %d", state.epoch);
    if (state.epoch != want || state.state != static_cast<int>(JDB_CH_SEARCH)) {
      faults += format(" reset %d: state %d epoch %d, expected SEARCH and epoch %d;", i, state.state, state.epoch, want);
    }
  }
  note(format("epoch %d, then after each reset:%s", start, seen.c_str()));

  rig->drain(env);
  rig->checker.restart();
  run_symbols(env, *rig, 8, rig->tables.sp.period + 24);
  const ChannelState last = read_state(env, 0);
  if (last.state != static_cast<int>(JDB_CH_TRACK) || last.epoch != ((start + 17) & 0xf)) {
    faults += format(" state %d epoch %d after the link came back;", last.state, last.epoch);
  }
  check_no_drops(env, 0);
  if (!faults.empty()) fail("epoch wrap:" + faults);
});

// IRQ_STATUS and o_irq per channel, with both channels locked
Register irq_per_channel("irq_per_channel", 2, 6000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto ch0 = start_link(env, 0, "ch0", spec, seed_from_name(env.name() + "/0"));
  spec.cfo = -0.35;
  auto ch1 = start_link(env, 1, "ch1", spec, seed_from_name(env.name() + "/1"));
  const int64_t end = env.cycle() + (ch0->tables.sp.period + 30) * ch0->symbol_cycles();
  while (ch0->reports.size() < 2 || ch1->reports.size() < 2) {
    if (env.cycle() > end) fail(format("%zu and %zu symbols checked", ch0->reports.size(), ch1->reports.size()));
    env.step(256);
    ch0->drain(env);
    ch1->drain(env);
  }

  // LOCK is pending on both channels; each step below sets one enable and reads the result
  std::string faults;
  auto expect = [&](const char* when, uint32_t irq_status, bool irq) {
    env.step(4);
    const uint32_t seen = env.read_ok(JDB_IRQ_STATUS);
    const bool level = env.dut().top.o_irq;
    note(format("%s: IRQ_STATUS 0x%x, o_irq %d", when, seen, level));
    if (seen != irq_status || level != irq) faults += format(" %s: IRQ_STATUS 0x%x o_irq %d, expected 0x%x and %d;", when, seen, level, irq_status, irq);
  };
  const uint32_t lock = 1u << JDB_EV_LOCK;
  expect("nothing enabled", 0, false);
  env.write_ok(chan_addr(1, JDB_INT_ENABLE), lock);
  expect("channel 1 LOCK enabled", 2, false);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  expect("IRQ_ENABLE for channel 0 only", 2, false);
  env.write_ok(JDB_IRQ_ENABLE, 2);
  expect("IRQ_ENABLE for channel 1 only", 2, true);
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), lock);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  expect("both LOCK enabled, IRQ_ENABLE for channel 0", 3, true);
  env.write_ok(chan_addr(0, JDB_INT_STATUS), lock);
  expect("channel 0 LOCK cleared", 2, false);
  env.write_ok(JDB_IRQ_ENABLE, 3);
  expect("IRQ_ENABLE for both", 2, true);
  env.write_ok(chan_addr(1, JDB_INT_STATUS), lock);
  expect("channel 1 LOCK cleared", 0, false);
  if ((env.read_ok(chan_addr(1, JDB_INT_STATUS)) & lock) || (env.read_ok(chan_addr(0, JDB_INT_STATUS)) & lock)) faults += " LOCK status left set;";
  env.write_ok(JDB_IRQ_ENABLE, 0);

  // The sources call into the rigs, which end here
  for (int ch = 0; ch < 2; ch++) {
    env.source[ch].enabled = false;
    env.source[ch].generator = nullptr;
    env.monitor[ch].symbols.clear();
  }
  if (!faults.empty()) fail("interrupts per channel:" + faults);
});

// CP list entries that are not above the one before them are left out of the type stream
Register cp_list_out_of_order("cp_list_out_of_order", 1, 3000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));

  // One entry below its predecessor and one repeat, programmed but absent from the model's list
  TableSet programmed = rig->tables;
  const int low = programmed.cp_list[10] - 17;
  programmed.cp_list.insert(programmed.cp_list.begin() + 11, low);
  const int repeated = programmed.cp_list[21];
  programmed.cp_list.insert(programmed.cp_list.begin() + 22, repeated);
  note(format("CP list of %zu entries with %d after %d and %d twice", programmed.cp_list.size(), low, programmed.cp_list[10],
              repeated));
  if (rig->tables.is_cp(low) || rig->tables.is_excluded(low) || rig->tables.is_plc(low)) fail(format("subcarrier %d is not a plain cell", low));

  bring_up(env, 0, programmed, link_live_settings(programmed.fft_size, programmed.prefix));
  rig->attach(env, 0);
  const int period = rig->tables.sp.period;
  run_symbols(env, *rig, 40, period + 16 + 40 + 8);
  check_acquisition(*rig);
  check_mer(*rig, period, 0.5);
  check_no_gaps(*rig, 0);
  check_no_drops(env, 0);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock lost");
});

// Table accesses in the first cycle after a global reset wait for the clearing sweep
Register table_access_in_sweep("table_access_in_sweep", 1, 200000, [](Env& env) {
  std::string faults;
  reset_and_check_id(env);
  env.write_ok(chan_addr(0, JDB_COEF(7)), 0x2222);

  // A write straight out of reset lands after the sweep and stays
  env.axil.random_delays = false;
  env.global_reset(16);
  int64_t released = env.cycle();
  auto write = env.start_write(chan_addr(0, JDB_COEF(5)), 0x1234);
  env.wait(write);
  const int64_t write_wait = write->done_cycle - released;
  env.axil.random_delays = true;
  const uint32_t kept = env.read_ok(chan_addr(0, JDB_COEF(5)));
  const uint32_t neighbour = env.read_ok(chan_addr(0, JDB_COEF(6)));

  // A read straight out of reset returns the cleared entry
  env.write_ok(chan_addr(0, JDB_COEF(7)), 0x2222);
  env.axil.random_delays = false;
  env.global_reset(16);
  released = env.cycle();
  auto read = env.start_read(chan_addr(0, JDB_COEF(7)));
  env.wait(read);
  const int64_t read_wait = read->done_cycle - released;
  env.axil.random_delays = true;

  note(format("write answered %lld cycles after the reset, then COEF5 0x%x and COEF6 0x%x; read answered %lld cycles after the "
              "reset with 0x%x", static_cast<long long>(write_wait), kept, neighbour, static_cast<long long>(read_wait), read->rdata));
  if (write->resp != JDB_RESP_OKAY || write_wait < 255) faults += " write not held for the sweep;";
  if (kept != 0x1234 || neighbour != 0) faults += " the write did not outlast the sweep;";
  if (read->resp != JDB_RESP_OKAY || read_wait < 255 || read->rdata != 0) faults += " read not held for the sweep or not cleared;";
  if (!faults.empty()) fail("table access in the sweep:" + faults);
});

// The pilot-reference expansion ends within 1,500 cycles of the last write that starts it
Register expansion_time("expansion_time", 1, 400000, [](Env& env) {
  reset_and_check_id(env);
  std::string faults;

  // 8K, a full CP list reaching the last subcarrier and a 16-bit generator
  LfsrConfig lfsr;
  lfsr.poly = 0xB400 >> 4 | 0x8001;
  lfsr.seed = 0x5a3c;
  lfsr.length = 16;
  std::vector<int> list;
  for (uint32_t i = 0; i < JDB_CP_LIST_ENTRIES; i++) list.push_back(static_cast<int>(i * 8191 / (JDB_CP_LIST_ENTRIES - 1)));
  std::vector<uint32_t> excluded(JDB_EXCL_WORDS);
  for (auto& word : excluded) word = static_cast<uint32_t>(env.rng().bits()) & static_cast<uint32_t>(env.rng().bits());
  env.write_ok(chan_addr(0, JDB_MODE), JDB_MODE_8K);
  env.write_ok(chan_addr(0, JDB_CP_LFSR_POLY), lfsr.poly);
  env.write_ok(chan_addr(0, JDB_CP_LFSR_SEED), lfsr.seed);
  env.write_ok(chan_addr(0, JDB_CP_LFSR_LENGTH), static_cast<uint32_t>(lfsr.length));
  for (uint32_t word = 0; word < JDB_EXCL_WORDS; word++) env.write_ok(chan_addr(0, JDB_EXCL(word)), excluded[word]);
  env.write_ok(chan_addr(0, JDB_CP_COUNT), JDB_CP_LIST_ENTRIES);

  // Each last write restarts the expansion, so the time is taken from it
  int64_t worst = 0;
  for (uint32_t i = 0; i < JDB_CP_LIST_ENTRIES; i++) {
    auto write = env.start_write(chan_addr(0, JDB_CP_LIST(i)), static_cast<uint32_t>(list[i]));
    env.wait(write);
    if (i % 16 != 15) continue;
    env.axil.random_delays = false;
    int64_t clear = -1;
    while (clear < 0) {
      auto read = env.start_read(chan_addr(0, JDB_TABLE_STATUS));
      env.wait(read);
      if (!(read->rdata & JDB_TABLE_STATUS_EXPAND_BUSY)) clear = read->done_cycle;
      if (env.cycle() - write->done_cycle > 20000) fail("EXPAND_BUSY still set 20,000 cycles after a CP list write");
    }
    env.axil.random_delays = true;
    worst = std::max(worst, clear - write->done_cycle);
  }
  note(format("EXPAND_BUSY seen clear at most %lld cycles after the last write's response", static_cast<long long>(worst)));
  if (worst > 1500) faults += format(" expansion took up to %lld cycles;", static_cast<long long>(worst));

  // Reference and excluded bits of every entry against the generator
  const std::vector<uint8_t> refs = lfsr_sequence(lfsr, 8192);
  int wrong = 0;
  for (uint32_t i = 0; i < JDB_CP_LIST_ENTRIES; i++) {
    const int k = list[i];
    const uint32_t want = static_cast<uint32_t>(k) | (refs[k] ? JDB_CP_LIST_REF : 0u) |
                          (((excluded[k / 32] >> (k % 32)) & 1u) ? JDB_CP_LIST_EXCLUDED : 0u);
    const uint32_t seen = env.read_ok(chan_addr(0, JDB_CP_LIST(i)));
    if (seen != want && wrong++ < 3) faults += format(" CP_LIST%u reads 0x%x, expected 0x%x;", i, seen, want);
  }
  if (!faults.empty()) fail("expansion:" + faults);
});

// A write and a read offered in the same cycle: the read sees the written value
Register axil_write_then_read("axil_write_then_read", 1, 200000, [](Env& env) {
  reset_and_check_id(env);
  std::string faults;
  const uint32_t addresses[] = {JDB_GLOBAL_BASE + JDB_SCRATCH, chan_addr(0, JDB_MER_THRESHOLD), chan_addr(0, JDB_EST_AGE_LIMIT)};
  const uint32_t masks[] = {0xffffffffu, JDB_MER_THRESHOLD_MASK, 0xffffu};
  for (int i = 0; i < 24; i++) {
    const int which = i % 3;
    const uint32_t old_value = static_cast<uint32_t>(env.rng().bits()) & masks[which];
    const uint32_t new_value = static_cast<uint32_t>(env.rng().bits()) & masks[which];
    env.write_ok(addresses[which], old_value);
    env.step(env.rng().range(0, 4));
    env.axil.random_delays = false;
    auto write = env.start_write(addresses[which], new_value);
    auto read = env.start_side_read(addresses[which]);
    env.wait(write);
    env.wait(read);
    env.axil.random_delays = true;
    if (read->rdata != new_value || read->resp != JDB_RESP_OKAY || write->resp != JDB_RESP_OKAY) {
      faults += format(" 0x%05x: read 0x%08x beside the write of 0x%08x over 0x%08x;", addresses[which], read->rdata, new_value,
                       old_value);
    }
  }
  if (!faults.empty()) fail("write and read in one cycle:" + faults);
});

}  // namespace
}  // namespace jdb
