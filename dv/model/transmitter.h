// OFDM transmitter at 204.8 Msps with prefix and roll-off windowing
#pragma once

#include <complex>
#include <deque>
#include <map>
#include <vector>

#include "dsp.h"
#include "tables.h"

namespace jdb {

struct TxSymbol {
  int64_t start = 0;  // first sample of the prefix, in 204.8 Msps samples
  int fft_size = 0;
  int prefix = 0;
  int rolloff = 0;
  int pattern_index = 0;
  int table_id = 0;
  std::vector<std::complex<float>> cells;  // by subcarrier index
};

class Transmitter {
 public:
  Transmitter(const TableSet& tables, uint64_t seed, int pattern_start);

  // Tables used from tx symbol `symbol` on; returns the table id
  int schedule_tables(int64_t symbol, const TableSet& tables);
  const TableSet& tables(int id) const { return table_sets_[id]; }
  int table_id_for(int64_t symbol) const;

  cplx sample(int64_t n);  // samples must be asked for in rising order
  void release_before(int64_t n);

  const std::vector<TxSymbol>& symbols() const { return symbols_; }
  int64_t symbols_generated() const { return static_cast<int64_t>(symbols_.size()); }
  // The symbol being sent at `time`, counted from the start of its prefix (-1 before the first)
  int64_t symbol_at(double time) const;

  // Without the cyclic suffix the falling taper carries independent noise at the body's
  // power, as the acquisition unit test sends it. Set before the first sample.
  void set_suffix(bool on) { suffix_ = on; }

 private:
  void generate_symbol();
  cplx random_qam(int levels);

  Rng rng_;
  Rng tail_rng_;
  bool suffix_ = true;
  int pattern_start_;
  std::vector<TableSet> table_sets_;
  std::map<int64_t, int> schedule_;
  std::vector<std::vector<uint8_t>> cp_refs_;
  std::vector<std::vector<uint8_t>> sp_refs_;
  std::vector<TxSymbol> symbols_;
  std::deque<cplx> buffer_;
  int64_t buffer_base_ = 0;
  int64_t next_start_ = 0;
  int64_t pattern_count_ = 0;
};

}  // namespace jdb
