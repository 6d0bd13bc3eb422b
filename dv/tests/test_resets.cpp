// Resets in mid-traffic: each scope alone with a sample, an AXI4-Lite access and a stream
// handshake in the first cycle after it ends, and all three in one run
#include <algorithm>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

std::string number_list(const std::vector<uint16_t>& numbers) {
  if (numbers.empty()) return "none";
  std::string text;
  for (uint16_t n : numbers) text += (text.empty() ? "" : " ") + std::to_string(n);
  return text;
}

// What a reset must cut, from the stream as it stood in the reset's first cycle
struct CutPlan {
  std::string reset;
  std::vector<uint16_t> cut;    // symbols on the stream that never get their tlast
  std::vector<uint16_t> whole;  // finished by a held tlast beat after the reset started
  int64_t inside_from = 0;      // old symbols still inside the channel, none of which may come out
  int64_t inside_to = -1;
  int64_t sent = 0;             // sent symbol coming in as the reset started
  size_t cuts_before = 0;
};

// Call for a global reset just before it is asserted, and for a channel reset just after
// the step of its first cycle. A beat on offer and not taken in that cycle is held through a
// channel reset and then taken, while the global reset clears it.
CutPlan plan_cut(Env& env, ChannelRig& rig, const std::string& reset, bool global) {
  rig.drain(env);
  if (!rig.checker.aligned()) fail(reset + ": no symbol out before the reset");
  const StreamMonitor& mon = env.monitor[rig.ch];
  CutPlan plan;
  plan.reset = reset;
  plan.cuts_before = mon.cut.size();
  plan.sent = rig.tx.symbol_at(rig.channel.position(rig.channel.produced() - 1));

  int64_t next = rig.checker.last_symbol() + 1;
  const bool held = !global && mon.previous_valid && !mon.previous_ready;
  if (held) {
    (mon.previous_last ? plan.whole : plan.cut).push_back(mon.previous_user);
    next = rig.checker.unwrap(mon.previous_user) + 1;
  } else if (!mon.partial.beats.empty()) {
    plan.cut.push_back(mon.partial.beats.front().user);
    next = rig.checker.unwrap(mon.partial.beats.front().user) + 1;
  }
  plan.inside_from = next;
  plan.inside_to = plan.sent - rig.checker.tx_offset();
  return plan;
}

// Call once the reset has ended and any held beat has been taken, before the new count of
// symbols reaches the stream. Checks the cut symbols' beats against the model and starts the
// checker's count again.
void check_cut(Env& env, ChannelRig& rig, const CutPlan& plan) {
  const StreamMonitor& mon = env.monitor[rig.ch];
  if (mon.previous_valid && !mon.previous_ready) fail(plan.reset + ": the held beat was not taken before the check");

  // Symbols that went on after the reset ended were not cut
  std::vector<uint16_t> went_on;
  for (const auto& symbol : mon.symbols) went_on.push_back(symbol.beats.front().user);
  if (!mon.partial.beats.empty()) went_on.push_back(mon.partial.beats.front().user);
  std::vector<uint16_t> cut, whole;
  for (size_t i = plan.cuts_before; i < mon.cut.size(); i++) {
    const uint16_t number = mon.cut[i].beats.front().user;
    if (std::find(went_on.begin(), went_on.end(), number) == went_on.end()) cut.push_back(number);
  }
  for (const auto& symbol : mon.symbols) whole.push_back(symbol.beats.front().user);
  std::string beats_out;
  for (size_t i = plan.cuts_before; i < mon.cut.size(); i++) {
    beats_out += format("%s%zu", beats_out.empty() ? "" : " ", mon.cut[i].beats.size());
  }
  note(format("%s in sent symbol %lld: cut expected %s, seen %s (beats out: %s); finished after it expected %s, seen %s; "
              "symbols %lld to %lld were inside the channel",
              plan.reset.c_str(), static_cast<long long>(plan.sent), number_list(plan.cut).c_str(), number_list(cut).c_str(),
              beats_out.empty() ? "none" : beats_out.c_str(), number_list(plan.whole).c_str(), number_list(whole).c_str(),
              static_cast<long long>(plan.inside_from), static_cast<long long>(plan.inside_to)));
  if (cut != plan.cut || whole != plan.whole) {
    fail(format("%s cut symbols %s and finished %s, expected to cut %s and finish %s (symbols going on after the reset "
                "ended: %s)",
                plan.reset.c_str(), number_list(cut).c_str(), number_list(whole).c_str(), number_list(plan.cut).c_str(),
                number_list(plan.whole).c_str(), number_list(went_on).c_str()));
  }
  if (!mon.partial.beats.empty()) {
    fail(format("%s: %zu beats of symbol %u came out after the reset ended", plan.reset.c_str(), mon.partial.beats.size(),
                mon.partial.beats.front().user));
  }

  // The beats each cut symbol let out, and the symbol a held tlast beat finished
  for (size_t i = plan.cuts_before; i < mon.cut.size(); i++) {
    std::vector<uint64_t> data;
    std::vector<bool> last;
    std::vector<uint16_t> user;
    for (const auto& beat : mon.cut[i].beats) {
      data.push_back(beat.data);
      last.push_back(beat.last);
      user.push_back(beat.user);
    }
    rig.checker.check_cut(data, last, user, mon.cut[i].beats.back().cycle);
  }
  rig.drain(env);
  rig.checker.restart(plan.sent);
}

std::unique_ptr<ChannelRig> link_up(Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  env.monitor[0].policy.probability = 0.8;
  run_symbols(env, *rig, 4, rig->tables.sp.period + 24);
  return rig;
}

// Takes `taken` beats of the next symbol with TREADY high, then holds the beat after them
// (the symbol's tlast beat when `taken` is negative)
uint64_t hold_beat(Env& env, ChannelRig& rig, int taken) {
  Dut& d = env.dut();
  StreamMonitor& mon = env.monitor[0];
  mon.policy.probability = 1.0;
  env.run_until([&] { return !d.tvalid(0) && mon.partial.beats.empty(); }, 4 * rig.symbol_cycles(), "a gap between symbols");
  env.run_until(
      [&] {
        if (!d.tvalid(0)) return false;
        return taken < 0 ? d.tlast(0) : static_cast<int>(mon.partial.beats.size()) == taken;
      },
      4 * rig.symbol_cycles(), "the beat to hold");

  // TREADY was already driven high for this cycle
  d.set_tready(0, false);
  d.top.eval();
  mon.policy.probability = 0.0;
  env.step(env.rng().range(1, 40));
  if (!d.tvalid(0)) fail("the beat to hold went away with TREADY low");
  return d.tdata(0);
}

// What the first cycle after a reset showed
struct FirstCycle {
  bool sample_offered = false;
  bool sample_ready = false;
  bool ready_next = false;
  bool axil_ready = false;
  bool beat_offered = false;
  uint64_t beat = 0;
  int64_t beats_taken = 0;
};

// Called between two edges, with the next cycle the first one out of reset. The read goes
// on the read channels beside an open write when `side` is set.
FirstCycle first_cycle(Env& env, uint32_t read_addr, bool side, std::shared_ptr<AxiLiteManager::Op>& read) {
  FirstCycle seen;
  Dut& d = env.dut();
  env.axil.random_delays = false;
  read = side ? env.start_side_read(read_addr) : env.start_read(read_addr);
  if (!d.top.i_axil_arvalid) fail("the first-cycle read was not driven");
  seen.axil_ready = d.top.o_axil_arready;
  seen.sample_offered = d.sample_valid(0);
  seen.sample_ready = d.sample_ready(0);
  d.set_tready(0, true);
  d.top.eval();
  seen.beat_offered = d.tvalid(0);
  seen.beat = d.tdata(0);
  const int64_t beats = env.monitor[0].beats;
  env.step(1);
  seen.beats_taken = env.monitor[0].beats - beats;
  seen.ready_next = d.sample_ready(0);
  env.monitor[0].policy.probability = 0.8;
  env.wait(read);
  env.axil.random_delays = true;
  note(format("first cycle after the reset: sample offered %d ready %d (next cycle %d), ARREADY %d, beat offered %d, "
              "beats taken %lld",
              seen.sample_offered, seen.sample_ready, seen.ready_next, seen.axil_ready, seen.beat_offered,
              static_cast<long long>(seen.beats_taken)));
  if (!seen.sample_offered) fail("no sample offered in the first cycle after the reset");
  if (seen.sample_ready) fail("o_sample_ready high in the first cycle after the reset");
  if (!seen.ready_next) fail("o_sample_ready low in the second cycle after the reset");
  if (!seen.axil_ready) fail("ARREADY low in the first cycle after the reset");
  if (read->resp != JDB_RESP_OKAY) fail(format("first-cycle read of 0x%05x answered %d", read_addr, read->resp));
  return seen;
}

// A held beat is taken in the first cycle, unchanged
void check_held_beat(const FirstCycle& seen, uint64_t held) {
  if (!seen.beat_offered) fail("the held beat was not on offer in the first cycle after the channel reset");
  if (seen.beat != held) fail("the held beat changed across the channel reset");
  if (seen.beats_taken != 1) fail(format("%lld beats taken in the first cycle with TREADY high", static_cast<long long>(seen.beats_taken)));
}

void recover(Env& env, ChannelRig& rig) {
  run_symbols(env, rig, 4, rig.tables.sp.period + 24);
  rig.drain(env);
  note(format("symbols cut by resets %lld", static_cast<long long>(env.monitor[0].truncated_by_reset)));
  check_no_drops(env, 0);
}

// Steps into a register channel reset and plans its cut in the reset's first cycle
CutPlan start_register_reset(Env& env, ChannelRig& rig, const std::string& reset) {
  auto set = env.start_write(chan_addr(rig.ch, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
  env.run_until([&] { return env.register_reset(rig.ch); }, 64, "the RESET write to reach the channel");
  const CutPlan plan = plan_cut(env, rig, reset, false);
  env.wait(set);
  if (set->resp != JDB_RESP_OKAY) fail(format("RESET write answered %d", set->resp));
  return plan;
}

// Configuration and counters that a channel reset keeps, and the state it clears
struct Kept {
  uint32_t threshold = 0;
  uint32_t commit = 0;
  uint32_t locks = 0;
  int epoch = 0;
};

Kept before_channel_reset(Env& env) {
  Kept kept;
  kept.threshold = 0x1234;
  kept.commit = 0x4321;
  env.write_ok(chan_addr(0, JDB_MER_THRESHOLD), kept.threshold);
  env.write_ok(chan_addr(0, JDB_COMMIT), kept.commit);
  kept.locks = read_counter(env, 0, JDB_EV_LOCK);
  kept.epoch = read_state(env, 0).epoch;
  if (kept.locks != 1) fail(format("LOCK count %u before the reset", kept.locks));
  return kept;
}

void after_channel_reset(Env& env, const Kept& kept, uint32_t state_word) {
  const int state = static_cast<int>(jdb_get(state_word, JDB_STATE_STATE_SHIFT, JDB_STATE_STATE_MASK));
  const int epoch = static_cast<int>(jdb_get(state_word, JDB_STATE_EPOCH_SHIFT, JDB_STATE_EPOCH_MASK));
  if (state != JDB_CH_SEARCH || epoch != ((kept.epoch + 1) & 0xf)) {
    fail(format("first-cycle STATE read state %d epoch %d, expected SEARCH and epoch %d", state, epoch, (kept.epoch + 1) & 0xf));
  }
  if (env.read_ok(chan_addr(0, JDB_MER_THRESHOLD)) != kept.threshold) fail("MER_THRESHOLD changed across a channel reset");
  if (env.read_ok(chan_addr(0, JDB_COMMIT)) != kept.commit) fail("COMMIT changed across a channel reset");
  if (read_counter(env, 0, JDB_EV_LOCK) != kept.locks) fail("the LOCK counter changed across a channel reset");
  const uint32_t status = commit_status(env, 0);
  if (status & (JDB_COMMIT_STATUS_PENDING | JDB_COMMIT_STATUS_SHADOW_LOCKED)) fail(format("COMMIT_STATUS 0x%x after a channel reset", status));
  env.write_ok(chan_addr(0, JDB_MER_THRESHOLD), 0);
}

Register reset_global("reset_global", 1, 4000000, [](Env& env) {
  auto rig = link_up(env);

  // A write in flight when the reset arrives, at a random point of a symbol
  env.write_ok(JDB_GLOBAL_BASE + JDB_SCRATCH, 0x5a5a1234);
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  env.start_write(chan_addr(0, JDB_MER_THRESHOLD), 0x77);
  env.step(1);
  const CutPlan plan = plan_cut(env, *rig, "global reset", true);
  env.global_reset(env.rng().range(2, 64));

  // Nothing to hand over on the stream, since the global reset empties the stream register
  std::shared_ptr<AxiLiteManager::Op> read;
  const FirstCycle seen = first_cycle(env, JDB_GLOBAL_BASE + JDB_ID, false, read);
  if (seen.beat_offered || seen.beats_taken) fail("a beat on offer in the first cycle after the global reset");
  if (read->rdata != JDB_ID_VALUE) fail(format("first-cycle ID read 0x%08x", read->rdata));
  check_cut(env, *rig, plan);
  for (int ch = 0; ch < NUM_CHANNELS; ch++) wait_tables_idle(env, ch);

  // Reset values
  const uint32_t scratch = env.read_ok(JDB_GLOBAL_BASE + JDB_SCRATCH);
  const uint32_t threshold = env.read_ok(chan_addr(0, JDB_MER_THRESHOLD));
  const uint32_t ctrl = env.read_ok(chan_addr(0, JDB_CTRL));
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t mer = env.read_ok(chan_addr(0, JDB_MER));
  const ChannelState state = read_state(env, 0);
  if (scratch || threshold || ctrl != JDB_CTRL_RESET_VALUE || locks || mer || state.state != JDB_CH_SEARCH || state.epoch != 1) {
    fail(format("after the global reset: SCRATCH 0x%x, MER_THRESHOLD 0x%x, CTRL 0x%x, LOCK count %u, MER 0x%x, state %d, "
                "epoch %d",
                scratch, threshold, ctrl, locks, mer, state.state, state.epoch));
  }

  bring_up(env, 0, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  recover(env, *rig);
});

Register reset_channel_port("reset_channel_port", 1, 4000000, [](Env& env) {
  auto rig = link_up(env);
  const Kept kept = before_channel_reset(env);

  const uint64_t held = hold_beat(env, *rig, env.rng().range(1, rig->tables.active_count() / 2));
  const int64_t cycles = env.rng().range(1, 400);
  env.set_channel_reset_port(0, true);
  env.step(1);
  const CutPlan plan = plan_cut(env, *rig, "port reset", false);
  env.step(cycles - 1);
  env.set_channel_reset_port(0, false);

  std::shared_ptr<AxiLiteManager::Op> read;
  const FirstCycle seen = first_cycle(env, chan_addr(0, JDB_STATE), false, read);
  check_held_beat(seen, held);
  check_cut(env, *rig, plan);
  after_channel_reset(env, kept, read->rdata);
  recover(env, *rig);
});

Register reset_channel_register("reset_channel_register", 1, 4000000, [](Env& env) {
  auto rig = link_up(env);
  const Kept kept = before_channel_reset(env);

  const uint64_t held = hold_beat(env, *rig, -1);
  const CutPlan plan = start_register_reset(env, *rig, "register reset");
  env.step(env.rng().range(1, 400));

  // The reset ends in the cycle in which the response to the clearing write is first offered
  env.axil.random_delays = false;
  auto clear = env.start_write(chan_addr(0, JDB_CHAN_RESET), 0);
  env.run_until([&] { return env.dut().top.o_axil_bvalid != 0; }, 64, "the response to the RESET clear");
  std::shared_ptr<AxiLiteManager::Op> read;
  const int64_t end = env.cycle();
  const FirstCycle seen = first_cycle(env, chan_addr(0, JDB_STATE), true, read);
  env.wait(clear);
  if (clear->resp != JDB_RESP_OKAY) fail(format("RESET clear answered %d", clear->resp));
  if (env.register_reset(0) || env.register_reset_end(0) != end) {
    fail(format("the register reset ended at cycle %lld, expected %lld", static_cast<long long>(env.register_reset_end(0)),
                static_cast<long long>(end)));
  }
  check_held_beat(seen, held);
  check_cut(env, *rig, plan);
  after_channel_reset(env, kept, read->rdata);
  recover(env, *rig);
});

Register reset_under_traffic("reset_under_traffic", 1, 4000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  const int period = rig->tables.sp.period;
  env.monitor[0].policy.probability = 0.8;
  run_symbols(env, *rig, 4, period + 24);

  // Global reset at a random point of a symbol, with a read in flight
  env.write_ok(JDB_GLOBAL_BASE + JDB_SCRATCH, 0x5a5a1234);
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  env.start_read(chan_addr(0, JDB_STATE));
  env.step(1);
  const CutPlan global = plan_cut(env, *rig, "global reset", true);
  reset_and_check_id(env);
  check_cut(env, *rig, global);
  const uint32_t scratch = env.read_ok(JDB_GLOBAL_BASE + JDB_SCRATCH);
  const uint32_t ctrl = env.read_ok(chan_addr(0, JDB_CTRL));
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  ChannelState state = read_state(env, 0);
  if (scratch != 0 || ctrl != JDB_CTRL_RESET_VALUE || locks != 0 || state.state != JDB_CH_SEARCH || state.epoch != 1) {
    fail(format("after global reset: SCRATCH 0x%x, CTRL 0x%x, LOCK count %u, state %d, epoch %d", scratch, ctrl, locks,
                state.state, state.epoch));
  }
  bring_up(env, 0, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  run_symbols(env, *rig, 4, period + 24);

  // Port reset mid-symbol while a beat is held by TREADY low, then taken inside the reset
  env.run_until([&] { return env.dut().tvalid(0); }, 4 * rig->symbol_cycles(), "a beat to hold");
  env.monitor[0].policy.probability = 0.0;
  env.step(env.rng().range(1, 40));
  const ChannelState before = read_state(env, 0);
  const uint32_t locks_before = read_counter(env, 0, JDB_EV_LOCK);
  env.run_until([&] { return env.dut().tvalid(0); }, 4 * rig->symbol_cycles(), "a beat to hold");
  env.set_channel_reset_port(0, true);
  env.step(1);
  const CutPlan port = plan_cut(env, *rig, "port reset", false);
  env.step(39);
  env.monitor[0].policy.probability = 1.0;
  env.step(20);
  env.axil.random_delays = false;
  env.set_channel_reset_port(0, false);
  state = read_state(env, 0);
  env.axil.random_delays = true;
  check_cut(env, *rig, port);
  if (state.state != JDB_CH_SEARCH || state.epoch != ((before.epoch + 1) & 0xf)) {
    fail(format("after channel reset: state %d epoch %d, expected SEARCH and epoch %d", state.state, state.epoch,
                (before.epoch + 1) & 0xf));
  }
  if (read_counter(env, 0, JDB_EV_LOCK) != locks_before) fail("a channel reset changed the LOCK counter");
  env.monitor[0].policy.probability = 0.8;
  run_symbols(env, *rig, 4, period + 24);

  // Register reset mid-symbol under random TREADY, then an access right after it ends
  env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
  rig->drain(env);
  const int epoch = read_state(env, 0).epoch;
  const CutPlan reg = start_register_reset(env, *rig, "register reset");
  env.step(300);
  env.write_ok(chan_addr(0, JDB_CHAN_RESET), 0);
  env.axil.random_delays = false;
  state = read_state(env, 0);
  env.axil.random_delays = true;
  check_cut(env, *rig, reg);
  if (state.state != JDB_CH_SEARCH || state.epoch != ((epoch + 1) & 0xf)) {
    fail(format("after register reset: state %d epoch %d, expected SEARCH and epoch %d", state.state, state.epoch, (epoch + 1) & 0xf));
  }
  const uint32_t status = commit_status(env, 0);
  if (status & (JDB_COMMIT_STATUS_PENDING | JDB_COMMIT_STATUS_SHADOW_LOCKED)) {
    fail(format("COMMIT_STATUS 0x%x after a channel reset", status));
  }
  run_symbols(env, *rig, 4, period + 24);
  rig->drain(env);

  note(format("symbols cut by resets %lld", static_cast<long long>(env.monitor[0].truncated_by_reset)));
  check_no_drops(env, 0);
});

}  // namespace
}  // namespace jdb
