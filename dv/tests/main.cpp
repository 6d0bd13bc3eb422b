// Test runner for one build: runs the named test and prints its verdict
#include <chrono>
#include <cstdio>
#include <cstring>
#include <string>

#include "registry.h"
#include "verilated.h"

namespace jdb {

std::vector<TestInfo>& registry() {
  static std::vector<TestInfo> tests;
  return tests;
}

void note(const std::string& text) {
  std::printf("NOTE %s\n", text.c_str());
  std::fflush(stdout);
}

}  // namespace jdb

int main(int argc, char** argv) {
  using namespace jdb;
  Verilated::commandArgs(argc, argv);
  Verilated::randReset(2);
  // A failed assertion ends the test through gotFinish, so the verdict line is still printed
  Verilated::fatalOnError(false);

  std::string wanted;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--list") == 0) {
      for (const auto& test : registry()) {
        if (test.channels == NUM_CHANNELS) std::printf("%s %s\n", test.name.c_str(), test.set == Set::Long ? "long" : "ci");
      }
      return 0;
    }
    if (std::strcmp(argv[i], "--test") == 0 && i + 1 < argc) wanted = argv[++i];
    if (std::strcmp(argv[i], "--no-assert") == 0) keep_asserts_off() = true;
  }
  for (const auto& test : registry()) {
    if (test.name != wanted) continue;
    if (test.channels != NUM_CHANNELS) {
      std::printf("FAIL %s: needs the %d-channel build\n", wanted.c_str(), test.channels);
      return 1;
    }
    const auto start = std::chrono::steady_clock::now();
    int64_t cycles = 0;
    std::string verdict;
    bool passed = false;
    try {
      Env env(test.name, seed_from_name(test.name), test.watchdog);
      try {
        test.body(env);
        passed = env.violations() == 0;
        if (!passed) {
          verdict = format("%lld port timing faults, first: %s", static_cast<long long>(env.violations()),
                           env.first_violation().c_str());
        }
      } catch (const TestFailure& failure) {
        cycles = env.cycle();
        if (env.violations() > 0) {
          throw TestFailure(std::string(failure.what()) + format("; also %lld port timing faults, first: %s",
                                                                  static_cast<long long>(env.violations()),
                                                                  env.first_violation().c_str()));
        }
        throw;
      } catch (...) {
        cycles = env.cycle();
        throw;
      }
      cycles = env.cycle();
      for (int ch = 0; ch < NUM_CHANNELS; ch++) {
        std::printf("NOTE beat digest channel %d: %lld beats, %016llx\n", ch,
                    static_cast<long long>(env.monitor[ch].beats),
                    static_cast<unsigned long long>(env.monitor[ch].digest));
      }
    } catch (const TestFailure& failure) {
      verdict = failure.what();
    } catch (const std::exception& error) {
      verdict = std::string("exception: ") + error.what();
    }
    const double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::printf("NOTE cycles=%lld wall=%.1fs\n", static_cast<long long>(cycles), wall);
    if (passed) {
      std::printf("PASS %s\n", wanted.c_str());
      return 0;
    }
    std::printf("FAIL %s: %s\n", wanted.c_str(), verdict.c_str());
    return 1;
  }
  std::printf("FAIL %s: no such test in this build\n", wanted.c_str());
  return 1;
}
