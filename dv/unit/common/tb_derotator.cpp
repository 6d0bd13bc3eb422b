// Derotator against a double-precision NCO and rotation
#include <deque>
#include <memory>

#include "Vjdb_derotator.h"
#include "tb_common.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 12;
constexpr int kGenW = 4;
constexpr long kCycles = 60000;
constexpr long kDrain = kLatency + 4;

struct Expected {
  long cycle;
  double re;
  double im;
  double magnitude;
  unsigned generation;
};

double saturate16(double value) { return value > 32767.0 ? 32767.0 : (value < -32768.0 ? -32768.0 : value); }

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vjdb_derotator>(context.get());
  std::mt19937_64 rng(59);
  std::deque<Expected> queue;

  // Rotator residual after 18 iterations, half a 20-bit angle LSB, gain and rounding
  const double angle_bound = std::atan(std::ldexp(1.0, -17)) + tb::kPi * std::ldexp(1.0, -20) +
                             std::ldexp(1.0, -17);
  tb::ErrorCheck check{"sample error / bound", 1.0};
  tb::ErrorCheck absolute{"sample error (LSB)", 1e9};
  long generation_errors = 0;
  long unexpected = 0;
  long missing = 0;
  long offered = 0;
  long compared = 0;
  long flushed = 0;

  // Reference NCO, from the definition
  uint32_t phase = 0;
  unsigned generation = 0;
  int32_t freq = 0;
  int32_t ramp = 3;

  auto tick = [&]() {
    dut->i_clk = 1;
    context->timeInc(1);
    dut->eval();
    dut->i_clk = 0;
    context->timeInc(1);
    dut->eval();
  };

  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  dut->i_freq_step = 0;
  dut->i_phase_adj_valid = 0;
  dut->eval();
  for (int i = 0; i < 4; ++i) {
    tick();
  }

  // Idle tail drains the pipe
  for (long cycle = 0; cycle < kCycles + kDrain; ++cycle) {
    const bool feeding = cycle < kCycles;

    // Two resets mid-stream, the first with samples offered while in reset
    const bool in_reset = (cycle >= 20000 && cycle < 20003) || (cycle >= 41000 && cycle < 41001);
    dut->i_rst_n = !in_reset;

    // Frequency ramp, occasional steps and phase adjustments
    const bool step = feeding && (rng() % 2000) == 0;
    if (step) {
      freq = static_cast<int32_t>(rng());
    } else if (cycle % 16 == 0) {
      freq += ramp;
      if (rng() % 500 == 0) {
        ramp = -ramp;
      }
    }
    const bool adjust = feeding && (rng() % 300) == 0;
    const uint32_t adjustment = static_cast<uint32_t>(rng());
    const bool valid = feeding && ((cycle % 2 == 0) ? (rng() % 8 != 0) : (rng() % 5 == 0));
    const int64_t full = 32768;
    int64_t re = tb::random_signed(rng, 16);
    int64_t im = tb::random_signed(rng, 16);
    if (rng() % 16 == 0) {
      re = (rng() % 2) ? -full : full - 1;
      im = (rng() % 2) ? -full : full - 1;
    }

    dut->i_valid = valid;
    dut->i_sample = (static_cast<uint32_t>(im & 0xffff) << 16) | static_cast<uint32_t>(re & 0xffff);
    dut->i_freq = static_cast<uint32_t>(freq);
    dut->i_freq_step = step;
    dut->i_phase_adj_valid = adjust;
    dut->i_phase_adj = adjustment;

    if (in_reset) {
      flushed += static_cast<long>(queue.size());
      queue.clear();
      phase = 0;
      generation = 0;
    } else {
      if (valid) {
        const double theta = -2.0 * tb::kPi * static_cast<double>(phase) / 4294967296.0;
        queue.push_back({cycle + kLatency, saturate16(re * std::cos(theta) - im * std::sin(theta)),
                         saturate16(re * std::sin(theta) + im * std::cos(theta)),
                         std::hypot(double(re), double(im)), generation});
        ++offered;
        phase += static_cast<uint32_t>(freq);
      }
      if (adjust) {
        phase += adjustment;
      }
      if (step) {
        generation = (generation + 1) & ((1u << kGenW) - 1);
      }
    }
    tick();

    // Outputs seen after this edge belong to cycle + 1
    const long now = cycle + 1;
    if (dut->o_valid) {
      if (queue.empty() || queue.front().cycle != now) {
        ++unexpected;
        if (unexpected < 5) {
          std::printf("  unexpected output at cycle %ld\n", now);
        }
        continue;
      }
      const Expected expected = queue.front();
      queue.pop_front();
      ++compared;
      const double bound = expected.magnitude * angle_bound + 1.0;
      const double error_re = tb::sign_extend(dut->o_sample & 0xffff, 16) - expected.re;
      const double error_im = tb::sign_extend(dut->o_sample >> 16, 16) - expected.im;
      check.add(error_re / bound);
      check.add(error_im / bound);
      absolute.add(error_re);
      absolute.add(error_im);
      if (dut->o_nco_gen != expected.generation) {
        ++generation_errors;
      }
    }
    while (!queue.empty() && queue.front().cycle <= now) {
      ++missing;
      if (missing < 5) {
        std::printf("  missing output at cycle %ld\n", queue.front().cycle);
      }
      queue.pop_front();
    }
  }

  // Anything still queued never came out
  for (const Expected &expected : queue) {
    ++missing;
    if (missing < 5) {
      std::printf("  missing output at cycle %ld\n", expected.cycle);
    }
  }

  std::printf("  bound per part: |v| x %.3g + 1 LSB\n", angle_bound);
  std::printf("  samples offered %ld, compared %ld, flushed by resets %ld\n", offered, compared, flushed);
  std::printf("  generation mismatches %ld, unexpected outputs %ld, missing outputs %ld\n",
              generation_errors, unexpected, missing);
  absolute.report_worst();
  const bool pass = check.report() && generation_errors == 0 && unexpected == 0 && missing == 0;
  dut->final();
  return tb::finish("test-common derotator", pass);
}
