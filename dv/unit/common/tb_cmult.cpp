// Complex multiplier against exact integer arithmetic
#include <deque>
#include <memory>

#include "Vjdb_cmult.h"
#include "tb_common.h"
#include "verilated.h"

#ifndef A_W
#define A_W 18
#endif
#ifndef B_W
#define B_W 18
#endif
#ifndef OUT_W
#define OUT_W 18
#endif
#ifndef SHIFT
#define SHIFT 17
#endif

namespace {

constexpr int kLatency = 3;
constexpr int kVectors = 20000;

struct Expected {
  long cycle;
  int64_t re;
  int64_t im;
};

int64_t round_saturate(int64_t value) {
  const int64_t shifted = (value + (int64_t{1} << (SHIFT - 1))) >> SHIFT;
  const int64_t top = (int64_t{1} << (OUT_W - 1)) - 1;
  const int64_t bottom = -(int64_t{1} << (OUT_W - 1));
  return shifted > top ? top : (shifted < bottom ? bottom : shifted);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vjdb_cmult>(context.get());
  std::mt19937_64 rng(11);
  std::deque<Expected> queue;
  tb::ErrorCheck check{"cmult exact", 0.0};
  long cycle = 0;
  long sent = 0;
  bool order_ok = true;

  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  dut->eval();
  const bool reset_ok = tb::reset_clears_valid(*dut, *context, 8);

  while (sent < kVectors || !queue.empty()) {
    const bool valid = sent < kVectors && (rng() % 4 != 0);
    dut->i_valid = valid;
    if (valid) {
      // Full-scale corners a quarter of the time
      const bool corner = rng() % 4 == 0;
      const int64_t a_min = -(int64_t{1} << (A_W - 1));
      const int64_t b_min = -(int64_t{1} << (B_W - 1));
      const int64_t a_re = corner ? (rng() % 2 ? a_min : -a_min - 1) : tb::random_signed(rng, A_W);
      const int64_t a_im = corner ? (rng() % 2 ? a_min : -a_min - 1) : tb::random_signed(rng, A_W);
      const int64_t b_re = corner ? (rng() % 2 ? b_min : -b_min - 1) : tb::random_signed(rng, B_W);
      const int64_t b_im = corner ? (rng() % 2 ? b_min : -b_min - 1) : tb::random_signed(rng, B_W);
      const bool conj = rng() % 2;
      const int64_t b_im_used = conj ? -b_im : b_im;
      dut->i_conj_b = conj;
      dut->i_a_re = static_cast<uint32_t>(a_re);
      dut->i_a_im = static_cast<uint32_t>(a_im);
      dut->i_b_re = static_cast<uint32_t>(b_re);
      dut->i_b_im = static_cast<uint32_t>(b_im);
      queue.push_back({cycle + kLatency, round_saturate(a_re * b_re - a_im * b_im_used),
                       round_saturate(a_re * b_im_used + a_im * b_re)});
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
      check.add(static_cast<double>(tb::sign_extend(dut->o_re, OUT_W) - expected.re));
      check.add(static_cast<double>(tb::sign_extend(dut->o_im, OUT_W) - expected.im));
    } else if (!queue.empty() && queue.front().cycle < cycle) {
      order_ok = false;
      break;
    }
  }

  if (!order_ok) {
    std::printf("  output valid out of step with the latency of %d at cycle %ld\n", kLatency,
                cycle);
  }
  const bool pass = check.report() && order_ok && reset_ok;
  dut->final();
  char name[64];
  std::snprintf(name, sizeof name, "test-common cmult %d/%d/%d>>%d", A_W, B_W, OUT_W, SHIFT);
  return tb::finish(name, pass);
}
