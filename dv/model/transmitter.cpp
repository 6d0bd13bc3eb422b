#include "transmitter.h"

#include <algorithm>
#include <stdexcept>

namespace jdb {

Transmitter::Transmitter(const TableSet& tables, uint64_t seed, int pattern_start)
    : rng_(seed), tail_rng_(seed ^ 0x5bd1e9955bd1e995ull), pattern_start_(pattern_start) {
  schedule_tables(0, tables);
}

int Transmitter::schedule_tables(int64_t symbol, const TableSet& tables) {
  if (symbol < symbols_generated()) throw std::runtime_error("table change scheduled in the past");
  table_sets_.push_back(tables);
  cp_refs_.push_back(lfsr_sequence(tables.cp_lfsr, tables.fft_size));
  sp_refs_.push_back(lfsr_sequence(tables.sp_lfsr, tables.fft_size));
  int id = static_cast<int>(table_sets_.size()) - 1;
  schedule_[symbol] = id;
  return id;
}

int Transmitter::table_id_for(int64_t symbol) const {
  auto found = schedule_.upper_bound(symbol);
  --found;
  return found->second;
}

cplx Transmitter::random_qam(int levels) {
  // Square QAM with unit average power
  const int side = (levels == 16) ? 4 : 16;
  const double norm = std::sqrt(2.0 * (side * side - 1) / 3.0);
  int i = 2 * rng_.range(0, side - 1) - (side - 1);
  int q = 2 * rng_.range(0, side - 1) - (side - 1);
  return cplx(i, q) / norm;
}

void Transmitter::generate_symbol() {
  const int64_t index = symbols_generated();
  const int id = table_id_for(index);
  const TableSet& tables = table_sets_[id];
  const int n = tables.fft_size;
  const int prefix = tables.prefix;
  const int rolloff = tables.rolloff;

  TxSymbol symbol;
  symbol.start = next_start_;
  symbol.fft_size = n;
  symbol.prefix = prefix;
  symbol.rolloff = rolloff;
  symbol.pattern_index = static_cast<int>((pattern_start_ + pattern_count_) % tables.sp.period);
  symbol.table_id = id;
  symbol.cells.assign(n, 0.0f);

  // Cells
  std::vector<cplx> bins(n);
  for (int k = 0; k < n; k++) {
    cplx value;
    switch (tables.cell(k, symbol.pattern_index)) {
      case CellType::Excluded: value = 0.0; break;
      case CellType::Plc: value = random_qam(16); break;
      case CellType::ContinuousPilot:
        value = tables.pilot_amplitude * (cp_refs_[id][k] ? -1.0 : 1.0);
        break;
      case CellType::ScatteredPilot:
        value = tables.pilot_amplitude * (sp_refs_[id][k] ? -1.0 : 1.0);
        break;
      case CellType::Data: value = random_qam(256); break;
    }
    symbol.cells[k] = std::complex<float>(value);
    bins[index_to_bin(k, n)] = value;
  }
  fft(bins, true);
  double body_power = 0.0;
  if (!suffix_) {
    for (const cplx& value : bins) body_power += std::norm(value);
    body_power /= n;
  }

  // Prefix, body and postfix with raised-cosine tapers over the roll-off
  const int64_t base = symbol.start - buffer_base_;
  const int extended = n + prefix + rolloff;
  if (static_cast<int64_t>(buffer_.size()) < base + extended) buffer_.resize(base + extended, 0.0);
  for (int i = 0; i < extended; i++) {
    double weight = 1.0;
    if (i < rolloff) {
      weight = 0.5 * (1.0 - std::cos(PI * (i + 0.5) / rolloff));
    } else if (i >= n + prefix) {
      weight = 0.5 * (1.0 + std::cos(PI * (i - n - prefix + 0.5) / rolloff));
    }
    int source = ((i - prefix) % n + n) % n;
    const cplx value = (i >= n + prefix && !suffix_) ? std::sqrt(body_power) * tail_rng_.cgauss() : bins[source];
    buffer_[base + i] += weight * value;
  }

  next_start_ += n + prefix;
  pattern_count_++;
  symbols_.push_back(std::move(symbol));
}

cplx Transmitter::sample(int64_t n) {
  if (n < buffer_base_) throw std::runtime_error("transmitter sample already released");
  while (n >= next_start_) generate_symbol();
  return buffer_[n - buffer_base_];
}

void Transmitter::release_before(int64_t n) {
  while (buffer_base_ < n && !buffer_.empty() && buffer_base_ < next_start_) {
    buffer_.pop_front();
    buffer_base_++;
  }
}

int64_t Transmitter::symbol_at(double time) const {
  auto after = std::upper_bound(symbols_.begin(), symbols_.end(), time,
                                [](double t, const TxSymbol& symbol) { return t < symbol.start; });
  return static_cast<int64_t>(after - symbols_.begin()) - 1;
}

}  // namespace jdb
