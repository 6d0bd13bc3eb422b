// One channel's stimulus, reference model and output checks
#pragma once

#include <memory>
#include <string>
#include <vector>

#include "channel.h"
#include "env.h"
#include "ideal_rx.h"
#include "ref_model.h"
#include "transmitter.h"

namespace jdb {

class ChannelRig {
 public:
  ChannelRig(const std::string& label, const TableSet& tables, const ChannelConfig& config, uint64_t seed,
             int pattern_start);

  void attach(Env& env, int ch);
  // Checks every symbol the monitor has completed; returns how many
  int drain(Env& env, bool with_ideal = true);
  // Cycles per symbol at the input rate
  int64_t symbol_cycles() const { return 2 * (tables.fft_size + tables.prefix); }

  TableSet tables;
  Transmitter tx;
  Channel channel;
  IdealReceiver ideal;
  BankSchedule banks;
  OutputChecker checker;
  std::vector<SymbolReport> reports;
  int ch = 0;
  int64_t first_sample_cycle = -1;
  int64_t first_output_cycle = -1;
  int64_t next_trace = 0;
  uint32_t last_state = 0xffffffffu;
  std::string label;
};

}  // namespace jdb
