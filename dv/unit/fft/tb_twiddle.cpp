// Verilator harness for tb_twiddle: plays twiddle_stim.txt and writes the outputs of every
// cycle to twiddle_out.txt for twiddle_test.py to check.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <vector>

#include "Vtb_twiddle.h"
#include "verilated.h"

namespace {

constexpr int kResetCycles = 8;

struct Stim {
  int pos;
  int valid;
  int odd;
  int re;
  int im;
};

uint64_t pack_sample(int re, int im) {
  return (static_cast<uint64_t>(im & 0x3ffff) << 18) | static_cast<uint64_t>(re & 0x3ffff);
}

// fft_block_t: valid, mode, odd, 13-bit scale
uint32_t pack_block(int valid, int odd) {
  return (static_cast<uint32_t>(valid) << 15) | (static_cast<uint32_t>(odd) << 13);
}

long long field18(uint64_t word, int lsb) {
  long long value = static_cast<long long>((word >> lsb) & 0x3ffff);
  return (value & 0x20000) ? value - 0x40000 : value;
}

void write_sample(FILE* out, uint64_t word) {
  std::fprintf(out, " %lld %lld %d", field18(word, 0), field18(word, 18),
               static_cast<int>((word >> 36) & 1));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s twiddle_stim.txt twiddle_out.txt [+verilator args]\n",
                 argv[0]);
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
    if (std::fscanf(stim_file, "%d %d %d %d %d", &s.pos, &s.valid, &s.odd, &s.re, &s.im) != 5) {
      std::fprintf(stderr, "bad stimulus line %ld\n", c + 1);
      return 2;
    }
  }
  std::fclose(stim_file);

  FILE* out = std::fopen(argv[2], "w");
  if (!out) {
    std::fprintf(stderr, "cannot open %s\n", argv[2]);
    return 2;
  }

  auto dut = std::make_unique<Vtb_twiddle>(context.get());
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
  dut->i_data = 0;
  dut->i_pos = 0;
  dut->i_block = 0;
  dut->eval();
  for (int c = 0; c < kResetCycles; ++c) tick();
  dut->i_rst_n = 1;

  // Outputs seen in cycle c are the registers loaded at the end of c - 1
  for (long c = 0; c < cycles && !context->gotFinish(); ++c) {
    const Stim& s = stim[c];
    dut->i_pos = s.pos;
    dut->i_block = pack_block(s.valid, s.odd);
    dut->i_data = pack_sample(s.re, s.im);
    dut->eval();
    std::fprintf(out, "%ld %u", c, static_cast<unsigned>(dut->o_pos));
    for (uint64_t word : {dut->o_data_8192, dut->o_data_4096, dut->o_data_1024,
                          dut->o_data_256, dut->o_data_64, dut->o_data_16}) {
      write_sample(out, word);
    }
    std::fprintf(out, "\n");
    tick();
  }
  std::fclose(out);
  dut->final();
  std::printf("harness: %ld cycles\n", cycles);
  return 0;
}
