// Error the receiver adds to the e2e_4k_cp192 link, split by cause
#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <sstream>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

struct BudgetVariant {
  double snr_db = 45.0;
  double phase_noise_step = 1e-5;
  double ppm = 10.0;
  double cfo = 0.3;
  bool interferer = true;
  int est_half = 8;
  int est_avg_acq = 1;
  int est_avg_track = 3;
  int est_age_limit = 24;
  int symbols = 120;
  int gear_count = -1;          // GEAR_COUNT, left as set up when negative
  double timing_kp_acq = -1.0;  // acquisition-gear timing gains as fractions, as set up when negative
  double timing_ki_acq = -1.0;
  bool trace = false;           // loop registers and error terms of the first symbols
  bool mer_8k = false;          // the mer_8k link in place of e2e_4k_cp192
  bool beside_cp = false;       // the interferer_beside_cp link, with its own settings
  double tone_db = 25.0;        // its tone above data
  int mer_register = 0;         // the link of mer_register_45db (1) or mer_register_35db (2), with the MER register
};

struct Cell {
  int index;
  cplx error;   // output less the ideal receiver's, over the sent cell
  double power;  // of the sent cell
  bool edge;
  cplx ideal_error;  // ideal receiver less the sent cell, over the sent cell
  int distance;      // to the nearest excluded subcarrier or band end, up to 99
};

struct SymbolCells {
  size_t report;
  std::vector<Cell> cells;
};

// Added error of the output over the ideal receiver, as a fraction of the signal
struct Share {
  double sum = 0.0;
  double signal = 0.0;
  double value() const { return signal > 0 ? sum / signal : 0.0; }
};

// Returns the error added over the last four pattern periods. With a positive margin,
// every output symbol from one pattern period on must also reach the ideal receiver's MER
// on its own data cells less that margin.
double budget(Env& env, const BudgetVariant& variant, double margin_db) {
  reset_and_check_id(env);
  LinkSpec spec = variant.mer_8k ? mer_8k_spec() : LinkSpec();
  spec.snr_db = variant.snr_db;
  spec.interferer = variant.interferer;
  spec.ppm = variant.ppm;
  spec.cfo = variant.cfo;
  if (variant.beside_cp) {
    spec = LinkSpec();
    spec.interferer = false;
  }
  if (variant.mer_register) {
    spec = LinkSpec();
    if (variant.mer_register == 2) {
      spec.prefix = 1024;
      spec.rolloff = 128;
      spec.backoff = 64;
      spec.snr_db = 35.0;
    }
  }
  TableSet tables = variant.mer_8k ? mer_8k_tables(spec) : link_tables(spec);
  std::string source = variant.mer_8k ? "mer_8k" : variant.beside_cp ? "interferer_beside_cp" : "e2e_4k_cp192";
  if (variant.mer_register) source = variant.mer_register == 2 ? "mer_register_35db" : "mer_register_45db";
  int pilot = -1;
  if (variant.beside_cp) {
    pilot = tables.cp_list[tables.cp_list.size() / 3];
    tables.exclude_range(pilot - 12, pilot - 1);
    tables.cp_list.erase(std::remove_if(tables.cp_list.begin(), tables.cp_list.end(),
                                        [&](int k) { return tables.is_excluded(k); }),
                         tables.cp_list.end());
  }
  tables.est_half = variant.est_half;
  tables.est_avg_acq = variant.est_avg_acq;
  tables.est_avg_track = variant.est_avg_track;
  tables.est_age_limit = variant.est_age_limit;

  // The stimulus of the source test, from its seed
  Rng rng(seed_from_name(source));
  ChannelConfig config = link_channel(spec, tables, rng);
  if (variant.beside_cp) {
    config.interferer_db = variant.tone_db;
    config.interferer_index = pilot - 4 + 0.3;
  } else if (!variant.mer_register) {
    config.phase_noise_step = variant.phase_noise_step;
  }
  const int pattern_start = rng.range(0, tables.sp.period - 1);
  auto rig = std::make_unique<ChannelRig>("ch0", tables, config, seed_from_name(source), pattern_start);
  LiveSettings live = link_live_settings(tables.fft_size, tables.prefix);
  if (variant.gear_count >= 0) live.gear = static_cast<uint32_t>(variant.gear_count);
  if (variant.timing_kp_acq >= 0.0 || variant.timing_ki_acq >= 0.0) {
    const double kp = variant.timing_kp_acq >= 0.0 ? variant.timing_kp_acq : 0.15;
    const double ki = variant.timing_ki_acq >= 0.0 ? variant.timing_ki_acq : 0.01;
    const double timing = 8388608.0 / (tables.fft_size + tables.prefix);
    live.tim_gain_acq = jdb_field(static_cast<uint32_t>(std::lround(kp * 65535.0)), JDB_GAIN_KP_SHIFT, JDB_GAIN_KP_MASK) |
                        jdb_field(static_cast<uint32_t>(std::lround(ki * timing)), JDB_GAIN_KI_SHIFT, JDB_GAIN_KI_MASK);
  }
  bring_up(env, 0, rig->tables, live);
  rig->attach(env, 0);

  // Our own copy of every output symbol, taken before the rig checks it
  const int n = tables.fft_size;
  std::vector<SymbolCells> captured;
  std::vector<std::vector<Beat>> pending;
  std::vector<uint32_t> mer_raw;
  const int64_t end = env.cycle() + (tables.sp.period + 24 + variant.symbols) * rig->symbol_cycles();
  while (static_cast<int>(rig->reports.size()) < variant.symbols && env.cycle() < end) {
    env.step(256);
    // The register holds the MER of the symbol just ended until the next pass 2 ends
    if (variant.mer_register && !env.monitor[0].symbols.empty()) {
      mer_raw.push_back(env.read_ok(chan_addr(0, JDB_MER)) & JDB_MER_MASK);
    }
    for (const auto& symbol : env.monitor[0].symbols) pending.push_back(symbol.beats);
    const size_t first = rig->reports.size();
    rig->drain(env);
    if (rig->reports.size() != first && variant.trace) {
      note(format("after symbol %zu: NCO_FREQ %d RESAMPLER_STEP 0x%08x FIT_PHASE %d FIT_DELAY %d STATE 0x%08x",
                  rig->reports.size() - 1, static_cast<int32_t>(env.read_ok(chan_addr(0, JDB_NCO_FREQ))),
                  env.read_ok(chan_addr(0, JDB_RESAMPLER_STEP)),
                  static_cast<int32_t>(env.read_ok(chan_addr(0, JDB_FIT_PHASE))),
                  static_cast<int32_t>(env.read_ok(chan_addr(0, JDB_FIT_DELAY))), env.read_ok(chan_addr(0, JDB_STATE))));
    }
    for (size_t r = first; r < rig->reports.size(); r++) {
      const SymbolReport& report = rig->reports[r];
      const std::vector<Beat>& beats = pending[r - first];
      if (report.tx_symbol < 0) continue;
      const TxSymbol& sent = rig->tx.symbols().at(report.tx_symbol);
      const TableSet& sent_tables = rig->tx.tables(sent.table_id);
      IdealSymbol ideal = rig->ideal.receive(report.tx_symbol, tables.backoff);
      if (!ideal.valid) continue;
      SymbolCells out{r, {}};
      for (const auto& beat : beats) {
        const int index = static_cast<int>((beat.data >> 40) & 0x1fff);
        const int type = static_cast<int>((beat.data >> 53) & 3);
        if (type != static_cast<int>(CellType::Data) || index >= n) continue;
        if (sent_tables.cell(index, sent.pattern_index) != CellType::Data) continue;
        const cplx value(static_cast<int16_t>(beat.data & 0xffff) / 4096.0,
                         static_cast<int16_t>((beat.data >> 16) & 0xffff) / 4096.0);
        const cplx x(sent.cells[index]);
        int distance = 99;
        for (int d = 1; d < distance; d++) {
          for (int side : {-d, d}) {
            const int k = index + side;
            if (k < 0 || k >= n || tables.is_excluded(k)) distance = std::min(distance, d);
          }
        }
        out.cells.push_back(Cell{index, (value - ideal.equalized[index]) / x, std::norm(x), distance <= 8,
                                 (ideal.equalized[index] - x) / x, distance});
      }
      captured.push_back(std::move(out));
    }
    pending.erase(pending.begin(), pending.begin() + static_cast<long>(rig->reports.size() - first));
  }
  if (static_cast<int>(rig->reports.size()) < variant.symbols) fail("link did not deliver its symbols");

  // MER against the ideal receiver, symbol by symbol
  const size_t skip = tables.sp.period;
  double largest_loss = -99.0;
  size_t loss_symbol = skip;
  int over = 0;
  for (size_t r = skip; r < rig->reports.size(); r++) {
    const SymbolReport& report = rig->reports[r];
    if (report.error_power <= 0.0 || report.ideal_error <= 0.0 || report.ideal_signal <= 0.0) {
      fail(format("output symbol %zu has no MER against the ideal receiver", r));
    }
    const double loss = db10(report.error_power / report.signal_power) - db10(report.ideal_error / report.ideal_signal);
    if (loss > largest_loss) {
      largest_loss = loss;
      loss_symbol = r;
    }
    if (margin_db > 0.0 && loss > margin_db) over++;
  }
  note(format("MER short of the ideal receiver by up to %.2f dB in one symbol (output symbol %zu of %zu to %zu)",
              largest_loss, loss_symbol, skip, rig->reports.size() - 1));
  if (margin_db > 0.0) {
    check_mer(*rig, skip, margin_db);
    if (over) {
      fail(format("%d of %zu output symbols more than %.1f dB short of the ideal receiver's MER, the worst by %.2f dB "
                  "(symbol %u, output symbol %zu)", over, rig->reports.size() - skip, margin_db, largest_loss,
                  rig->reports[loss_symbol].symbol, loss_symbol));
    }
  }

  // MER register against the data cells, symbol by symbol, from the first symbol that
  // mer_register checks
  if (variant.mer_register) {
    std::string line;
    for (size_t r = skip + 1; r < std::min(mer_raw.size(), rig->reports.size()); r++) {
      const SymbolReport& report = rig->reports[r];
      if (report.error_power <= 0.0 || report.signal_power <= 0.0) continue;
      line += format(" %zu:%+.2f", r, mer_raw[r] / 4.0 - db10(report.signal_power / report.error_power));
    }
    note("MER register less the testbench's MER by output symbol:" + line);

    // The register averages the channel power over the pilots, the data cells see the
    // noise divided by each subcarrier's own power, so a selective channel reads high
    double arithmetic = 0.0, inverse = 0.0;
    int cells = 0;
    for (int k = 0; k < n; k++) {
      if (tables.is_excluded(k)) continue;
      const double power = std::norm(rig->channel.channel_gain(k, n));
      arithmetic += power;
      inverse += 1.0 / power;
      cells++;
    }
    if (cells > 0) {
      note(format("channel power, arithmetic over harmonic mean: %.2f dB", db10(arithmetic * inverse / cells / cells)));
    }
  }

  // Per symbol, fit a complex common term and a phase slope to the error
  Share total, common_gain, common_phase, slope, static_part, dynamic_part, edge_total, inner_total;
  std::vector<cplx> mean(n, 0.0);
  std::vector<int> count(n, 0);
  std::vector<double> cell_total(n, 0.0);
  std::vector<std::vector<cplx>> residuals;
  for (auto& symbol : captured) {
    double sw = 0, sf = 0, sff = 0, sp = 0, sfp = 0;
    cplx sc = 0.0;
    for (const auto& cell : symbol.cells) {
      const double f = cell.index - n / 2;
      sw += cell.power;
      sf += cell.power * f;
      sff += cell.power * f * f;
      sp += cell.power * cell.error.imag();
      sfp += cell.power * f * cell.error.imag();
      sc += cell.power * cell.error;
    }
    const double det = sw * sff - sf * sf;
    const double phase = (sp * sff - sf * sfp) / det;
    const double kappa = (sw * sfp - sf * sp) / det;
    const double gain = sc.real() / sw;
    if (symbol.report < 48 && variant.trace) {
      double sum = 0.0;
      for (const auto& cell : symbol.cells) sum += cell.power * std::norm(cell.error);
      note(format("symbol %zu: gain %+.2e phase %+.2e rad slope %+.2e rad across the band, added error %.2e", symbol.report,
                  gain, phase, kappa * n, sum / sw));
    }
    std::vector<cplx> residual;
    for (const auto& cell : symbol.cells) {
      const double f = cell.index - n / 2;
      const cplx fitted(gain, phase + kappa * f);
      residual.push_back(cell.error - fitted);
      if (symbol.report < skip) continue;
      total.sum += cell.power * std::norm(cell.error);
      total.signal += cell.power;
      common_gain.sum += cell.power * gain * gain;
      common_phase.sum += cell.power * phase * phase;
      slope.sum += cell.power * (kappa * f) * (kappa * f + 2.0 * phase);
      Share& side = cell.edge ? edge_total : inner_total;
      side.sum += cell.power * std::norm(cell.error);
      side.signal += cell.power;
      mean[cell.index] += residual.back();
      cell_total[cell.index] += std::norm(cell.error);
      count[cell.index]++;
    }
    residuals.push_back(std::move(residual));
  }
  for (int k = 0; k < n; k++) {
    if (count[k]) mean[k] /= count[k];
  }
  double edge_static = 0, edge_signal = 0;
  for (size_t s = 0; s < captured.size(); s++) {
    if (captured[s].report < skip) continue;
    for (size_t c = 0; c < captured[s].cells.size(); c++) {
      const Cell& cell = captured[s].cells[c];
      static_part.sum += cell.power * std::norm(mean[cell.index]);
      dynamic_part.sum += cell.power * std::norm(residuals[s][c] - mean[cell.index]);
      if (cell.edge) {
        edge_static += cell.power * std::norm(mean[cell.index]);
        edge_signal += cell.power;
      }
    }
  }
  std::vector<std::pair<double, int>> worst;
  for (int k = 0; k < n; k++) {
    if (count[k]) worst.emplace_back(std::norm(mean[k]), k);
  }
  std::sort(worst.rbegin(), worst.rend());
  std::string list;
  for (size_t i = 0; i < std::min<size_t>(worst.size(), 12); i++) list += format(" %d:%.1e", worst[i].second, worst[i].first);
  note("largest per-subcarrier static errors:" + list);
  if (pilot >= 0) {
    std::string near;
    for (int k = pilot - 14; k <= pilot + 24; k++) {
      if (k >= 0 && k < n && count[k]) near += format(" %d:%.1e/%.1e", k - pilot, std::norm(mean[k]), cell_total[k] / count[k]);
    }
    note("static/total error by distance from the pilot:" + near);
  }
  for (Share* share : {&common_gain, &common_phase, &slope, &static_part, &dynamic_part}) share->signal = total.signal;
  note(format("added error %.3g: common gain %.3g, common phase %.3g, slope %.3g, per-subcarrier static %.3g, "
              "fluctuating %.3g",
              total.value(), common_gain.value(), common_phase.value(), slope.value(), static_part.value(),
              dynamic_part.value()));
  note(format("added error within 8 subcarriers of an exclusion %.3g (static %.3g), elsewhere %.3g; edge cells %.1f%%",
              edge_total.value(), edge_signal > 0 ? edge_static / edge_signal : 0.0, inner_total.value(),
              100.0 * edge_total.signal / total.signal));

  // MER lost against the ideal receiver, by distance from an exclusion. The loss of a cell
  // is its own error less the ideal one, which is the added error plus twice its
  // correlation with the ideal receiver's error (a tone's leakage is in both).
  auto loss_split = [&](size_t from, size_t to, const std::string& label) {
    const int bounds[] = {8, 32, 99};
    double signal = 0.0, own = 0.0, ideal_sum = 0.0;
    double added[3] = {}, cross[3] = {}, zone_ideal[3] = {};
    for (const auto& symbol : captured) {
      if (symbol.report < from || symbol.report >= to) continue;
      for (const auto& cell : symbol.cells) {
        int zone = 0;
        while (cell.distance > bounds[zone]) zone++;
        const cplx total_error = cell.error + cell.ideal_error;
        signal += cell.power;
        own += cell.power * std::norm(total_error);
        ideal_sum += cell.power * std::norm(cell.ideal_error);
        added[zone] += cell.power * std::norm(cell.error);
        cross[zone] += cell.power * 2.0 * std::real(cell.error * std::conj(cell.ideal_error));
        zone_ideal[zone] += cell.power * std::norm(cell.ideal_error);
      }
    }
    if (signal <= 0.0 || own <= 0.0 || ideal_sum <= 0.0) return;
    std::string zones;
    const char* names[] = {"1-8", "9-32", "beyond"};
    for (int z = 0; z < 3; z++) {
      zones += format(", %s: ideal %.3g added %.3g cross %+.3g", names[z], zone_ideal[z] / signal, added[z] / signal,
                      cross[z] / signal);
    }
    note(format("%s: MER %.2f dB, ideal %.2f dB, loss %.3g of the signal%s", label.c_str(), db10(signal / own),
                db10(signal / ideal_sum), (own - ideal_sum) / signal, zones.c_str()));
  };
  if (variant.beside_cp) {
    loss_split(skip, skip + 4, "symbols checked by interferer_beside_cp");
    std::vector<double> own(n, 0.0), ideal_only(n, 0.0), power(n, 0.0);
    for (const auto& symbol : captured) {
      if (symbol.report < skip || symbol.report >= skip + 4) continue;
      for (const auto& cell : symbol.cells) {
        own[cell.index] += cell.power * std::norm(cell.error + cell.ideal_error);
        ideal_only[cell.index] += cell.power * std::norm(cell.ideal_error);
        power[cell.index] += cell.power;
      }
    }
    std::string near;
    for (int k = pilot - 40; k <= pilot + 40; k++) {
      if (k >= 0 && k < n && power[k] > 0.0) near += format(" %d:%.1e", k - pilot, (own[k] - ideal_only[k]) / power[k]);
    }
    note("loss of the checked symbols by distance from the pilot, over the cell's power:" + near);
  }
  for (size_t first = 0; first < captured.size(); first += tables.sp.period) {
    loss_split(first, first + tables.sp.period, format("output symbols %zu to %zu", first, first + tables.sp.period - 1));
  }

  // Added error by blocks of one pattern period, to show convergence
  std::string line;
  const size_t tail = captured.size() - std::min(captured.size(), static_cast<size_t>(4 * tables.sp.period));
  double tail_sum = 0, tail_signal = 0;
  for (size_t first = 0; first < captured.size(); first += tables.sp.period) {
    double sum = 0, signal = 0;
    for (size_t s = first; s < std::min(captured.size(), first + tables.sp.period); s++) {
      for (const auto& cell : captured[s].cells) {
        sum += cell.power * std::norm(cell.error);
        signal += cell.power;
        if (s >= tail) {
          tail_sum += cell.power * std::norm(cell.error);
          tail_signal += cell.power;
        }
      }
    }
    line += format(" %.2g", signal > 0 ? sum / signal : 0.0);
  }
  note("added error by pattern period:" + line);
  return tail_signal > 0 ? tail_sum / tail_signal : 1.0;

}

// Allowance for the error the receiver adds at 45 dB SNR, 0.5 dB over a noise of 3.16e-5
constexpr double MER_MARGIN_DB = 0.5;
constexpr double ALLOWANCE = 3.86e-6;

// The link as in CI. JDB_BUDGET changes the settings for one run, for example
// JDB_BUDGET="snr=150 pn=0 ppm=0 half=0 track=6 age=200 gear=40 trace=1 mer8k=1". Such a run
// checks nothing, so it ends in FAIL rather than passing unchecked.
Register mer_budget("mer_budget", 1, 4000000, [](Env& env) {
  BudgetVariant variant;
  const char* text = std::getenv("JDB_BUDGET");
  if (text) {
    std::istringstream items(text);
    std::string item;
    while (items >> item) {
      const size_t split = item.find('=');
      if (split == std::string::npos) fail("JDB_BUDGET item without a value: " + item);
      const std::string key = item.substr(0, split);
      const double value = std::stod(item.substr(split + 1));
      if (key == "snr") variant.snr_db = value;
      else if (key == "pn") variant.phase_noise_step = value;
      else if (key == "ppm") variant.ppm = value;
      else if (key == "cfo") variant.cfo = value;
      else if (key == "interferer") variant.interferer = value != 0.0;
      else if (key == "half") variant.est_half = static_cast<int>(value);
      else if (key == "acq") variant.est_avg_acq = static_cast<int>(value);
      else if (key == "track") variant.est_avg_track = static_cast<int>(value);
      else if (key == "age") variant.est_age_limit = static_cast<int>(value);
      else if (key == "gear") variant.gear_count = static_cast<int>(value);
      else if (key == "timkp") variant.timing_kp_acq = value;
      else if (key == "timki") variant.timing_ki_acq = value;
      else if (key == "symbols") variant.symbols = static_cast<int>(value);
      else if (key == "trace") variant.trace = value != 0.0;
      else if (key == "mer8k") variant.mer_8k = value != 0.0;
      else if (key == "beside") variant.beside_cp = value != 0.0;
      else if (key == "tone") variant.tone_db = value;
      else if (key == "register") variant.mer_register = static_cast<int>(value);
      else fail("JDB_BUDGET key unknown: " + key);
    }
  }
  const double settled = budget(env, variant, text ? 0.0 : MER_MARGIN_DB);
  if (text) fail(format("JDB_BUDGET set, so not checked: error added over the last four pattern periods %.3g", settled));
  if (settled > ALLOWANCE) {
    fail(format("error added over the last four pattern periods %.3g, allowance %.3g", settled, ALLOWANCE));
  }
}, Set::Long);

// No noise, phase noise or clock offset: what is left is the Farrow, the FFT and output
// rounding, and the smoothing sets on the real channel, edges and holes included. The
// limit is the sum of their allowances.
Register mer_budget_floor("mer_budget_floor", 1, 4000000, [](Env& env) {
  BudgetVariant variant;
  variant.snr_db = 150.0;
  variant.phase_noise_step = 0.0;
  variant.ppm = 0.0;
  const double settled = budget(env, variant, 0.0);
  const double limit = 1.6e-6;
  if (settled > limit) fail(format("error floor %.3g, limit %.3g", settled, limit));
}, Set::Long);

}  // namespace
}  // namespace jdb
