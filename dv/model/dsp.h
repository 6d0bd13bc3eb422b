// Complex arithmetic, FFT and resampling kernels for the models
#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace jdb {

using cplx = std::complex<double>;
constexpr double PI = 3.14159265358979323846;

inline double db10(double x) { return 10.0 * std::log10(x); }
inline double from_db10(double db) { return std::pow(10.0, db / 10.0); }

// In-place radix-2 FFT, unitary scaling (1/sqrt(N) both ways)
void fft(std::vector<cplx>& data, bool inverse);

// Subcarrier k of an N-point symbol sits at FFT bin (k + N/2) mod N
inline int index_to_bin(int k, int n) { return (k + n / 2) & (n - 1); }
inline int bin_to_index(int b, int n) { return (b + n / 2) & (n - 1); }

// Random numbers from a named seed, so a failing case can be rerun alone
class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }
  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(engine_); }
  double gauss() { return std::normal_distribution<double>(0.0, 1.0)(engine_); }
  cplx cgauss() { return cplx(gauss(), gauss()) * std::sqrt(0.5); }
  bool chance(double p) { return uniform() < p; }
  uint64_t bits() { return engine_(); }

 private:
  std::mt19937_64 engine_;
};

uint64_t seed_from_name(const std::string& name);

// Kaiser-windowed sinc lowpass sampled on a fine grid of fractional phases.
// Evaluated as sum over taps of x[base + i] * h(frac - i + taps/2 - 1), with
// the phase grid linearly interpolated.
class SincKernel {
 public:
  SincKernel(int taps, double cutoff, double beta, int phases);
  int taps() const { return taps_; }
  // Weights for an output at offset frac in [0,1) after input base.
  void weights(double frac, double* out) const;

 private:
  int taps_;
  int phases_;
  std::vector<double> table_;
};

}  // namespace jdb
