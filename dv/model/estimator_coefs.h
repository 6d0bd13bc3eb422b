// Estimator smoothing sets, designed as firmware would for one table bank
#pragma once

#include <cstdint>
#include <vector>

namespace jdb {

// Real taps at offsets first..last summing to one, least squares over a
// channel exp(-j 2 pi i tau / N) with tau from 0 to the prefix
std::vector<double> smoothing_taps(int fft_size, int prefix, int first, int last);

// Worst error over the delay grid of a tap set, as a power ratio
double smoothing_error(const std::vector<double>& taps, int first, int fft_size, int prefix);

// The 256-entry Q3.15 table for a smoothing half-width (est_half)
std::vector<int32_t> estimator_table(int fft_size, int prefix, int half);

}  // namespace jdb
