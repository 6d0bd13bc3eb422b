// Coverage data file of one simulation run
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

// Last two parts of the executable's path, for example common_cmult_Vtb
std::string model_name() {
  char path[4096];
  const ssize_t length = readlink("/proc/self/exe", path, sizeof(path) - 1);
  if (length <= 0) return "model";
  path[length] = '\0';
  std::string text(path);
  const size_t last = text.rfind('/');
  const size_t before = last == std::string::npos || last == 0 ? std::string::npos : text.rfind('/', last - 1);
  std::string name = before == std::string::npos ? text : text.substr(before + 1);
  for (char& c : name) {
    if (c == '/') c = '_';
  }
  return name;
}

}  // namespace

namespace {

// JDB_COVERAGE_FILE names the file, or JDB_COVERAGE_DIR a folder for one file per model.
// With neither set the run writes nothing, so a plain make test-<unit> leaves no data behind.
// A harness can build several models one after another, each in its own context, so every
// model writes its own context's points, once, when its final() runs or the run stops.
void write_context(VerilatedContext* context) {
  static int models = 0;

  std::string path;
  const char* file = std::getenv("JDB_COVERAGE_FILE");
  const char* folder = std::getenv("JDB_COVERAGE_DIR");
  if (file && *file) {
    path = file;
    const size_t dot = path.rfind(".dat");
    if (models > 0 && dot != std::string::npos) path.insert(dot, "." + std::to_string(models));
  } else if (folder && *folder) {
    path = std::string(folder) + "/" + model_name() + "_" + std::to_string(getpid()) + "_" +
           std::to_string(models) + ".dat";
  } else {
    // The main of a --binary model writes coverage.dat after final(); send it nowhere
    context->coverageFilename("/dev/null");
    return;
  }
  models++;
  context->coveragep()->write(path.c_str());
  context->coverageFilename(path);
}

VerilatedContext* scope_context() {
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  return scope ? scope->contextp() : Verilated::threadContextp();
}

// $fatal ends the run without final(), so a failing unit test would leave no data
void write_at_exit(void* context) { write_context(static_cast<VerilatedContext*>(context)); }

}  // namespace

extern "C" void jdb_cov_arm() { Verilated::addExitCb(write_at_exit, scope_context()); }

// A later model's context can reuse a freed one's address, so final() drops the exit
// callback it armed instead of keeping a list of contexts already written. Models built
// one after another in one context share its coverage points, which point into each
// model, so final() also drops the points it wrote before its model is freed.
extern "C" void jdb_cov_write() {
  VerilatedContext* context = scope_context();
  Verilated::removeExitCb(write_at_exit, context);
  write_context(context);
  context->coveragep()->clear();
}
