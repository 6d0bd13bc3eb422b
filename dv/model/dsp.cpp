#include "dsp.h"

#include <map>
#include <mutex>

namespace jdb {

namespace {

struct Twiddles {
  std::vector<cplx> forward;
  std::vector<int> reversal;
};

const Twiddles& twiddles_for(int n) {
  static std::map<int, Twiddles> cache;
  auto found = cache.find(n);
  if (found != cache.end()) return found->second;
  Twiddles& table = cache[n];
  table.forward.resize(n / 2);
  for (int i = 0; i < n / 2; i++) table.forward[i] = std::polar(1.0, -2.0 * PI * i / n);
  int bits = 0;
  while ((1 << bits) < n) bits++;
  table.reversal.resize(n);
  for (int i = 0; i < n; i++) {
    int r = 0;
    for (int b = 0; b < bits; b++) r |= ((i >> b) & 1) << (bits - 1 - b);
    table.reversal[i] = r;
  }
  return table;
}

double bessel_i0(double x) {
  double sum = 1.0, term = 1.0;
  for (int k = 1; k < 50; k++) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
    if (term < 1e-17 * sum) break;
  }
  return sum;
}

}  // namespace

void fft(std::vector<cplx>& data, bool inverse) {
  const int n = static_cast<int>(data.size());
  const Twiddles& table = twiddles_for(n);
  for (int i = 0; i < n; i++) {
    int r = table.reversal[i];
    if (r > i) std::swap(data[i], data[r]);
  }
  for (int len = 2; len <= n; len <<= 1) {
    const int half = len / 2;
    const int stride = n / len;
    for (int start = 0; start < n; start += len) {
      for (int j = 0; j < half; j++) {
        cplx w = table.forward[j * stride];
        if (inverse) w = std::conj(w);
        cplx a = data[start + j];
        cplx b = data[start + j + half] * w;
        data[start + j] = a + b;
        data[start + j + half] = a - b;
      }
    }
  }
  const double scale = 1.0 / std::sqrt(static_cast<double>(n));
  for (auto& value : data) value *= scale;
}

uint64_t seed_from_name(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : name) {
    hash ^= static_cast<uint8_t>(c);
    hash *= 1099511628211ull;
  }
  return hash;
}

SincKernel::SincKernel(int taps, double cutoff, double beta, int phases)
    : taps_(taps), phases_(phases), table_(static_cast<size_t>(taps) * (phases + 1)) {
  // table_[p * taps + i]: weight of input base + i - taps/2 + 1 at fraction p / phases
  const double norm = bessel_i0(beta);
  for (int p = 0; p <= phases; p++) {
    double frac = static_cast<double>(p) / phases;
    for (int i = 0; i < taps; i++) {
      double t = (i - taps / 2 + 1) - frac;
      double x = 2.0 * cutoff * t;
      double sinc = (std::fabs(x) < 1e-12) ? 1.0 : std::sin(PI * x) / (PI * x);
      double r = t / (taps / 2.0);
      double window = (std::fabs(r) >= 1.0) ? 0.0 : bessel_i0(beta * std::sqrt(1.0 - r * r)) / norm;
      table_[static_cast<size_t>(p) * taps + i] = 2.0 * cutoff * sinc * window;
    }
  }
}

void SincKernel::weights(double frac, double* out) const {
  double position = frac * phases_;
  int p = static_cast<int>(position);
  if (p >= phases_) p = phases_ - 1;
  double mix = position - p;
  const double* low = &table_[static_cast<size_t>(p) * taps_];
  const double* high = low + taps_;
  for (int i = 0; i < taps_; i++) out[i] = low[i] + mix * (high[i] - low[i]);
}

}  // namespace jdb
