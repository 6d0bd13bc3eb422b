// Test environment: clock, resets, agents and the cycle watchdog
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "dsp.h"
#include "dut.h"
#include "failure.h"

namespace jdb {

// Debug aid for looking past a known assertion; the runner never sets it
bool& keep_asserts_off();

// One output beat as seen on the stream
struct Beat {
  uint64_t data = 0;
  bool last = false;
  uint16_t user = 0;
  int64_t cycle = 0;
};

struct OutSymbol {
  std::vector<Beat> beats;
  int64_t end_cycle = 0;
};

// Real-time sample source for one channel. A sample refused outside reset is
// counted as dropped and lost, as the downconverter cannot wait.
class SampleSource {
 public:
  std::function<uint32_t()> generator;
  bool enabled = false;
  int64_t gap_until = 0;
  int64_t accepted = 0;
  int64_t dropped = 0;
  int64_t lost_in_reset = 0;
  int64_t accepted_in_reset = 0;
  int64_t last_drop_cycle = -1;

  bool has_current = false;
  uint32_t current = 0;
};

struct ReadyPolicy {
  double probability = 1.0;          // per-cycle TREADY high
  double stall_chance = 0.0;         // per-cycle chance to start a long stall
  int stall_min = 0;
  int stall_max = 0;
  int64_t stall_until = 0;
};

class StreamMonitor {
 public:
  ReadyPolicy policy;
  std::deque<OutSymbol> symbols;
  OutSymbol partial;
  int64_t beats = 0;
  int64_t stable_checks = 0;
  bool previous_valid = false;
  bool previous_ready = false;
  uint64_t previous_data = 0;
  bool previous_last = false;
  uint16_t previous_user = 0;
  int64_t truncated_by_reset = 0;
  std::vector<OutSymbol> cut;  // the beats of every symbol a reset cut, in order
  int64_t reset_age = -1;  // edges since the channel reset was asserted, -1 out of reset
  bool cut_pending = false;  // the beat held across a reset still belongs to the cut symbol
  // FNV-1a over every accepted beat, to compare two runs beat by beat
  uint64_t digest = 0xcbf29ce484222325ull;
};

// AXI4-Lite manager with random gaps between channels and responses
class AxiLiteManager {
 public:
  struct Op {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strb = 0xf;
    // Results
    bool done = false;
    uint32_t rdata = 0;
    int resp = 0;
    int64_t issue_cycle = 0;
    int64_t done_cycle = 0;
  };
  std::shared_ptr<Op> current;
  // A read on the read channels while the current write is still open
  std::shared_ptr<Op> side_read;
  bool side_addr_done = false;
  bool aw_done = false, w_done = false, addr_done = false;
  int64_t aw_start = 0, w_start = 0, resp_ready_at = 0;
  bool random_delays = true;
  bool bvalid_prev = false, rvalid_prev = false;
  uint32_t rdata_prev = 0;
  int rresp_prev = 0, bresp_prev = 0;
  bool bready_prev = false, rready_prev = false;
};

class Env {
 public:
  Env(const std::string& test_name, uint64_t seed, int64_t watchdog_cycles);
  ~Env();

  Dut& dut() { return *dut_; }
  int64_t cycle() const { return cycle_; }
  Rng& rng() { return rng_; }
  const std::string& name() const { return name_; }

  void step(int64_t count = 1);
  void run_until(const std::function<bool()>& done, int64_t limit, const std::string& what);

  // Resets. Each release leaves the next access to the caller in the first cycle out of reset.
  void global_reset(int cycles = 16);
  void assert_global_reset();
  void release_global_reset();
  void set_channel_reset_port(int ch, bool in_reset);
  // The RESET register bit is followed from the AXI4-Lite traffic. It holds the channel
  // from the cycle in which the response to its write is first offered.
  bool channel_in_reset(int ch) const { return port_reset_[ch] || reg_reset_[ch] || global_reset_; }
  bool register_reset(int ch) const { return reg_reset_[ch]; }
  // Cycles of the last register reset, from its first cycle to the first cycle out of it
  int64_t register_reset_start(int ch) const { return reg_reset_start_[ch]; }
  int64_t register_reset_end(int ch) const { return reg_reset_end_[ch]; }

  // AXI4-Lite, blocking while the rest of the bench runs
  std::shared_ptr<AxiLiteManager::Op> start_read(uint32_t addr);
  std::shared_ptr<AxiLiteManager::Op> start_write(uint32_t addr, uint32_t data, uint32_t strb = 0xf);
  // Drives ARVALID from the current cycle, beside a write that has not finished
  std::shared_ptr<AxiLiteManager::Op> start_side_read(uint32_t addr);
  void wait(const std::shared_ptr<AxiLiteManager::Op>& op);
  uint32_t read(uint32_t addr, int* resp = nullptr);
  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xf);
  void write_ok(uint32_t addr, uint32_t data);
  uint32_t read_ok(uint32_t addr);

  // Port-timing faults are collected so that the test can go on; the test
  // fails at its end if any was seen.
  void violation(const std::string& message);
  int64_t violations() const { return violation_count_; }
  const std::string& first_violation() const { return first_violation_; }

  SampleSource source[NUM_CHANNELS];
  StreamMonitor monitor[NUM_CHANNELS];
  AxiLiteManager axil;

 private:
  void observe();
  void drive();
  void drive_axil();
  void observe_axil();
  void follow_register_reset();

  std::string name_;
  Rng rng_;
  int64_t watchdog_;
  int64_t cycle_ = 0;
  std::unique_ptr<Dut> dut_;
  int64_t violation_count_ = 0;
  std::string first_violation_;
  bool global_reset_ = true;
  int64_t global_reset_age_ = 0;
  bool port_reset_[NUM_CHANNELS] = {};
  bool reg_reset_[NUM_CHANNELS] = {};
  int64_t reg_reset_start_[NUM_CHANNELS] = {};
  int64_t reg_reset_end_[NUM_CHANNELS] = {};
  bool reset_previous_[NUM_CHANNELS];
  int64_t ready_check_from_ = 2;
  std::deque<std::shared_ptr<AxiLiteManager::Op>> axil_queue_;
};

}  // namespace jdb
