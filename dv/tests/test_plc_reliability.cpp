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

// One group of cells: the symbol means of the reliability less the true SNR, and the cells
// at 0 and those with I = Q = 0, by subcarrier
struct Group {
  std::string name;
  Member member;
  bool bounded = true;          // symbol means held to the range
  std::string zero_check;       // name of the check that no cell reads 0
  std::vector<double> means;
  std::vector<size_t> symbols;  // output symbol of each mean
  int cells = 0;
  int zero = 0;
  std::string first_zero;
  std::map<int, int> zero_at;
  std::map<int, int> blank_at;
};

std::string by_subcarrier(const std::map<int, int>& counts) {
  std::string text;
  for (const auto& [index, count] : counts) text += format(" %d (%d)", index, count);
  return text;
}

// Symbol means of one group, noted and, for a bounded group, checked
void check_range(const std::string& name, const std::vector<double>& means, const std::vector<size_t>& symbols,
                 bool bounded, size_t first, size_t measured, std::vector<std::string>& misses) {
  if (means.empty()) {
    note(format("%s cells: none with a reliability in %zu symbols", name.c_str(), measured));
    if (bounded) misses.push_back(format("no %s cell with a reliability in %zu symbols [reliability]", name.c_str(), measured));
    return;
  }
  const auto low = std::min_element(means.begin(), means.end());
  const auto high = std::max_element(means.begin(), means.end());
  double mean = 0.0;
  for (double value : means) mean += value / means.size();
  const size_t low_at = symbols[low - means.begin()];
  const size_t high_at = symbols[high - means.begin()];
  note(format("%s cells, output symbols %zu on: symbol means of the reliability less the true SNR %+.2f dB (symbol %zu) to "
              "%+.2f dB (symbol %zu), mean %+.2f dB (range %+.1f to %+.1f dB%s)",
              name.c_str(), first, *low, low_at, *high, high_at, mean, RELIABILITY_LOW_DB, RELIABILITY_HIGH_DB,
              bounded ? "" : ", not checked on this group"));
  if (!bounded) return;
  if (means.size() != measured) {
    misses.push_back(format("%zu of %zu symbols carry a %s cell with a reliability [reliability]", means.size(), measured,
                            name.c_str()));
  }
  if (*low < RELIABILITY_LOW_DB || *high > RELIABILITY_HIGH_DB) {
    const bool below = *low < RELIABILITY_LOW_DB;
    misses.push_back(format("output symbol %zu: mean reliability of its %s cells %+.2f dB off the true SNR, range %+.1f to "
                            "%+.1f dB [reliability]",
                            below ? low_at : high_at, name.c_str(), below ? *low : *high, RELIABILITY_LOW_DB,
                            RELIABILITY_HIGH_DB));
  }
}

// Runs a link into the steady state and checks its groups over the next symbols. With
// bound_data set, the symbol means over all data cells are held to the range as well.
void cell_reliability(Env& env, const LinkSpec& spec, const TableSet& tables, std::vector<Group>& groups, bool bound_data) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()), &tables);
  set_true_snr(*rig, spec.snr_db);

  // Output starts after the tracking gear, so this many output symbols gives every visited
  // subcarrier its updates
  const int period = rig->tables.sp.period;
  const size_t skip = STEADY_UPDATES * period + GEAR_SYMBOLS;
  ChannelRig* link = rig.get();
  rig->checker.inspect = [&groups, link, skip](const std::vector<OutCell>& cells, const SymbolReport& report) {
    const size_t index = link->reports.size();
    if (index < skip) return;
    for (Group& group : groups) {
      double sum = 0.0;
      int count = 0;
      for (const auto& cell : cells) {
        if (!group.member(cell)) continue;
        if (cell.re == 0 && cell.im == 0) group.blank_at[cell.index]++;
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
    }
  };

  run_symbols(env, *rig, static_cast<int>(skip) + MEASURED_SYMBOLS, period + 16 + skip + MEASURED_SYMBOLS + 8, false);
  check_no_drops(env, 0);
  const size_t measured = rig->reports.size() - skip;

  // Data cells as a whole
  std::vector<double> data_means;
  std::vector<size_t> data_symbols;
  double worst_mer = 1e9;
  for (size_t i = skip; i < rig->reports.size(); i++) {
    const SymbolReport& report = rig->reports[i];
    worst_mer = std::min(worst_mer, db10(report.signal_power / report.error_power));
    if (!report.reliability_cells) continue;
    data_means.push_back(report.reliability_error);
    data_symbols.push_back(i);
  }
  note(format("lowest symbol MER of the data cells %.2f dB over output symbols %zu to %zu", worst_mer, skip,
              rig->reports.size() - 1));

  std::vector<std::string> misses;
  for (const Group& group : groups) {
    note(format("%s cells: %d with a reliability, %d at 0%s%s; %s with I = Q = 0", group.name.c_str(), group.cells, group.zero,
                group.zero ? ", by subcarrier (symbols):" : "", by_subcarrier(group.zero_at).c_str(),
                group.blank_at.empty() ? "none" : by_subcarrier(group.blank_at).c_str()));
    if (group.zero) {
      misses.push_back(format("%d %s cells at reliability 0 in the steady state, first %s [%s]", group.zero, group.name.c_str(),
                              group.first_zero.c_str(), group.zero_check.c_str()));
    }
    check_range(group.name, group.means, group.symbols, group.bounded, skip, measured, misses);
  }
  check_range("data", data_means, data_symbols, bound_data, skip, measured, misses);
  if (!misses.empty()) fail(join_misses(misses));
}

LinkSpec plain_link(double snr_db) {
  LinkSpec spec;
  spec.snr_db = snr_db;
  spec.interferer = false;
  return spec;
}

// The PLC cells must carry a reliability in the range (Output stream). The outermost cell
// at each end is estimated from the smoothing sets and the inner ones are filled across
// the hole, so each group is bounded and reported on its own.
void plc_reliability(Env& env, double snr_db) {
  const LinkSpec spec = plain_link(snr_db);
  const TableSet tables = link_tables(spec);
  if (tables.plc_width != 8) fail(format("link tables carry %d PLC subcarriers, the test needs 8", tables.plc_width));
  if (tables.est_half != 8) fail(format("EST_HALF %d, the test needs 8", tables.est_half));
  const int first = tables.plc_start;
  const int last = tables.plc_start + tables.plc_width - 1;
  note(format("PLC subcarriers %d to %d", first, last));
  auto is_plc = [](const OutCell& cell) { return cell.type == static_cast<int>(CellType::Plc); };

  std::vector<Group> groups(2);
  groups[0].name = "outer PLC";
  groups[0].member = [is_plc, first, last](const OutCell& cell) { return is_plc(cell) && (cell.index == first || cell.index == last); };
  groups[0].zero_check = "reliability_zero";
  groups[1].name = "inner PLC";
  groups[1].member = [is_plc, first, last](const OutCell& cell) { return is_plc(cell) && cell.index != first && cell.index != last; };
  groups[1].zero_check = "plc_inner";
  cell_reliability(env, spec, tables, groups, false);
}

Register plc_reliability_45db("plc_reliability_45db", 1, 8000000, [](Env& env) { plc_reliability(env, 45.0); });
// About 100 s of one core each, so the 35 dB case runs in the long set
Register plc_reliability_35db("plc_reliability_35db", 1, 8000000, [](Env& env) { plc_reliability(env, 35.0); }, Set::Long);

// Spacing 8 with a shift of 2 visits only the even residues, so the odd data subcarriers
// never carry a scattered pilot. The specification bounds the mean over a symbol's data
// cells, so these are checked through that mean and for cells at 0. An unvisited cell that
// is the outermost subcarrier beside an exclusion is filled across its hole rather than
// estimated from a smoothing set, so it is reported under its own check.
Register unvisited_reliability_45db("unvisited_reliability_45db", 1, 8000000, [](Env& env) {
  const LinkSpec spec = plain_link(45.0);
  TableSet tables = link_tables(spec);
  tables.sp.spacing = 8;
  tables.sp.shift = 2;
  tables.sp.period = 4;
  if (tables.est_half != 8) fail(format("EST_HALF %d, the test needs 8", tables.est_half));
  const int offset = tables.sp.offset;
  const int spacing = tables.sp.spacing;
  note(format("pattern spacing %d, shift %d, period %d, offset %d", spacing, tables.sp.shift, tables.sp.period, offset));

  auto unvisited = [offset, spacing](const OutCell& cell) {
    return cell.type == static_cast<int>(CellType::Data) && ((cell.index - offset) % spacing + spacing) % 2 == 1;
  };
  const std::vector<uint8_t> excluded = tables.excluded;
  const int size = tables.fft_size;
  auto beside_exclusion = [excluded, size](const OutCell& cell) {
    return (cell.index > 0 && excluded[cell.index - 1]) || (cell.index + 1 < size && excluded[cell.index + 1]);
  };

  std::vector<Group> groups(2);
  groups[0].name = "unvisited data";
  groups[0].member = [unvisited, beside_exclusion](const OutCell& cell) { return unvisited(cell) && !beside_exclusion(cell); };
  groups[0].bounded = false;
  groups[0].zero_check = "reliability_zero";
  groups[1].name = "unvisited edge data";
  groups[1].member = [unvisited, beside_exclusion](const OutCell& cell) { return unvisited(cell) && beside_exclusion(cell); };
  groups[1].bounded = false;
  groups[1].zero_check = "unvisited_edge";
  cell_reliability(env, spec, tables, groups, true);
});

}  // namespace
}  // namespace jdb
