// Register access rules, reset values and table read-back
#include <cmath>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

struct Expect {
  uint32_t offset;
  uint32_t value;
  const char* name;
};

// Every check runs; the test fails at its end with the list
std::vector<std::string> faults;

void expect_read(Env& env, uint32_t addr, uint32_t value, int resp, const std::string& what) {
  int seen_resp = 0;
  uint32_t seen = env.read(addr, &seen_resp);
  if (seen != value || seen_resp != resp) {
    faults.push_back(format("%s at 0x%05x: read 0x%08x resp %d, expected 0x%08x resp %d", what.c_str(), addr, seen, seen_resp, value, resp));
  }
}

void expect_write(Env& env, uint32_t addr, uint32_t data, int resp, const std::string& what, uint32_t strb = 0xf) {
  int seen = env.write(addr, data, strb);
  if (seen != resp) faults.push_back(format("%s at 0x%05x: write answered %d, expected %d", what.c_str(), addr, seen, resp));
}

// STATE out of any reset: SEARCH, INT_OFFSET 0, SP_PHASE 0 and reserved bits 0
uint32_t state_after_reset(int epoch) { return static_cast<uint32_t>(epoch & 0xf) << JDB_STATE_EPOCH_SHIFT; }

std::string describe_state(uint32_t value) {
  return format("0x%08x (state %u, epoch %u, INT_OFFSET %u, SP_PHASE %u)", value, jdb_get(value, JDB_STATE_STATE_SHIFT, JDB_STATE_STATE_MASK),
                jdb_get(value, JDB_STATE_EPOCH_SHIFT, JDB_STATE_EPOCH_MASK),
                jdb_get(value, JDB_STATE_INT_OFFSET_SHIFT, JDB_STATE_INT_OFFSET_MASK),
                jdb_get(value, JDB_STATE_SP_PHASE_SHIFT, JDB_STATE_SP_PHASE_MASK));
}

// Reads STATE at once, so that straight after a release it is the first access out of reset
std::string check_state_after_reset(Env& env, int ch, int epoch, const std::string& when, const char* check) {
  env.axil.random_delays = false;
  const uint32_t value = env.read_ok(chan_addr(ch, JDB_STATE));
  env.axil.random_delays = true;
  if (value == state_after_reset(epoch)) return "";
  return format("channel %d STATE %s %s, expected 0x%08x [%s]", ch, describe_state(value).c_str(), when.c_str(),
                state_after_reset(epoch), check);
}

// STATE of every channel after the global reset, then after a register and a port reset of
// each channel in turn, while the other channels keep theirs
void check_state_resets(Env& env) {
  std::vector<int> epochs(NUM_CHANNELS, 1);
  auto expect = [&](int ch, const std::string& when, const char* check) {
    const std::string fault = check_state_after_reset(env, ch, epochs[ch], when, check);
    if (!fault.empty()) faults.push_back(fault);
  };
  for (int ch = 0; ch < NUM_CHANNELS; ch++) expect(ch, "after the global reset", "state_global_reset");

  for (int ch = 0; ch < NUM_CHANNELS; ch++) {
    env.write_ok(chan_addr(ch, JDB_CTRL), JDB_CTRL_ENABLE | JDB_CTRL_BLIND);

    env.write_ok(chan_addr(ch, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
    env.step(20);
    env.write_ok(chan_addr(ch, JDB_CHAN_RESET), 0);
    epochs[ch]++;
    expect(ch, "after a register channel reset", "state_channel_reset");

    pulse_channel_reset_port(env, ch, 20);
    epochs[ch]++;
    expect(ch, "after a port channel reset", "state_channel_reset");

    env.write_ok(chan_addr(ch, JDB_CTRL), JDB_CTRL_RESET_VALUE);
    for (int other = 0; other < NUM_CHANNELS; other++) {
      if (other != ch) expect(other, format("after resets of channel %d", ch), "state_other_channel");
    }
  }
}

Register register_access("register_access", 1, 400000, [](Env& env) {
  faults.clear();
  reset_and_check_id(env);
  const int ok = JDB_RESP_OKAY, err = JDB_RESP_SLVERR;

  // Global page
  expect_read(env, JDB_VERSION, JDB_VERSION_VALUE, ok, "VERSION");
  expect_read(env, JDB_IRQ_STATUS, 0, ok, "IRQ_STATUS");
  expect_read(env, JDB_IRQ_ENABLE, 0, ok, "IRQ_ENABLE");
  expect_read(env, JDB_SCRATCH, 0, ok, "SCRATCH");
  for (int i = 0; i < 4; i++) {
    uint32_t value = static_cast<uint32_t>(env.rng().bits());
    env.write_ok(JDB_SCRATCH, value);
    expect_read(env, JDB_SCRATCH | (i & 3), value, ok, "SCRATCH with address bits [1:0] set");
  }

  // Access rules
  const uint32_t scratch = env.read_ok(JDB_SCRATCH);
  expect_write(env, JDB_SCRATCH, ~scratch, err, "partial-strobe write", 0x3);
  expect_read(env, JDB_SCRATCH, scratch, ok, "SCRATCH after a refused write");
  expect_write(env, JDB_ID, 0, err, "write to ID");
  expect_read(env, JDB_ID, JDB_ID_VALUE, ok, "ID after a refused write");
  expect_read(env, 0x018, 0, err, "global gap");
  expect_write(env, 0x018, 1, err, "global gap");
  expect_read(env, 0x30000, 0, err, "page 3");
  expect_write(env, 0x30004, 1, err, "page 3");
  if (NUM_CHANNELS == 1) {
    expect_read(env, JDB_CHAN_REG(1, JDB_CTRL), 0, err, "channel 1 page in the small build");
    expect_write(env, JDB_CHAN_REG(1, JDB_SCRATCH), 1, err, "channel 1 page in the small build");
  }
  expect_read(env, chan_addr(0, 0x054), 0, err, "channel page gap");
  expect_read(env, chan_addr(0, JDB_COUNTER(JDB_EV_COUNT)), 0, err, "channel page gap after the counters");
  expect_write(env, chan_addr(0, JDB_MER), 1, err, "write to MER");
  expect_write(env, chan_addr(0, JDB_STATE), 1, err, "write to STATE");
  expect_write(env, chan_addr(0, JDB_TABLE_STATUS), 1, err, "write to TABLE_STATUS");
  expect_read(env, chan_addr(0, 0x0600), 0, err, "shadow gap");

  // Live settings and shadow scalars at reset
  const std::vector<Expect> resets = {
      {JDB_CTRL, JDB_CTRL_RESET_VALUE, "CTRL"},         {JDB_CHAN_RESET, 0, "CHAN_RESET"},
      {JDB_ACQ, JDB_ACQ_RESET_VALUE, "ACQ"},            {JDB_CAND_PREFIX(0), 192, "CAND_PREFIX0"},
      {JDB_CAND_PREFIX(1), 256, "CAND_PREFIX1"},        {JDB_CAND_PREFIX(2), 512, "CAND_PREFIX2"},
      {JDB_CAND_PREFIX(3), 768, "CAND_PREFIX3"},        {JDB_CAND_PREFIX(4), 1024, "CAND_PREFIX4"},
      {JDB_CAND_PREFIX(5), 0, "CAND_PREFIX5"},          {JDB_CAR_GAIN_ACQ, JDB_CAR_GAIN_ACQ_RESET_VALUE, "CAR_GAIN_ACQ"},
      {JDB_CAR_GAIN_TRACK, JDB_CAR_GAIN_TRACK_RESET_VALUE, "CAR_GAIN_TRACK"},
      {JDB_TIM_GAIN_ACQ, JDB_TIM_GAIN_ACQ_RESET_VALUE, "TIM_GAIN_ACQ"},
      {JDB_TIM_GAIN_TRACK, JDB_TIM_GAIN_TRACK_RESET_VALUE, "TIM_GAIN_TRACK"},
      {JDB_GEAR, JDB_GEAR_RESET_VALUE, "GEAR"},
      {JDB_COUPLE_RATIO, 0, "COUPLE_RATIO"},            {JDB_LOCK, JDB_LOCK_RESET_VALUE, "LOCK"},
      {JDB_LOSS, JDB_LOSS_RESET_VALUE, "LOSS"},         {JDB_COMMIT, 0, "COMMIT"},
      {JDB_COMMIT_STATUS, 0, "COMMIT_STATUS"},          {JDB_INT_STATUS, 0, "INT_STATUS"},
      {JDB_INT_ENABLE, 0, "INT_ENABLE"},                {JDB_COUNTER(JDB_EV_LOCK), 0, "LOCK counter"},
      {JDB_MER_THRESHOLD, 0, "MER_THRESHOLD"},          {JDB_MER, 0, "MER"},
      {JDB_COUNTER(JDB_EV_MER_LOW), 0, "MER_LOW counter"},
      {JDB_MODE, 0, "MODE"},                            {JDB_PREFIX, 192, "PREFIX"},
      {JDB_ROLLOFF, 0, "ROLLOFF"},                      {JDB_BACKOFF, 0, "BACKOFF"},
      {JDB_SCALE, 0x1fff, "SCALE"},                     {JDB_CP_COUNT, 0, "CP_COUNT"},
      {JDB_SP_PATTERN, 0x00010080, "SP_PATTERN"},       {JDB_SP_PHASE, 0x00800000, "SP_PHASE"},
      {JDB_PILOT_GAIN, 0x4000, "PILOT_GAIN"},           {JDB_PLC, 0, "PLC"},
      {JDB_CP_LFSR_LENGTH, 0, "CP_LFSR_LENGTH"},        {JDB_EST, 0, "EST"},
      {JDB_EST_AGE_LIMIT, 0, "EST_AGE_LIMIT"},          {JDB_CP_LIST(5), 0, "CP_LIST5"},
      {JDB_EXCL(17), 0, "EXCL17"},                      {JDB_COEF(3), 0, "COEF3"},
  };
  for (const auto& r : resets) expect_read(env, chan_addr(0, r.offset), r.value, ok, std::string(r.name) + " at reset");

  // Reserved bits read 0
  env.write_ok(chan_addr(0, JDB_GEAR), 0xffffffff);
  expect_read(env, chan_addr(0, JDB_GEAR), JDB_GEAR_COUNT_MASK, ok, "GEAR reserved bits");
  env.write_ok(chan_addr(0, JDB_MER_THRESHOLD), 0xffffffff);
  expect_read(env, chan_addr(0, JDB_MER_THRESHOLD), JDB_MER_THRESHOLD_MASK, ok, "MER_THRESHOLD reserved bits");
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 0xffffffff);
  expect_read(env, chan_addr(0, JDB_INT_ENABLE), JDB_EV_MASK, ok, "INT_ENABLE reserved bits");
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 0);
  env.write_ok(chan_addr(0, JDB_PREFIX), 0xffffffff);
  expect_read(env, chan_addr(0, JDB_PREFIX), JDB_PREFIX_MASK, ok, "PREFIX reserved bits");
  env.write_ok(chan_addr(0, JDB_COMMIT), 0x1234);
  expect_read(env, chan_addr(0, JDB_COMMIT), 0x1234, ok, "COMMIT symbol read-back");
  expect_read(env, chan_addr(0, JDB_COMMIT_STATUS), 0, ok, "COMMIT_STATUS after a write without COMMIT");

  // Coefficients sign-extend
  env.write_ok(chan_addr(0, JDB_COEF(40)), 0x3ffff);
  expect_read(env, chan_addr(0, JDB_COEF(40)), 0xffffffff, ok, "COEF sign extension");
  env.write_ok(chan_addr(0, JDB_COEF(41)), 0x1ffff);
  expect_read(env, chan_addr(0, JDB_COEF(41)), 0x1ffff, ok, "COEF positive");

  // CP list reference and exclusion bits from the map's expansion
  TableSet tables = load_tables("dv/tests/cases/link_4k.tables");
  program_shadow(env, 0, tables);
  const std::vector<uint8_t> refs = lfsr_sequence(tables.cp_lfsr, tables.fft_size);
  for (size_t i = 0; i < tables.cp_list.size(); i++) {
    const int k = tables.cp_list[i];
    const uint32_t expected = static_cast<uint32_t>(k) | (refs[k] ? JDB_CP_LIST_REF : 0u) |
                              (tables.is_excluded(k) ? JDB_CP_LIST_EXCLUDED : 0u);
    expect_read(env, chan_addr(0, JDB_CP_LIST(i)), expected, ok, format("CP_LIST%zu (subcarrier %d)", i, k));
  }

  // An excluded pilot shows its excluded bit once the expansion has run again
  const int k = tables.cp_list[3];
  env.write_ok(chan_addr(0, JDB_EXCL(k / 32)), env.read_ok(chan_addr(0, JDB_EXCL(k / 32))) | (1u << (k % 32)));
  wait_tables_idle(env, 0);
  expect_read(env, chan_addr(0, JDB_CP_LIST(3)), static_cast<uint32_t>(k) | (refs[k] ? JDB_CP_LIST_REF : 0u) | JDB_CP_LIST_EXCLUDED, ok,
              "CP_LIST3 after its subcarrier was excluded");

  check_state_resets(env);

  if (!faults.empty()) {
    std::string text = format("%zu register faults", faults.size());
    for (size_t i = 0; i < faults.size() && i < 6; i++) text += "; " + faults[i];
    fail(text);
  }
});

// The STATE checks of register_access on both channels of the large build
Register state_reset_values("state_reset_values", 2, 100000, [](Env& env) {
  faults.clear();
  reset_and_check_id(env);
  check_state_resets(env);
  if (!faults.empty()) {
    std::string text;
    for (const auto& fault : faults) text += (text.empty() ? "" : "; ") + fault;
    fail(text);
  }
});

// A link with every live setting left at its reset value: only the shadow tables are
// written and committed, and CTRL enables the channel
void reset_value_link(Env& env, const LinkSpec& spec, int symbols) {
  reset_and_check_id(env);
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_LOCK);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  program_shadow(env, 0, rig->tables);
  commit(env, 0, 0);
  const std::vector<Expect> live = {
      {JDB_ACQ, JDB_ACQ_RESET_VALUE, "ACQ"},
      {JDB_CAR_GAIN_ACQ, JDB_CAR_GAIN_ACQ_RESET_VALUE, "CAR_GAIN_ACQ"},
      {JDB_CAR_GAIN_TRACK, JDB_CAR_GAIN_TRACK_RESET_VALUE, "CAR_GAIN_TRACK"},
      {JDB_TIM_GAIN_ACQ, JDB_TIM_GAIN_ACQ_RESET_VALUE, "TIM_GAIN_ACQ"},
      {JDB_TIM_GAIN_TRACK, JDB_TIM_GAIN_TRACK_RESET_VALUE, "TIM_GAIN_TRACK"},
      {JDB_GEAR, JDB_GEAR_RESET_VALUE, "GEAR"},
      {JDB_COUPLE_RATIO, 0, "COUPLE_RATIO"},
      {JDB_LOCK, JDB_LOCK_RESET_VALUE, "LOCK"},
      {JDB_LOSS, JDB_LOSS_RESET_VALUE, "LOSS"},
  };
  for (const auto& r : live) {
    const uint32_t value = env.read_ok(chan_addr(0, r.offset));
    if (value != r.value) fail(format("%s reads 0x%08x before enable, reset value 0x%08x", r.name, value, r.value));
  }
  env.write_ok(chan_addr(0, JDB_CTRL), JDB_CTRL_ENABLE | JDB_CTRL_BLIND);
  rig->attach(env, 0);

  check_clean_link(env, *rig, spec, symbols);
}

Register reset_values_4k("reset_values_4k", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  reset_value_link(env, spec, 120);
});

Register reset_values_8k("reset_values_8k", 1, 6000000, [](Env& env) {
  LinkSpec spec;
  spec.fft_size = 8192;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  reset_value_link(env, spec, 80);
});

// Runs until `count` more symbols are checked, reading STATE every 1,024 cycles. The phase
// search runs only in FILL, so SP_PHASE must read 0 until the epoch first reads FILL or TRACK.
void run_watching_phase(Env& env, ChannelRig& rig, int count, const std::string& when, std::vector<std::string>& misses) {
  const size_t target = rig.reports.size() + count;
  const int64_t end = env.cycle() + (rig.tables.sp.period + 24 + count) * rig.symbol_cycles();
  bool filled = false;
  bool missed = false;
  while (rig.reports.size() < target) {
    if (env.cycle() >= end) {
      dump_status(env, rig.ch);
      fail(format("%s: %zu of %d symbols checked [relock]", when.c_str(), rig.reports.size() + count - target, count));
    }
    env.step(1024);
    rig.drain(env);
    const uint32_t value = env.read_ok(chan_addr(rig.ch, JDB_STATE));
    const uint32_t state = jdb_get(value, JDB_STATE_STATE_SHIFT, JDB_STATE_STATE_MASK);
    if (state == JDB_CH_FILL || state == JDB_CH_TRACK) filled = true;
    if (!filled && !missed && jdb_get(value, JDB_STATE_SP_PHASE_SHIFT, JDB_STATE_SP_PHASE_MASK) != 0) {
      misses.push_back(format("STATE %s at cycle %lld %s, before FILL [sp_phase_reset]", describe_state(value).c_str(),
                              static_cast<long long>(env.cycle()), when.c_str()));
      missed = true;
    }
  }
}

// The phase found in an epoch, and how far the transmitter's pattern index of the epoch's
// first output symbol is ahead of it
struct FoundPhase {
  int phase = 0;
  int first_index = 0;
  int lead = 0;
  uint16_t first_symbol = 0;
};

FoundPhase found_phase(Env& env, ChannelRig& rig, size_t first_report, const std::string& when, std::vector<std::string>& misses) {
  const ChannelState state = read_state(env, rig.ch);
  const int period = rig.tables.sp.period;
  const int first_index = rig.tx.symbols()[rig.reports[first_report].tx_symbol].pattern_index;
  FoundPhase found;
  found.phase = state.sp_phase;
  found.first_index = first_index;
  found.lead = ((first_index - state.sp_phase) % period + period) % period;
  found.first_symbol = rig.reports[first_report].symbol;
  note(format("%s: SP_PHASE %d, pattern index %d at the first output symbol %u, epoch %d", when.c_str(), state.sp_phase,
              first_index, found.first_symbol, state.epoch));
  if (state.state != static_cast<int>(JDB_CH_TRACK) || state.sp_phase >= period) {
    misses.push_back(format("state %d and SP_PHASE %d %s, expected TRACK and a phase below %d [sp_phase_found]", state.state,
                            state.sp_phase, when.c_str(), period));
  }
  return found;
}

// A tracking channel reset by register, then by port, then the global reset: STATE at each
// release, SP_PHASE 0 until the next FILL, and the phase found again after each re-lock
Register state_after_resets("state_after_resets", 1, 2500000, [](Env& env) {
  std::vector<std::string> misses;
  reset_and_check_id(env);
  std::string fault = check_state_after_reset(env, 0, 1, "after the first global reset", "state_global_reset");
  if (!fault.empty()) misses.push_back(fault);

  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  run_watching_phase(env, *rig, 8, "after the first global reset", misses);
  const FoundPhase first = found_phase(env, *rig, 0, "first lock", misses);

  // Register reset, then port reset, each at a random point of a symbol
  for (int pass = 0; pass < 2; pass++) {
    const bool by_port = pass == 1;
    const char* how = by_port ? "port" : "register";
    env.step(env.rng().range(0, static_cast<int>(rig->symbol_cycles())));
    const int epoch = read_state(env, 0).epoch;
    if (by_port) {
      pulse_channel_reset_port(env, 0, 40);
    } else {
      env.write_ok(chan_addr(0, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
      env.step(40);
      env.write_ok(chan_addr(0, JDB_CHAN_RESET), 0);
    }
    fault = check_state_after_reset(env, 0, epoch + 1, format("after a %s channel reset while tracking", how), "state_channel_reset");
    if (!fault.empty()) misses.push_back(fault);

    rig->drain(env);
    rig->checker.restart();
    const size_t first_report = rig->reports.size();
    run_watching_phase(env, *rig, 8, format("after the %s channel reset", how), misses);
    const FoundPhase again = found_phase(env, *rig, first_report, format("re-lock after the %s channel reset", how), misses);

    // Symbol numbers start from 0 in every epoch. An epoch that outputs from the same number
    // as the first lock has acquired and filled the same way, which finds the phase on the same
    // symbol number, so SP_PHASE keeps its lead to the transmitter's pattern. The specification
    // does not name that symbol, so the first lock's value is only checked for its range.
    if (again.first_symbol != first.first_symbol) {
      note(format("first output symbol %u after the %s channel reset against %u at the first lock: phase not compared", again.first_symbol,
                  how, first.first_symbol));
    } else if (again.lead != first.lead) {
      const int period = rig->tables.sp.period;
      misses.push_back(format("SP_PHASE %d after the %s channel reset, expected %d from the transmitter's pattern [sp_phase_found]",
                              again.phase, how, ((again.first_index - first.lead) % period + period) % period));
    }
  }

  // Global reset while tracking
  env.source[0].enabled = false;
  rig->drain(env);
  reset_and_check_id(env);
  fault = check_state_after_reset(env, 0, 1, "after a global reset while tracking", "state_global_reset");
  if (!fault.empty()) misses.push_back(fault);

  if (!misses.empty()) {
    std::string text;
    for (const auto& miss : misses) text += (text.empty() ? "" : "; ") + miss;
    fail(text);
  }
});

}  // namespace
}  // namespace jdb
