// Named tests and their build
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "env.h"

namespace jdb {

enum class Set { Ci, Long };

struct TestInfo {
  std::string name;
  int channels;           // build the test needs
  int64_t watchdog;       // cycles
  std::function<void(Env&)> body;
  Set set;
};

std::vector<TestInfo>& registry();

struct Register {
  Register(const char* name, int channels, int64_t watchdog, std::function<void(Env&)> body, Set set = Set::Ci) {
    registry().push_back(TestInfo{name, channels, watchdog, std::move(body), set});
  }
};

// Measured values a test prints beside its verdict
void note(const std::string& text);

}  // namespace jdb
