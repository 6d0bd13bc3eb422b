#include "failure.h"

#include <cstdarg>
#include <cstdio>

namespace jdb {

void fail(const std::string& message) { throw TestFailure(message); }

std::string format(const char* pattern, ...) {
  char buffer[2048];
  va_list args;
  va_start(args, pattern);
  vsnprintf(buffer, sizeof buffer, pattern, args);
  va_end(args);
  return buffer;
}

}  // namespace jdb
