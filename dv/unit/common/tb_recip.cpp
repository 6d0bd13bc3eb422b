// Reciprocal against double-precision division
#include <deque>
#include <memory>

#include "Vjdb_recip.h"
#include "tb_common.h"
#include "verilated.h"

namespace {

constexpr int kInW = 32;
constexpr int kOutW = 18;
constexpr int kLatency = 8;
constexpr int kVectors = 50000;

struct Expected {
  long cycle;
  uint64_t x;
};

int leading_one(uint64_t x) {
  int position = -1;
  while (x) {
    x >>= 1;
    ++position;
  }
  return position;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vjdb_recip>(context.get());
  std::mt19937_64 rng(47);
  std::deque<Expected> queue;
  tb::ErrorCheck mantissa{"mantissa error (LSB)", 1.0};
  long cycle = 0;
  long sent = 0;
  long exact_failures = 0;
  bool order_ok = true;

  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  dut->eval();
  const bool reset_ok = tb::reset_clears_valid(*dut, *context, kLatency + 2);

  while (sent < kVectors || !queue.empty()) {
    const bool valid = sent < kVectors && (rng() % 4 != 0);
    dut->i_valid = valid;
    if (valid) {
      // Uniform exponent, then corners: zero, powers of two and all ones below them
      const int top = static_cast<int>(rng() % kInW);
      uint64_t x = (rng() & ((uint64_t{1} << top) - 1)) | (uint64_t{1} << top);
      const int pick = static_cast<int>(rng() % 16);
      if (pick == 0) {
        x = 0;
      } else if (pick == 1) {
        x = uint64_t{1} << top;
      } else if (pick == 2) {
        x = (uint64_t{2} << top) - 1;
      }
      dut->i_x = static_cast<uint32_t>(x);
      queue.push_back({cycle + kLatency, x});
      ++sent;
    }
    dut->i_clk = 1;
    context->timeInc(1);
    dut->eval();
    dut->i_clk = 0;
    context->timeInc(1);
    dut->eval();
    ++cycle;

    if (dut->o_valid) {
      if (queue.empty() || queue.front().cycle != cycle) {
        order_ok = false;
        break;
      }
      const uint64_t x = queue.front().x;
      queue.pop_front();
      if (x == 0) {
        if (!dut->o_zero) {
          ++exact_failures;
        }
        continue;
      }
      const int exponent = leading_one(x);
      if (dut->o_zero || dut->o_shift != exponent) {
        if (exact_failures < 5) {
          std::printf("  x=%llu: shift %d zero %d, expected shift %d\n",
                      static_cast<unsigned long long>(x), dut->o_shift, dut->o_zero, exponent);
        }
        ++exact_failures;
        continue;
      }
      const double expected = std::ldexp(1.0, kOutW - 1 + exponent) / static_cast<double>(x);
      mantissa.add(static_cast<double>(dut->o_mant) - expected);
    } else if (!queue.empty() && queue.front().cycle < cycle) {
      order_ok = false;
      break;
    }
  }

  std::printf("  zero flag and shift mismatches: %ld\n", exact_failures);
  if (!order_ok) {
    std::printf("  output valid out of step with the latency of %d at cycle %ld\n", kLatency,
                cycle);
  }
  const bool pass = mantissa.report() && exact_failures == 0 && order_ok && reset_ok;
  dut->final();
  return tb::finish("test-common recip 32/18", pass);
}
