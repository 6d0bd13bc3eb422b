#include "estimator_coefs.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "dsp.h"

namespace jdb {

namespace {

constexpr int GRID = 96;
constexpr double NOISE_WEIGHT = 1e-8;

// Gaussian elimination with partial pivoting on a small dense system
std::vector<double> solve(std::vector<std::vector<double>> a, std::vector<double> b) {
  const int n = static_cast<int>(b.size());
  for (int col = 0; col < n; col++) {
    int pivot = col;
    for (int row = col + 1; row < n; row++) {
      if (std::fabs(a[row][col]) > std::fabs(a[pivot][col])) pivot = row;
    }
    if (std::fabs(a[pivot][col]) < 1e-300) throw std::runtime_error("singular smoothing design");
    std::swap(a[col], a[pivot]);
    std::swap(b[col], b[pivot]);
    for (int row = col + 1; row < n; row++) {
      double factor = a[row][col] / a[col][col];
      for (int k = col; k < n; k++) a[row][k] -= factor * a[col][k];
      b[row] -= factor * b[col];
    }
  }
  std::vector<double> x(n);
  for (int row = n - 1; row >= 0; row--) {
    double sum = b[row];
    for (int k = row + 1; k < n; k++) sum -= a[row][k] * x[k];
    x[row] = sum / a[row][row];
  }
  return x;
}

}  // namespace

std::vector<double> smoothing_taps(int fft_size, int prefix, int first, int last) {
  const int taps = last - first + 1;
  // Normal equations with the sum constraint by a Lagrange multiplier
  std::vector<std::vector<double>> a(taps + 1, std::vector<double>(taps + 1, 0.0));
  std::vector<double> b(taps + 1, 0.0);
  for (int g = 0; g <= GRID; g++) {
    const double tau = static_cast<double>(prefix) * g / GRID;
    for (int p = 0; p < taps; p++) {
      const double wp = 2.0 * PI * (first + p) * tau / fft_size;
      b[p] += std::cos(wp) / (GRID + 1);
      for (int q = 0; q < taps; q++) {
        const double wq = 2.0 * PI * (first + q) * tau / fft_size;
        a[p][q] += std::cos(wp - wq) / (GRID + 1);
      }
    }
  }
  for (int p = 0; p < taps; p++) {
    a[p][p] += NOISE_WEIGHT;
    a[p][taps] = 1.0;
    a[taps][p] = 1.0;
  }
  b[taps] = 1.0;
  std::vector<double> x = solve(a, b);
  x.resize(taps);
  return x;
}

double smoothing_error(const std::vector<double>& taps, int first, int fft_size, int prefix) {
  double worst = 0.0;
  for (int g = 0; g <= 4 * GRID; g++) {
    const double tau = static_cast<double>(prefix) * g / (4 * GRID);
    cplx sum = 0.0;
    for (size_t p = 0; p < taps.size(); p++) sum += taps[p] * std::polar(1.0, -2.0 * PI * (first + static_cast<int>(p)) * tau / fft_size);
    worst = std::max(worst, std::norm(sum - 1.0));
  }
  return worst;
}

std::vector<int32_t> estimator_table(int fft_size, int prefix, int half) {
  const int w = std::min(std::max(half, 0), 8);
  std::vector<int32_t> table(256, 0);
  auto quantize = [](double c) {
    long value = std::lround(c * 32768.0);
    return static_cast<int32_t>(std::min(131071L, std::max(-131072L, value)));
  };
  if (w == 0) return table;

  // Centre set, taps -W..W at entries 8 + i
  std::vector<double> centre = smoothing_taps(fft_size, prefix, -w, w);
  for (int i = -w; i <= w; i++) table[8 + i] = quantize(centre[i + w]);

  // Left-edge sets, d bins inside the edge, taps -d..W at entries 32 + 16 d + (i + d)
  for (int d = 0; d < w; d++) {
    std::vector<double> edge = smoothing_taps(fft_size, prefix, -d, w);
    for (int i = -d; i <= w; i++) table[32 + 16 * d + i + d] = quantize(edge[i + d]);
  }
  return table;
}

}  // namespace jdb
