// Cycle driver: one stimulus line in, one observation line out, per clock cycle
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Vjdb_resampler_tb.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s stimulus observed [+verilator args]\n", argv[0]);
    return 2;
  }
  std::FILE* in = std::fopen(argv[1], "r");
  std::FILE* out = std::fopen(argv[2], "w");
  if (in == nullptr || out == nullptr) {
    std::fprintf(stderr, "cannot open %s or %s\n", argv[1], argv[2]);
    return 2;
  }

  const auto top = std::make_unique<Vjdb_resampler_tb>(context.get());
  top->i_clk = 0;
  top->eval();

  int rst_n, valid, re, im, adj_valid, skip_valid, skip;
  unsigned step;
  int adj;
  long cycles = 0;
  while (std::fscanf(in, "%d %d %d %d %u %d %d %d %d", &rst_n, &valid, &re, &im, &step, &adj_valid,
                     &adj, &skip_valid, &skip) == 9) {
    // Inputs for this cycle, then observe the outputs of this cycle before the edge
    top->i_rst_n = rst_n;
    top->i_valid = valid;
    top->i_sample = (static_cast<uint32_t>(im & 0xffff) << 16) | static_cast<uint32_t>(re & 0xffff);
    top->i_step = step;
    top->i_phase_adj_valid = adj_valid;
    top->i_phase_adj = static_cast<uint32_t>(adj);
    top->i_skip_valid = skip_valid;
    top->i_skip = static_cast<uint32_t>(skip) & 0x1fff;
    top->eval();
    const auto as_signed = [](uint32_t word, int shift) {
      return static_cast<int>(static_cast<int16_t>((word >> shift) & 0xffff));
    };
    std::fprintf(out, "%d %d %d %d %d %d\n", top->o_valid, as_signed(top->o_sample, 0),
                 as_signed(top->o_sample, 16), top->o_hb_valid, as_signed(top->o_hb_sample, 0),
                 as_signed(top->o_hb_sample, 16));
    top->i_clk = 1;
    top->eval();
    top->i_clk = 0;
    top->eval();
    ++cycles;
  }
  top->final();
  std::fclose(in);
  std::fclose(out);
  std::printf("simulated %ld cycles\n", cycles);
  return 0;
}
