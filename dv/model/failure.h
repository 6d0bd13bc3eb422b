// Test failure reporting
#pragma once

#include <stdexcept>
#include <string>

namespace jdb {

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

[[noreturn]] void fail(const std::string& message);
std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

}  // namespace jdb
