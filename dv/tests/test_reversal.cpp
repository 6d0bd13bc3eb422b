// Clock offset reversal while tracking, 4K with the 192 prefix
#include <algorithm>
#include <cmath>

#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

constexpr double CLOCK_PPM = 10.0;
// Timing is measured over symbols 100 to 199 after each step, as in the loop's own reversal test
constexpr int SETTLE_SYMBOLS = 100;
constexpr int MEASURE_SYMBOLS = 100;
// The place of the window before the steps, after the pull-in and the gear change
constexpr int REFERENCE_SYMBOLS = 32;
// Step offset that must be passed on each side, as in the cover point
constexpr double MARK_PPM = 5.0;
constexpr double STEP_TOLERANCE_PPM = 0.5;
constexpr double TIMING_LIMIT = 0.02;

struct Segment {
  std::string name;
  double ppm = 0.0;
  size_t first = 0;  // first settled output symbol
  size_t end = 0;
  double step_ppm = 0.0;
  WindowTiming timing;
  MerSummary mer;
};

// RESAMPLER_STEP as an offset from 2.0 in ppm
double read_step_ppm(Env& env) {
  const uint32_t step = env.read_ok(chan_addr(0, JDB_RESAMPLER_STEP));
  return (static_cast<double>(step) / 2147483648.0 - 1.0) * 1e6;
}

// Input samples per output sample of the channel model, as a ppm offset from 2.0
double true_step_ppm(double ppm) { return (1.0 / (1.0 + ppm * 1e-6) - 1.0) * 1e6; }

Register clock_reversal_4k("clock_reversal_4k", 1, 8000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  spec.ppm = CLOCK_PPM;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  const int period = rig->tables.sp.period;

  // Runs to the end of a settled stretch, then measures it
  std::vector<Segment> segments;
  auto hold = [&](const std::string& name, double ppm, size_t first, int length) {
    const int count = static_cast<int>(first + length - rig->reports.size());
    run_symbols(env, *rig, count, count + period + 24);
    const ChannelState state = read_state(env, 0);
    if (state.state != static_cast<int>(JDB_CH_TRACK)) fail(format("%s: channel in state %d, not TRACK", name.c_str(), state.state));
    Segment segment{name, ppm, first, rig->reports.size(), read_step_ppm(env), {}, {}};
    segment.timing = window_timing(env, *rig, first);
    segment.mer = summarize(rig->reports, first);
    segments.push_back(segment);
  };

  run_symbols(env, *rig, 1, period + 16 + 8);
  check_acquisition(*rig);
  const ChannelState locked = read_state(env, 0);
  const uint32_t found = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  hold("before the steps", CLOCK_PPM, SETTLE_SYMBOLS, REFERENCE_SYMBOLS);

  size_t step_at = rig->reports.size();
  note(format("clock to %+.0f ppm after output symbol %zu", -CLOCK_PPM, step_at));
  rig->channel.set_sco_ppm(-CLOCK_PPM);
  hold("after the reversal", -CLOCK_PPM, step_at + SETTLE_SYMBOLS, MEASURE_SYMBOLS);

  step_at = rig->reports.size();
  note(format("clock to %+.0f ppm after output symbol %zu", CLOCK_PPM, step_at));
  rig->channel.set_sco_ppm(CLOCK_PPM);
  hold("after the return", CLOCK_PPM, step_at + SETTLE_SYMBOLS, MEASURE_SYMBOLS);

  // Lock and symbols over the whole run
  std::string faults;
  const ChannelState last = read_state(env, 0);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t found_end = read_counter(env, 0, JDB_EV_ACQ_FOUND);
  const uint32_t drops = dropped_symbols(env, 0);
  const int64_t gaps = symbol_gaps(*rig, 0);
  note(format("losses=%u locks=%u acquisitions %u then %u, dropped=%u missing=%lld, epoch %d then %d", losses, locks, found,
              found_end, drops, static_cast<long long>(gaps), locked.epoch, last.epoch));
  if (losses || locks != 1 || found_end != found || last.epoch != locked.epoch) faults += " lock not held over the steps;";
  if (drops || gaps) faults += format(" %u symbols dropped and %lld missing;", drops, static_cast<long long>(gaps));
  check_no_drops(env, 0);

  // Worst symbol, which the checker has already held to its floor
  double worst = 1e9;
  size_t worst_at = 0;
  for (size_t i = 0; i < rig->reports.size(); i++) {
    const double mer = db10(rig->reports[i].signal_power / rig->reports[i].error_power);
    if (mer < worst) {
      worst = mer;
      worst_at = i;
    }
  }
  note(format("worst symbol MER %.2f dB at output symbol %zu of %zu (floor %.1f dB)", worst, worst_at, rig->reports.size(),
              rig->checker.min_symbol_mer_db));

  // Step register against the channel's clock, and the window about its place before the steps
  const double reference = segments[0].timing.mean;
  for (const Segment& segment : segments) {
    const double want = true_step_ppm(segment.ppm);
    const double moved = segment.timing.mean - reference;
    const double about = std::sqrt(segment.timing.spread * segment.timing.spread + moved * moved);
    note(format("%s: output symbols %zu to %zu, RESAMPLER_STEP %+.3f ppm against %+.3f; window moved %+.4f samples, "
                "rms about its place %.4f, spread %.4f, absolute mean %+.4f; MER %.2f dB, ideal %.2f dB",
                segment.name.c_str(), segment.first, segment.end - 1, segment.step_ppm, want, moved, about,
                segment.timing.spread, segment.timing.mean, segment.mer.dut_db, segment.mer.ideal_db));
    if (std::fabs(segment.step_ppm - want) > STEP_TOLERANCE_PPM || std::fabs(segment.step_ppm) < MARK_PPM) {
      faults += format(" %s: step %+.3f ppm against %+.3f;", segment.name.c_str(), segment.step_ppm, want);
    }
    if (about > TIMING_LIMIT) faults += format(" %s: window %.4f samples rms about its place;", segment.name.c_str(), about);
    if (segment.mer.dut_db < segment.mer.ideal_db - 0.5) {
      faults += format(" %s: MER %.2f dB against %.2f dB;", segment.name.c_str(), segment.mer.dut_db, segment.mer.ideal_db);
    }
  }
  if (!faults.empty()) fail("clock reversal:" + faults);
});

}  // namespace
}  // namespace jdb
