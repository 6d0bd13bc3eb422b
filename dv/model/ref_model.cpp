#include "ref_model.h"

#include <cmath>

#include "failure.h"

namespace jdb {

OutCell decode_beat(uint64_t data, bool last, uint16_t user) {
  OutCell cell;
  cell.re = static_cast<int16_t>(data & 0xffff);
  cell.im = static_cast<int16_t>((data >> 16) & 0xffff);
  cell.reliability = static_cast<uint8_t>((data >> 32) & 0xff);
  cell.index = static_cast<int>((data >> 40) & 0x1fff);
  cell.type = static_cast<int>((data >> 53) & 0x3);
  cell.zero = static_cast<int>(data >> 55);
  cell.last = last;
  cell.symbol = user;
  return cell;
}

OutputChecker::OutputChecker(const std::string& label, const Transmitter& tx, const IdealReceiver& ideal,
                             BankSchedule& banks)
    : label_(label), tx_(tx), ideal_(ideal), banks_(banks) {}

int64_t OutputChecker::unwrap(uint16_t symbol) {
  if (!any_) {
    any_ = true;
    last_raw_ = symbol;
    last_unwrapped_ = symbol;
    return symbol;
  }
  int16_t step = static_cast<int16_t>(static_cast<uint16_t>(symbol - last_raw_));
  return last_unwrapped_ + step;
}

// The sent symbol whose data cells best match the output
int64_t OutputChecker::identify(const std::vector<OutCell>& cells) const {
  const int64_t newest = tx_.symbols_generated() - 1;
  int64_t best = -1;
  double best_score = 0.0;
  for (int64_t s = newest; s >= 0 && s > newest - 96; s--) {
    const TxSymbol& sent = tx_.symbols()[s];
    const TableSet& tables = tx_.tables(sent.table_id);
    cplx cross = 0.0;
    double out_power = 0.0, sent_power = 0.0;
    for (const auto& cell : cells) {
      if (cell.index >= sent.fft_size) continue;
      if (tables.cell(cell.index, sent.pattern_index) != CellType::Data) continue;
      cplx y(cell.re, cell.im);
      cplx x(sent.cells[cell.index]);
      cross += y * std::conj(x);
      out_power += std::norm(y);
      sent_power += std::norm(x);
    }
    if (out_power <= 0 || sent_power <= 0) continue;
    double score = std::abs(cross) / std::sqrt(out_power * sent_power);
    if (score > best_score) {
      best_score = score;
      best = s;
    }
  }
  return best_score > 0.5 ? best : -1;
}

// Symbol order and the pairing of an output symbol with its sent symbol, for whole and cut symbols
int64_t OutputChecker::place(const std::vector<OutCell>& cells, const std::string& where, SymbolReport& report) {
  const uint16_t symbol = cells.front().symbol;
  const int64_t unwrapped = unwrap(symbol);
  if (any_ && checked_ > 0 && unwrapped <= last_unwrapped_) {
    fail(where + format(": symbol number went from %lld to %lld", static_cast<long long>(last_unwrapped_),
                        static_cast<long long>(unwrapped)));
  }
  last_raw_ = symbol;
  last_unwrapped_ = unwrapped;

  if (!aligned_) {
    const int64_t found = identify(cells);
    if (found < 0) fail(where + ": output matches no sent symbol");
    offset_ = found - unwrapped;
    aligned_ = true;
    check_first_sent(found, symbol, where);
  }
  const int64_t tx_index = unwrapped + offset_;
  if (tx_index < 0 || tx_index >= tx_.symbols_generated()) fail(where + ": symbol number maps to no sent symbol");
  report.tx_symbol = tx_index;
  return unwrapped;
}

SymbolReport OutputChecker::check(const std::vector<uint64_t>& data, const std::vector<bool>& last,
                                  const std::vector<uint16_t>& user, int64_t end_cycle, bool with_ideal) {
  SymbolReport report;
  report.end_cycle = end_cycle;
  report.beats = static_cast<int>(data.size());
  std::vector<OutCell> cells;
  cells.reserve(data.size());
  for (size_t i = 0; i < data.size(); i++) cells.push_back(decode_beat(data[i], last[i], user[i]));
  const uint16_t symbol = cells.front().symbol;
  report.symbol = symbol;
  auto where = [&](int beat) {
    return format("%s symbol %u beat %d (cycle %lld)", label_.c_str(), symbol, beat, static_cast<long long>(end_cycle));
  };

  // Framing
  for (size_t i = 0; i < cells.size(); i++) {
    if (cells[i].symbol != symbol) fail(where(static_cast<int>(i)) + format(": tuser %u inside the symbol", cells[i].symbol));
    if (cells[i].zero != 0) fail(where(static_cast<int>(i)) + ": tdata[63:55] not zero");
    if (cells[i].last != (i + 1 == cells.size())) fail(where(static_cast<int>(i)) + ": tlast misplaced");
  }
  const int64_t unwrapped = place(cells, where(0), report);
  const int64_t tx_index = report.tx_symbol;
  const TxSymbol& sent = tx_.symbols()[tx_index];
  const TableSet& bank = banks_.at(unwrapped);
  const TableSet& sent_tables = tx_.tables(sent.table_id);

  // Map: every active subcarrier once, ascending, with its type
  size_t beat = 0;
  for (int k = 0; k < bank.fft_size; k++) {
    CellType type = bank.cell(k, sent.pattern_index);
    if (type == CellType::Excluded) continue;
    if (beat >= cells.size()) {
      fail(where(static_cast<int>(beat)) + format(": %zu beats, expected more (next subcarrier %d, %s)", cells.size(), k, cell_type_name(type)));
    }
    const OutCell& cell = cells[beat];
    if (cell.index != k) {
      fail(where(static_cast<int>(beat)) + format(": subcarrier %d expected, %d seen", k, cell.index));
    }
    if (cell.type != static_cast<int>(type)) {
      fail(where(static_cast<int>(beat)) + format(": subcarrier %d type %s expected, %s seen (pattern index %d)", k,
                                                  cell_type_name(type), cell_type_name(static_cast<CellType>(cell.type)),
                                                  sent.pattern_index));
    }
    beat++;
  }
  if (beat != cells.size()) fail(where(static_cast<int>(beat)) + format(": %zu beats, %zu expected", cells.size(), beat));

  // Error against the sent cells, on cells that are data in both maps
  std::vector<cplx> equalized(sent.fft_size, 0.0);
  for (const auto& cell : cells) {
    if (cell.index < sent.fft_size) equalized[cell.index] = cplx(cell.re, cell.im) / OUTPUT_UNIT;
  }
  cplx rotation = 0.0;
  for (const auto& cell : cells) {
    if (cell.type != static_cast<int>(CellType::Data) || cell.index >= sent.fft_size) continue;
    if (sent_tables.cell(cell.index, sent.pattern_index) != CellType::Data) continue;
    cplx x(sent.cells[cell.index]);
    report.error_power += std::norm(equalized[cell.index] - x);
    report.signal_power += std::norm(x);
    rotation += equalized[cell.index] * std::conj(x);
    report.output_power += std::norm(equalized[cell.index]);
  }
  report.phase = std::arg(rotation);
  report.cross = rotation;

  if (true_snr_db) {
    for (const auto& cell : cells) {
      if (cell.type != static_cast<int>(CellType::Data)) continue;
      if (cell.reliability == 0) {
        report.reliability_zero++;
        continue;
      }
      report.reliability_error += cell.reliability / 4.0 - true_snr_db(cell.index);
      report.reliability_cells++;
    }
    if (report.reliability_cells) report.reliability_error /= report.reliability_cells;
  }
  report.delay = residual_delay(equalized, sent, sent_tables);
  if (report.signal_power > 0 && report.error_power > 0) {
    const double mer = db10(report.signal_power / report.error_power);
    if (mer < min_symbol_mer_db) {
      const int64_t match = identify(cells);
      fail(where(0) + format(": symbol MER %.1f dB against sent symbol %lld, floor %.1f dB (%s)", mer,
                             static_cast<long long>(tx_index), min_symbol_mer_db,
                             match < 0 ? "matches no sent symbol"
                                       : format("matches sent symbol %lld", static_cast<long long>(match)).c_str()));
    }
  }

  if (with_ideal) {
    IdealSymbol ideal = ideal_.receive(tx_index, bank.backoff);
    if (ideal.valid) {
      for (const auto& cell : cells) {
        if (cell.type != static_cast<int>(CellType::Data) || cell.index >= sent.fft_size) continue;
        if (sent_tables.cell(cell.index, sent.pattern_index) != CellType::Data) continue;
        cplx x(sent.cells[cell.index]);
        const double ideal_error = std::norm(ideal.equalized[cell.index] - x);
        report.ideal_error += ideal_error;
        report.ideal_signal += std::norm(x);
        bool near_edge = false;
        for (int d = -8; d <= 8 && !near_edge; d++) {
          const int k = cell.index + d;
          near_edge = k < 0 || k >= bank.fft_size || bank.is_excluded(k);
        }
        if (near_edge) {
          report.edge_error += std::norm(equalized[cell.index] - x);
          report.edge_ideal_error += ideal_error;
          report.edge_signal += std::norm(x);
        }
      }
      report.ideal_delay = residual_delay(ideal.equalized, sent, sent_tables);
    }
  }
  if (inspect) inspect(cells, report);
  checked_++;
  return report;
}

void OutputChecker::check_first_sent(int64_t found, uint16_t symbol, const std::string& where) const {
  if (offset_ >= first_sent_) return;
  fail(where + format(": matches sent symbol %lld, which puts symbol 0 of the count at sent symbol %lld, but the reset "
                      "ended in sent symbol %lld (an old symbol let out, or a count not started again)",
                      static_cast<long long>(found), static_cast<long long>(found - symbol),
                      static_cast<long long>(first_sent_)));
}

SymbolReport OutputChecker::check_cut(const std::vector<uint64_t>& data, const std::vector<bool>& last,
                                      const std::vector<uint16_t>& user, int64_t end_cycle) {
  SymbolReport report;
  report.end_cycle = end_cycle;
  report.beats = static_cast<int>(data.size());
  if (data.empty()) fail(label_ + ": a cut symbol with no beat");
  std::vector<OutCell> cells;
  for (size_t i = 0; i < data.size(); i++) cells.push_back(decode_beat(data[i], last[i], user[i]));
  const uint16_t symbol = cells.front().symbol;
  report.symbol = symbol;
  auto where = [&](int beat) {
    return format("%s cut symbol %u beat %d (cycle %lld)", label_.c_str(), symbol, beat, static_cast<long long>(end_cycle));
  };

  // Framing
  for (size_t i = 0; i < cells.size(); i++) {
    if (cells[i].symbol != symbol) fail(where(static_cast<int>(i)) + format(": tuser %u inside the symbol", cells[i].symbol));
    if (cells[i].zero != 0) fail(where(static_cast<int>(i)) + ": tdata[63:55] not zero");
    if (cells[i].last) fail(where(static_cast<int>(i)) + ": tlast in a symbol the monitor closed as cut");
  }
  const int64_t unwrapped = place(cells, where(0), report);
  const int64_t tx_index = report.tx_symbol;
  const TxSymbol& sent = tx_.symbols()[tx_index];
  const TableSet& bank = banks_.at(unwrapped);
  const TableSet& sent_tables = tx_.tables(sent.table_id);

  // Map: the first active subcarriers, once each, ascending, with their types
  size_t beat = 0;
  for (int k = 0; k < bank.fft_size && beat < cells.size(); k++) {
    const CellType type = bank.cell(k, sent.pattern_index);
    if (type == CellType::Excluded) continue;
    const OutCell& cell = cells[beat];
    if (cell.index != k) fail(where(static_cast<int>(beat)) + format(": subcarrier %d expected, %d seen", k, cell.index));
    if (cell.type != static_cast<int>(type)) {
      fail(where(static_cast<int>(beat)) + format(": subcarrier %d type %s expected, %s seen (pattern index %d)", k,
                                                  cell_type_name(type), cell_type_name(static_cast<CellType>(cell.type)),
                                                  sent.pattern_index));
    }
    beat++;
  }
  if (beat < cells.size()) fail(where(static_cast<int>(beat)) + format(": %zu beats, more than the symbol has", cells.size()));
  if (static_cast<int>(cells.size()) == bank.active_count()) fail(where(static_cast<int>(beat) - 1) + ": whole symbol without tlast");

  // Data cells against the sent ones, under the same floor as a whole symbol
  for (const auto& cell : cells) {
    if (cell.type != static_cast<int>(CellType::Data) || cell.index >= sent.fft_size) continue;
    if (sent_tables.cell(cell.index, sent.pattern_index) != CellType::Data) continue;
    const cplx x(sent.cells[cell.index]);
    report.error_power += std::norm(cplx(cell.re, cell.im) / OUTPUT_UNIT - x);
    report.signal_power += std::norm(x);
  }
  if (report.signal_power > 0 && report.error_power > 0) {
    const double mer = db10(report.signal_power / report.error_power);
    if (mer < min_symbol_mer_db) {
      fail(where(0) + format(": MER %.1f dB over its %zu beats against sent symbol %lld, floor %.1f dB", mer, cells.size(),
                             static_cast<long long>(tx_index), min_symbol_mer_db));
    }
  }
  return report;
}

MerSummary summarize(const std::vector<SymbolReport>& reports, size_t skip) {
  MerSummary summary;
  double error = 0, signal = 0, ideal_error = 0, ideal_signal = 0, delay2 = 0, output = 0;
  double edge_error = 0, edge_ideal = 0, edge_signal = 0;
  cplx cross = 0.0;
  for (size_t i = skip; i < reports.size(); i++) {
    const auto& r = reports[i];
    cross += r.cross;
    output += r.output_power;
    edge_error += r.edge_error;
    edge_ideal += r.edge_ideal_error;
    edge_signal += r.edge_signal;
    error += r.error_power;
    signal += r.signal_power;
    ideal_error += r.ideal_error;
    ideal_signal += r.ideal_signal;
    double d = r.delay - r.ideal_delay;
    delay2 += d * d;
    summary.symbols++;
  }
  if (summary.symbols == 0) return summary;
  summary.dut_db = (error > 0) ? db10(signal / error) : 99.0;
  summary.ideal_db = (ideal_error > 0) ? db10(ideal_signal / ideal_error) : 99.0;
  summary.rms_delay = std::sqrt(delay2 / summary.symbols);
  summary.edge_db = (edge_error > 0) ? db10(edge_signal / edge_error) : 99.0;
  summary.edge_ideal_db = (edge_ideal > 0) ? db10(edge_signal / edge_ideal) : 99.0;
  if (signal > 0) {
    // |y - g x|^2 summed, with g = sum(y x*) / sum(|x|^2)
    summary.gain = cross / signal;
    const double residual = output - std::norm(cross) / signal;
    summary.corrected_db = residual > 0 ? db10(std::norm(summary.gain) * signal / residual) : 99.0;
  }
  return summary;
}

}  // namespace jdb
