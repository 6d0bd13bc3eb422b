// Symbols already in pass 2 when the channel returns to SEARCH
#include <algorithm>
#include <vector>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Pattern spacing and period 4, so that a mistyped scattered pilot shows on every fourth subcarrier
TableSet pattern_4_tables(const LinkSpec& spec) {
  TableSet tables = link_tables(spec);
  tables.sp.spacing = 4;
  tables.sp.shift = 1;
  tables.sp.offset = 0;
  tables.sp.period = 4;
  return tables;
}

std::unique_ptr<ChannelRig> tracking_link(Env& env, uint64_t seed) {
  reset_and_check_id(env);
  LinkSpec spec;
  const TableSet tables = pattern_4_tables(spec);
  auto rig = start_link(env, 0, "ch0", spec, seed, &tables);
  run_symbols(env, *rig, 4, rig->tables.sp.period + 24);
  return rig;
}

// Runs until the counter of `event` moves, checking every symbol that comes out
void run_until_event(Env& env, ChannelRig& rig, int event, int symbols, const std::string& what) {
  const uint32_t start = read_counter(env, rig.ch, event);
  const int64_t limit = env.cycle() + symbols * rig.symbol_cycles();
  while (read_counter(env, rig.ch, event) == start) {
    if (env.cycle() > limit) fail(format("no %s within %d symbols", what.c_str(), symbols));
    run_all(env, {&rig}, 512);
  }
}

// Lets every symbol still in flight at the return to SEARCH come out and be checked
int64_t drain_old_symbols(Env& env, ChannelRig& rig) {
  run_all(env, {&rig}, 4 * rig.symbol_cycles());
  if (!env.monitor[rig.ch].partial.beats.empty()) {
    fail(format("symbol %u left open after the return to SEARCH", env.monitor[rig.ch].partial.beats.front().user));
  }
  return rig.checker.last_symbol();
}

// A commit that changes the prefix, S = `ahead` symbols after the last output symbol
void prefix_switch(Env& env, uint64_t seed, int ahead, bool relock) {
  auto rig = tracking_link(env, seed);
  TableSet changed = rig->tables;
  changed.prefix = 256;
  program_shadow(env, 0, changed);
  rig->drain(env);
  const int64_t at = rig->checker.last_symbol() + ahead;
  schedule_change(*rig, at, changed);
  commit(env, 0, static_cast<uint16_t>(at));
  note(format("commit to the 256 prefix at symbol %lld", static_cast<long long>(at)));

  run_until_event(env, *rig, JDB_EV_LOSS_OF_LOCK, ahead + 8, "loss of lock after the commit");
  const size_t before_return = rig->reports.size();
  const int64_t last_old = drain_old_symbols(env, *rig);
  note(format("last old symbol %lld, %zu symbols checked", static_cast<long long>(last_old), rig->reports.size()));
  if (last_old >= at) fail(format("symbol %lld at or after the switch came out before the re-lock", static_cast<long long>(last_old)));

  // Symbols whose pass 2 must have started in TRACK. The return comes no earlier than the end
  // of the window of S - 1, and a symbol's pass 2 starts no later than its first beat, which
  // comes at least one cycle a beat before its last. The delay from a window's end to the
  // last beat is taken from the symbols before the switch.
  auto window_end = [&](int64_t number) {
    const TxSymbol& sent = rig->tx.symbols().at(number + rig->checker.tx_offset());
    const double end = sent.start + sent.prefix - rig->tables.backoff + sent.fft_size;
    return rig->first_sample_cycle + rig->channel.rx_index_at(end);
  };
  std::vector<double> delays;
  for (size_t i = 0; i < before_return; i++) delays.push_back(rig->reports[i].end_cycle - window_end(rig->reports[i].symbol));
  std::sort(delays.begin(), delays.end());
  const double delay = delays[delays.size() / 2];
  const double return_cycle = window_end(at - 1);
  int64_t must = -1;
  for (int64_t m = at - 1; m >= 0 && must < 0; m--) {
    if (window_end(m) + delay - (rig->tables.active_count() - 1) < return_cycle - 64) must = m;
  }
  note(format("window end to last beat %.0f cycles; pass 2 started before the end of the window of S - 1 for symbols to "
              "%lld", delay, static_cast<long long>(must)));
  if (last_old < must) {
    fail(format("symbol %lld started its pass 2 in TRACK and was not output (last old symbol %lld)",
                static_cast<long long>(must), static_cast<long long>(last_old)));
  }
  check_no_drops(env, 0);
  if (!relock) return;

  rig->checker.resync();
  run_symbols(env, *rig, 4, 2 * rig->tables.sp.period + 24 + 16);
  if (rig->checker.last_symbol() < at) fail("no symbol after the switch was checked");
}

enum class Return { Disable, Fade };

// Returns to SEARCH `delay` cycles after the last beat of an output symbol, checks every
// symbol that still comes out, then brings the link back. A fade keeps the types and framing
// checked but not the values, because the symbols caught by it carry noise.
std::string return_at(Env& env, ChannelRig& rig, Return how, int64_t delay) {
  const std::string name = how == Return::Disable ? "ENABLE = 0" : "loss of lock";
  std::string fault;
  const uint32_t ctrl = env.read_ok(chan_addr(0, JDB_CTRL));
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  try {
    const size_t before = rig.reports.size();
    while (rig.reports.size() == before) run_all(env, {&rig}, 64);
    const int64_t target = rig.reports.back().end_cycle + delay;
    if (env.cycle() < target) env.step(target - env.cycle());

    const int64_t last_before = rig.checker.last_symbol();
    if (how == Return::Disable) {
      env.write_ok(chan_addr(0, JDB_CTRL), ctrl & ~JDB_CTRL_ENABLE);
    } else {
      rig.checker.min_symbol_mer_db = -99.0;
      rig.channel.set_muted(true);
      run_until_event(env, rig, JDB_EV_LOSS_OF_LOCK, 40, "loss of lock in the fade");
      rig.channel.set_muted(false);
    }
    drain_old_symbols(env, rig);
    note(format("%s %lld cycles after the last beat of symbol %lld: symbols to %lld came out", name.c_str(),
                static_cast<long long>(delay), static_cast<long long>(last_before),
                static_cast<long long>(rig.checker.last_symbol())));
  } catch (const TestFailure& failure) {
    fault = format("%s %lld cycles after a last beat: %s", name.c_str(), static_cast<long long>(delay), failure.what());
    note(fault);
    env.monitor[0].symbols.clear();
    if (how == Return::Fade) {
      const int64_t limit = env.cycle() + 40 * rig.symbol_cycles();
      while (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK) == losses && env.cycle() < limit) env.step(512);
      rig.channel.set_muted(false);
    }

    // The rest of the old symbols go unchecked, so one miss is reported once
    for (int i = 0; i < 4; i++) {
      env.step(rig.symbol_cycles());
      env.monitor[0].symbols.clear();
    }
    env.monitor[0].partial = OutSymbol();
  }

  rig.checker.min_symbol_mer_db = 20.0;
  if (how == Return::Disable) env.write_ok(chan_addr(0, JDB_CTRL), ctrl);
  rig.checker.resync();
  run_symbols(env, rig, 2, rig.tables.sp.period + 40);
  return fault;
}

void return_sweep(Env& env, Return how, const std::vector<int64_t>& delays, const std::string& link) {
  auto rig = tracking_link(env, seed_from_name(link));
  std::string faults;
  int failed = 0;
  for (int64_t delay : delays) {
    const std::string fault = return_at(env, *rig, how, delay);
    if (fault.empty()) continue;
    failed++;
    faults += (faults.empty() ? " " : "; ") + fault + " [pass2_output]";
  }
  check_no_drops(env, 0);
  if (failed) fail(format("%d of %zu returns to SEARCH:%s", failed, delays.size(), faults.c_str()));
}

// Delays spread over one 4K symbol period at the 192 prefix, 8,576 cycles
std::vector<int64_t> spread_delays(int count) {
  std::vector<int64_t> delays;
  for (int i = 0; i < count; i++) delays.push_back(i * 8576 / count);
  return delays;
}

Register search_return_disable_sweep("search_return_disable_sweep", 1, 12000000, [](Env& env) {
  return_sweep(env, Return::Disable, spread_delays(24), "search_return_disable_sweep");
}, Set::Long);
Register search_return_fade_sweep("search_return_fade_sweep", 1, 16000000, [](Env& env) {
  return_sweep(env, Return::Fade, spread_delays(24), "search_return_fade_sweep");
}, Set::Long);

// The sweeps' links and bench seeds at set delays. ENABLE = 0 at 3,930 cycles after a last
// beat falls in the pass 2 of the next symbol. A fade's return comes at a fixed point of the
// pipeline, so one delay covers it.
void return_cases(Env& env, Return how, const std::vector<int64_t>& delays, const std::string& sweep) {
  const std::string fault = run_on_new_model(env, 1, seed_from_name(sweep), [&](Env& local) { return_sweep(local, how, delays, sweep); });
  if (!fault.empty()) fail(fault + " [pass2_output]");
}

Register search_return_disable("search_return_disable", 1, 1000, [](Env& env) {
  return_cases(env, Return::Disable, {3930, 4100}, "search_return_disable_sweep");
});
Register search_return_fade("search_return_fade", 1, 1000, [](Env& env) {
  return_cases(env, Return::Fade, {3930}, "search_return_fade_sweep");
});

// The bench's AXI4-Lite timing moves the return to SEARCH within the pass 2 of symbol S - 2,
// so every case runs with the bench seed that the failing cases were found with
constexpr uint64_t SWITCH_BENCH_SEED = 0x88abc57c30c4ef4eull;

// Prefix switches on new models, one per link seed, each checked to the end
void switch_seeds(Env& env, const std::vector<uint64_t>& seeds, bool relock) {
  std::string faults;
  int failed = 0;
  for (size_t i = 0; i < seeds.size(); i++) {
    const std::string fault = run_on_new_model(env, static_cast<int>(i) + 1, SWITCH_BENCH_SEED, [&](Env& local) {
      note(format("prefix switch, seed %llu", static_cast<unsigned long long>(seeds[i])));
      prefix_switch(local, seeds[i], 8, relock);
    });
    if (fault.empty()) continue;
    failed++;
    faults += format("%s seed %llu: %s [pass2_output]", faults.empty() ? "" : ";", static_cast<unsigned long long>(seeds[i]),
                     fault.c_str());
  }
  if (failed) fail(format("%d of %zu prefix switches:%s", failed, seeds.size(), faults.c_str()));
}

std::vector<uint64_t> seed_range(uint64_t first, int count) {
  std::vector<uint64_t> seeds;
  for (int i = 0; i < count; i++) seeds.push_back(first + i);
  return seeds;
}

// Link seeds 2 and 37 put the return to SEARCH in the pass 2 of symbol S - 2
Register search_return_switch("search_return_switch", 1, 1000, [](Env& env) { switch_seeds(env, {37, 1}, false); });
Register search_return_switch_relock("search_return_switch_relock", 1, 1000, [](Env& env) { switch_seeds(env, {2}, true); });
Register search_return_switch_sweep("search_return_switch_sweep", 1, 1000,
                                    [](Env& env) { switch_seeds(env, seed_range(1, 36), false); }, Set::Long);

}  // namespace
}  // namespace jdb
