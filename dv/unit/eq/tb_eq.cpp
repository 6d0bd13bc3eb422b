// Equalizer check: value and reliability against double precision, and the last flag
#include <cmath>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_eq.h"
#include "verilated.h"

namespace {

struct Bin {
  bool excluded = false;
  bool est = true;
  int noise = 0;  // noise word as driven, exponent over a 12-bit mantissa, 0 for none
};

struct Want {
  int index;
  bool last;
  double re, im, rel;
};

double noise_value(int word) { return double(word & 0xfff) * std::ldexp(1.0, word >> 12); }

// Noise that a bin's reliability uses: its own, else a running mean over the bins before it
// that have one, carried from symbol to symbol. Each such bin moves the mean by 1/32 of the
// difference, and the first one after the reset loads it. Excluded bins are never read.
struct NoiseModel {
  double mean = 0.0;

  std::vector<double> symbol(const std::vector<Bin>& bins) {
    std::vector<double> used(bins.size(), 0.0);
    for (size_t k = 0; k < bins.size(); ++k) {
      const bool own = !bins[k].excluded && (bins[k].noise & 0xfff) != 0;
      if (own) {
        const double value = noise_value(bins[k].noise);
        mean = mean == 0.0 ? value : mean + (value - mean) / 32.0;
        used[k] = value;
      } else {
        used[k] = mean;
      }
    }
    return used;
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_eq>(context.get());
  std::mt19937 rng(7);
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  std::vector<Want> want;
  std::vector<Want> got;
  auto tick = [&]() {
    dut->i_clk = 0;
    dut->eval();
    if (dut->i_rst_n && dut->o_valid)
      got.push_back({dut->o_index, bool(dut->o_last), double(int16_t(dut->o_re)), double(int16_t(dut->o_im)),
                     double(dut->o_rel)});
    dut->i_clk = 1;
    dut->eval();
    dut->i_valid = 0;
  };
  dut->i_rst_n = 0;
  for (int i = 0; i < 20; ++i) tick();
  dut->i_rst_n = 1;
  const int gain = 21845;
  NoiseModel model;
  int errors = 0;
  double worst_value = 0, worst_rel = 0;

  // One symbol through the equalizer, random channel and cells, checked beat by beat
  auto run_symbol = [&](const std::string& name, const std::vector<Bin>& bins) {
    want.clear();
    got.clear();
    const int n = int(bins.size());
    const std::vector<double> used = model.symbol(bins);
    int last_active = -1;
    for (int k = 0; k < n; ++k) if (!bins[k].excluded) last_active = k;
    for (int k = 0; k < n; ++k) {
      double mag = std::exp(uniform(std::log(300.0), std::log(60000.0)));
      double ph = uniform(-M_PI, M_PI);
      int h_re = int(std::lround(mag * std::cos(ph))), h_im = int(std::lround(mag * std::sin(ph)));
      double x_re = uniform(-1.5, 1.5), x_im = uniform(-1.5, 1.5);
      int y_re = int(std::lround(h_re * x_re - h_im * x_im)), y_im = int(std::lround(h_re * x_im + h_im * x_re));
      y_re = std::max(-131072, std::min(131071, y_re));
      y_im = std::max(-131072, std::min(131071, y_im));
      dut->i_valid = 1;
      dut->i_first = k == 0;
      dut->i_last = k == n - 1;
      dut->i_excluded = bins[k].excluded;
      dut->i_index = k;
      dut->i_bin_re = uint32_t(y_re) & 0x3ffff;
      dut->i_bin_im = uint32_t(y_im) & 0x3ffff;
      dut->i_est_re = uint32_t(h_re) & 0x3ffff;
      dut->i_est_im = uint32_t(h_im) & 0x3ffff;
      dut->i_est_valid = bins[k].est;
      dut->i_noise = bins[k].noise;
      dut->i_gain = gain;
      if (!bins[k].excluded) {
        const bool est = bins[k].est;
        double p = double(h_re) * h_re + double(h_im) * h_im;
        double re = (double(y_re) * h_re + double(y_im) * h_im) / p * 4096.0;
        double im = (double(y_im) * h_re - double(y_re) * h_im) / p * 4096.0;
        double rel = 0.0;
        if (used[k] != 0.0) {
          rel = 40.0 * std::log10(p * std::pow(gain / 32768.0, 2) / used[k]);
          rel = std::max(0.0, std::min(255.0, rel));
        }
        want.push_back({k, k == last_active, est ? re : 0.0, est ? im : 0.0, est ? rel : 0.0});
      }
      tick();
      while (uniform(0, 1) < 0.3) tick();
    }
    for (int i = 0; i < 40; ++i) tick();
    int bad = 0;
    if (got.size() != want.size()) {
      std::printf("%s: %zu beats out, %zu expected\n", name.c_str(), got.size(), want.size());
      ++bad;
    }
    for (size_t i = 0; i < got.size() && i < want.size(); ++i) {
      const Want& g = got[i];
      const Want& w = want[i];
      double ev = std::max(std::abs(g.re - w.re), std::abs(g.im - w.im));
      double er = std::abs(g.rel - w.rel);
      worst_value = std::max(worst_value, ev);
      worst_rel = std::max(worst_rel, er);
      if (g.index != w.index || g.last != w.last || ev > 1.0 + std::abs(w.re + w.im) * 1e-4 || er > 1.0) {
        if (bad < 10)
          std::printf("%s beat %d: got %d %d %.0f,%.0f rel %.0f, want %d %d %.2f,%.2f rel %.2f\n", name.c_str(),
                      int(i), g.index, g.last, g.re, g.im, g.rel, w.index, w.last, w.re, w.im, w.rel);
        ++bad;
      }
    }
    errors += bad;
    return bad;
  };

  auto random_noise = [&](int exp_max) { return (int(uniform(0, exp_max)) << 12) | int(uniform(1, 4095)); };

  // Random cells, with holes in the estimate and in the noise
  {
    const int n = 3000;
    std::vector<Bin> bins(n);
    for (int k = 0; k < n; ++k) {
      bins[k].excluded = (k % 97) == 5 || k >= n - 3;
      bins[k].est = (k % 13) != 0;
      bins[k].noise = (k % 17) != 0 ? random_noise(15) : 0;
    }
    run_symbol("random", bins);
  }

  // Bins without a noise of their own. Each symbol opens with excluded bins whose stale
  // noise is far above the rest and must never be read, and with plain bins ahead of the
  // first noise. It holds a PLC of 8 or 16 bins, an exclusion band with a PLC right above
  // it, and single bins that no pilot visits. Symbol 2 has no noise at all, so every bin of
  // it takes the mean carried over from symbol 1.
  const int plc_n = 1200;
  for (int symbol = 0; symbol < 5; ++symbol) {
    std::vector<Bin> bins(plc_n);
    const int plc_size = (symbol % 2) ? 16 : 8;
    for (int k = 0; k < plc_n; ++k) {
      bins[k].noise = random_noise(4);
      if (k < 40 || k >= plc_n - 20 || (k >= 600 && k < 650)) {
        bins[k].excluded = true;
        bins[k].noise = (15 << 12) | 4095;
      }
      if (k >= 40 && k < 40 + 3 * symbol) bins[k].noise = 0;
      if (k >= 300 && k < 300 + plc_size) bins[k].noise = 0;
      if (k >= 650 && k < 650 + plc_size) bins[k].noise = 0;
      if (k % 9 == 4) bins[k].noise = 0;
      if (symbol == 2 && !bins[k].excluded) bins[k].noise = 0;
    }
    int plc_zero = 0;
    const int bad = run_symbol("plc symbol " + std::to_string(symbol), bins);
    for (const Want& g : got)
      if ((g.index >= 300 && g.index < 300 + plc_size) && g.rel == 0) ++plc_zero;
    std::printf("plc symbol %d: %d beats, %d PLC beats at reliability 0, %d errors\n", symbol, int(got.size()),
                plc_zero, bad);
  }

  std::printf("worst value error %.2f LSB, worst reliability error %.2f steps\n", worst_value, worst_rel);
  dut->final();
  if (errors) {
    std::printf("FAIL eq: %d errors\n", errors);
    return 1;
  }
  std::printf("PASS eq\n");
  return 0;
}
