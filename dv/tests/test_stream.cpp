// Output stream under backpressure
#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

struct Drops {
  uint32_t window = 0;
  uint32_t collision = 0;
  uint32_t cut = 0;
  uint32_t total() const { return window + collision + cut; }
};

Drops read_drops(Env& env, int ch) {
  Drops drops;
  drops.window = read_counter(env, ch, JDB_EV_WINDOW_DROP);
  drops.collision = read_counter(env, ch, JDB_EV_BANK_COLLISION);
  drops.cut = read_counter(env, ch, JDB_EV_FRAME_CUT);
  return drops;
}

std::string drop_text(const Drops& drops) {
  return format("%u (WINDOW_DROP %u, BANK_COLLISION %u, FRAME_CUT %u)", drops.total(), drops.window, drops.collision,
                drops.cut);
}

struct Run {
  uint16_t from = 0;
  uint16_t to = 0;
  int64_t size() const { return static_cast<uint16_t>(to - from) + 1; }
};

// Runs of symbol numbers missing between checked symbols first to end - 1
std::vector<Run> missing_runs(const ChannelRig& rig, size_t first, size_t end) {
  std::vector<Run> runs;
  for (size_t i = first + 1; i < end; i++) {
    const uint16_t before = rig.reports[i - 1].symbol;
    const uint16_t after = rig.reports[i].symbol;
    if (static_cast<uint16_t>(after - before) > 1) {
      runs.push_back(Run{static_cast<uint16_t>(before + 1), static_cast<uint16_t>(after - 1)});
    }
  }
  return runs;
}

int64_t missing_count(const std::vector<Run>& runs) {
  int64_t count = 0;
  for (const auto& run : runs) count += run.size();
  return count;
}

std::string run_text(const std::vector<Run>& runs) {
  if (runs.empty()) return "none";
  std::string text;
  for (const auto& run : runs) {
    if (!text.empty()) text += ", ";
    text += run.from == run.to ? format("%u", run.from) : format("%u to %u", run.from, run.to);
  }
  return text;
}

// Drop counters polled through the long stall, and the cycle at which each probed window
// was first seen
struct DropPoll {
  int64_t cycle = 0;
  uint32_t counted = 0;
};

struct SeenWindow {
  uint16_t symbol = 0;
  int64_t cycle = 0;
};

void poll_stall(Env& env, ChannelRig& rig, int64_t until, const Drops& base, size_t& probed,
                std::vector<DropPoll>& polls, std::vector<SeenWindow>& seen) {
  const int64_t interval = rig.symbol_cycles() / 4;
  while (env.cycle() < until) {
    env.step(std::min(interval, until - env.cycle()));
    rig.drain(env);
    const Drops now = read_drops(env, 0);
    polls.push_back(DropPoll{env.cycle(), (now.window - base.window) + (now.collision - base.collision)});
    const auto& windows = probe_windows(0);
    for (; probed < windows.size(); probed++) seen.push_back(SeenWindow{windows[probed].symbol, env.cycle()});
  }
}

// Both tests run the same link and stalls. The second checks each symbol that the long
// stall drops against the drop counters as they were polled.
void backpressure_run(Env& env, bool per_symbol) {
  reset_and_check_id(env);
  LinkSpec spec;
  // The stalls outlast the default age limit, which would age every estimate out as
  // specified; aging itself is covered by the estimator's unit test
  TableSet tables = link_tables(spec);
  tables.est_age_limit = 64;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name("axis_backpressure"), &tables);
  const int period = rig->tables.sp.period;
  run_symbols(env, *rig, 4, period + 24);

  // Random TREADY with occasional stalls of up to two symbols
  ReadyPolicy& policy = env.monitor[0].policy;
  policy.probability = 0.6;
  policy.stall_chance = 2e-5;
  policy.stall_min = 1000;
  policy.stall_max = 20000;
  run_symbols(env, *rig, 24, 120);

  // TREADY high until every symbol dropped so far shows as a gap
  policy = ReadyPolicy();
  run_symbols(env, *rig, 4, 16);
  const size_t random_end = rig->reports.size();
  const Drops at_stall = read_drops(env, 0);
  const std::vector<Run> random_runs = missing_runs(*rig, 0, random_end);
  note(format("random TREADY: symbols missing %s, drops counted %s", run_text(random_runs).c_str(), drop_text(at_stall).c_str()));
  if (missing_count(random_runs) != at_stall.window + at_stall.collision || at_stall.cut) {
    fail(format("random TREADY left symbols %s missing but counted drops %s", run_text(random_runs).c_str(),
                drop_text(at_stall).c_str()));
  }

  // One stall of 24 symbols, so that the banks fill and whole symbols are dropped
  const uint16_t last_before = rig->reports.back().symbol;
  policy.stall_until = env.cycle() + 24 * rig->symbol_cycles();
  size_t probed = probe_windows(0).size();
  std::vector<DropPoll> polls;
  std::vector<SeenWindow> seen;
  if (per_symbol) {
    poll_stall(env, *rig, policy.stall_until, at_stall, probed, polls, seen);
  } else {
    env.step(24 * rig->symbol_cycles());
  }
  const int64_t stall_end = rig->channel.produced() - 1;
  rig->drain(env);

  // Polling runs on until the symbols windowed in the stall have left the banks
  if (per_symbol) poll_stall(env, *rig, env.cycle() + 12 * rig->symbol_cycles(), at_stall, probed, polls, seen);
  run_symbols(env, *rig, 16, 60);
  const Drops after_stall = read_drops(env, 0);
  const std::vector<Run> stall_runs = missing_runs(*rig, random_end - 1, rig->reports.size());
  Drops stall;
  stall.window = after_stall.window - at_stall.window;
  stall.collision = after_stall.collision - at_stall.collision;
  stall.cut = after_stall.cut - at_stall.cut;
  const int64_t end_sent = rig->tx.symbol_at(rig->channel.position(stall_end));
  note(format("24-symbol stall after symbol %u, ended in sent symbol %lld (symbol %lld): symbols missing %s, drops counted %s",
              last_before, static_cast<long long>(end_sent), static_cast<long long>(end_sent - rig->checker.tx_offset()),
              run_text(stall_runs).c_str(), drop_text(stall).c_str()));
  if (stall_runs.empty()) fail("a 24-symbol stall dropped no symbol, so the stall never reached the window");

  // The symbols already windowed when the stall began are kept
  const uint16_t first_dropped = stall_runs.front().from;
  if (first_dropped == static_cast<uint16_t>(last_before + 1)) {
    fail(format("the stall dropped symbols from %u on, so none was kept in the banks through it", first_dropped));
  }
  if (missing_count(stall_runs) != stall.window + stall.collision || stall.cut) {
    fail(format("the stall left symbols %s missing but counted drops %s", run_text(stall_runs).c_str(), drop_text(stall).c_str()));
  }

  const int64_t gaps = symbol_gaps(*rig, 0);
  const uint32_t drops = dropped_symbols(env, 0);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  note(format("symbols %zu, gaps %lld, dropped %u, stability checks %lld", rig->reports.size(),
              static_cast<long long>(gaps), drops, static_cast<long long>(env.monitor[0].stable_checks)));
  if (env.monitor[0].stable_checks == 0) fail("TREADY never held a beat, so the stall rule went unchecked");
  if (gaps != drops) fail(format("%lld symbol numbers missing from the stream but %u drops counted", static_cast<long long>(gaps), drops));
  if (losses) fail(format("backpressure cost lock %u times", losses));
  check_no_drops(env, 0);
  if (!per_symbol) return;

  // Each dropped symbol is counted once, in BANK_COLLISION or WINDOW_DROP, after its window
  // and within DROP_LAG symbol periods of it. We match the k-th dropped symbol to the poll at
  // which the count first reached k. A symbol dropped for want of input buffer room has no
  // probed window, so we place its window whole symbol periods from the nearest probed one.
  constexpr double DROP_LAG = 6.0;
  const int64_t interval = rig->symbol_cycles() / 4;
  std::vector<uint16_t> dropped;
  for (const auto& run : stall_runs) {
    for (int64_t i = 0; i < run.size(); i++) dropped.push_back(static_cast<uint16_t>(run.from + i));
  }
  if (polls.empty() || polls.back().counted != dropped.size()) {
    fail(format("the stall dropped %zu symbols but the polled count ended at %u", dropped.size(),
                polls.empty() ? 0u : polls.back().counted));
  }
  size_t poll = 0;
  double earliest_lag = DROP_LAG, latest_lag = -DROP_LAG;
  for (size_t k = 0; k < dropped.size(); k++) {
    const uint16_t symbol = dropped[k];
    const SeenWindow* anchor = nullptr;
    for (const auto& window : seen) {
      if (anchor == nullptr || static_cast<int16_t>(window.symbol - symbol) <= 0) anchor = &window;
    }
    if (anchor == nullptr) fail("no window was probed during the stall");
    const int64_t window_cycle = anchor->cycle + static_cast<int16_t>(symbol - anchor->symbol) * rig->symbol_cycles();

    while (poll < polls.size() && polls[poll].counted <= k) poll++;
    if (poll == polls.size()) fail(format("dropped symbol %u was never counted", symbol));
    const int64_t counted_cycle = polls[poll].cycle;
    if (counted_cycle + interval < window_cycle) {
      fail(format("the drop count reached %zu at cycle %lld, before dropped symbol %u was windowed at cycle %lld, so "
                  "more drops were counted than dropped symbols had been windowed",
                  k + 1, static_cast<long long>(counted_cycle), symbol, static_cast<long long>(window_cycle)));
    }
    const double lag = static_cast<double>(counted_cycle - window_cycle) / rig->symbol_cycles();
    earliest_lag = std::min(earliest_lag, lag);
    latest_lag = std::max(latest_lag, lag);
    if (lag > DROP_LAG) {
      fail(format("dropped symbol %u, windowed at cycle %lld, was counted only at cycle %lld, %.2f symbol periods later",
                  symbol, static_cast<long long>(window_cycle), static_cast<long long>(counted_cycle), lag));
    }
  }
  note(format("stall drops matched to %zu polls: %zu symbols each counted once, %.2f to %.2f symbol periods after "
              "their windows",
              polls.size(), dropped.size(), earliest_lag, latest_lag));
}

Register axis_backpressure("axis_backpressure", 1, 4000000, [](Env& env) { backpressure_run(env, false); });
Register axis_stall_drop_order("axis_stall_drop_order", 1, 4000000, [](Env& env) { backpressure_run(env, true); });

}  // namespace
}  // namespace jdb
