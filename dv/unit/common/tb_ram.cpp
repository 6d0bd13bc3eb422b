// RAM wrappers, flops or macros, against a reference memory
#include <memory>
#include <vector>

#include "tb_common.h"
#include "verilated.h"

#ifdef RF_1R1W
#include "Vjdb_rf_1r1w.h"
using Dut = Vjdb_rf_1r1w;
#else
#include "Vjdb_ram_sp.h"
using Dut = Vjdb_ram_sp;
#endif

#ifndef WIDTH
#define WIDTH 32
#endif
#ifndef DEPTH
#define DEPTH 1024
#endif

namespace {

constexpr long kCycles = 40000;
constexpr uint64_t kMask = (WIDTH >= 64) ? ~0ULL : ((1ULL << WIDTH) - 1);
// Arrays of up to 4,096 bits stay in flops with the macros too
#ifdef JDB_ASAP7_MACROS
constexpr bool kMacro = WIDTH * DEPTH > 4096;
#else
constexpr bool kMacro = false;
#endif

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Dut>(context.get());
  std::mt19937_64 rng(83);
  std::vector<uint64_t> memory(DEPTH, 0);
  std::vector<bool> written(DEPTH, false);
  uint64_t expected = 0;
  bool known = false;
  bool dropped = false;
  long checks = 0;
  long errors = 0;
  long collisions = 0;

  dut->i_clk = 0;
  dut->eval();
  for (long cycle = 0; cycle < kCycles; ++cycle) {
    // Fill first, then mixed traffic with idle cycles
    const bool fill = cycle < DEPTH;
    const uint64_t data = rng() & kMask;
#ifdef RF_1R1W
    const unsigned waddr = fill ? cycle : rng() % DEPTH;
    unsigned raddr = rng() % DEPTH;
    const bool write = fill || rng() % 3 == 0;
    bool read = !fill && rng() % 2 == 0;
    // Some collisions on purpose, with the read marked as dropped, the others moved off
    const bool collide = write && read && written[waddr] && rng() % 8 == 0;
    if (collide) {
      raddr = waddr;
    } else if (write && read && raddr == waddr) {
      raddr = (raddr + 1) % DEPTH;
    }
    dut->i_we = write;
    dut->i_waddr = waddr;
    dut->i_wdata = data;
    dut->i_re = read;
    dut->i_raddr = raddr;
    dut->i_drop = collide;
#else
    const unsigned waddr = fill ? cycle : rng() % DEPTH;
    const unsigned raddr = waddr;
    const bool enable = fill || rng() % 4 != 0;
    const bool write = fill || (enable && rng() % 3 == 0);
    const bool read = enable && !write;
    dut->i_en = enable;
    dut->i_we = write;
    dut->i_addr = waddr;
    dut->i_wdata = data;
#endif
    if (read) {
      expected = memory[raddr];
      known = written[raddr];
#ifdef RF_1R1W
      dropped = collide;
#endif
    }
    if (write) {
      memory[waddr] = data;
      written[waddr] = true;
    }

    dut->i_clk = 1;
    context->timeInc(1);
    dut->eval();
    dut->i_clk = 0;
    context->timeInc(1);
    dut->eval();

    // The macro model returns a random word on a collision, neither the old nor the new one.
    // The wrapper then holds that word until the next read. Flops return the old word.
    if (kMacro && known && dropped) {
      collisions += read;
      const uint64_t seen = static_cast<uint64_t>(dut->o_rdata) & kMask;
      if (seen == expected || seen == (data & kMask)) {
        if (++errors < 5) {
          std::printf("  cycle %ld: collision read 0x%llx, a defined word\n", cycle,
                      static_cast<unsigned long long>(seen));
        }
      }
      continue;
    }
    if (!kMacro) {
      collisions += read && dropped;
    }
    if (known) {
      ++checks;
      if ((static_cast<uint64_t>(dut->o_rdata) & kMask) != expected) {
        if (++errors < 5) {
          std::printf("  cycle %ld: read 0x%llx, expected 0x%llx\n", cycle,
                      static_cast<unsigned long long>(dut->o_rdata),
                      static_cast<unsigned long long>(expected));
        }
      }
    }
  }

  std::printf("  %ld read-data checks, %ld collisions, %ld mismatches\n", checks, collisions, errors);
  dut->final();
  char name[80];
#ifdef RF_1R1W
  const char *kind = "rf_1r1w";
#else
  const char *kind = "ram_sp";
#endif
#ifdef JDB_ASAP7_MACROS
  const char *mapping = "macros";
#else
  const char *mapping = "flops";
#endif
  std::snprintf(name, sizeof name, "test-common %s %dx%d %s", kind, DEPTH, WIDTH, mapping);
#ifdef RF_1R1W
  const bool collided = collisions > 0;
#else
  const bool collided = true;
#endif
  return tb::finish(name, errors == 0 && checks > 0 && collided);
}
