// Reliability of the PLC cells and of data subcarriers that no scattered pilot visits
#include <algorithm>
#include <cmath>
#include <map>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Range and steady state of the Output stream section
constexpr double RELIABILITY_LOW_DB = -0.9;
constexpr double RELIABILITY_HIGH_DB = 0.6;
constexpr int STEADY_UPDATES = 16;
// Symbols from lock to the tracking gear at the GEAR_COUNT reset value
constexpr int GEAR_SYMBOLS = 16;
constexpr int MEASURED_SYMBOLS = 24;

using Member = std::function<bool(const OutCell&)>;

// Symbol means of the reliability less the true SNR over one group of cells
struct GroupMeans {
  std::vector<double> means;
  std::vector<size_t> symbols;  // output symbol of each mean
  int cells = 0;
  int zero = 0;
  std::string first_zero;
  std::map<int, int> zero_at;  // cells at 0 by subcarrier
};

// The specification bounds the mean over a symbol's PLC cells and the mean over its data
// cells, so a group of data cells is checked through the mean over all of them
enum class Bound { Group, DataCells };

void group_reliability(Env& env, const LinkSpec& spec, const TableSet& tables, const std::string& name, const Member& member,
                       Bound bound) {
  GroupMeans group;
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()), &tables);
  set_true_snr(*rig, spec.snr_db);

  // Output starts after the tracking gear, so this many output symbols gives every visited
  // subcarrier its updates
  const int period = rig->tables.sp.period;
  const size_t skip = STEADY_UPDATES * period + GEAR_SYMBOLS;
  ChannelRig* link = rig.get();
  rig->checker.inspect = [&group, link, skip, &member](const std::vector<OutCell>& cells, const SymbolReport& report) {
    const size_t index = link->reports.size();
    if (index < skip) return;
    double sum = 0.0;
    int count = 0;
    for (const auto& cell : cells) {
      if (!member(cell)) continue;
      const double truth = link->checker.true_snr_db(cell.index);
      if (cell.reliability == 0) {
        group.zero_at[cell.index]++;
        if (group.zero++ == 0) {
          group.first_zero = format("output symbol %zu (number %u) subcarrier %d: reliability 0, true SNR %.2f dB", index,
                                    report.symbol, cell.index, truth);
        }
        continue;
      }
      sum += cell.reliability / 4.0 - truth;
      count++;
    }
    group.cells += count;
    if (count) {
      group.means.push_back(sum / count);
      group.symbols.push_back(index);
    }
  };

  run_symbols(env, *rig, static_cast<int>(skip) + MEASURED_SYMBOLS, period + 16 + skip + MEASURED_SYMBOLS + 8, false);
  check_no_drops(env, 0);

  // Data cells as a whole
  std::vector<double> data_means;
  std::vector<size_t> data_symbols;
  for (size_t i = skip; i < rig->reports.size(); i++) {
    if (!rig->reports[i].reliability_cells) continue;
    data_means.push_back(rig->reports[i].reliability_error);
    data_symbols.push_back(i);
  }

  std::vector<std::string> misses;
  const size_t measured = rig->reports.size() - skip;
  if (group.zero) {
    misses.push_back(format("%d %s cells at reliability 0 in the steady state, first %s [reliability_zero]", group.zero,
                            name.c_str(), group.first_zero.c_str()));
  }
  auto range = [&](const std::string& cells, const std::vector<double>& means, const std::vector<size_t>& symbols,
                   bool bounded) {
    if (means.empty()) {
      note(format("%s cells: none with a reliability in %zu symbols", cells.c_str(), measured));
      if (bounded) misses.push_back(format("no %s cell with a reliability in %zu symbols [reliability]", cells.c_str(), measured));
      return;
    }
    const auto low = std::min_element(means.begin(), means.end());
    const auto high = std::max_element(means.begin(), means.end());
    double mean = 0.0;
    for (double value : means) mean += value / means.size();
    const size_t low_at = symbols[low - means.begin()];
    const size_t high_at = symbols[high - means.begin()];
    note(format("%s cells, output symbols %zu to %zu: symbol means of the reliability less the true SNR %+.2f dB (symbol %zu) "
                "to %+.2f dB (symbol %zu), mean %+.2f dB (range %+.1f to %+.1f dB%s)",
                cells.c_str(), skip, rig->reports.size() - 1, *low, low_at, *high, high_at, mean, RELIABILITY_LOW_DB,
                RELIABILITY_HIGH_DB, bounded ? "" : ", not checked on this group"));
    if (!bounded) return;
    if (means.size() != measured) {
      misses.push_back(format("%zu of %zu symbols carry a %s cell with a reliability [reliability]", means.size(), measured,
                              cells.c_str()));
    }
    if (*low < RELIABILITY_LOW_DB || *high > RELIABILITY_HIGH_DB) {
      const bool below = *low < RELIABILITY_LOW_DB;
      misses.push_back(format("output symbol %zu: mean reliability of its %s cells %+.2f dB off the true SNR, range %+.1f to "
                              "%+.1f dB [reliability]",
                              below ? low_at : high_at, cells.c_str(), below ? *low : *high, RELIABILITY_LOW_DB,
                              RELIABILITY_HIGH_DB));
    }
  };
  range(name, group.means, group.symbols, bound == Bound::Group);
  range("data", data_means, data_symbols, bound == Bound::DataCells);
  std::string zero_at;
  for (const auto& [index, count] : group.zero_at) zero_at += format(" %d (%d)", index, count);
  note(format("%s cells: %d with a reliability, %d at 0%s%s", name.c_str(), group.cells, group.zero,
              zero_at.empty() ? "" : ", by subcarrier (symbols):", zero_at.c_str()));
  if (!misses.empty()) fail(join_misses(misses));
}

LinkSpec plain_link(double snr_db) {
  LinkSpec spec;
  spec.snr_db = snr_db;
  spec.interferer = false;
  return spec;
}

void plc_reliability(Env& env, double snr_db) {
  const LinkSpec spec = plain_link(snr_db);
  const TableSet tables = link_tables(spec);
  if (tables.plc_width != 8) fail(format("link tables carry %d PLC subcarriers, the test needs 8", tables.plc_width));
  note(format("PLC subcarriers %d to %d", tables.plc_start, tables.plc_start + tables.plc_width - 1));
  group_reliability(
      env, spec, tables, "PLC", [](const OutCell& cell) { return cell.type == static_cast<int>(CellType::Plc); }, Bound::Group);
}

Register plc_reliability_45db("plc_reliability_45db", 1, 8000000, [](Env& env) { plc_reliability(env, 45.0); });
Register plc_reliability_35db("plc_reliability_35db", 1, 8000000, [](Env& env) { plc_reliability(env, 35.0); });

// Spacing 8 with a shift of 2 visits only the even residues, so the odd data subcarriers
// never carry a scattered pilot
Register unvisited_reliability_45db("unvisited_reliability_45db", 1, 8000000, [](Env& env) {
  const LinkSpec spec = plain_link(45.0);
  TableSet tables = link_tables(spec);
  tables.sp.spacing = 8;
  tables.sp.shift = 2;
  tables.sp.period = 4;
  const int offset = tables.sp.offset;
  const int spacing = tables.sp.spacing;
  note(format("pattern spacing %d, shift %d, period %d, offset %d", spacing, tables.sp.shift, tables.sp.period, offset));
  group_reliability(env, spec, tables, "unvisited data", [offset, spacing](const OutCell& cell) {
    return cell.type == static_cast<int>(CellType::Data) && ((cell.index - offset) % spacing + spacing) % 2 == 1;
  }, Bound::DataCells);
});

}  // namespace
}  // namespace jdb
