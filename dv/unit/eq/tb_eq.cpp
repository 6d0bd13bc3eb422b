// Equalizer check: value and reliability against double precision, and the last flag
#include <cmath>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_eq.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vtb_eq>(context.get());
  std::mt19937 rng(7);
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  struct Want { int index; bool last; double re, im, rel; bool est; bool noise; };
  std::vector<Want> want;
  std::vector<Want> got;
  auto tick = [&]() {
    dut->i_clk = 0;
    dut->eval();
    if (dut->i_rst_n && dut->o_valid)
      got.push_back({dut->o_index, bool(dut->o_last), double(int16_t(dut->o_re)), double(int16_t(dut->o_im)),
                     double(dut->o_rel), true, true});
    dut->i_clk = 1;
    dut->eval();
    dut->i_valid = 0;
  };
  dut->i_rst_n = 0;
  for (int i = 0; i < 20; ++i) tick();
  dut->i_rst_n = 1;
  const int gain = 21845;
  const int n = 3000;
  int last_active = -1;
  std::vector<bool> excluded(n);
  for (int k = 0; k < n; ++k) excluded[k] = (k % 97) == 5 || k >= n - 3;
  for (int k = 0; k < n; ++k) if (!excluded[k]) last_active = k;
  for (int k = 0; k < n; ++k) {
    double mag = std::exp(uniform(std::log(300.0), std::log(60000.0)));
    double ph = uniform(-M_PI, M_PI);
    int h_re = int(std::lround(mag * std::cos(ph))), h_im = int(std::lround(mag * std::sin(ph)));
    double x_re = uniform(-1.5, 1.5), x_im = uniform(-1.5, 1.5);
    int y_re = int(std::lround(h_re * x_re - h_im * x_im)), y_im = int(std::lround(h_re * x_im + h_im * x_re));
    y_re = std::max(-131072, std::min(131071, y_re));
    y_im = std::max(-131072, std::min(131071, y_im));
    int exp = int(uniform(0, 15)), mant = int(uniform(1, 4095));
    bool est = (k % 13) != 0;
    bool noise = (k % 17) != 0;
    dut->i_valid = 1;
    dut->i_last = k == n - 1;
    dut->i_excluded = excluded[k];
    dut->i_index = k;
    dut->i_bin_re = uint32_t(y_re) & 0x3ffff;
    dut->i_bin_im = uint32_t(y_im) & 0x3ffff;
    dut->i_est_re = uint32_t(h_re) & 0x3ffff;
    dut->i_est_im = uint32_t(h_im) & 0x3ffff;
    dut->i_est_valid = est;
    dut->i_noise = noise ? (exp << 12) | mant : 0;
    dut->i_gain = gain;
    if (!excluded[k]) {
      double p = double(h_re) * h_re + double(h_im) * h_im;
      double re = (double(y_re) * h_re + double(y_im) * h_im) / p * 4096.0;
      double im = (double(y_im) * h_re - double(y_re) * h_im) / p * 4096.0;
      double sigma = double(mant) * std::ldexp(1.0, exp);
      double rel = 40.0 * std::log10(p * std::pow(gain / 32768.0, 2) / sigma);
      rel = std::max(0.0, std::min(255.0, rel));
      want.push_back({k, k == last_active, est ? re : 0.0, est ? im : 0.0, (est && noise) ? rel : 0.0, est, noise});
    }
    tick();
    while (uniform(0, 1) < 0.3) tick();
  }
  for (int i = 0; i < 40; ++i) tick();
  int errors = 0;
  if (got.size() != want.size()) {
    std::printf("%zu beats out, %zu expected\n", got.size(), want.size());
    ++errors;
  }
  double worst_value = 0, worst_rel = 0;
  for (size_t i = 0; i < got.size() && i < want.size(); ++i) {
    const Want& g = got[i];
    const Want& w = want[i];
    double ev = std::max(std::abs(g.re - w.re), std::abs(g.im - w.im));
    double er = std::abs(g.rel - w.rel);
    worst_value = std::max(worst_value, ev);
    worst_rel = std::max(worst_rel, er);
    if (g.index != w.index || g.last != w.last || ev > 1.0 + std::abs(w.re + w.im) * 1e-4 || er > 1.0) {
      if (errors < 10)
        std::printf("beat %d: got %d %d %.0f,%.0f rel %.0f, want %d %d %.2f,%.2f rel %.2f\n", int(i), g.index,
                    g.last, g.re, g.im, g.rel, w.index, w.last, w.re, w.im, w.rel);
      ++errors;
    }
  }
  std::printf("worst value error %.2f LSB, worst reliability error %.2f steps\n", worst_value, worst_rel);
  dut->final();
  if (errors) {
    std::printf("FAIL eq: %d errors\n", errors);
    return 1;
  }
  std::printf("PASS eq: %zu beats\n", got.size());
  return 0;
}
