// Pass-2 derotator against the double-precision phase, slope and backoff ramp
#include <deque>
#include <memory>

#include "Vjdb_eq_derot.h"
#include "tb_common.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 15;
constexpr int kBinW = 18;

// Packed field positions, least significant bit first
constexpr int kTagBackoffLsb = 5;
constexpr int kTagModeLsb = 30;
constexpr int kFitDelayLsb = 16;
constexpr int kFitPhaseLsb = 48;
constexpr int kBeatIndexLsb = 36;

struct Symbol {
  bool mode_8k;
  unsigned backoff;
  uint32_t phase;
  int64_t delay;  // samples x 2^19, not wrapped; the fit word is its low 32 bits
};

struct Expected {
  long cycle;
  uint64_t side;  // beat without its bin
  unsigned info;
  bool pad;
  double re;
  double im;
  double magnitude;
};

template <std::size_t N>
void set_field(VlWide<N> &wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

void set_field(QData &word, int lsb, int width, uint64_t value) {
  const uint64_t mask = ((uint64_t{1} << width) - 1) << lsb;
  word = (word & ~mask) | ((value << lsb) & mask);
}

double saturate(double value) {
  const double top = std::ldexp(1.0, kBinW - 1) - 1.0;
  return value > top ? top : (value < -top - 1.0 ? -top - 1.0 : value);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vjdb_eq_derot>(context.get());
  std::mt19937_64 rng(71);
  std::deque<Expected> queue;

  // Rotator residual after 18 iterations, half a 20-bit angle LSB, gain and rounding
  const double angle_bound = std::atan(std::ldexp(1.0, -17)) + tb::kPi * std::ldexp(1.0, -20) +
                             std::ldexp(1.0, -19);
  tb::ErrorCheck check{"bin error / bound", 1.0};
  tb::ErrorCheck absolute{"bin error (LSB)", 1e9};
  long field_errors = 0;
  long pad_errors = 0;
  long unexpected = 0;
  long missing = 0;
  long cycle = 0;

  auto tick = [&]() {
    dut->i_clk = 1;
    context->timeInc(1);
    dut->eval();
    dut->i_clk = 0;
    context->timeInc(1);
    dut->eval();
    ++cycle;

    if (dut->o_beat >> 52 & 1) {
      if (queue.empty() || queue.front().cycle != cycle) {
        if (++unexpected < 5) {
          std::printf("  unexpected beat at cycle %ld\n", cycle);
        }
        return;
      }
      const Expected expected = queue.front();
      queue.pop_front();
      const uint64_t beat = dut->o_beat;
      const double re = double(tb::sign_extend(beat, kBinW));
      const double im = double(tb::sign_extend(beat >> kBinW, kBinW));
      if ((beat >> kBeatIndexLsb) != expected.side || dut->o_info != expected.info) {
        ++field_errors;
      }
      if (expected.pad) {
        pad_errors += (re != 0.0 || im != 0.0);
      } else {
        const double bound = expected.magnitude * angle_bound + 1.0;
        check.add((re - expected.re) / bound);
        check.add((im - expected.im) / bound);
        absolute.add(re - expected.re);
        absolute.add(im - expected.im);
      }
    }
    while (!queue.empty() && queue.front().cycle <= cycle) {
      ++missing;
      queue.pop_front();
    }
  };

  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_p2_start = 0;
  dut->i_beat = 0;
  dut->eval();
  for (int i = 0; i < 4; ++i) {
    tick();
  }
  dut->i_rst_n = 1;

  for (int symbol_count = 0; symbol_count < 16; ++symbol_count) {
    Symbol symbol;
    symbol.mode_8k = symbol_count % 2;
    symbol.backoff = (symbol_count < 2) ? 0 : static_cast<unsigned>(rng() % 2048);
    symbol.phase = static_cast<uint32_t>(rng());
    const int n = symbol.mode_8k ? 8192 : 4096;

    // Delays of a few samples, full-range words, then several hundred samples. The last
    // four add whole multiples of N, which the wrapped word must not tell apart.
    if (symbol_count < 6) {
      symbol.delay = tb::random_signed(rng, 23);
    } else if (symbol_count < 10) {
      symbol.delay = static_cast<int32_t>(rng());
    } else {
      const int64_t hundreds = 200 + static_cast<int64_t>(rng() % 700);
      symbol.delay = (hundreds << 19) + static_cast<int64_t>(rng() % (1u << 19));
      if (symbol_count % 4 >= 2) symbol.delay = -symbol.delay;
      if (symbol_count >= 12) {
        symbol.delay += static_cast<int64_t>(symbol_count % 2 ? 1 : -3) * n << 19;
      }
    }
    std::printf("  symbol %d: %s, delay %.6f samples, backoff %u\n", symbol_count,
                symbol.mode_8k ? "8K" : "4K", std::ldexp(double(symbol.delay), -19),
                symbol.backoff);

    // Start alone, or in the cycle of the first beat
    const bool start_with_beat = rng() % 2;
    set_field(dut->i_p2_tag, kTagBackoffLsb, 11, symbol.backoff);
    set_field(dut->i_p2_tag, kTagModeLsb, 1, symbol.mode_8k);
    set_field(dut->i_fit, kFitPhaseLsb, 32, symbol.phase);
    set_field(dut->i_fit, kFitDelayLsb, 32, static_cast<uint32_t>(symbol.delay & 0xffffffff));
    dut->i_p2_start = 1;
    if (!start_with_beat) {
      dut->i_beat = 0;
      tick();
      dut->i_p2_start = 0;
      // Scramble the fit so a late capture would show
      set_field(dut->i_fit, kFitPhaseLsb, 32, rng());
    }

    for (int k = 0; k < n; ++k) {
      // Gaps of up to three cycles
      while (rng() % 4 == 0) {
        dut->i_beat = 0;
        tick();
        dut->i_p2_start = 0;
      }
      const bool pad = rng() % 64 == 0;
      int64_t re = tb::random_signed(rng, kBinW);
      int64_t im = tb::random_signed(rng, kBinW);
      if (rng() % 32 == 0) {
        re = (rng() % 2) ? -(1 << 17) : (1 << 17) - 1;
        im = (rng() % 2) ? -(1 << 17) : (1 << 17) - 1;
      }
      const uint64_t side = (uint64_t{1} << 16) | (uint64_t{pad} << 15) |
                            (uint64_t{k == 0} << 14) | (uint64_t{k == n - 1} << 13) |
                            static_cast<uint64_t>(k);
      const uint64_t bin = (static_cast<uint64_t>(im & 0x3ffff) << kBinW) |
                           static_cast<uint64_t>(re & 0x3ffff);
      const unsigned info = static_cast<unsigned>(rng() & 0x3f);
      dut->i_beat = (side << kBeatIndexLsb) | bin;
      dut->i_info = info;

      const double f = k - n / 2;
      const double turns = -(symbol.phase / 4294967296.0 +
                             std::ldexp(double(symbol.delay), -19) * f / n) +
                           f * symbol.backoff / n;
      const double theta = 2.0 * tb::kPi * tb::wrap_turns(turns);
      queue.push_back({cycle + kLatency, side, info, pad,
                       saturate(re * std::cos(theta) - im * std::sin(theta)),
                       saturate(re * std::sin(theta) + im * std::cos(theta)),
                       std::hypot(double(re), double(im))});
      tick();
      dut->i_p2_start = 0;
    }
    dut->i_beat = 0;
  }

  for (int i = 0; i < kLatency + 2; ++i) {
    tick();
  }

  // A reset with beats in flight drops them
  for (int k = 0; k < 8; ++k) {
    dut->i_beat = (uint64_t{1} << 52) | (static_cast<uint64_t>(k) << kBeatIndexLsb);
    tick();
  }
  dut->i_beat = 0;
  dut->i_rst_n = 0;
  tick();
  dut->i_rst_n = 1;
  queue.clear();
  for (int i = 0; i < kLatency + 4; ++i) {
    tick();
  }

  std::printf("  bound per part: |v| x %.3g + 1 LSB\n", angle_bound);
  std::printf("  field mismatches %ld, nonzero pads %ld, unexpected %ld, missing %ld\n",
              field_errors, pad_errors, unexpected, missing);
  absolute.report_worst();
  const bool pass = check.report() && field_errors == 0 && pad_errors == 0 && unexpected == 0 &&
                    missing == 0;
  dut->final();
  return tb::finish("test-common eq_derot", pass);
}
