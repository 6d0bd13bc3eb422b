// Long runs for the timing, loop and load targets, outside CI
#include <algorithm>
#include <cmath>

#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

LinkSpec long_spec() {
  LinkSpec spec;
  spec.fft_size = 8192;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  spec.snr_db = 35.0;
  return spec;
}

void check_tracking(const ChannelRig& rig, size_t skip, double max_phase) {
  double worst = 0.0;
  for (size_t i = skip; i < rig.reports.size(); i++) worst = std::max(worst, std::fabs(rig.reports[i].phase));
  MerSummary summary = summarize(rig.reports, skip);
  note(format("rms timing error %.4f samples, worst common phase %.4f rad over %d symbols", summary.rms_delay, worst, summary.symbols));
  if (summary.rms_delay >= 0.02) fail(format("RMS timing error %.4f samples, limit 0.02", summary.rms_delay));
  if (worst > max_phase) fail(format("common phase error reached %.4f rad, bound %.2f", worst, max_phase));
}

// Window starts from the bound probe against the channel model, the target's own quantity
WindowTiming note_window_timing(const Env& env, const ChannelRig& rig, size_t skip) {
  const WindowTiming timing = window_timing(env, rig, skip);
  note(format("timing error at the FFT input %.4f samples rms, peak %.4f, mean %+.4f, rms about the mean %.4f over %d symbols",
              timing.rms, timing.peak, timing.mean, timing.spread, timing.symbols));
  return timing;
}

void check_window_timing(const Env& env, const ChannelRig& rig, size_t skip) {
  const WindowTiming timing = note_window_timing(env, rig, skip);
  if (timing.rms >= 0.02) fail(format("RMS timing error at the FFT input %.4f samples, limit 0.02", timing.rms));
}

Register timing_8k_2000("timing_8k_2000", 1, 45000000, [](Env& env) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", long_spec(), seed_from_name(env.name()));
  run_symbols(env, *rig, 2000, 2000 + rig->tables.sp.period + 40);
  check_acquisition(*rig);
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  check_mer(*rig, rig->tables.sp.period, 0.5);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock lost");
  if (symbol_gaps(*rig, 0)) fail("symbols missing from the stream");
  check_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

Register clock_step_8k("clock_step_8k", 1, 20000000, [](Env& env) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", long_spec(), seed_from_name(env.name()));
  run_symbols(env, *rig, 300, 300 + rig->tables.sp.period + 40);
  rig->channel.set_sco_ppm(-10.0);
  run_symbols(env, *rig, 250, 270);
  rig->channel.set_sco_ppm(10.0);
  run_symbols(env, *rig, 250, 270);
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock lost over the clock step");
  if (symbol_gaps(*rig, 0)) fail("symbols missing over the clock step");
  check_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

// The same run with the per-symbol floor lowered to 15 dB, so that it goes on past the
// symbol in which each instant step falls. Only those two symbols may read below 20 dB,
// and the timing at the FFT input is checked over the whole run.
Register clock_step_8k_run("clock_step_8k_run", 1, 20000000, [](Env& env) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", long_spec(), seed_from_name(env.name()));
  rig->checker.min_symbol_mer_db = 15.0;
  run_symbols(env, *rig, 300, 300 + rig->tables.sp.period + 40);
  rig->channel.set_sco_ppm(-10.0);
  run_symbols(env, *rig, 250, 270);
  rig->channel.set_sco_ppm(10.0);
  run_symbols(env, *rig, 250, 270);
  int low = 0;
  double worst = 1e9;
  for (const auto& report : rig->reports) {
    if (report.signal_power <= 0 || report.error_power <= 0) continue;
    const double mer = 10.0 * std::log10(report.signal_power / report.error_power);
    worst = std::min(worst, mer);
    if (mer < 20.0) low++;
  }
  note(format("worst symbol MER %.2f dB, %d symbols below 20 dB", worst, low));
  if (low > 2) fail(format("%d symbols below 20 dB, at most the two with a step allowed", low));
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock lost over the clock step");
  if (symbol_gaps(*rig, 0)) fail("symbols missing over the clock step");
  check_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

// The same steps with the step coupled to the carrier frequency. The carrier offset is
// the one the +10 ppm crystal causes at 600 MHz and stays there, because the channel model
// holds it fixed, so after each step the timing integral carries what the coupling misses.
Register clock_step_8k_coupled("clock_step_8k_coupled", 1, 20000000, [](Env& env) {
  reset_and_check_id(env);
  LinkSpec spec = long_spec();
  spec.cfo = -10e-6 * 600e6 / (204.8e6 / spec.fft_size);
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));
  LiveSettings live = link_live_settings(rig->tables.fft_size, rig->tables.prefix);
  live.couple = true;
  live.couple_ratio = 0x15D867C4;
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);
  run_symbols(env, *rig, 300, 300 + rig->tables.sp.period + 40);
  rig->channel.set_sco_ppm(-10.0);
  run_symbols(env, *rig, 250, 270);
  rig->channel.set_sco_ppm(10.0);
  run_symbols(env, *rig, 250, 270);
  check_tracking(*rig, rig->tables.sp.period, 0.05);
  if (read_counter(env, 0, JDB_EV_LOSS_OF_LOCK)) fail("lock lost over the clock step");
  if (symbol_gaps(*rig, 0)) fail("symbols missing over the clock step");
  check_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

// Echoes out to 950 samples and several exclusion bands at 45 dB
Register mer_8k("mer_8k", 1, 8000000, [](Env& env) {
  reset_and_check_id(env);
  const LinkSpec spec = mer_8k_spec();
  const TableSet tables = mer_8k_tables(spec);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()), &tables);
  run_symbols(env, *rig, 150, 150 + rig->tables.sp.period + 40);
  check_mer(*rig, rig->tables.sp.period, 0.5);
  // The timing target is for the 35 dB case of timing_8k_2000, so here it is only reported
  note_window_timing(env, *rig, rig->tables.sp.period);
}, Set::Long);

void load_both(Env& env, int symbols, int fft_size = 4096) {
  reset_and_check_id(env);
  LinkSpec spec;
  spec.fft_size = fft_size;
  note(format("both channels %dK at the %d prefix, %+.0f ppm", fft_size / 1024, spec.prefix, spec.ppm));
  auto ch0 = start_link(env, 0, "ch0", spec, seed_from_name(env.name() + "/0"));
  spec.cfo = -0.35;
  auto ch1 = start_link(env, 1, "ch1", spec, seed_from_name(env.name() + "/1"));
  const int64_t end = env.cycle() + (symbols + ch0->tables.sp.period + 24) * ch0->symbol_cycles();
  while (ch0->reports.size() < static_cast<size_t>(symbols) || ch1->reports.size() < static_cast<size_t>(symbols)) {
    if (env.cycle() > end) fail(format("%zu and %zu of %d symbols checked", ch0->reports.size(), ch1->reports.size(), symbols));
    env.step(256);
    ch0->drain(env);
    ch1->drain(env);
  }
  for (int ch = 0; ch < 2; ch++) {
    check_no_drops(env, ch);
    const uint32_t drops = dropped_symbols(env, ch);
    if (drops) fail(format("channel %d dropped %u symbols at full load", ch, drops));
  }
  if (symbol_gaps(*ch0, 0) || symbol_gaps(*ch1, 0)) fail("symbol numbers missing at full load");
  check_mer(*ch0, ch0->tables.sp.period, 0.5);
  check_mer(*ch1, ch1->tables.sp.period, 0.5);

  // The sources call into the rigs, which end here
  for (int ch = 0; ch < 2; ch++) {
    env.source[ch].enabled = false;
    env.source[ch].generator = nullptr;
    env.monitor[ch].symbols.clear();
  }
}

Register two_channel_load("two_channel_load", 2, 4000000, [](Env& env) { load_both(env, 40); });
// The 8K pass is the FFT's heaviest load, about 400 of 409.6 Msps
Register two_channel_load_long("two_channel_load_long", 2, 40000000, [](Env& env) {
  load_both(env, 400);
  load_both(env, 200, 8192);
}, Set::Long);

}  // namespace
}  // namespace jdb
