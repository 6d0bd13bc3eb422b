// Shared helpers of the common-block harnesses
#pragma once

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>

namespace tb {

constexpr double kPi = 3.14159265358979323846;

inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t mask = (width >= 64) ? ~0ULL : ((1ULL << width) - 1);
  value &= mask;
  if (width < 64 && (value >> (width - 1)) & 1) {
    value |= ~mask;
  }
  return static_cast<int64_t>(value);
}

inline int64_t random_signed(std::mt19937_64 &rng, int width) {
  return sign_extend(rng(), width);
}

inline double wrap_turns(double turns) { return turns - std::floor(turns + 0.5); }

// Running worst-case error against a stated bound
struct ErrorCheck {
  const char *name;
  double bound;
  double worst = 0.0;
  long count = 0;
  long failures = 0;

  void add(double error, const char *context = nullptr) {
    const double magnitude = std::fabs(error);
    ++count;
    if (magnitude > worst) {
      worst = magnitude;
    }
    if (magnitude > bound) {
      if (failures < 5) {
        std::printf("  %s: error %.4f over bound %.4f %s\n", name, error, bound,
                    context ? context : "");
      }
      ++failures;
    }
  }

  void report_worst() const {
    std::printf("  %-28s %8ld checks, worst %.4f\n", name, count, worst);
  }

  bool report() const {
    std::printf("  %-28s %8ld checks, worst %.4f, bound %.4f, %ld over\n", name, count, worst,
                bound, failures);
    return failures == 0 && count > 0;
  }
};

// Hold reset for a few cycles with valid offered, then idle after it. A valid chain that
// the reset does not clear shows the offered inputs at the output.
template <typename Dut, typename Context>
bool reset_clears_valid(Dut &dut, Context &context, int cycles) {
  bool clear = true;
  for (int i = 0; i < 2 * cycles; ++i) {
    const bool in_reset = i < cycles;
    dut.i_rst_n = !in_reset;
    dut.i_valid = in_reset;
    dut.i_clk = 1;
    context.timeInc(1);
    dut.eval();
    dut.i_clk = 0;
    context.timeInc(1);
    dut.eval();
    if (dut.o_valid) {
      clear = false;
    }
  }
  dut.i_valid = 0;
  std::printf("  %-28s %s\n", "valid cleared by reset", clear ? "yes" : "no");
  return clear;
}

inline int finish(const char *test, bool pass) {
  std::printf("%s: %s\n", test, pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}

}  // namespace tb
