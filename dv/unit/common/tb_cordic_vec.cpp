// CORDIC vectoring against double-precision magnitude and atan2
#include <deque>
#include <memory>

#include "Vjdb_cordic_vec.h"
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
  double magnitude;
  double turns;
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vjdb_cordic_vec>(context.get());
  std::mt19937_64 rng(31);
  std::deque<Expected> queue;

  // Magnitude: gain constant and rounding. Angle: residual after ITER iterations,
  // one data LSB seen from the vector's length, and output rounding.
  const double residual = std::atan(std::ldexp(1.0, -(ITER - 1)));
  const double gain_error = std::ldexp(1.0, -(WIDTH + 1));
  const double angle_lsb = 1.0 / std::ldexp(1.0, ANGLE_W);
  tb::ErrorCheck magnitude_check{"magnitude error / bound", 1.0};
  tb::ErrorCheck angle_check{"angle error / bound", 1.0};
  tb::ErrorCheck magnitude_abs{"magnitude error (LSB)", 1e9};
  tb::ErrorCheck angle_abs{"angle error (LSB, |v|>=2^8)", 1e9};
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
        re = (rng() % 2) ? -full : full - 1;
        im = (rng() % 3 == 0) ? 0 : ((rng() % 2) ? -full : full - 1);
      } else if (pick == 1) {
        re = tb::sign_extend(rng(), 6);
        im = tb::sign_extend(rng(), 6);
      } else if (pick == 2) {
        re = (rng() % 2) ? 0 : tb::random_signed(rng, WIDTH);
        im = (re == 0) ? tb::random_signed(rng, WIDTH) : 0;
      }
      dut->i_re = static_cast<uint32_t>(re);
      dut->i_im = static_cast<uint32_t>(im);
      queue.push_back({cycle + kLatency, std::hypot(double(re), double(im)),
                       std::atan2(double(im), double(re)) / (2.0 * tb::kPi)});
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
      const double magnitude_error = double(dut->o_mag) - expected.magnitude;
      magnitude_check.add(magnitude_error / (expected.magnitude * gain_error + 1.0));
      magnitude_abs.add(magnitude_error);
      if (expected.magnitude > 0.0) {
        const double turns = double(tb::sign_extend(dut->o_angle, ANGLE_W)) * angle_lsb;
        const double angle_error = tb::wrap_turns(turns - expected.turns);
        const double bound =
            (residual + 1.0 / expected.magnitude) / (2.0 * tb::kPi) + angle_lsb;
        angle_check.add(angle_error / bound);
        if (expected.magnitude >= 256.0) {
          angle_abs.add(angle_error / angle_lsb);
        }
      }
    } else if (!queue.empty() && queue.front().cycle < cycle) {
      order_ok = false;
      break;
    }
  }

  std::printf("  bounds: magnitude |v| x %.3g + 1 LSB, angle %.3g + 1/|v| rad + 1 LSB\n",
              gain_error, residual);
  if (!order_ok) {
    std::printf("  output valid out of step with the latency of %d at cycle %ld\n", kLatency,
                cycle);
  }
  magnitude_abs.report_worst();
  angle_abs.report_worst();
  bool pass = magnitude_check.report();
  pass = angle_check.report() && pass && order_ok && reset_ok;
  dut->final();
  char name[64];
  std::snprintf(name, sizeof name, "test-common cordic_vec %d/%d/%d", WIDTH, ANGLE_W, ITER);
  return tb::finish(name, pass);
}
