// Transaction-level model of one channel's output stream
#pragma once

#include <climits>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ideal_rx.h"
#include "tables.h"
#include "transmitter.h"

namespace jdb {

struct OutCell {
  int16_t re = 0;
  int16_t im = 0;
  uint8_t reliability = 0;
  int index = 0;
  int type = 0;
  int zero = 0;
  bool last = false;
  uint16_t symbol = 0;
};

OutCell decode_beat(uint64_t data, bool last, uint16_t user);
constexpr double OUTPUT_UNIT = 4096.0;  // Q3.12

struct SymbolReport {
  uint16_t symbol = 0;
  int64_t tx_symbol = -1;
  int beats = 0;
  double error_power = 0.0;   // data cells against the sent cells
  double signal_power = 0.0;
  double ideal_error = 0.0;
  double ideal_signal = 0.0;
  double delay = 0.0;         // residual delay of the output
  double ideal_delay = 0.0;
  double phase = 0.0;         // common phase of the output against the sent cells
  cplx cross = 0.0;           // sum of output times conjugate sent cell, data cells
  double edge_error = 0.0;    // data cells within 8 subcarriers of an excluded one
  double edge_signal = 0.0;
  double edge_ideal_error = 0.0;
  double output_power = 0.0;
  double reliability_error = 0.0;  // mean of reliability less the true SNR, dB, data cells
  int reliability_cells = 0;
  int reliability_zero = 0;
  int64_t end_cycle = 0;
};

// Which bank each symbol number uses, from the commits a test made
class BankSchedule {
 public:
  explicit BankSchedule(const TableSet& initial) { changes_[INT64_MIN] = initial; }
  // Symbols numbered `from` onward (unwrapped) use `tables`
  void apply_at(int64_t from, const TableSet& tables) { changes_[from] = tables; }
  const TableSet& at(int64_t symbol) const { return (--changes_.upper_bound(symbol))->second; }
  void clear_after(int64_t from) { changes_.erase(changes_.lower_bound(from), changes_.end()); }

 private:
  std::map<int64_t, TableSet> changes_;
};

class OutputChecker {
 public:
  OutputChecker(const std::string& label, const Transmitter& tx, const IdealReceiver& ideal, BankSchedule& banks);

  // Checks one whole output symbol; throws TestFailure on the first mismatch
  SymbolReport check(const std::vector<uint64_t>& data, const std::vector<bool>& last,
                     const std::vector<uint16_t>& user, int64_t end_cycle, bool with_ideal);

  // Checks the beats that a reset let out of a symbol it cut, as the leading part of that
  // symbol; throws TestFailure on the first mismatch
  SymbolReport check_cut(const std::vector<uint64_t>& data, const std::vector<bool>& last,
                         const std::vector<uint16_t>& user, int64_t end_cycle);

  // Forget the symbol-number alignment, as after a reset or loss of lock
  void resync() { aligned_ = false; }
  // Symbol numbers start again from 0, as after a global or channel reset
  void restart() {
    aligned_ = false;
    any_ = false;
    checked_ = 0;
    first_sent_ = INT64_MIN;
  }
  // The same, for a reset that ended while sent symbol `first_sent` came in. Symbol 0 of the
  // new count is windowed from samples taken after the reset, so every symbol n that follows
  // must be sent symbol first_sent + n or later.
  void restart(int64_t first_sent) {
    restart();
    first_sent_ = first_sent;
  }
  // Floor on each symbol's own MER, which tells a corrupted or misnumbered symbol
  double min_symbol_mer_db = 20.0;
  // True SNR of a data cell in dB, for the reliability field; unset skips it
  std::function<double(int)> true_snr_db;
  // Sees the beats of every whole symbol once they have passed the checks
  std::function<void(const std::vector<OutCell>&, const SymbolReport&)> inspect;
  bool aligned() const { return aligned_; }
  int64_t unwrap(uint16_t symbol);
  int64_t tx_offset() const { return offset_; }
  int64_t last_symbol() const { return last_unwrapped_; }
  int checked() const { return checked_; }

 private:
  int64_t identify(const std::vector<OutCell>& cells) const;
  int64_t place(const std::vector<OutCell>& cells, const std::string& where, SymbolReport& report);
  void check_first_sent(int64_t found, uint16_t symbol, const std::string& where) const;

  std::string label_;
  const Transmitter& tx_;
  const IdealReceiver& ideal_;
  BankSchedule& banks_;
  bool aligned_ = false;
  bool any_ = false;
  int64_t offset_ = 0;
  int64_t last_unwrapped_ = 0;
  uint16_t last_raw_ = 0;
  int checked_ = 0;
  int64_t first_sent_ = INT64_MIN;
};

struct MerSummary {
  cplx gain = 1.0;            // least-squares complex gain of the output on the sent cells
  double corrected_db = 0.0;  // MER once that gain is divided out
  double dut_db = 0.0;
  double ideal_db = 0.0;
  double edge_db = 0.0;        // data cells within 8 subcarriers of an exclusion
  double edge_ideal_db = 0.0;
  double rms_delay = 0.0;
  int symbols = 0;
};

MerSummary summarize(const std::vector<SymbolReport>& reports, size_t skip);

}  // namespace jdb
