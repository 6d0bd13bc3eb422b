// CORDIC rotator against double-precision rotation
#include <deque>
#include <memory>

#include "Vjdb_cordic_rot.h"
#include "tb_common.h"
#include "verilated.h"

#ifndef WIDTH
#define WIDTH 18
#endif
#ifndef ANGLE_W
#define ANGLE_W 18
#endif
#ifndef ITER
#define ITER 16
#endif

namespace {

constexpr int kLatency = (ITER + 1) / 2 + 2;
constexpr int kVectors = 20000;

struct Expected {
  long cycle;
  double re;
  double im;
  double magnitude;
};

double saturate(double value) {
  const double top = std::ldexp(1.0, WIDTH - 1) - 1.0;
  const double bottom = -std::ldexp(1.0, WIDTH - 1);
  return value > top ? top : (value < bottom ? bottom : value);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vjdb_cordic_rot>(context.get());
  std::mt19937_64 rng(23);
  std::deque<Expected> queue;

  // Residual angle after ITER iterations, gain constant and rounding
  const double angle_bound = std::atan(std::ldexp(1.0, -(ITER - 1))) + std::ldexp(1.0, -(WIDTH + 1));
  tb::ErrorCheck check{"rotation error / bound", 1.0};
  tb::ErrorCheck absolute{"rotation error (LSB)", 1e9};
  long cycle = 0;
  long sent = 0;
  bool order_ok = true;

  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  dut->eval();
  const bool reset_ok = tb::reset_clears_valid(*dut, *context, kLatency + 2);

  while (sent < kVectors || !queue.empty()) {
    const bool valid = sent < kVectors && (rng() % 3 != 0);
    dut->i_valid = valid;
    if (valid) {
      const int64_t full = int64_t{1} << (WIDTH - 1);
      const int pick = static_cast<int>(rng() % 8);
      int64_t re = tb::random_signed(rng, WIDTH);
      int64_t im = tb::random_signed(rng, WIDTH);
      if (pick == 0) {
        re = -full;
        im = -full;
      } else if (pick == 1) {
        re = tb::sign_extend(rng(), 4);
        im = tb::sign_extend(rng(), 4);
      }
      const int64_t angle = tb::random_signed(rng, ANGLE_W);
      const double theta = 2.0 * tb::kPi * static_cast<double>(angle) / std::ldexp(1.0, ANGLE_W);
      const double out_re = re * std::cos(theta) - im * std::sin(theta);
      const double out_im = re * std::sin(theta) + im * std::cos(theta);
      dut->i_re = static_cast<uint32_t>(re);
      dut->i_im = static_cast<uint32_t>(im);
      dut->i_angle = static_cast<uint32_t>(angle);
      queue.push_back({cycle + kLatency, saturate(out_re), saturate(out_im),
                       std::hypot(static_cast<double>(re), static_cast<double>(im))});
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
      const Expected expected = queue.front();
      queue.pop_front();
      const double bound = expected.magnitude * angle_bound + 1.0;
      const double error_re = tb::sign_extend(dut->o_re, WIDTH) - expected.re;
      const double error_im = tb::sign_extend(dut->o_im, WIDTH) - expected.im;
      check.add(error_re / bound);
      check.add(error_im / bound);
      absolute.add(error_re);
      absolute.add(error_im);
    } else if (!queue.empty() && queue.front().cycle < cycle) {
      order_ok = false;
      break;
    }
  }

  std::printf("  bound per part: |v| x %.3g + 1 LSB\n", angle_bound);
  if (!order_ok) {
    std::printf("  output valid out of step with the latency of %d at cycle %ld\n", kLatency,
                cycle);
  }
  absolute.report_worst();
  const bool pass = check.report() && order_ok && reset_ok;
  dut->final();
  char name[64];
  std::snprintf(name, sizeof name, "test-common cordic_rot %d/%d/%d", WIDTH, ANGLE_W, ITER);
  return tb::finish(name, pass);
}
