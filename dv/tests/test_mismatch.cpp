// Blind search that finds a prefix the bank does not hold, then locks after a commit
#include <cmath>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

constexpr int BANK_PREFIX = 192;
constexpr int SENT_PREFIX = 256;
// Angle error that the acquisition unit test allows, in 2^-16 subcarrier
constexpr int ANGLE_TOLERANCE = 400;

struct Found {
  int state = 0;
  uint32_t result = 0;
  int angle = 0;
  int32_t nco = 0;
  uint32_t corrections = 0;
};

int cfo_angle(Env& env) {
  const uint32_t word = env.read_ok(chan_addr(0, JDB_ACQ_CFO));
  return static_cast<int16_t>(jdb_get(word, JDB_ACQ_CFO_ANGLE_SHIFT, JDB_ACQ_CFO_ANGLE_MASK));
}

int32_t nco_freq(Env& env) { return static_cast<int32_t>(env.read_ok(chan_addr(0, JDB_NCO_FREQ))); }

std::string describe_result(uint32_t result) {
  const uint32_t prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  return format("%dK/%u", (result & JDB_ACQ_RESULT_MODE) ? 8 : 4, prefix);
}

// A miss ends with its check name, and the runner splits misses at "; "
std::string named(std::string text, const char* check) {
  for (size_t at = text.find("; "); at != std::string::npos; at = text.find("; ", at)) text.replace(at, 2, ", ");
  return text + " [" + check + "]";
}

void report(const std::vector<std::string>& misses) {
  if (misses.empty()) return;
  std::string text;
  for (const auto& miss : misses) text += (text.empty() ? "" : "; ") + miss;
  fail(text);
}

// Firmware's handler: the interrupt, then INT_STATUS, the counter and the result, then the clear
void take_mismatch(Env& env, ChannelRig& rig, uint32_t count, std::vector<std::string>& misses) {
  const int64_t limit = env.cycle() + 12 * rig.symbol_cycles();
  while (!env.dut().top.o_irq) {
    if (env.cycle() > limit) {
      dump_status(env, 0);
      misses.push_back(format("no MODE_MISMATCH interrupt for event %u within 12 symbols [mismatch]", count));
      report(misses);
    }
    env.step(64);
  }
  const int64_t irq_cycle = env.cycle();
  const uint32_t status = env.read_ok(chan_addr(0, JDB_INT_STATUS));
  const uint32_t counted = read_counter(env, 0, JDB_EV_MODE_MISMATCH);
  const ChannelState state = read_state(env, 0);
  const uint32_t result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
  const int angle = cfo_angle(env);
  const int32_t nco = nco_freq(env);
  env.write_ok(chan_addr(0, JDB_INT_STATUS), 1u << JDB_EV_MODE_MISMATCH);

  note(format("mismatch %u: o_irq at cycle %lld (%.2f symbols after the first sample), INT_STATUS 0x%03x, MODE_MISMATCH %u, "
              "state %d, ACQ_RESULT %s, ACQ_CFO angle %d, NCO_FREQ %d",
              count, static_cast<long long>(irq_cycle),
              static_cast<double>(irq_cycle - rig.first_sample_cycle) / rig.symbol_cycles(), status, counted, state.state,
              describe_result(result).c_str(), angle, nco));
  if (!(status & (1u << JDB_EV_MODE_MISMATCH)) || counted != count) {
    misses.push_back(format("interrupt %u with INT_STATUS 0x%03x and MODE_MISMATCH %u [mismatch]", count, status, counted));
  }
  if (state.state != static_cast<int>(JDB_CH_SEARCH)) {
    misses.push_back(format("state %d after mismatch %u, the search must go on [mismatch]", state.state, count));
  }
}

// The commit of the bring-up is still pending, because a commit made in SEARCH waits for the
// first windowed symbol, and it keeps the shadow locked. Firmware cancels it before it writes
// the new tables, and commits them for symbol 0.
int64_t commit_in_search(Env& env, const TableSet& tables, const LiveSettings& live) {
  cancel(env, 0);
  const uint32_t status = commit_status(env, 0);
  if (status & (JDB_COMMIT_STATUS_PENDING | JDB_COMMIT_STATUS_SHADOW_LOCKED)) {
    fail(format("COMMIT_STATUS 0x%x after the cancel in SEARCH, the shadow cannot be written [commit]", status));
  }
  program_shadow(env, 0, tables);
  program_live(env, 0, live);
  const int64_t cycle = env.cycle();
  commit(env, 0, 0);
  return cycle;
}

// The first read of the state outside SEARCH, before pilot lock can move the NCO
Found wait_found(Env& env, ChannelRig& rig, int64_t limit) {
  while (true) {
    const ChannelState state = read_state(env, 0);
    if (state.state != static_cast<int>(JDB_CH_SEARCH)) {
      Found found;
      found.state = state.state;
      found.result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
      found.angle = cfo_angle(env);
      found.nco = nco_freq(env);
      found.corrections = read_counter(env, 0, JDB_EV_INT_CORRECTION);
      return found;
    }
    if (env.cycle() > limit) {
      dump_status(env, 0);
      fail(format("still in SEARCH %d symbols after the commit [first_output]", rig.tables.sp.period + 16));
    }
    env.step(256);
    rig.drain(env);
  }
}

void mismatch_then_lock(Env& env, uint32_t mismatches) {
  reset_and_check_id(env);
  LinkSpec spec;
  spec.prefix = SENT_PREFIX;
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));
  const int period = rig->tables.sp.period;
  const int fft_size = rig->tables.fft_size;
  TableSet bank = rig->tables;
  bank.prefix = BANK_PREFIX;
  std::vector<std::string> misses;

  // Bank for the 192 prefix, blind search, mismatch interrupt
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_MODE_MISMATCH);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  bring_up(env, 0, bank, link_live_settings(fft_size, BANK_PREFIX));
  rig->attach(env, 0);

  for (uint32_t count = 1; count <= mismatches; count++) take_mismatch(env, *rig, count, misses);

  // New prefix during search
  const int64_t reaction_start = env.cycle();
  const int64_t commit_cycle = commit_in_search(env, rig->tables, link_live_settings(fft_size, SENT_PREFIX));
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_LOCK);
  const uint32_t counted_at_commit = read_counter(env, 0, JDB_EV_MODE_MISMATCH);
  note(format("commit written at cycle %lld, %lld cycles after the last interrupt was handled, MODE_MISMATCH %u",
              static_cast<long long>(commit_cycle), static_cast<long long>(commit_cycle - reaction_start),
              counted_at_commit));
  if (counted_at_commit != mismatches) {
    misses.push_back(format("MODE_MISMATCH %u once the commit was written, %u expected [mismatch_count]", counted_at_commit, mismatches));
  }

  // The acquisition measures behind the derotator, and the matching find sets the NCO to what
  // it measured, so both must read the true offset until pilot lock moves the NCO. A find that
  // left the NCO at its own estimate would make the next one measure only the residual.
  const int64_t limit = commit_cycle + (period + 16) * rig->symbol_cycles();
  const Found found = wait_found(env, *rig, limit);
  const double true_angle = spec.cfo * 65536.0;
  const double true_nco = spec.cfo * 4294967296.0 / fft_size;
  const double nco_tolerance = ANGLE_TOLERANCE * 65536.0 / fft_size;
  note(format("left SEARCH for state %d: ACQ_RESULT %s, ACQ_CFO angle %d (true %.0f), NCO_FREQ %d (true %.0f), "
              "%u integer corrections",
              found.state, describe_result(found.result).c_str(), found.angle, true_angle, found.nco, true_nco,
              found.corrections));
  if (std::fabs(found.angle - true_angle) > ANGLE_TOLERANCE) {
    misses.push_back(format("ACQ_CFO angle %d of 2^16 at the matching find, the offset is %.0f [acq_cfo]", found.angle, true_angle));
  }
  if (found.corrections != 0 || found.state > static_cast<int>(JDB_CH_PILOT_LOCK)) {
    misses.push_back(format("state %d with %u integer corrections at the first read after SEARCH [nco]", found.state,
                            found.corrections));
  } else if (std::fabs(found.nco - true_nco) > nco_tolerance) {
    misses.push_back(format("NCO_FREQ %d at the matching find, the offset needs %.0f [nco]", found.nco, true_nco));
  }

  // Every output symbol against the model
  const int symbols = period + 40;
  try {
    run_symbols(env, *rig, symbols, period + 16 + symbols + 8);
  } catch (const TestFailure& failure) {
    misses.push_back(named(failure.what(), "symbols"));
    report(misses);
  }

  // We count the first-output limit from the commit write. Before it no find can match the
  // bank, so that time is the firmware's reaction. The search that ends in the lock has at
  // least begun by then, so the channel is no worse off than one that enters SEARCH with
  // the right bank, which is the case the limit describes.
  const double from_commit = static_cast<double>(rig->first_output_cycle - commit_cycle) / rig->symbol_cycles();
  note(format("first output %.2f symbols after the commit (limit %d), %.2f after the first sample", from_commit,
              period + 16, acquisition_symbols(*rig)));
  if (from_commit > period + 16) {
    misses.push_back(format("first output %.2f symbols after the commit, limit %d [first_output]", from_commit, period + 16));
  }

  std::string course;
  for (size_t from = 0; from + period <= rig->reports.size(); from += period) {
    const std::vector<SymbolReport> span(rig->reports.begin() + from, rig->reports.begin() + from + period);
    const MerSummary part = summarize(span, 0);
    course += format(" %.2f/%.2f", part.dut_db, part.ideal_db);
  }
  note("MER against the ideal receiver by pattern period of output (dB):" + course);
  const MerSummary mer = summarize(rig->reports, period);
  note(format("MER %.2f dB, ideal %.2f dB over %d symbols from symbol %d of the output; NCO_FREQ %d at the end", mer.dut_db,
              mer.ideal_db, mer.symbols, period, nco_freq(env)));
  if (mer.symbols == 0 || mer.dut_db < mer.ideal_db - 0.5) {
    misses.push_back(format("MER %.2f dB against the ideal receiver's %.2f dB [mer]", mer.dut_db, mer.ideal_db));
  }

  // Result, lock and interrupt
  const uint32_t result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  if (found_prefix != static_cast<uint32_t>(SENT_PREFIX) || (result & JDB_ACQ_RESULT_MODE)) {
    misses.push_back(format("ACQ_RESULT %s, expected 4K/%d [acq_result]", describe_result(result).c_str(), SENT_PREFIX));
  }
  const ChannelState state = read_state(env, 0);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  const bool lock_irq = (env.read_ok(JDB_IRQ_STATUS) & 1u) && env.dut().top.o_irq;
  if (state.state != static_cast<int>(JDB_CH_TRACK) || locks != 1 || losses != 0 || !lock_irq) {
    misses.push_back(format("state %d, LOCK %u, LOSS_OF_LOCK %u, lock interrupt %s [lock]", state.state, locks, losses,
                            lock_irq ? "raised" : "missing"));
  }
  const uint32_t counted = read_counter(env, 0, JDB_EV_MODE_MISMATCH);
  if (counted != mismatches) misses.push_back(format("MODE_MISMATCH %u at the end [mismatch_count]", counted));

  // A commit pending in SEARCH applies late at the first windowed symbol
  const uint32_t status = commit_status(env, 0);
  const uint32_t late = read_counter(env, 0, JDB_EV_LATE_COMMIT);
  const uint32_t wanted = JDB_COMMIT_STATUS_APPLIED | JDB_COMMIT_STATUS_LATE | JDB_COMMIT_STATUS_ACTIVE_BANK;
  if (status != wanted || late != 1) misses.push_back(format("COMMIT_STATUS 0x%x, LATE_COMMIT %u [commit]", status, late));

  // Clean stream
  const uint32_t cuts = read_counter(env, 0, JDB_EV_FRAME_CUT);
  const uint32_t window_drops = read_counter(env, 0, JDB_EV_WINDOW_DROP);
  const uint32_t collisions = read_counter(env, 0, JDB_EV_BANK_COLLISION);
  const uint32_t saturations = read_counter(env, 0, JDB_EV_FFT_SATURATION);
  const int64_t gaps = symbol_gaps(*rig, 0);
  note(format("ACQ_FOUND %u, INT_CORRECTION %u, cuts %u, window drops %u, collisions %u, saturations %u, symbols missing %lld",
              read_counter(env, 0, JDB_EV_ACQ_FOUND), read_counter(env, 0, JDB_EV_INT_CORRECTION), cuts, window_drops,
              collisions, saturations, static_cast<long long>(gaps)));
  if (cuts || window_drops || collisions || saturations || gaps || env.source[0].dropped) {
    misses.push_back(format("cuts %u, window drops %u, collisions %u, saturations %u, %lld symbols missing, %lld samples refused "
                            "[stream]",
                            cuts, window_drops, collisions, saturations, static_cast<long long>(gaps),
                            static_cast<long long>(env.source[0].dropped)));
  }
  report(misses);
}

// A failure thrown by a shared helper carries no check name, so it gets one here
void named_run(Env& env, uint32_t mismatches) {
  try {
    mismatch_then_lock(env, mismatches);
  } catch (const TestFailure& failure) {
    const std::string text = failure.what();
    if (!text.empty() && text.back() == ']') throw;
    fail(named(text, "flow"));
  }
}

// A fault that depends on the parity of the finds shows in only one of the two
Register mismatch_then_lock_once("mismatch_then_lock", 1, 3000000, [](Env& env) { named_run(env, 1); });
Register mismatch_then_lock_twice("mismatch_twice_then_lock", 1, 3000000, [](Env& env) { named_run(env, 2); });

}  // namespace
}  // namespace jdb
