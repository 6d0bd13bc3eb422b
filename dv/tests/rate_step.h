// Clock step in the tracking gear, for the rate_step tests
#pragma once

#include <memory>

#include "scenario.h"

namespace jdb {

// Scattered-pilot spacing and period of the dense link
constexpr int DENSE_PATTERN = 4;

inline double symbol_mer(const SymbolReport& report) { return db10(report.signal_power / report.error_power); }
inline double ideal_mer(const SymbolReport& report) { return db10(report.ideal_signal / report.ideal_error); }

// The clock-step link at the given clock offset
LinkSpec step_spec(int fft_size, double ppm);

// Link with pattern spacing and period 4 and its own gear count
std::unique_ptr<ChannelRig> start_dense_link(Env& env, const LinkSpec& spec, int gear_count);

// Part of a sent symbol, counted from the start of its prefix, in which the crystal steps
struct StepPoint {
  double from = 0.5;
  double to = 0.6;
};

// Steps the crystal from `before_ppm` to `after_ppm` five output symbols into the tracking
// gear, in the first cycle whose next input sample lies in `point` of a sent symbol, and
// checks the clock-step rule of the Input samples section
void rate_step(Env& env, int fft_size, double before_ppm, double after_ppm, StepPoint point);

// The same check on a link with its own tables and gear count, with the crystal stepped to
// `after_ppm` in the sent symbol `outputs` after that of the first output symbol, in the
// first cycle whose next input sample lies in `point` of it. The step must fall in the
// tracking gear as rate_step takes it.
void rate_step_after_output(Env& env, const LinkSpec& spec, const TableSet& tables, int gear_count, double after_ppm,
                            int outputs, StepPoint point);

}  // namespace jdb
