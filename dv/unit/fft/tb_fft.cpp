// Verilator harness for jdb_fft: plays stim.txt cycle by cycle and writes every valid output
// to out.txt for fft_test.py to check.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "Vjdb_fft.h"
#include "verilated.h"

namespace {

constexpr int kResetCycles = 8;
constexpr int kBlock = 4096;

struct Stim {
  int valid;
  int first;
  int cut;
  int discard;
  int re;
  int im;
  uint64_t tag;
};

uint32_t pack_iq16(int re, int im) {
  return (static_cast<uint32_t>(im & 0xffff) << 16) | static_cast<uint32_t>(re & 0xffff);
}

int64_t field18(uint64_t word, int lsb) {
  int64_t value = static_cast<int64_t>((word >> lsb) & 0x3ffff);
  return (value & 0x20000) ? value - 0x40000 : value;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s stim.txt out.txt [+verilator args]\n", argv[0]);
    return 2;
  }

  FILE* stim_file = std::fopen(argv[1], "r");
  if (!stim_file) {
    std::fprintf(stderr, "cannot open %s\n", argv[1]);
    return 2;
  }
  long cycles = 0;
  if (std::fscanf(stim_file, "%ld", &cycles) != 1) {
    std::fprintf(stderr, "bad stimulus header\n");
    return 2;
  }
  std::vector<Stim> stim(cycles);
  for (long c = 0; c < cycles; ++c) {
    Stim& s = stim[c];
    unsigned long long tag = 0;
    if (std::fscanf(stim_file, "%d %d %d %d %d %d %llx", &s.valid, &s.first, &s.cut, &s.discard,
                    &s.re, &s.im, &tag) != 7) {
      std::fprintf(stderr, "bad stimulus line %ld\n", c + 1);
      return 2;
    }
    s.tag = tag;
  }
  std::fclose(stim_file);

  FILE* out = std::fopen(argv[2], "w");
  if (!out) {
    std::fprintf(stderr, "cannot open %s\n", argv[2]);
    return 2;
  }

  auto dut = std::make_unique<Vjdb_fft>(context.get());
  auto tick = [&]() {
    dut->i_clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->i_clk = 0;
    dut->eval();
    context->timeInc(1);
  };

  // Reset
  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  dut->i_first = 0;
  dut->i_sample = 0;
  dut->i_tag = 0;
  dut->i_cut = 0;
  dut->i_discard = 0;
  dut->eval();
  for (int c = 0; c < kResetCycles; ++c) tick();
  dut->i_rst_n = 1;

  // Play the stimulus; outputs seen in cycle c are the registers loaded at the end of c - 1
  int count_errors = 0;
  long outputs = 0;
  for (long c = 0; c < cycles && !context->gotFinish(); ++c) {
    const Stim& s = stim[c];
    dut->i_valid = s.valid;
    dut->i_first = s.first;
    dut->i_cut = s.cut;
    dut->i_discard = s.discard;
    dut->i_sample = pack_iq16(s.re, s.im);
    dut->i_tag = s.tag;
    dut->eval();

    if (dut->o_in_count != static_cast<unsigned>(c % kBlock)) {
      if (count_errors++ < 5) {
        std::printf("  error: o_in_count %u in cycle %ld\n", dut->o_in_count, c);
      }
    }
    if (dut->o_valid) {
      const uint64_t bin = dut->o_bin;
      std::fprintf(out, "%ld %u %lld %lld %d %d %d %d %llx\n", c, dut->o_bin_num,
                   static_cast<long long>(field18(bin, 0)),
                   static_cast<long long>(field18(bin, 18)), dut->o_first, dut->o_last,
                   dut->o_discard, dut->o_sat, static_cast<unsigned long long>(dut->o_tag));
      ++outputs;
    }
    tick();
  }
  std::fclose(out);
  dut->final();

  std::printf("harness: %ld cycles, %ld outputs\n", cycles, outputs);
  if (count_errors) {
    std::printf("FAIL test-fft: o_in_count wrong in %d cycles\n", count_errors);
    return 1;
  }
  return 0;
}
