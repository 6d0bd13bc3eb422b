// Each reset scope alone in mid-traffic, with a sample, an AXI4-Lite access and a stream
// handshake in the first cycle after the reset ends
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

std::unique_ptr<ChannelRig> link_up(Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  env.monitor[0].policy.probability = 0.8;
  run_symbols(env, *rig, 4, rig->tables.sp.period + 24);
  return rig;
}

// Holds TREADY low once a beat is on offer, a random number of cycles into it
uint64_t hold_beat(Env& env, ChannelRig& rig) {
  env.monitor[0].policy.probability = 0.0;
  env.step(env.rng().range(1, 40));
  env.run_until([&] { return env.dut().tvalid(0); }, 4 * rig.symbol_cycles(), "a beat to hold");
  env.step(1);
  if (!env.dut().tvalid(0)) fail("the beat to hold went away with TREADY low");
  return env.dut().tdata(0);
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
  rig.drain(env);
  rig.checker.restart();
  run_symbols(env, rig, 4, rig.tables.sp.period + 24);
  note(format("symbols cut by resets %lld", static_cast<long long>(env.monitor[0].truncated_by_reset)));
  check_no_drops(env, 0);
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
  rig->drain(env);
  env.global_reset(env.rng().range(2, 64));

  // Nothing to hand over on the stream, since the global reset empties the stream register
  std::shared_ptr<AxiLiteManager::Op> read;
  const FirstCycle seen = first_cycle(env, JDB_GLOBAL_BASE + JDB_ID, false, read);
  if (seen.beat_offered || seen.beats_taken) fail("a beat on offer in the first cycle after the global reset");
  if (read->rdata != JDB_ID_VALUE) fail(format("first-cycle ID read 0x%08x", read->rdata));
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

  rig->checker.restart();
  bring_up(env, 0, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  recover(env, *rig);
});

Register reset_channel_port("reset_channel_port", 1, 4000000, [](Env& env) {
  auto rig = link_up(env);
  const Kept kept = before_channel_reset(env);

  const uint64_t held = hold_beat(env, *rig);
  env.set_channel_reset_port(0, true);
  env.step(env.rng().range(1, 400));
  env.set_channel_reset_port(0, false);

  std::shared_ptr<AxiLiteManager::Op> read;
  const FirstCycle seen = first_cycle(env, chan_addr(0, JDB_STATE), false, read);
  check_held_beat(seen, held);
  after_channel_reset(env, kept, read->rdata);
  recover(env, *rig);
});

Register reset_channel_register("reset_channel_register", 1, 4000000, [](Env& env) {
  auto rig = link_up(env);
  const Kept kept = before_channel_reset(env);

  const uint64_t held = hold_beat(env, *rig);
  env.write_ok(chan_addr(0, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
  if (!env.register_reset(0)) fail("the RESET write was not seen as a register reset");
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
  after_channel_reset(env, kept, read->rdata);
  recover(env, *rig);
});

}  // namespace
}  // namespace jdb
