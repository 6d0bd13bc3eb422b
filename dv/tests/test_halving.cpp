// Links at FFT schedules with more halving stages than recommended
#include <cmath>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// RMS error bound B of a 4K frame in output LSBs per component, from the Shared FFT page
// (Error bound, noise-like frames). Stages 1 to 12 are in use and the twiddle multipliers
// sit after stages 2, 4, 6, 8 and 10. A rounding point after stage s adds 0.25 P, where P
// takes 1/2 for every later halving stage and 2 for every later full one.
double fft_error_bound_4k(uint32_t schedule, double bin_rms) {
  auto halves = [&](int stage) { return ((schedule >> stage) & 1u) != 0; };
  auto later = [&](int stage) {
    double p = 1.0;
    for (int t = stage + 1; t <= 12; t++) p *= halves(t) ? 0.5 : 2.0;
    return p;
  };
  double sum = 0.0;
  for (int stage = 1; stage <= 12; stage++) {
    if (halves(stage)) sum += 0.25 * later(stage);
    if (stage <= 10 && stage % 2 == 0) sum += 0.25 * later(stage);
  }
  return std::sqrt(sum) + std::ldexp(bin_rms, -14);
}

int halving_stages_4k(uint32_t schedule) {
  int count = 0;
  for (int stage = 1; stage <= 12; stage++) count += (schedule >> stage) & 1u;
  return count;
}

void halving_link(Env& env, uint32_t schedule, double headroom_db = 12.0) {
  reset_and_check_id(env);
  LinkSpec spec;
  spec.headroom_db = headroom_db;
  TableSet tables = link_tables(spec);
  tables.scale = static_cast<int>(schedule);
  tables.sp.spacing = 4;
  tables.sp.shift = 1;
  tables.sp.offset = 0;
  tables.sp.period = 4;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()), &tables);
  const int period = rig->tables.sp.period;
  with_check("symbol_check", [&] {
    run_symbols(env, *rig, period + 16, period + 16 + period + 16 + 8);
    check_acquisition(*rig);
    check_no_drops(env, 0);
  });

  // A cell of unit power on subcarrier k reaches the FFT output at scale sqrt(N) |H_k| / 2^S
  // in LSBs, since the transmitter's transform is unitary and the resampler has unit gain
  const int n = rig->tables.fft_size;
  const int stages = halving_stages_4k(schedule);
  const double unit_bin = rig->channel.scale() * std::sqrt(static_cast<double>(n)) / std::ldexp(1.0, stages);
  double inverse_gain = 0.0, gain = 0.0;
  int cells = 0;
  for (int j = 0; j < period; j++) {
    for (int k = 0; k < n; k++) {
      if (rig->tables.cell(k, j) != CellType::Data) continue;
      const double h2 = std::norm(rig->channel.channel_gain(k, n));
      inverse_gain += 1.0 / h2;
      gain += h2;
      cells++;
    }
  }
  const double bin_rms = unit_bin * std::sqrt(gain / cells / 2.0);
  const double bound = fft_error_bound_4k(schedule, bin_rms);

  // The bound taken as complex noise of 2 B^2 on each data bin, divided by the bin's own gain
  // in the equalizer, and added to the ideal receiver's error
  const double fft_error = 2.0 * bound * bound / (unit_bin * unit_bin) * (inverse_gain / cells);
  const MerSummary summary = summarize(rig->reports, period);
  const double combined_db = -db10(from_db10(-summary.ideal_db) + fft_error);
  const double limit_db = combined_db - 0.5;
  note(format("schedule 0x%04x, %d halving stages: data bin %.0f LSB rms per component, B %.3f LSB, FFT error %.2f dB below "
              "the data; ideal receiver %.2f dB, with the FFT error %.2f dB, limit %.2f dB; seen %.2f dB over %d symbols",
              schedule, stages, bin_rms, bound, -db10(fft_error), summary.ideal_db, combined_db, limit_db, summary.dut_db,
              summary.symbols));
  if (summary.symbols == 0) fail("no symbols for the MER check [mer_limit]");
  if (summary.dut_db < limit_db) {
    fail(format("schedule 0x%04x: MER %.2f dB, limit %.2f dB from the ideal receiver's %.2f dB and the FFT bound [mer_limit]",
                schedule, summary.dut_db, limit_db, summary.ideal_db));
  }
}

Register halving_10("halving_10_stages", 1, 1500000, [](Env& env) { halving_link(env, 0x1AFE); });
Register halving_11("halving_11_stages", 1, 1500000, [](Env& env) { halving_link(env, 0x1BFE); });
Register halving_12("halving_12_stages", 1, 1500000, [](Env& env) { halving_link(env, 0x1FFF); });
// The reset schedule with the input 24 dB below full scale, about 30 LSB rms per data bin
Register halving_12_weak("halving_12_stages_weak", 1, 1500000, [](Env& env) { halving_link(env, 0x1FFF, 24.0); });

}  // namespace
}  // namespace jdb
