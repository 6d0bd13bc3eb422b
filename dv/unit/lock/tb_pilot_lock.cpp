// Pilot lock against a model of the integer offset, scattered-pilot and lock-watch rules
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <iterator>
#include <memory>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "Vtb_pilot_lock.h"
#include "verilated.h"

namespace {

using cplx = std::complex<double>;

constexpr double kPi = 3.14159265358979323846;
constexpr int kSearch = 8;
constexpr int kTrials = 2 * kSearch + 1;
constexpr int kPads = 8;
constexpr int kGenMask = 15;
constexpr long kWatchdogCycles = 40'000'000;
constexpr double kDataAmp = 4000.0;

// Pass-1 gaps of the race sweep, around the end of a search for pattern index 255
constexpr int kRaceGapFirst = 150;
constexpr int kRaceGapLast = 230;

enum State { kSearchState = 0, kCoarse = 1, kPilotLock = 2, kFill = 3, kTrack = 4 };

struct Settings {
  bool mode_8k = false;
  int lock_threshold = 0x2800;
  int lock_confirm = 3;
  int fit_threshold = 20000;
  int loss_count = 4;
  int max_corrections = 0;
  int sp_spacing = 128;
  int sp_shift = 1;
  int sp_offset = 0;
  int sp_period = 128;
  double snr_db = 30.0;
  double data_rms = kDataAmp;
  int min_gap = 100;
  int max_gap = 600;
  int gen_delay = 8;
};

// Channel map of one test: types per subcarrier, with the scattered pilots from j
struct Map {
  int n = 4096;
  std::vector<int> cp;
  std::vector<bool> is_cp;
  std::vector<bool> excluded;
  std::vector<bool> plc;

  bool is_sp(int k, int j, const Settings& s) const {
    return ((k - s.sp_offset - s.sp_shift * j) % s.sp_spacing + s.sp_spacing) % s.sp_spacing ==
           0;
  }
};

Map make_map(std::mt19937_64& rng, int n) {
  Map map;
  map.n = n;
  map.is_cp.assign(n, false);
  map.excluded.assign(n, false);
  map.plc.assign(n, false);
  const int guard = n / 32;
  for (int k = 0; k < guard; k++) {
    map.excluded[k] = true;
    map.excluded[n - 1 - k] = true;
  }
  for (int k = n / 2 - 200; k < n / 2 - 160; k++) {
    map.excluded[k] = true;
  }
  for (int k = n / 2 + 300; k < n / 2 + 308; k++) {
    map.plc[k] = true;
  }
  std::uniform_int_distribution<int> jitter(0, 40);
  for (int k = guard + 12 + jitter(rng); k < n - guard - 12; k += 50 + jitter(rng)) {
    if (!map.plc[k]) {
      map.cp.push_back(k);
      map.is_cp[k] = true;
    }
  }
  return map;
}

struct SymbolPlan {
  int symbol = 0;
  int gen = 0;
  double offset = 0.0;
  int sp_index = 0;
  bool cw = false;
  int cw_index = 0;
  bool silent = false;
  bool pilots_only = false;
  bool fit_ok = true;
  int fit_quality = 60000;
};

struct Bins {
  std::vector<int> re;
  std::vector<int> im;
};

int clamp18(double v) {
  long r = std::lround(v);
  return static_cast<int>(std::max(-131072L, std::min(131071L, r)));
}

// Received bins: cells, leakage of a residual carrier offset (Dirichlet kernel), tone, noise
Bins make_bins(std::mt19937_64& rng, const Map& map, const Settings& s, const SymbolPlan& plan) {
  const int n = map.n;
  std::vector<cplx> cells(n, 0.0);
  std::uniform_int_distribution<int> level(0, 3);
  std::uniform_int_distribution<int> quadrant(0, 3);
  std::normal_distribution<double> gauss(0.0, 1.0);
  const double scale = s.data_rms / kDataAmp;
  if (!plan.silent) {
    for (int k = 0; k < n; k++) {
      if (map.excluded[k]) continue;
      if (plan.pilots_only && !map.is_cp[k]) continue;
      const double rot = kPi / 4 + kPi / 2 * quadrant(rng);
      double amp = kDataAmp * (0.5 + level(rng) / 3.0) / 1.03;
      if (map.is_cp[k] || map.is_sp(k, plan.sp_index, s)) {
        amp = 2.0 * kDataAmp;
      } else if (map.plc[k]) {
        amp = 3.0 * kDataAmp;
      }
      cells[k] = std::polar(scale * amp, rot);
    }
  }
  if (plan.cw) {
    cells[plan.cw_index] = std::polar(s.data_rms * std::pow(10.0, 25.0 / 20.0), 0.3);
  }

  std::vector<cplx> rx(n, 0.0);
  const int shift = static_cast<int>(std::lround(plan.offset));
  const double frac = plan.offset - shift;
  if (std::fabs(frac) < 1e-12) {
    for (int k = 0; k < n; k++) {
      const int to = k + shift;
      if (to >= 0 && to < n) rx[to] = cells[k];
    }
  } else {
    constexpr int kReach = 24;
    for (int k = 0; k < n; k++) {
      if (cells[k] == 0.0) continue;
      for (int m = -kReach; m <= kReach; m++) {
        const int to = k + shift + m;
        if (to < 0 || to >= n) continue;
        const double x = m - frac;
        const cplx kernel = std::sin(kPi * x) / (n * std::sin(kPi * x / n)) *
                            std::exp(cplx(0.0, kPi * x * (n - 1) / n));
        rx[to] += cells[k] * kernel;
      }
    }
  }

  const double sigma =
      plan.pilots_only ? 0.0 : s.data_rms * std::pow(10.0, -s.snr_db / 20.0) / std::sqrt(2.0);
  Bins bins;
  bins.re.resize(n);
  bins.im.resize(n);
  for (int k = 0; k < n; k++) {
    bins.re[k] = clamp18(rx[k].real() + sigma * gauss(rng));
    bins.im[k] = clamp18(rx[k].imag() + sigma * gauss(rng));
  }
  return bins;
}

// Trial correlation as written in the tracking document
struct TrialResult {
  int offset = 0;
  bool strong = false;
  bool zero_strong = false;
  uint64_t trial[kTrials] = {};
};

constexpr uint64_t kEnergyMax = (uint64_t{1} << 24) - 1;
constexpr int kShiftMax = 12;
constexpr int kLevelTop = 15;

uint64_t bin_power(int re, int im) { return uint64_t(int64_t(re) * re) + uint64_t(int64_t(im) * im); }

// |Y|^2 / 2^shift, saturated to 24 bits
uint64_t bin_energy(int re, int im, int shift) {
  return std::min(bin_power(re, im) >> shift, kEnergyMax);
}

// Shift of the next symbol: the smallest that brings the largest |Y|^2 of this symbol's
// non-excluded subcarriers below 2^16, at most 12, and in FILL and TRACK at most one below
// the shift in use
struct EnergyScale {
  int shift = kShiftMax;

  void after_symbol(const Map& map, const Bins& bins, int state) {
    uint64_t largest = 0;
    for (int k = 0; k < map.n; k++) {
      if (!map.excluded[k]) largest = std::max(largest, bin_power(bins.re[k], bins.im[k]));
    }
    int fit = 0;
    while (fit < kShiftMax && (largest >> fit) >= (uint64_t{1} << (kLevelTop + 1))) fit++;
    const bool locked = state == kFill || state == kTrack;
    shift = locked ? std::max(fit, shift - 1) : fit;
  }
};

TrialResult model_trials(const Map& map, const Bins& bins, const Settings& s, int shift,
                         bool skip_exclusion_rule = false) {
  const int n = map.n;
  std::vector<uint64_t> energy(n);
  for (int k = 0; k < n; k++) energy[k] = bin_energy(bins.re[k], bins.im[k], shift);
  TrialResult r;
  for (int c : map.cp) {
    bool clear = true;
    for (int k = c - kSearch; k <= c + kSearch; k++) {
      if (k >= 0 && k < n && map.excluded[k]) clear = false;
    }
    if (!clear && !skip_exclusion_rule) continue;
    for (int d = -kSearch; d <= kSearch; d++) {
      const int k = c + d;
      if (k >= 0 && k < n) r.trial[d + kSearch] += energy[k];
    }
  }
  uint64_t best = r.trial[kSearch];
  int best_d = 0;
  uint64_t sum = 0;
  for (int t = 0; t < kTrials; t++) {
    if (r.trial[t] > best) {
      best = r.trial[t];
      best_d = t - kSearch;
    }
    sum += r.trial[t];
  }
  const unsigned __int128 threshold_sum = (unsigned __int128)s.lock_threshold * sum;
  r.offset = best_d;
  r.strong = (unsigned __int128)best * kTrials * 4096 > threshold_sum;
  r.zero_strong = (unsigned __int128)r.trial[kSearch] * kTrials * 4096 > threshold_sum;
  return r;
}

// Boosted residue class over data, scattered-pilot and unflagged cells
int model_sp_class(const Map& map, const Bins& bins, const Settings& s, int shift) {
  std::vector<uint64_t> sums(s.sp_spacing, 0);
  for (int k = 0; k < map.n; k++) {
    if (map.is_cp[k] || map.excluded[k] || map.plc[k]) continue;
    sums[k % s.sp_spacing] += bin_energy(bins.re[k], bins.im[k], shift);
  }
  return static_cast<int>(std::max_element(sums.begin(), sums.end()) - sums.begin());
}

// Decisions of one symbol, from the tracking document's rules
struct Decision {
  int corr = 0;
  bool lock = false;
  bool loss = false;
};

struct LockModel {
  int confirm = 0;
  bool corr_made = false;
  int corr_gen = 0;
  int last_corr = 0;
  int corr_count = 0;
  int bad_count = 0;
  bool fit_seen_ok = false;

  void search() { *this = LockModel(); }

  Decision step(const Settings& s, int state, int sym_gen, int nco_gen, const TrialResult& t,
                bool fit_ok, int fit_quality) {
    Decision out;
    const bool acq = state == kCoarse || state == kPilotLock;
    const bool watch = state == kFill || state == kTrack;
    if (acq) {
      if (sym_gen == nco_gen) {
        if (t.strong && t.offset != 0) {
          confirm = 0;
          const bool blocked = corr_made && corr_gen == nco_gen;
          const bool limit = s.max_corrections != 0 && corr_count >= s.max_corrections;
          if (!blocked && limit) {
            out.loss = true;
          } else if (!blocked) {
            out.corr = t.offset;
            corr_made = true;
            corr_gen = nco_gen;
            last_corr = t.offset;
            corr_count++;
          }
        } else if (t.strong) {
          confirm = std::min(confirm + 1, 15);
          out.lock = state == kPilotLock && confirm >= std::max(s.lock_confirm, 1);
        } else {
          confirm = 0;
        }
      } else if (corr_made && !(t.strong && t.offset == last_corr)) {
        confirm = 0;
      }
    }
    if (watch) {
      const bool fit_bad = !fit_ok || fit_quality < s.fit_threshold;
      if (fit_ok) fit_seen_ok = true;
      const bool bad =
          t.offset != 0 || !t.zero_strong || (fit_bad && (fit_seen_ok || state == kTrack));
      if (!bad) {
        bad_count = 0;
      } else if (bad_count + 1 >= std::max(s.loss_count, 1)) {
        bad_count = 0;
        out.loss = true;
      } else {
        bad_count++;
      }
    } else {
      fit_seen_ok = false;
      if (!acq) bad_count = 0;
    }
    return out;
  }
};

// Scattered-pilot pattern index of a class, stepping j from zero
int pattern_index(const Settings& s, int cls) {
  for (int j = 0; j < s.sp_period; j++) {
    if ((s.sp_offset + s.sp_shift * j) % s.sp_spacing == cls) return j;
  }
  return -1;
}

struct Observed {
  std::vector<int> corr;
  bool lock = false;
  bool loss = false;
  bool sp_valid = false;
  int sp_phase = 0;
  int sp_tag_symbol = 0;
};

class Bench {
 public:
  Bench(const std::string& name, const Settings& settings, uint64_t seed)
      : name_(name), s_(settings), rng_(seed), ctx_(new VerilatedContext), dut_(new Vtb_pilot_lock(ctx_.get())) {
    map_ = make_map(rng_, s_.mode_8k ? 8192 : 4096);
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    apply_settings();
    idle_inputs();
    for (int i = 0; i < 8; i++) tick();
    dut_->i_rst_n = 1;
    for (int i = 0; i < 4; i++) tick();
  }

  ~Bench() { dut_->final(); }

  const Map& map() const { return map_; }
  Map& edit_map() { return map_; }
  Settings& settings() { return s_; }
  std::mt19937_64& rng() { return rng_; }
  int state() const { return state_; }
  void set_state(int state) {
    if (state == kSearchState) model_.search();
    state_ = state;
  }
  int nco_gen() const { return nco_gen_; }
  double residual() const { return residual_; }
  void set_residual(double offset) { residual_ = offset; }
  bool timed_out() const { return cycles_ > kWatchdogCycles; }
  int energy_shift() const { return scale_.shift; }

  // One symbol through pass 2, with its fit first; returns what the block reported
  Observed run_symbol(SymbolPlan plan, const Bins& bins, bool check_model = true) {
    Observed seen;
    const int n = map_.n;
    std::uniform_int_distribution<int> gap(s_.min_gap, s_.max_gap);
    std::uniform_int_distribution<int> percent(0, 99);
    const int pass1 = gap(rng_);

    // Pass 1 result, halfway through the gap between passes
    for (int i = 0; i < pass1; i++) {
      if (i == pass1 / 2) {
        dut_->i_fit_valid = 1;
        dut_->i_fit_ok = plan.fit_ok;
        dut_->i_fit_quality = plan.fit_quality;
      }
      tick_watch(seen);
      dut_->i_fit_valid = 0;
      garble_idle();
    }

    dut_->i_p2_start = 1;
    dut_->i_tag_symbol = plan.symbol & 0xFFFF;
    dut_->i_tag_cfg_bank = plan.symbol & 1;
    dut_->i_tag_nco_gen = plan.gen & kGenMask;
    tick_watch(seen);
    dut_->i_p2_start = 0;
    const int state_at_start = state_;
    const int gen_at_start = nco_gen_;

    for (int k = 0; k < n + kPads;) {
      if (percent(rng_) < 15) {
        garble_idle();
        tick_watch(seen);
        continue;
      }
      const bool pad = k >= n;
      dut_->i_beat_valid = 1;
      dut_->i_beat_pad = pad;
      dut_->i_beat_first = k == 0;
      dut_->i_beat_last = k == n - 1;
      dut_->i_beat_index = k & 0x1FFF;
      dut_->i_beat_re = pad ? 0 : bins.re[k] & 0x3FFFF;
      dut_->i_beat_im = pad ? 0 : bins.im[k] & 0x3FFFF;
      dut_->i_info_excluded = !pad && map_.excluded[k];
      dut_->i_info_cp = !pad && map_.is_cp[k];
      dut_->i_info_sp = !pad && map_.is_sp(k, plan.sp_index, s_);
      dut_->i_info_plc = !pad && map_.plc[k];
      tick_watch(seen);
      k++;
    }
    garble_idle();

    // Trial decisions land within the pass-2 drain time
    for (int i = 0; i < 64; i++) tick_watch(seen);
    if (timed_out()) fail("cycle watchdog");

    if (check_model) {
      const TrialResult trial = model_trials(map_, bins, s_, scale_.shift);
      const Decision want = model_.step(s_, state_at_start, plan.gen & kGenMask,
                                        gen_at_start, trial, plan.fit_ok, plan.fit_quality);
      const int got_corr = seen.corr.empty() ? 0 : seen.corr[0];
      if (seen.corr.size() > 1 || got_corr != want.corr || seen.lock != want.lock ||
          seen.loss != want.loss) {
        fail("symbol " + std::to_string(plan.symbol) + " trial " + std::to_string(trial.offset) +
             (trial.strong ? " strong" : " weak") + ": model corr " + std::to_string(want.corr) +
             " lock " + std::to_string(want.lock) + " loss " + std::to_string(want.loss) +
             ", block corr " + std::to_string(got_corr) + " lock " + std::to_string(seen.lock) +
             " loss " + std::to_string(seen.loss) + " (energy shift " +
             std::to_string(scale_.shift) + ")");
      }
    }
    scale_.after_symbol(map_, bins, state_at_start);
    return seen;
  }

  void fail(const std::string& why) {
    if (failure_.empty()) failure_ = why;
  }
  const std::string& failure() const { return failure_; }

 private:
  void apply_settings() {
    dut_->i_mode = s_.mode_8k;
    dut_->i_lock_threshold = s_.lock_threshold;
    dut_->i_lock_confirm = s_.lock_confirm;
    dut_->i_fit_threshold = s_.fit_threshold;
    dut_->i_loss_count = s_.loss_count;
    dut_->i_max_corrections = s_.max_corrections;
    dut_->i_sp_spacing = s_.sp_spacing;
    dut_->i_sp_shift = s_.sp_shift;
    dut_->i_sp_offset = s_.sp_offset;
    dut_->i_sp_period = s_.sp_period;
  }

  void idle_inputs() {
    dut_->i_state = state_;
    dut_->i_nco_gen = nco_gen_;
    dut_->i_p2_start = 0;
    dut_->i_fit_valid = 0;
    garble_idle();
  }

  // Fields other than valid are left at random values between beats
  void garble_idle() {
    const uint64_t r = rng_();
    dut_->i_beat_valid = 0;
    dut_->i_beat_pad = r & 1;
    dut_->i_beat_first = (r >> 1) & 1;
    dut_->i_beat_last = (r >> 2) & 1;
    dut_->i_beat_index = (r >> 3) & 0x1FFF;
    dut_->i_beat_re = (r >> 16) & 0x3FFFF;
    dut_->i_beat_im = (r >> 34) & 0x3FFFF;
    dut_->i_info_excluded = (r >> 52) & 1;
    dut_->i_info_cp = (r >> 53) & 1;
    dut_->i_info_sp = (r >> 54) & 1;
    dut_->i_info_plc = (r >> 55) & 1;
  }

  void tick() {
    dut_->i_state = state_;
    dut_->i_nco_gen = nco_gen_;
    // The pattern index is taken as the map takes it: at the edge, with the tag of that cycle
    dut_->eval();
    edge_sp_valid_ = dut_->o_sp_phase_valid;
    edge_sp_phase_ = dut_->o_sp_phase;
    edge_tag_symbol_ = dut_->i_tag_symbol;
    dut_->i_clk = 1;
    dut_->eval();
    dut_->i_clk = 0;
    dut_->eval();
    cycles_++;
  }

  // Clock one cycle and follow the block's outputs, as the loop and the NCO would
  void tick_watch(Observed& seen) {
    tick();
    if (gen_countdown_ > 0 && --gen_countdown_ == 0) {
      nco_gen_ = (nco_gen_ + 1) & kGenMask;
    }
    if (dut_->o_int_corr_valid) {
      const int d = static_cast<int>(int8_t(dut_->o_int_corr << 3) >> 3);
      seen.corr.push_back(d);
      residual_ -= d;
      gen_countdown_ = s_.gen_delay;
    }
    if (dut_->o_lock) {
      seen.lock = true;
    }
    if (dut_->o_loss) {
      seen.loss = true;
    }
    if (edge_sp_valid_) {
      seen.sp_valid = true;
      seen.sp_phase = edge_sp_phase_;
      seen.sp_tag_symbol = edge_tag_symbol_;
    }
  }

  std::string name_;
  Settings s_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_pilot_lock> dut_;
  Map map_;
  LockModel model_;
  EnergyScale scale_;
  std::string failure_;
  int state_ = kSearchState;
  int nco_gen_ = 0;
  int gen_countdown_ = 0;
  double residual_ = 0.0;
  bool edge_sp_valid_ = false;
  int edge_sp_phase_ = 0;
  int edge_tag_symbol_ = 0;
  long cycles_ = 0;
};

uint64_t seed_of(const std::string& name) {
  uint64_t h = 1469598103934665603ULL;
  for (char c : name) h = (h ^ uint8_t(c)) * 1099511628211ULL;
  return h;
}

// Acquisition run: symbols are windowed two ahead of pass 2 with the NCO of that moment
struct Run {
  Bench& bench;
  std::vector<SymbolPlan> windowed;
  int next_symbol = 0;
  int sp_start = 0;
  std::function<void(SymbolPlan&)> shape;

  Run(Bench& b, int first_symbol, int sp_first) : bench(b), next_symbol(first_symbol), sp_start(sp_first) {
    window();
    window();
  }

  void window() {
    SymbolPlan plan;
    plan.symbol = next_symbol;
    plan.gen = bench.nco_gen();
    plan.offset = bench.residual();
    const Settings& s = bench.settings();
    plan.sp_index = (sp_start + next_symbol) % s.sp_period;
    if (shape) shape(plan);
    windowed.push_back(plan);
    next_symbol++;
  }

  // Pass 2 of the oldest windowed symbol, then the state changes the control unit makes
  Observed step(SymbolPlan* used = nullptr) {
    SymbolPlan plan = windowed.front();
    windowed.erase(windowed.begin());
    window();
    const Bins bins = make_bins(bench.rng(), bench.map(), bench.settings(), plan);
    Observed seen = bench.run_symbol(plan, bins);
    if (used) *used = plan;
    const int state = bench.state();
    if (seen.loss && (state >= kPilotLock)) {
      bench.set_state(kSearchState);
    } else if (seen.lock) {
      bench.set_state(kFill);
    } else if (state == kCoarse) {
      bench.set_state(kPilotLock);
    }
    return seen;
  }
};

// Integer offset from a residual carrier offset: one correction, then lock
bool test_int_offset(const std::string& name, double offset, int expect) {
  Settings s;
  Bench bench(name, s, seed_of(name));
  bench.set_residual(offset);
  bench.set_state(kCoarse);
  Run run(bench, 100, 0);
  int corrections = 0;
  int correction = 0;
  int lock_symbol = -1;
  int last_corr_symbol = -1;
  for (int i = 0; i < 16 && lock_symbol < 0 && bench.failure().empty(); i++) {
    SymbolPlan plan;
    Observed seen = run.step(&plan);
    for (int d : seen.corr) {
      corrections++;
      correction = d;
      last_corr_symbol = i;
    }
    if (seen.lock) lock_symbol = i;
  }
  if (!bench.failure().empty()) return std::printf("FAIL %s: %s\n", name.c_str(), bench.failure().c_str()), false;
  if (corrections != (expect != 0 ? 1 : 0) || correction != expect) {
    std::printf("FAIL %s: %d corrections, last %d, expected one of %d\n", name.c_str(), corrections,
                correction, expect);
    return false;
  }
  // Two symbols in flight keep the old generation, then lock_confirm zero readings
  const int want_lock = (expect != 0 ? last_corr_symbol + 2 : 0) + s.lock_confirm;
  if (lock_symbol != want_lock) {
    std::printf("FAIL %s: lock on symbol %d, expected %d\n", name.c_str(), lock_symbol, want_lock);
    return false;
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// The NCO generation moves on only after several symbols: still one correction
bool test_slow_gen(const std::string& name) {
  Settings s;
  s.gen_delay = 40000;
  Bench bench(name, s, seed_of(name));
  bench.set_residual(1.0);
  bench.set_state(kCoarse);
  Run run(bench, 300, 0);
  std::vector<int> corr;
  for (int i = 0; i < 10 && bench.failure().empty(); i++) {
    Observed seen = run.step();
    corr.insert(corr.end(), seen.corr.begin(), seen.corr.end());
  }
  if (!bench.failure().empty()) return std::printf("FAIL %s: %s\n", name.c_str(), bench.failure().c_str()), false;
  if (corr.size() != 1) {
    std::printf("FAIL %s: %zu corrections in one generation\n", name.c_str(), corr.size());
    return false;
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// Every true offset in the search range, each from a fresh acquisition
bool test_int_sweep(const std::string& name) {
  for (int d = -kSearch; d <= kSearch; d++) {
    Settings s;
    s.lock_confirm = 2;
    const std::string sub = name + "_" + std::to_string(d);
    Bench bench(sub, s, seed_of(sub));
    bench.set_residual(d);
    bench.set_state(kCoarse);
    Run run(bench, 7, 3);
    std::vector<int> corr;
    bool locked = false;
    for (int i = 0; i < 10 && !locked && bench.failure().empty(); i++) {
      Observed seen = run.step();
      corr.insert(corr.end(), seen.corr.begin(), seen.corr.end());
      locked = seen.lock;
    }
    if (!bench.failure().empty()) return std::printf("FAIL %s: offset %d: %s\n", name.c_str(), d, bench.failure().c_str()), false;
    const bool ok = locked && (d == 0 ? corr.empty() : (corr.size() == 1 && corr[0] == d));
    if (!ok) {
      std::printf("FAIL %s: offset %d gave %zu corrections (first %d), lock %d\n", name.c_str(), d,
                  corr.size(), corr.empty() ? 0 : corr[0], locked);
      return false;
    }
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// Acquisition from COARSE: exactly one correction to the true offset (none at zero), then
// lock within 12 symbols
bool one_correction_then_lock(const std::string& name, Bench& bench, Run& run, int true_offset) {
  std::vector<int> corr;
  bool locked = false;
  for (int i = 0; i < 12 && !locked && bench.failure().empty(); i++) {
    Observed seen = run.step();
    corr.insert(corr.end(), seen.corr.begin(), seen.corr.end());
    locked = seen.lock;
  }
  if (!bench.failure().empty()) return std::printf("FAIL %s: %s\n", name.c_str(), bench.failure().c_str()), false;
  const bool corr_ok = true_offset == 0 ? corr.empty() : (corr.size() == 1 && corr[0] == true_offset);
  if (!corr_ok || !locked) {
    std::printf("FAIL %s: %zu corrections (first %d), lock %d\n", name.c_str(), corr.size(),
                corr.empty() ? 0 : corr[0], locked);
    return false;
  }
  return true;
}

// Tone in an exclusion band four bins above a continuous pilot
bool test_cw_exclusion(const std::string& name, int true_offset) {
  Settings s;
  Bench bench(name, s, seed_of(name));
  Map& map = bench.edit_map();
  // A pilot near the middle, with an exclusion band starting three bins above it
  int pilot = 0;
  for (int c : map.cp) {
    if (c > map.n / 4 && !map.excluded[c]) {
      pilot = c;
      break;
    }
  }
  for (int k = pilot + 3; k < pilot + 12; k++) map.excluded[k] = true;
  const int tone = pilot + 4;

  // The tone must win when the pilot is not left out, or the case proves nothing
  SymbolPlan probe;
  probe.cw = true;
  probe.cw_index = tone;
  const Bins probe_bins = make_bins(bench.rng(), map, s, probe);
  const TrialResult naive = model_trials(map, probe_bins, s, bench.energy_shift(), true);
  if (naive.offset != 4) {
    std::printf("FAIL %s: stimulus tone does not win without the rule (trial %d)\n", name.c_str(),
                naive.offset);
    return false;
  }

  bench.set_residual(true_offset);
  bench.set_state(kCoarse);
  Run run(bench, 0, 0);
  run.shape = [tone](SymbolPlan& plan) {
    plan.cw = true;
    plan.cw_index = tone;
  };
  for (auto& plan : run.windowed) run.shape(plan);
  if (!one_correction_then_lock(name, bench, run, true_offset)) return false;
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// Noiseless continuous pilots alone, so every trial but the true offset sums to exactly zero
bool test_pilots_only(const std::string& name, int true_offset) {
  Settings s;
  s.lock_confirm = 2;
  Bench bench(name, s, seed_of(name));

  // The other trials must be exactly zero, or the case proves nothing
  SymbolPlan probe;
  probe.pilots_only = true;
  probe.offset = true_offset;
  const TrialResult probe_trial =
      model_trials(bench.map(), make_bins(bench.rng(), bench.map(), s, probe), s,
                   bench.energy_shift());
  const int zero_trials = static_cast<int>(
      std::count(std::begin(probe_trial.trial), std::end(probe_trial.trial), uint64_t{0}));
  if (zero_trials != kTrials - 1 || probe_trial.offset != true_offset || !probe_trial.strong) {
    std::printf("FAIL %s: stimulus gives %d zero trials, best %d, strong %d\n", name.c_str(),
                zero_trials, probe_trial.offset, probe_trial.strong);
    return false;
  }

  // Acquisition
  bench.set_residual(true_offset);
  bench.set_state(kCoarse);
  Run run(bench, 20, 0);
  run.shape = [](SymbolPlan& plan) { plan.pilots_only = true; };
  for (auto& plan : run.windowed) run.shape(plan);
  if (!one_correction_then_lock(name, bench, run, true_offset)) return false;

  // Tracking holds
  bench.set_state(kTrack);
  for (int i = 0; i < s.loss_count + 2 && bench.failure().empty(); i++) {
    if (run.step().loss) {
      std::printf("FAIL %s: loss while tracking clean pilots\n", name.c_str());
      return false;
    }
  }
  if (!bench.failure().empty()) return std::printf("FAIL %s: %s\n", name.c_str(), bench.failure().c_str()), false;
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// Lock, then the scattered-pilot phase at a random pattern start
bool lock_quickly(Bench& bench, Run& run, std::vector<Observed>* log = nullptr) {
  bench.set_state(kCoarse);
  for (int i = 0; i < 12 && bench.failure().empty(); i++) {
    Observed seen = run.step();
    if (log) log->push_back(seen);
    if (seen.lock) return true;
  }
  return false;
}

bool test_sp_phase(const std::string& name, int spacing, int shift, int period, int min_gap,
                   int forced_start = -1) {
  std::mt19937_64 draw(seed_of(name) ^ 0x5A5A);
  Settings s;
  s.min_gap = min_gap;
  s.max_gap = std::max(min_gap + 40, forced_start >= 0 ? 0 : 600);
  s.lock_confirm = 1;
  s.sp_spacing = spacing;
  s.sp_shift = shift;
  s.sp_period = period;
  s.sp_offset = std::uniform_int_distribution<int>(0, spacing - 1)(draw);
  const int drawn_start = std::uniform_int_distribution<int>(0, period - 1)(draw);
  const int sp_first = forced_start >= 0 ? forced_start : drawn_start;
  Bench run_bench(name, s, seed_of(name));
  Run run(run_bench, 40, sp_first);
  if (!lock_quickly(run_bench, run)) {
    std::printf("FAIL %s: no lock %s\n", name.c_str(), run_bench.failure().c_str());
    return false;
  }
  int fill_symbols = 0;
  bool found = false;
  for (int i = 0; i < 6 && !found && run_bench.failure().empty(); i++) {
    SymbolPlan plan;
    Observed seen = run.step(&plan);
    fill_symbols++;
    if (seen.sp_valid) {
      found = true;
      const int want = (sp_first + seen.sp_tag_symbol) % period;
      if (seen.sp_phase != want) {
        std::printf("FAIL %s: phase %d for symbol %d, pattern index is %d\n", name.c_str(),
                    seen.sp_phase, seen.sp_tag_symbol, want);
        return false;
      }
    }
  }
  if (!run_bench.failure().empty()) return std::printf("FAIL %s: %s\n", name.c_str(), run_bench.failure().c_str()), false;
  // The first fill symbol gives the class and the second confirms it
  // A long search may end after the second fill symbol has left pass 2
  if (!found || fill_symbols > 3) {
    std::printf("FAIL %s: phase found %d after %d fill symbols, expected after 2\n", name.c_str(),
                found, fill_symbols);
    return false;
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// A search that ends on either side of the next pass-2 start, swept one cycle at a time, and
// the same with a dropped window after the confirming symbol. The index must always name the
// symbol whose tag the map sees with it.
bool test_sp_race(const std::string& name, bool drop) {
  const int spacing = 256, period = 256, sp_first = 210;
  int same = 0, moved = 0, none = 0;
  for (int gap = kRaceGapFirst; gap <= kRaceGapLast; gap++) {
    Settings s;
    s.min_gap = gap;
    s.max_gap = gap;
    s.lock_confirm = 1;
    s.sp_spacing = spacing;
    s.sp_shift = 1;
    s.sp_period = period;
    s.sp_offset = 17;
    Bench bench(name, s, seed_of(name));
    Run run(bench, 40, sp_first);
    if (!lock_quickly(bench, run)) {
      std::printf("FAIL %s: no lock at gap %d %s\n", name.c_str(), gap, bench.failure().c_str());
      return false;
    }
    // The first fill symbol gives the class and the second confirms it
    std::vector<int> fill;
    bool found = false;
    for (int i = 0; i < 4 && !found && bench.failure().empty(); i++) {
      if (drop && i == 0) run.next_symbol++;
      SymbolPlan plan;
      Observed seen = run.step(&plan);
      fill.push_back(plan.symbol);
      if (!seen.sp_valid) continue;
      found = true;
      const int want = (sp_first + seen.sp_tag_symbol) % period;
      if (seen.sp_phase != want) {
        std::printf("FAIL %s: gap %d, phase %d with symbol %d in the tag, pattern index is %d\n",
                    name.c_str(), gap, seen.sp_phase, seen.sp_tag_symbol, want);
        return false;
      }
      if (fill.size() >= 2 && seen.sp_tag_symbol == fill[1] + 1) {
        moved++;
      } else {
        same++;
      }
    }
    if (!bench.failure().empty()) {
      return std::printf("FAIL %s: gap %d %s\n", name.c_str(), gap, bench.failure().c_str()), false;
    }
    if (!found) none++;
  }
  std::printf("NOTE %s: reported for the confirming symbol %d, for the next %d, none %d\n", name.c_str(),
              same, moved, none);
  // Without a drop the sweep must cross the next pass-2 start
  if (!drop && (same == 0 || moved == 0 || none != 0)) {
    std::printf("FAIL %s: the sweep does not cross the next pass-2 start\n", name.c_str());
    return false;
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// The boosted class decided by the last subcarrier of the symbol
bool test_sp_last_bin(const std::string& name) {
  Settings s;
  s.lock_confirm = 1;
  s.sp_spacing = 64;
  s.sp_shift = 1;
  s.sp_period = 64;
  Bench bench(name, s, seed_of(name));
  const int n = bench.map().n;
  Run run(bench, 10, 0);
  if (!lock_quickly(bench, run)) {
    std::printf("FAIL %s: no lock %s\n", name.c_str(), bench.failure().c_str());
    return false;
  }
  Map& map = bench.edit_map();
  map.excluded[n - 1] = false;
  const int last_class = (n - 1) % s.sp_spacing;
  // Class 5 leads by a little until the last subcarrier, which lifts the last class past it
  auto directed = [&](int lead_class, int last_amp) {
    Bins bins;
    bins.re.assign(n, 0);
    bins.im.assign(n, 0);
    int count = 0;
    for (int k = 0; k < n - 1; k++) {
      if (map.is_cp[k] || map.excluded[k] || map.plc[k]) continue;
      if (k % s.sp_spacing == lead_class) {
        bins.re[k] = 1000;
        count++;
      }
    }
    const int shift = bench.energy_shift();
    const double lead = double(count) * bin_energy(1000, 0, shift);
    bins.re[n - 1] = last_amp > 0 ? last_amp
                                  : static_cast<int>(std::sqrt((lead + 4096.0 * 64) * std::ldexp(1.0, shift)));
    return bins;
  };
  SymbolPlan plan;
  plan.symbol = 500;
  plan.gen = bench.nco_gen();
  Bins first = directed(5, 0);
  if (model_sp_class(map, first, s, bench.energy_shift()) != last_class) {
    std::printf("FAIL %s: stimulus does not make the last class win\n", name.c_str());
    return false;
  }
  bench.run_symbol(plan, first, false);
  // The next symbol shows the last class moved by the shift, so the pair confirms
  Bins second;
  second.re.assign(n, 0);
  second.im.assign(n, 0);
  for (int k = 0; k < n; k++) {
    if ((k % s.sp_spacing) == (last_class + s.sp_shift) % s.sp_spacing && !map.excluded[k] &&
        !map.is_cp[k] && !map.plc[k]) {
      second.re[k] = 2000;
    }
  }
  plan.symbol = 501;
  Observed seen = bench.run_symbol(plan, second, false);
  const int want = pattern_index(s, (last_class + s.sp_shift) % s.sp_spacing);
  if (!seen.sp_valid || seen.sp_phase != want) {
    std::printf("FAIL %s: phase valid %d value %d, expected %d from the last subcarrier's class\n",
                name.c_str(), seen.sp_valid, seen.sp_phase, want);
    return false;
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// Loss of lock after loss_count bad symbols, with a shorter run that recovers first
bool test_loss(const std::string& name, bool energy_gone) {
  Settings s;
  s.lock_confirm = 1;
  s.loss_count = 5;
  Bench bench(name, s, seed_of(name));
  Run run(bench, 0, 0);
  if (!lock_quickly(bench, run)) {
    std::printf("FAIL %s: no lock %s\n", name.c_str(), bench.failure().c_str());
    return false;
  }
  bench.set_state(kTrack);
  int bad_left = 0;
  run.shape = [&bad_left, energy_gone](SymbolPlan& plan) {
    if (bad_left > 0) {
      bad_left--;
      if (energy_gone) {
        plan.silent = true;
      } else {
        plan.fit_ok = false;
      }
    }
  };
  auto good = [&](int count) {
    for (int i = 0; i < count; i++) {
      if (run.step().loss) return false;
    }
    return true;
  };
  // Windowing runs two symbols ahead, so bad symbols are planned two steps early
  if (!good(3)) return std::printf("FAIL %s: loss while good\n", name.c_str()), false;
  bad_left = s.loss_count - 1;
  if (!good(2 + s.loss_count - 1 + 2)) {
    std::printf("FAIL %s: loss after %d bad symbols %s\n", name.c_str(), s.loss_count - 1,
                bench.failure().c_str());
    return false;
  }
  bad_left = s.loss_count;
  int steps = 0;
  bool lost = false;
  while (!lost && steps < 12) {
    lost = run.step().loss;
    steps++;
  }
  if (!bench.failure().empty()) return std::printf("FAIL %s: %s\n", name.c_str(), bench.failure().c_str()), false;
  if (!lost || steps != 2 + s.loss_count) {
    std::printf("FAIL %s: loss %d on step %d, expected on step %d\n", name.c_str(), lost, steps,
                2 + s.loss_count);
    return false;
  }
  if (bench.state() != kSearchState) {
    std::printf("FAIL %s: state %d after loss\n", name.c_str(), bench.state());
    return false;
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

// The whole life of a lock with bins of a few LSB rms: one correction and lock, the
// scattered-pilot phase, tracking without loss, and loss once the signal is gone
bool test_level(const std::string& name, double data_rms) {
  std::mt19937_64 draw(seed_of(name) ^ 0x5A5A);
  Settings s;
  s.data_rms = data_rms;
  s.lock_confirm = 2;
  s.sp_spacing = 64;
  s.sp_shift = 1;
  s.sp_period = 64;
  s.sp_offset = std::uniform_int_distribution<int>(0, s.sp_spacing - 1)(draw);
  const int sp_first = std::uniform_int_distribution<int>(0, s.sp_period - 1)(draw);
  const int true_offset = 3;
  Bench bench(name, s, seed_of(name));
  bench.set_residual(true_offset);
  bench.set_state(kCoarse);
  Run run(bench, 0, sp_first);
  if (!one_correction_then_lock(name, bench, run, true_offset)) return false;

  // Scattered-pilot phase on the second fill symbol, or the third after a long search
  bool found = false;
  int fill_symbols = 0;
  while (!found && fill_symbols < 6 && bench.failure().empty()) {
    Observed seen = run.step();
    fill_symbols++;
    if (!seen.sp_valid) continue;
    found = true;
    const int want = (sp_first + seen.sp_tag_symbol) % s.sp_period;
    if (seen.sp_phase != want) {
      std::printf("FAIL %s: phase %d for symbol %d, pattern index is %d\n", name.c_str(),
                  seen.sp_phase, seen.sp_tag_symbol, want);
      return false;
    }
  }
  if (!found || fill_symbols > 3) {
    std::printf("FAIL %s: phase found %d after %d fill symbols %s\n", name.c_str(), found,
                fill_symbols, bench.failure().c_str());
    return false;
  }

  bench.set_state(kTrack);
  for (int i = 0; i < s.loss_count + 2 && bench.failure().empty(); i++) {
    if (run.step().loss) {
      std::printf("FAIL %s: loss while tracking\n", name.c_str());
      return false;
    }
  }

  // Windowing runs two symbols ahead, so the first silent symbol reaches pass 2 on step 3
  run.shape = [](SymbolPlan& plan) { plan.silent = true; };
  int steps = 0;
  bool lost = false;
  while (!lost && steps < 12 && bench.failure().empty()) {
    lost = run.step().loss;
    steps++;
  }
  if (!bench.failure().empty()) return std::printf("FAIL %s: %s\n", name.c_str(), bench.failure().c_str()), false;
  if (!lost || steps != 2 + s.loss_count) {
    std::printf("FAIL %s: loss %d on step %d, expected on step %d\n", name.c_str(), lost, steps,
                2 + s.loss_count);
    return false;
  }
  std::printf("PASS %s\n", name.c_str());
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string only;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) only = arg.substr(6);
  }
  struct Case {
    const char* name;
    std::function<bool(const std::string&)> run;
  };
  const std::vector<Case> cases = {
      {"lock_int_p049", [](const std::string& n) { return test_int_offset(n, 0.98, 1); }},
      {"lock_int_m049", [](const std::string& n) { return test_int_offset(n, -0.98, -1); }},
      {"lock_int_p050", [](const std::string& n) { return test_int_offset(n, 1.0, 1); }},
      {"lock_int_m050", [](const std::string& n) { return test_int_offset(n, -1.0, -1); }},
      {"lock_int_slow_gen", [](const std::string& n) { return test_slow_gen(n); }},
      {"lock_int_sweep", [](const std::string& n) { return test_int_sweep(n); }},
      {"lock_cw_exclusion", [](const std::string& n) { return test_cw_exclusion(n, 0); }},
      {"lock_cw_exclusion_shift", [](const std::string& n) { return test_cw_exclusion(n, -2); }},
      {"lock_pilots_only", [](const std::string& n) { return test_pilots_only(n, 0); }},
      {"lock_pilots_only_shift", [](const std::string& n) { return test_pilots_only(n, 5); }},
      {"lock_sp_phase_a", [](const std::string& n) { return test_sp_phase(n, 128, 1, 128, 100); }},
      {"lock_sp_phase_b", [](const std::string& n) { return test_sp_phase(n, 64, 5, 64, 100); }},
      {"lock_sp_phase_c", [](const std::string& n) { return test_sp_phase(n, 48, 4, 12, 100); }},
      {"lock_sp_phase_d", [](const std::string& n) { return test_sp_phase(n, 256, 1, 256, 10); }},
      // A late pattern index keeps the search running into the next symbol's pass 2
      {"lock_sp_phase_late", [](const std::string& n) { return test_sp_phase(n, 256, 1, 256, 10, 210); }},
      {"lock_sp_race", [](const std::string& n) { return test_sp_race(n, false); }},
      {"lock_sp_race_drop", [](const std::string& n) { return test_sp_race(n, true); }},
      {"lock_sp_last_bin", [](const std::string& n) { return test_sp_last_bin(n); }},
      {"lock_loss_fit", [](const std::string& n) { return test_loss(n, false); }},
      {"lock_loss_energy", [](const std::string& n) { return test_loss(n, true); }},
      {"lock_level_64", [](const std::string& n) { return test_level(n, 64.0); }},
      {"lock_level_32", [](const std::string& n) { return test_level(n, 32.0); }},
      {"lock_level_16", [](const std::string& n) { return test_level(n, 16.0); }},
      {"lock_level_4", [](const std::string& n) { return test_level(n, 4.0); }},
      {"lock_level_2", [](const std::string& n) { return test_level(n, 2.0); }},
  };
  int failed = 0, ran = 0;
  for (const Case& c : cases) {
    if (!only.empty() && only != c.name) continue;
    if (!c.run(c.name)) failed++;
    ran++;
  }
  if (ran == 0) {
    std::printf("FAIL test-lock: no case named %s\n", only.c_str());
    return 1;
  }
  return failed ? 1 : 0;
}
