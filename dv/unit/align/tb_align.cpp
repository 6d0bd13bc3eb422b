// Discriminator against a double-precision model of the window sums, residuals, stage rules and
// path search
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_align.h"
#include "verilated.h"

namespace {

using cplx = std::complex<double>;

constexpr double kTwoPi = 6.283185307179586;
constexpr int kStateSearch = 0;
constexpr int kStateFill = 3;
constexpr int kStateTrack = 4;
constexpr int kWindows = 4;
constexpr int kFine = 3;
constexpr int kPadBeats = 8;
// o_valid after the cycle that takes the last estimate beat
constexpr int kLatency = 94;
constexpr int kSettled = 6;
// A seed to a search result at least 32 samples from d needs a fine window
// that settled on a path and failed the trust test, or kSeedWait results in a row without a
// settled fine window since the start or the last seed. From a start beyond the pull-in d is
// therefore seeded by the fourth result, and then pulls in as from a near start. A result at
// least kSeedEarly from d seeds at once while the fine window has not settled.
constexpr double kSeedFar8k = 32.0;
constexpr double kSeedFar4k = 32.0;
constexpr int kSeedWait = 4;
// A result beyond the coarse window's pull-in seeds as soon as it is offered while the fine
// window has not settled
constexpr double kSeedEarly8k = 112.0;
constexpr double kSeedEarly4k = 48.0;
// A fine window that settled on a path and failed the trust test is reseeded by a result this
// far from d, more than the 16 samples a path can lie from its nearest candidate
constexpr double kSeedNear = 20.0;
constexpr int kSettledFar = 14;
// Early fill: symbol 1 is the first with a scale and scattered pilots, and its search is offered
// in the update of symbol 2. A seed comes by kEarlySeed, and o_ok is set on the path from
// kEarlySettled on.
constexpr int kEarlySeed = 3;
constexpr int kEarlySettled = 9;
constexpr int kEarlySymbols = 10;

// Window half-widths N >> shift and the stage rules, in samples
const int kWindowShift[kWindows] = {7, 5, 3, 1};
const double kStepIn[kWindows - 1] = {8.0, 2.0, 0.5};
const double kHold[kWindows] = {0.0, 16.0, 4.0, 1.0};
constexpr double kConverged = 1.0 / 16.0;
constexpr double kOffsetMax = 2047.0;
constexpr double kQ24 = 16777216.0;
constexpr double kQ20 = 1048576.0;
constexpr double kWeightOne = 65536.0;
constexpr double kDeltaMax = 2147483647.0 / 16777216.0;
// The fine window is trusted when |A/S0|^2 is at least this share of the mean |G|^2, and the
// RTL may answer either way within kTrustMargin of it
constexpr double kTrustShare = 9.0 / 16.0;
constexpr double kTrustMargin = 0.01;
// o_ok away from the direct path by more than this is a wrong peak
constexpr double kWrongPeak = 0.5;
// With two equal paths d must end this close to one of them
constexpr double kEqualEnd = 0.05;

// Path search: runs of 64 points every 512 subcarriers, 64 candidates 32 samples apart. A run
// is open with 32 points outside the exclusions, and qualifies with 32 counted points and at
// most one in eight of its open points missing. A result needs half of the open runs
// qualified and a peak at twice the mean.
constexpr int kRunSpacing = 512;
constexpr int kRunPoints = 64;
constexpr int kRunPresent = 32;
constexpr int kRunMissingShare = 8;
// A run of a sparse store is added with this many points holding an estimate, and a symbol
// without enough full runs takes its peak among the first N/256 candidates (+-N/16 samples)
constexpr int kRunSparse = 8;
constexpr int kCandidates = 64;
constexpr int kCandidateSpacing = 32;
constexpr double kDecisive = 2.0;
// Either answer is taken within this share of the decisive rule, and a candidate other than
// the model's best is taken when the model's second best is within it of the best
constexpr double kSearchMargin = 0.05;
// Either seeding answer is taken this close to kSeedFar
constexpr double kSeedMargin = 0.01;
// A seed after a relock this close to the old path, and nearer it than the new one, came from a
// stale result
constexpr double kStaleSeed = 48.0;

struct Echo {
  int delay;
  double level_db;
};

struct Case {
  std::string name;
  bool is_8k = true;
  // Direct path of each trial, samples late
  std::vector<double> offsets;
  bool echoes = false;
  double snr_db = 35;
  bool centre_band = false;
  double missing = 0;
  int symbols = 8;
  double amplitude = 5000;
  int empty_symbols = 0;
  // The store fills one scattered-pilot phase (every eighth subcarrier) per symbol
  bool filling = false;
  // One echo in place of the link's three
  int echo_delay = 0;
  double echo_db = 0;
  // Symbols after a restart by which o_ok must be set on the strongest path
  int settle = kSettled;
  // The echo is as strong as the direct path, and o_ok must never be set
  bool equal = false;
  // Beats back to back, as pass 2 sends them, with the next symbol right after the result
  bool gapless = false;
  // Most seeds a trial may have, -1 for any number, and exactly that many when the trial starts
  // at least seeds_beyond samples from the path
  int seeds = -1;
  double seeds_beyond = 1e9;
  // Only this many subcarriers around the centre are outside the exclusions, 0 for the link
  int active_band = 0;
  // The channel leaves FILL at this beat of this symbol (-1 for none, beat -1 for N/2)
  int restart_symbol = -1;
  int restart_beat = -1;
  // In place of the restart, the symbol arrives with a new epoch
  bool relock_epoch = false;
  // Direct path of each trial from the restart or new epoch on, empty for the same path
  std::vector<double> relock_offsets;
  // Accuracy required once settled, 0 for 0.002 sample without echoes and 0.005 with them
  double limit = 0;
  // Early fill: symbol 0 holds the continuous pilots of the link tables only, symbol 1 adds
  // trial_phases[trial] consecutive scattered-pilot phases from a random one, and every later
  // symbol one more
  bool early = false;
  std::vector<int> trial_phases;
  // Channel of each trial in place of the case's echoes, and its SNR
  std::vector<std::vector<Echo>> trial_echoes;
  std::vector<double> trial_snr;
  // Symbol period 2 (N + L) cycles from one first beat to the next, 0 for back to back
  int prefix = 0;
  // The last symbol whose update may seed, -1 for any
  int seed_symbol = -1;
  // The store keeps the phases of symbol 1 in every later symbol, and o_ok must never be set
  bool held_store = false;
};

// Continuous pilots of the link tables
std::vector<int> link_cps(bool is_8k) {
  std::ifstream in(is_8k ? "dv/tests/cases/link_8k.tables" : "dv/tests/cases/link_4k.tables");
  std::vector<int> cps;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string key;
    fields >> key;
    if (key != "cp") continue;
    int k;
    while (fields >> k) cps.push_back(k);
  }
  return cps;
}

struct Symbol {
  std::vector<int> re;
  std::vector<int> im;
  std::vector<bool> active;
  std::vector<bool> excluded;
  std::vector<bool> est_valid;
};

struct Window {
  double a_re = 0, a_im = 0, b_re = 0, b_im = 0;
  double s0 = 0, s1 = 0, s2 = 0;
  double sum_bound = 0;
  int count = 0;
  bool ok = false;
  double delta = 0;
};

struct Checks {
  int search_checked = 0;
  int search_found = 0;
  int search_exact = 0;
  int search_near = 0;
  int search_sparse = 0;
  int search_sparse_found = 0;
  int search_narrow = 0;
  int seeds = 0;
  int seeds_min = 0;
  int equal_on_path = 0;
  int equal_unseeded = 0;
  int seeds_max = 0;
  double sum_worst = 0;
  double moment_worst = 0;
  double delta_worst = 0;
  double offset_worst = 0;
  double truth_worst = 0;
  int settle_worst = 0;
  int symbols = 0;
  int caught = 0;
  int borderline = 0;
  int failures = 0;
};

int clamp18(double v) {
  long r = std::lround(v);
  return static_cast<int>(std::min(131071L, std::max(-131072L, r)));
}

int64_t sext(uint64_t v, int width) {
  const uint64_t mask = (1ULL << width) - 1;
  v &= mask;
  if ((v >> (width - 1)) & 1) v |= ~mask;
  return static_cast<int64_t>(v);
}

// Residual delay of one window from its sums, in samples
double residual(int shift, double a_re, double a_im, double b_re, double b_im, double s0,
                double s1, double s2) {
  const double num = a_re * b_im - a_im * b_re;
  const double power = a_re * a_re + a_im * a_im;
  const double spread = s0 * s2 - s1 * s1;
  const double delta = std::ldexp(1.0, shift) / kTwoPi * num * s0 * s0 / (power * spread);
  // Saturated to the Q8.24 range
  return std::max(-kDeltaMax, std::min(kDeltaMax, delta));
}

Window model_window(int w, const Symbol& sym, int n, double d) {
  Window r;
  const int half = n >> kWindowShift[w];
  for (int k = 0; k < n; k++) {
    if (!sym.active[k]) continue;
    const int f = k - n / 2;
    if (std::abs(f) >= half) continue;
    const double x = double(f) / half;
    const double base = 1.0 - x * x;
    const double weight = (w == kFine) ? base : base * base;
    const cplx h(sym.re[k], sym.im[k]);
    const cplx g = h * std::polar(1.0, -kTwoPi * f * d / n);
    r.a_re += weight * g.real();
    r.a_im += weight * g.imag();
    r.b_re += weight * x * g.real();
    r.b_im += weight * x * g.imag();
    r.s0 += weight;
    r.s1 += weight * x;
    r.s2 += weight * x * x;
    // Rounded term, rotation (CORDIC, 18-bit angle and d to 2^-19 sample) and Q1.16 weight
    r.sum_bound += weight * (1.0 + 5e-5 * std::abs(h)) + 0.5 + 3.1e-5 * std::abs(h);
    r.count++;
  }
  const double power = r.a_re * r.a_re + r.a_im * r.a_im;
  const double spread = r.s0 * r.s2 - r.s1 * r.s1;
  r.ok = r.s0 >= half / 32.0 && power > 0 && spread > 0;
  if (r.ok) r.delta = residual(kWindowShift[w], r.a_re, r.a_im, r.b_re, r.b_im, r.s0, r.s1, r.s2);
  return r;
}

int candidate_step(int n) { return (n % 2) ? -(n / 2 + 1) : n / 2; }

// Search of one symbol from the estimates, in double precision
struct SearchModel {
  std::vector<double> power;
  int runs = 0;
  int open_runs = 0;
  int best = 0;
  int second = -1;
  double ratio = 0;
  bool found = false;
  bool borderline = false;
  // Whole span, or the first N/256 candidates of a sparse store
  bool wide = false;
  int span = kCandidates;
};

// A symbol only has a scale for its points when an earlier one since the restart had a counted
// estimate
SearchModel model_search(const Symbol& sym, bool is_8k, bool scaled) {
  const int n = is_8k ? 8192 : 4096;
  const int span = is_8k ? 2 : 1;
  SearchModel m;
  m.power.assign(kCandidates, 0.0);
  int sparse_runs = 0;
  for (int start = 0; start < n; start += kRunSpacing) {
    std::vector<cplx> x(kRunPoints);
    int counted = 0, missing = 0, held = 0;
    for (int i = 0; i < kRunPoints; i++) {
      bool all = true, any = false, open = true;
      cplx sum = 0;
      for (int e = 0; e < span; e++) {
        const int k = start + span * i + e;
        all = all && sym.active[k];
        any = any || sym.active[k];
        open = open && !sym.excluded[k];
        if (sym.active[k]) sum += cplx(sym.re[k], sym.im[k]);
      }
      x[i] = sum;
      if (any) held++;
      if (all) {
        counted++;
      } else if (open) {
        missing++;
      }
    }
    if (counted + missing >= kRunPresent) m.open_runs++;
    if (counted >= kRunPresent && missing * kRunMissingShare <= counted + missing) m.runs++;
    if (held < kRunSparse) continue;
    sparse_runs++;
    for (int c = 0; c < kCandidates; c++) {
      cplx acc = 0;
      for (int i = 0; i < kRunPoints; i++) acc += x[i] * std::polar(1.0, -kTwoPi * i * candidate_step(c) / 128.0);
      m.power[c] += std::norm(acc);
    }
  }
  m.wide = m.runs >= 1 && 2 * m.runs >= m.open_runs;
  const bool sparse = sparse_runs >= 1 && 2 * sparse_runs >= m.open_runs;
  m.span = m.wide ? kCandidates : n / 256;
  double total = 0;
  for (int c = 0; c < kCandidates; c++) {
    total += m.power[c];
    if (c < m.span && m.power[c] > m.power[m.best]) m.best = c;
  }
  for (int c = 0; c < m.span; c++) {
    if (c != m.best && (m.second < 0 || m.power[c] > m.power[m.second])) m.second = c;
  }
  const bool enough = scaled && (m.wide || sparse);
  m.ratio = total > 0 ? m.power[m.best] * kCandidates / (kDecisive * total) : 0;
  m.found = enough && m.ratio >= 1.0;
  m.borderline = enough && std::fabs(m.ratio - 1.0) < kSearchMargin;
  return m;
}

// Coherent power of the fine window against the mean power of the active estimates
double power_share(const Symbol& sym, const Window& fine) {
  double energy = 0;
  int count = 0;
  for (size_t k = 0; k < sym.active.size(); k++) {
    if (!sym.active[k]) continue;
    energy += double(sym.re[k]) * sym.re[k] + double(sym.im[k]) * sym.im[k];
    count++;
  }
  if (energy <= 0 || fine.s0 <= 0) return 0;
  return (fine.a_re * fine.a_re + fine.a_im * fine.a_im) * count / (fine.s0 * fine.s0 * energy);
}

// Stage choice and update, as the rules in the Tracking page give them
struct Tracker {
  int stage = 0;
  double offset = 0;

  void restart() {
    stage = 0;
    offset = 0;
  }

  int pick(const Window* win) const {
    int p = stage;
    for (int i = 0; i < kWindows - 1; i++) {
      if (p > 0 && (!win[p].ok || std::fabs(win[p].delta) > kHold[p])) p--;
    }
    for (int i = 0; i < kWindows - 1; i++) {
      if (p == kFine) break;
      const bool rise = win[p].ok ? !(std::fabs(win[p].delta) > kStepIn[p]) : p == 0;
      if (rise) p++;
    }
    return p;
  }
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    dut_ = new Vtb_align;
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_state = kStateSearch;
    idle();
    for (int i = 0; i < 8; i++) tick();
    dut_->i_rst_n = 1;
    tick();
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  bool run(const Case& c);

 private:
  Vtb_align* dut_;
  std::mt19937_64 rng_;
  int64_t cycle_ = 0;
  uint16_t symbol_number_ = 0;
  int epoch_ = 1;

  // Results seen on the current symbol
  bool seen_valid_ = false;
  int64_t valid_cycle_ = 0;
  int out_symbol_ = 0, out_stage_ = 0;
  bool out_ok_ = false;
  double out_offset_ = 0;
  Window rtl_[kWindows];
  int feeds_ = 0, results_ = 0;

  // Seeding inputs and decision in the cycle that writes d
  bool seen_apply_ = false;
  bool rtl_seed_ = false;
  bool offer_found_ = false;
  int offer_eps_ = 0;

  // Search results as the unit writes them
  struct SearchEvent {
    bool found;
    int candidate;
  };
  std::deque<SearchEvent> search_events_;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  double gauss() { return std::normal_distribution<double>(0.0, 1.0)(rng_); }
  uint64_t junk() { return rng_(); }

  void idle() {
    dut_->i_p2_start = 0;
    dut_->i_valid = 0;
    dut_->i_pad = junk() & 1;
    dut_->i_first = junk() & 1;
    dut_->i_last = junk() & 1;
    dut_->i_index = junk() & 0x1fff;
    dut_->i_bin = junk() & 0xfffffffffULL;
    dut_->i_info = junk() & 0x3f;
    dut_->i_est_re = junk() & 0x3ffff;
    dut_->i_est_im = junk() & 0x3ffff;
    dut_->i_est_valid = junk() & 1;
  }

  void tick() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
    cycle_++;
    sample();
  }

  void sample() {
    if (dut_->o_solve_start) {
      for (int window = 0; window < kWindows; window++) {
        dut_->i_peek_window = window;
        dut_->eval();
        Window& w = rtl_[window];
        w.a_re = double(sext(dut_->o_feed_a_re, 33));
        w.a_im = double(sext(dut_->o_feed_a_im, 33));
        w.b_re = double(sext(dut_->o_feed_b_re, 33));
        w.b_im = double(sext(dut_->o_feed_b_im, 33));
        w.s0 = double(sext(dut_->o_feed_s0, 31)) / kWeightOne;
        w.s1 = double(sext(dut_->o_feed_s1, 31)) / kWeightOne;
        w.s2 = double(sext(dut_->o_feed_s2, 31)) / kWeightOne;
        feeds_++;
      }
    }
    if (dut_->o_window_valid) {
      Window& w = rtl_[dut_->o_window];
      w.ok = dut_->o_window_ok;
      w.delta = double(static_cast<int32_t>(dut_->o_window_delta)) / kQ24;
      results_++;
    }
    if (dut_->o_apply) {
      seen_apply_ = true;
      rtl_seed_ = dut_->o_seed;
      offer_found_ = dut_->o_offer_found;
      offer_eps_ = int(sext(dut_->o_offer_eps, 12));
    }
    if (dut_->o_search_done) {
      search_events_.push_back(SearchEvent{bool(dut_->o_search_found), int(dut_->o_search_candidate)});
    }
    if (dut_->o_valid) {
      seen_valid_ = true;
      valid_cycle_ = cycle_;
      out_symbol_ = dut_->o_symbol;
      out_ok_ = dut_->o_ok;
      out_stage_ = dut_->o_stage;
      out_offset_ = double(static_cast<int32_t>(dut_->o_offset)) / kQ20;
    }
  }

  void wait(int cycles) {
    for (int i = 0; i < cycles; i++) {
      idle();
      tick();
    }
  }

  Symbol make_symbol(const Case& c, double eps, const std::vector<Echo>& echoes,
                     const std::vector<double>& echo_phase, double phase, int phases, int first_phase,
                     const std::vector<bool>& cp, double snr_db);
  int64_t drive(const Case& c, const Symbol& sym, int state, int restart_beat);
};

std::vector<bool> link_exclusions(const Case& c) {
  const int n = c.is_8k ? 8192 : 4096;
  std::vector<bool> ex(n, false);
  auto band = [&](int lo, int hi) {
    for (int k = lo; k <= hi; k++) ex[k] = true;
  };
  if (c.active_band > 0) {
    band(0, n / 2 - c.active_band / 2 - 1);
    band(n / 2 + c.active_band / 2, n - 1);
  } else if (c.is_8k) {
    band(0, 295);
    band(7896, 8191);
    band(2800, 2927);
    if (c.centre_band) {
      band(4090, 4101);
      band(5200, 5231);
    }
  } else {
    band(0, 147);
    band(3948, 4095);
    band(1400, 1463);
    if (c.centre_band) {
      band(2045, 2050);
      band(2600, 2615);
    }
  }
  return ex;
}

Symbol Bench::make_symbol(const Case& c, double eps, const std::vector<Echo>& echoes,
                          const std::vector<double>& echo_phase, double phase, int phases, int first_phase,
                          const std::vector<bool>& cp, double snr_db) {
  const int n = c.is_8k ? 8192 : 4096;
  Symbol s;
  s.excluded = link_exclusions(c);
  s.re.assign(n, 0);
  s.im.assign(n, 0);
  s.active.assign(n, false);
  s.est_valid.assign(n, false);
  const double sigma = c.amplitude * std::pow(10.0, -snr_db / 20.0) / std::sqrt(2.0);
  for (int k = 0; k < n; k++) {
    const int f = k - n / 2;
    cplx h = std::polar(1.0, kTwoPi * f * eps / n);
    for (size_t i = 0; i < echoes.size(); i++) {
      h += std::polar(std::pow(10.0, echoes[i].level_db / 20.0),
                      echo_phase[i] + kTwoPi * f * (eps - echoes[i].delay) / n);
    }
    h *= std::polar(c.amplitude, phase);
    const bool pilot = (k - first_phase + 8) % 8 < phases || (!cp.empty() && cp[k]);
    s.est_valid[k] = pilot && uniform() >= c.missing;
    if (s.excluded[k] || !s.est_valid[k]) {
      s.re[k] = static_cast<int>(sext(junk(), 18));
      s.im[k] = static_cast<int>(sext(junk(), 18));
    } else {
      s.re[k] = clamp18(h.real() + sigma * gauss());
      s.im[k] = clamp18(h.imag() + sigma * gauss());
      s.active[k] = true;
    }
  }
  return s;
}

// One symbol of estimate beats with random gaps, then the pad beats. Returns the cycle that
// took the last beat.
int64_t Bench::drive(const Case& c, const Symbol& sym, int state, int restart_beat) {
  const int n = c.is_8k ? 8192 : 4096;
  dut_->i_state = state;
  idle();
  dut_->i_p2_start = 1;
  dut_->i_mode = c.is_8k;
  dut_->i_symbol = symbol_number_;
  // Only the epoch of the rest of the tag holds still
  dut_->i_tag_other = (junk() & 0x43fffffffULL) | (uint64_t(epoch_) << 30);
  tick();
  if (!c.gapless) wait(static_cast<int>(junk() % 40));
  int64_t last_cycle = 0;
  for (int k = 0; k < n + kPadBeats; k++) {
    while (!c.gapless && uniform() < 0.1) {
      idle();
      tick();
    }
    // A stray pad beat with an index inside the band must never count
    if (k < n && !c.gapless && uniform() < 0.002) {
      idle();
      dut_->i_valid = 1;
      dut_->i_pad = 1;
      dut_->i_first = 0;
      dut_->i_last = 0;
      dut_->i_index = n / 2 + static_cast<int>(junk() % 64) - 32;
      tick();
    }
    if (k == restart_beat) {
      dut_->i_state = kStateSearch;
      wait(3);
      dut_->i_state = kStateFill;
    }
    idle();
    dut_->i_valid = 1;
    if (k < n) {
      dut_->i_pad = 0;
      dut_->i_first = k == 0;
      dut_->i_last = k == n - 1;
      dut_->i_index = k;
      dut_->i_info = (sym.excluded[k] ? 0x20 : 0) | (junk() & 0x1f);
      dut_->i_est_valid = sym.est_valid[k];
      dut_->i_est_re = sym.re[k] & 0x3ffff;
      dut_->i_est_im = sym.im[k] & 0x3ffff;
    } else {
      dut_->i_pad = 1;
      dut_->i_first = 0;
      dut_->i_last = 0;
    }
    tick();
    if (k == n - 1) last_cycle = cycle_;
  }
  return last_cycle;
}

bool Bench::run(const Case& c) {
  const int n = c.is_8k ? 8192 : 4096;
  Checks chk;
  Tracker model;
  int latency_bad = 0, latency_seen = -1;
  auto fail = [&](const char* what, int trial, int s, double got, double want, double bound) {
    if (chk.failures < 8) {
      std::printf("  %s: trial %d symbol %d got %.6f want %.6f bound %.6f\n", what, trial, s, got,
                  want, bound);
    }
    chk.failures++;
  };

  // Three echoes as the link scenario places them: 0.15, 0.45 and 0.9 of the room left by
  // the prefix less roll-off and backoff (8K: 1,024, 128, 64; 4K: 192, 64, 32)
  std::vector<Echo> echoes;
  if (c.echoes) {
    const int room = c.is_8k ? 1024 - 128 - 64 : 192 - 64 - 32;
    const double fractions[3] = {0.15, 0.45, 0.9};
    const double levels[3] = {-12.0, -18.0, -24.0};
    for (int i = 0; i < 3; i++) echoes.push_back(Echo{int(room * fractions[i]), levels[i]});
  }
  if (c.echo_delay > 0) echoes = {Echo{c.echo_delay, c.echo_db}};

  // Continuous pilots of the early cases, which must be found
  std::vector<bool> cp;
  if (c.early) {
    cp.assign(n, false);
    const std::vector<int> cps = link_cps(c.is_8k);
    for (int k : cps) {
      if (k >= 0 && k < n) cp[k] = true;
    }
    if (cps.size() < 32) fail("continuous pilots of the link tables", 0, 0, double(cps.size()), 32, 0);
  }

  // Search results of the symbols in flight, matched in order against the unit's
  struct Pending {
    int symbol;
    SearchModel model;
    bool sparse;
    // The half of a symbol after a restart, which must give no result
    bool partial;
    // The symbol before a new epoch, whose result may be dropped as it finishes
    bool either;
    // The first symbol of an early case with scattered pilots, which must give a result
    bool first_early = false;
  };
  std::deque<Pending> pending;
  struct Seed {
    bool found = false;
    double eps = 0;
  };
  std::vector<Seed> seeds;
  auto match_search = [&](int trial) {
    while (!search_events_.empty() && !pending.empty()) {
      const SearchEvent ev = search_events_.front();
      const Pending p = pending.front();
      search_events_.pop_front();
      pending.pop_front();
      const SearchModel& m = p.model;
      chk.search_checked++;
      if (int(seeds.size()) <= p.symbol) seeds.resize(p.symbol + 1);
      seeds[p.symbol] = Seed{};
      if (p.partial) {
        if (ev.found) fail("search found after a restart", trial, p.symbol, 1, 0, 0);
        continue;
      }
      if (p.either && !ev.found) continue;
      if (p.sparse) chk.search_sparse++;
      if (p.first_early && !ev.found) fail("no result from the first symbol with scattered pilots", trial, p.symbol, 0, 1, m.ratio);
      if (p.sparse && ev.found) chk.search_sparse_found++;
      if (ev.found && !m.wide) chk.search_narrow++;
      if (ev.found != m.found && !m.borderline) fail("search found", trial, p.symbol, ev.found, m.found, m.ratio);
      if (ev.found) {
        chk.search_found++;
        const bool near = m.second >= 0 && m.power[m.second] >= (1.0 - kSearchMargin) * m.power[m.best];
        const int step = std::abs(candidate_step(ev.candidate) - candidate_step(m.best));
        if (ev.candidate == m.best) {
          chk.search_exact++;
        } else if (near && (step <= 1 || ev.candidate == m.second)) {
          chk.search_near++;
        } else {
          fail("search candidate", trial, p.symbol, candidate_step(ev.candidate) * kCandidateSpacing,
               candidate_step(m.best) * kCandidateSpacing, m.power[ev.candidate] / m.power[m.best]);
        }
        seeds[p.symbol] = Seed{true, double(candidate_step(ev.candidate) * kCandidateSpacing)};
      }
    }
  };

  for (size_t trial = 0; trial < c.offsets.size(); trial++) {
    double eps = c.offsets[trial];
    const double eps_before = eps;
    const bool relock = c.restart_symbol >= 0 && !c.relock_offsets.empty();
    if (!c.trial_echoes.empty()) echoes = c.trial_echoes[trial];
    const double snr_db = c.trial_snr.empty() ? c.snr_db : c.trial_snr[trial];
    const int first_phase = c.filling || c.early ? int(junk() % 8) : 0;
    int first_seed = -1;
    std::vector<double> echo_phase;
    for (size_t i = 0; i < echoes.size(); i++) echo_phase.push_back(kTwoPi * uniform());
    const double phase = kTwoPi * uniform();

    // Restart from SEARCH
    dut_->i_state = kStateSearch;
    wait(10);
    model.restart();
    pending.clear();
    search_events_.clear();
    seeds.clear();
    bool had_active = false;
    int settled_at = -1;
    int since = 0;
    // Seeding state: the first symbol whose search may be offered, the last symbol whose search
    // started before the last seed or restart, and the results in a row without a settled fine
    // window
    int offer_from = 0;
    int gate = -1;
    int quiet = 0;
    int trial_seeds = 0;
    int all_seeds = 0;
    bool relocked = false;
    auto seeds_end = [&](int s) {
      if (c.seeds < 0) return;
      const bool exact = std::fabs(c.offsets[trial]) >= c.seeds_beyond;
      if (trial_seeds > c.seeds || (exact && trial_seeds != c.seeds)) {
        fail("seeds in the trial", int(trial), s, trial_seeds, c.seeds, 0);
      }
    };
    auto segment_end = [&](int s) {
      if (since <= c.settle || c.equal || c.held_store) return;
      if (settled_at < 0 || settled_at > c.settle) {
        fail("settling", int(trial), s, settled_at, c.settle, 0);
      } else {
        chk.settle_worst = std::max(chk.settle_worst, settled_at);
      }
    };

    for (int s = 0; s < c.symbols; s++) {
      const bool restart = s == c.restart_symbol && !c.relock_epoch;
      const bool new_epoch = s == c.restart_symbol && c.relock_epoch;
      if (new_epoch) {
        // The search of the symbol before may still be in flight, and its result is dropped
        // if it finishes after the first beat of the new epoch
        for (Pending& p : pending) p.either = true;
        epoch_ = (epoch_ + 1) & 15;
        model.stage = 0;
        had_active = false;
        offer_from = s;
        gate = s - 1;
        if (relock) eps = c.relock_offsets[trial];
        relocked = relock;
        segment_end(s);
        seeds_end(s);
        trial_seeds = 0;
        settled_at = -1;
        since = 0;
      }
      // Early fill symbols can find the store empty or partly filled
      const bool empty = s < c.empty_symbols;
      int phases = empty ? 0 : c.filling ? std::min(8, s - c.empty_symbols + 1) : 8;
      if (c.early) phases = s == 0 ? 0 : std::min(8, c.trial_phases[trial] + (c.held_store ? 0 : s - 1));
      const Symbol sym = make_symbol(c, eps, echoes, echo_phase, phase, phases, first_phase, cp, snr_db);
      const int state = (s < 2) ? kStateFill : kStateTrack;
      seen_valid_ = false;
      seen_apply_ = false;
      feeds_ = 0;
      results_ = 0;
      pending.push_back(Pending{s, model_search(sym, c.is_8k, had_active), phases == 1, false, false, c.early && s == 1});
      const bool any_active = std::find(sym.active.begin(), sym.active.end(), true) != sym.active.end();
      had_active = had_active || any_active;
      const int restart_beat = c.restart_beat >= 0 ? c.restart_beat : n / 2;
      const int64_t start = cycle_;
      const int64_t last = drive(c, sym, restart ? kStateFill : state, restart ? restart_beat : -1);
      // The next symbol may follow right after the result, or one symbol period after the start
      for (int i = 0; i < kLatency + 10 && !seen_valid_; i++) wait(1);
      if (!c.gapless) wait(static_cast<int>(junk() % 100));
      if (c.prefix > 0 && cycle_ < start + 2 * (n + c.prefix)) wait(int(start + 2 * (n + c.prefix) - cycle_));
      symbol_number_++;

      if (restart) {
        // The symbol in flight is dropped, with its search, and the estimate starts again
        if (seen_valid_) fail("o_valid after a restart", int(trial), s, 1, 0, 0);
        // The beats after the restart still finish the symbol's last run, without a scale
        pending.back() = Pending{s, SearchModel{}, false, true, false};
        match_search(int(trial));
        if (!pending.empty() && pending.front().symbol < s) {
          fail("search result missing", int(trial), s, 0, 1, 0);
          while (pending.front().symbol < s) pending.pop_front();
        }
        had_active = std::find(sym.active.begin() + restart_beat, sym.active.end(), true) != sym.active.end();
        segment_end(s);
        seeds_end(s);
        trial_seeds = 0;
        model.restart();
        offer_from = s + 1;
        gate = s;
        quiet = 0;
        if (relock) eps = c.relock_offsets[trial];
        relocked = relock;
        settled_at = -1;
        since = 0;
        continue;
      }
      match_search(int(trial));
      if (!pending.empty() && pending.front().symbol < s) {
        fail("search result late", int(trial), s, 0, 1, 0);
        pending.pop_front();
      }
      if (!seen_valid_ || !seen_apply_) {
        fail("no o_valid", int(trial), s, 0, 1, 0);
        continue;
      }
      const int latency = static_cast<int>(valid_cycle_ - last);
      latency_seen = latency;
      if (latency != kLatency) latency_bad++;
      if (feeds_ != kWindows || results_ != kWindows) fail("window count", int(trial), s, feeds_, kWindows, 0);

      // Model windows at the delay the RTL rotated by, which the last symbol checked
      Window win[kWindows];
      for (int w = 0; w < kWindows; w++) win[w] = model_window(w, sym, n, model.offset);
      double step_bound = 0;
      for (int w = 0; w < kWindows; w++) {
        const Window& r = rtl_[w];
        const double sum_err = std::max({std::fabs(r.a_re - win[w].a_re), std::fabs(r.a_im - win[w].a_im),
                                         std::fabs(r.b_re - win[w].b_re), std::fabs(r.b_im - win[w].b_im)});
        const double sum_bound = win[w].sum_bound;
        chk.sum_worst = std::max(chk.sum_worst, sum_err / std::max(1.0, sum_bound));
        if (sum_err > sum_bound) fail("window sum", int(trial), s, sum_err, 0, sum_bound);
        // Q1.16 weights: truncation of F^2 - f^2 and two rounded products per subcarrier
        const double moment_err = std::max({std::fabs(r.s0 - win[w].s0), std::fabs(r.s1 - win[w].s1),
                                            std::fabs(r.s2 - win[w].s2)});
        const double moment_bound = win[w].count * 4.0 / kWeightOne;
        chk.moment_worst = std::max(chk.moment_worst, moment_err / std::max(1e-12, moment_bound));
        if (moment_err > moment_bound) fail("window moment", int(trial), s, moment_err, 0, moment_bound);
        if (r.ok != win[w].ok) {
          fail("window ok", int(trial), s, r.ok, win[w].ok, 0);
          continue;
        }
        if (!r.ok) continue;
        // The solve on the RTL sums: 18-bit mantissas through the chain
        const double ref = residual(kWindowShift[w], r.a_re, r.a_im, r.b_re, r.b_im, r.s0, r.s1, r.s2);
        const double ratio = std::hypot(r.b_re, r.b_im) / std::hypot(r.a_re, r.a_im);
        // The solve forms the spread S0 S2 - S1^2 on mantissas normalized on S0, so its relative
        // error grows with S0^2 over the spread, which is 5 (fine) or 7 (nested) for the whole
        // band and grows as the band narrows
        const double spread_ratio = r.s0 * r.s0 / (r.s0 * r.s2 - r.s1 * r.s1) / (w == kFine ? 5.0 : 7.0);
        const double narrow = std::max(1.0, spread_ratio);
        const double delta_bound =
            narrow * (std::ldexp(1.0, kWindowShift[w]) * 1e-4 * (1.0 + ratio * ratio) + 2e-4 * std::fabs(ref)) + 1e-6;
        chk.delta_worst = std::max(chk.delta_worst, std::fabs(r.delta - ref) / delta_bound);
        if (std::fabs(r.delta - ref) > delta_bound) {
          fail("window residual", int(trial), s, r.delta, ref, delta_bound);
          std::printf("    window %d sums %.0f %.0f %.0f %.0f %.6f %.6f %.6f\n", w, r.a_re, r.a_im, r.b_re, r.b_im, r.s0, r.s1, r.s2);
        }
        // The same residual from the model's own sums differs by the sum errors
        const double model_bound = delta_bound + std::ldexp(1.0, kWindowShift[w]) * 2.0 *
                                                     (sum_bound / std::hypot(win[w].a_re, win[w].a_im)) /
                                                     (win[w].s2 / win[w].s0 - std::pow(win[w].s1 / win[w].s0, 2));
        if (w == model.pick(rtl_)) step_bound = model_bound;
      }

      // Stage choice and update. The rules run on the unit's own residuals, checked above, so
      // that a residual within its bound of a limit cannot split the model from the unit.
      const double d_before = model.offset;
      const int pick = model.pick(rtl_);
      if (win[pick].ok) model.offset = std::min(kOffsetMax, std::max(-kOffsetMax, model.offset + win[pick].delta));
      const bool converged = pick == kFine && rtl_[kFine].ok && std::fabs(rtl_[kFine].delta) <= kConverged;
      const double share = power_share(sym, win[kFine]);
      // o_ok also needs at least half of the open subcarriers to hold an estimate, so that an
      // image of a sparse store never passes the trust test
      int held = 0, open = 0;
      for (int k = 0; k < n; k++) {
        held += sym.active[k];
        open += !sym.excluded[k];
      }
      const bool dense = 2 * held >= open;
      bool trusted = converged && share >= kTrustShare;
      // Within the margin the unit's answer is taken, which o_ok only shows on a dense store
      bool trust_unknown = false;
      if (converged && std::fabs(share - kTrustShare) < kTrustMargin) {
        if (dense) {
          trusted = out_ok_;
        } else {
          trust_unknown = true;
        }
        chk.borderline++;
      } else if (converged && !trusted) {
        chk.caught++;
      }
      const bool ok = trusted && dense;
      if (win[pick].ok) model.stage = pick;

      // The search result of the symbol before, unless a restart or a new epoch came between
      const bool offered = s - 1 >= offer_from && s - 1 < int(seeds.size()) && seeds[s - 1].found;
      const double eps_star = offered ? seeds[s - 1].eps : 0.0;
      if (offer_found_ != offered || (offered && offer_eps_ != int(eps_star))) {
        fail("search result offered", int(trial), s, offer_found_ ? offer_eps_ : -9999, offered ? eps_star : -9999, 0);
      }

      // Seed when the result lies beyond kSeedFar of d, and the fine window settled on a path
      // that failed the trust test or has not settled for kSeedWait results
      const double seed_far = c.is_8k ? kSeedFar8k : kSeedFar4k;
      const double seed_early = c.is_8k ? kSeedEarly8k : kSeedEarly4k;
      const double miss = std::fabs(eps_star - d_before);
      bool seeded = offered && s - 1 > gate &&
                    (converged ? !trusted && miss >= kSeedNear : (quiet >= kSeedWait - 1 || miss >= seed_early) && miss >= seed_far);
      if (offered && std::fabs(miss - (converged ? kSeedNear : seed_far)) < kSeedMargin) seeded = rtl_seed_;
      if (offered && converged && trust_unknown) seeded = rtl_seed_;
      if (offered && s - 1 > gate && !converged && miss >= seed_far + kSeedMargin &&
          std::fabs(miss - seed_early) < kSeedMargin) {
        seeded = rtl_seed_;
      }
      if (rtl_seed_ != seeded) fail("seed", int(trial), s, rtl_seed_, seeded, miss);
      if (seeded) {
        if (first_seed < 0) first_seed = s;
        model.offset = eps_star;
        model.stage = 0;
        step_bound = 0;
        chk.seeds++;
        trial_seeds++;
        all_seeds++;
        gate = s;
        quiet = 0;
        // A new path can lie near the old one, so a seed counts as stale only when it is also
        // nearer the old path than the new
        if (relocked && std::fabs(eps_star - eps_before) < kStaleSeed &&
            std::fabs(eps_star - eps_before) < std::fabs(eps_star - eps)) {
          fail("seed to the path before the relock", int(trial), s, eps_star, eps, kStaleSeed);
        }
      } else {
        quiet = converged ? 0 : std::min(quiet + 1, kSeedWait - 1);
      }
      const int stage = (model.stage == 0) ? 0 : (model.stage == kFine) ? 2 : 1;

      if (out_symbol_ != int(uint16_t(symbol_number_ - 1))) fail("o_symbol", int(trial), s, out_symbol_, symbol_number_ - 1, 0);
      if (out_stage_ != stage) fail("o_stage", int(trial), s, out_stage_, stage, 0);
      if (out_ok_ != ok) fail("o_ok", int(trial), s, out_ok_, ok, 0);
      if (c.equal && out_ok_) fail("o_ok with equal paths", int(trial), s, out_offset_, eps, 0);
      if (c.held_store && out_ok_) fail("o_ok on a sparse store", int(trial), s, out_offset_, eps, 0);
      if (out_ok_ && std::fabs(out_offset_ - eps) > kWrongPeak) fail("o_ok on a wrong peak", int(trial), s, out_offset_, eps, kWrongPeak);
      const double offset_err = std::fabs(out_offset_ - model.offset);
      const double offset_bound = step_bound + 1e-6;
      chk.offset_worst = std::max(chk.offset_worst, offset_err / offset_bound);
      if (offset_err > offset_bound) fail("o_offset", int(trial), s, out_offset_, model.offset, offset_bound);
      model.offset = out_offset_;

      // Raw outputs, sums and residuals, for a comparison of two builds
      if (std::getenv("ALIGN_DUMP")) {
        std::printf("dump %d %d %d %d %08x", int(trial), s, out_stage_, int(out_ok_), uint32_t(int32_t(std::lround(out_offset_ * kQ20))));
        for (int w = 0; w < kWindows; w++) {
          const Window& r = rtl_[w];
          std::printf(" | %.0f %.0f %.0f %.0f %.0f %.0f %.0f %d %08x", r.a_re, r.a_im, r.b_re, r.b_im, r.s0 * kWeightOne,
                      r.s1 * kWeightOne, r.s2 * kWeightOne, int(r.ok), uint32_t(int32_t(std::lround(r.delta * kQ24))));
        }
        std::printf("\n");
      }
      if (std::getenv("ALIGN_TRACE")) {
        std::printf("    trial %d symbol %d eps %.4f offset %.4f stage %d ok %d share %.4f residuals %.3f %.3f %.3f %.4f search %d %.0f quiet %d seeded %d\n",
                    int(trial), s, eps, out_offset_, out_stage_, out_ok_, share, rtl_[0].delta, rtl_[1].delta,
                    rtl_[2].delta, rtl_[3].delta, int(offered), eps_star, quiet, int(seeded));
      }
      // Accuracy against the true direct-path delay
      const double limit = c.limit > 0 ? c.limit : c.echoes || c.echo_delay > 0 || !c.trial_echoes.empty() ? 0.005 : 0.002;
      const double truth_err = std::fabs(out_offset_ - eps);
      if (truth_err <= limit && out_ok_) {
        if (settled_at < 0) settled_at = since + 1;
      } else {
        settled_at = -1;
      }
      chk.symbols++;
      if (empty) continue;
      since++;
      if (c.equal) {
        // Seeded or pulled in, d ends on one of the two paths
        if (s == c.symbols - 1) {
          const double other = eps - c.echo_delay;
          const double end_err = std::min(std::fabs(out_offset_ - eps), std::fabs(out_offset_ - other));
          chk.truth_worst = std::max(chk.truth_worst, end_err);
          if (end_err <= kEqualEnd) {
            chk.equal_on_path++;
            if (trial_seeds == 0) chk.equal_unseeded++;
          } else {
            const double nearer = std::fabs(out_offset_ - eps) <= std::fabs(out_offset_ - other) ? eps : other;
            fail(trial_seeds > 0 ? "equal paths end after a seed" : "equal paths end without a seed", int(trial), s,
                 out_offset_, nearer, kEqualEnd);
          }
        }
        continue;
      }
      if (since >= c.settle && !c.held_store) {
        chk.truth_worst = std::max(chk.truth_worst, truth_err);
        if (truth_err > limit || !out_ok_) fail("accuracy", int(trial), s, out_offset_, eps, limit);
      }
    }
    segment_end(c.symbols);
    seeds_end(c.symbols);
    if (c.seed_symbol >= 0 && first_seed > c.seed_symbol) {
      fail("seed symbol", int(trial), first_seed, first_seed, c.seed_symbol, 0);
    }
    // One line per trial: start, the path after a relock, the last symbol's error and o_ok
    double end_err = out_offset_ - eps;
    if (c.equal && std::fabs(out_offset_ - (eps - c.echo_delay)) < std::fabs(end_err)) end_err = out_offset_ - (eps - c.echo_delay);
    std::printf("  trial %d: path %.3f", int(trial), c.offsets[trial]);
    if (relock) std::printf(", after the relock %.3f", eps);
    std::printf(", last d %.4f, error %+.5f%s, seeds %d, o_ok %d", out_offset_, end_err,
                c.equal ? " (nearer path)" : "", all_seeds, int(out_ok_));
    if (c.early) std::printf(", %d phases, first seed in symbol %d, settled from symbol %d", c.trial_phases[trial], first_seed, settled_at);
    std::printf("\n");
    chk.seeds_min = trial == 0 ? all_seeds : std::min(chk.seeds_min, all_seeds);
    chk.seeds_max = std::max(chk.seeds_max, all_seeds);
    // The last symbol's search
    wait(1000);
    match_search(int(trial));
    if (!pending.empty()) fail("search result missing", int(trial), c.symbols, 0, 1, 0);
  }
  if (latency_bad) fail("latency", 0, 0, latency_seen, kLatency, 0);
  if ((c.filling || c.early) && chk.search_sparse == 0) fail("no sparse store searched", 0, 0, 0, 1, 0);
  if (c.filling && chk.search_narrow == 0) fail("no result from a partly filled store", 0, 0, 0, 1, 0);
  if (c.early && chk.search_sparse_found == 0) fail("no result from one scattered-pilot phase", 0, 0, 0, 1, 0);

  std::printf("  %d symbols, latency %d cycles\n", chk.symbols, latency_seen);
  std::printf("  worst over bound: sums %.3f, moments %.3f, residuals %.3f, offset %.3f\n", chk.sum_worst,
              chk.moment_worst, chk.delta_worst, chk.offset_worst);
  if (c.equal) {
    std::printf("  no o_ok allowed, %d of %zu trials end on a path (%d without a seed), worst distance %.5f sample (limit %.3f)\n",
                chk.equal_on_path, c.offsets.size(), chk.equal_unseeded, chk.truth_worst, kEqualEnd);
  } else {
    std::printf("  worst error from symbol %d on %.5f sample (limit %.3f), settled by symbol %d\n", c.settle,
                chk.truth_worst, c.limit > 0 ? c.limit : c.echoes || c.echo_delay > 0 || !c.trial_echoes.empty() ? 0.005 : 0.002, chk.settle_worst);
  }
  std::printf("  converged fine windows turned down by the trust test %d, within its margin %d\n", chk.caught,
              chk.borderline);
  std::printf("  search: %d symbols checked, %d found, %d on the model's best, %d on a near tie, %d within +-N/16, %d stores of "
              "one phase (%d found)\n",
              chk.search_checked, chk.search_found, chk.search_exact, chk.search_near, chk.search_narrow, chk.search_sparse,
              chk.search_sparse_found);
  std::printf("  seeds: %d, %d to %d a trial", chk.seeds, chk.seeds_min, chk.seeds_max);
  if (c.seeds == 0) std::printf(" (none allowed)");
  if (c.seeds > 0) std::printf(" (at most %d from each start)", c.seeds);
  if (c.seeds > 0 && c.seeds_beyond < 1e9) std::printf(" (exactly %d from %.0f samples off)", c.seeds, c.seeds_beyond);
  std::printf("\n");
  std::printf("%s %s\n", chk.failures ? "FAIL" : "PASS", c.name.c_str());
  return chk.failures == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string only;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg.rfind("+case=", 0) == 0) only = arg.substr(6);
  }
  std::mt19937_64 pick(seed * 7919);
  auto spread = [&](double range, int count) {
    std::vector<double> v;
    for (int i = 0; i < count; i++) {
      const double base = -range + 2.0 * range * i / (count - 1);
      const double frac = std::uniform_real_distribution<double>(0.0, 1.0)(pick);
      v.push_back(std::max(-range, std::min(range, base + (i == 0 ? frac : i == count - 1 ? -frac : frac - 0.5))));
    }
    return v;
  };

  // Direct paths beyond the pull-in with an echo near the start, from 24 samples before the
  // start to 24 after it
  auto near_echo = [&](int delay, int count) {
    std::vector<double> v;
    for (int i = 0; i < count; i++) {
      const double frac = std::uniform_real_distribution<double>(0.0, 1.0)(pick);
      v.push_back(delay - 24.0 + 48.0 * (i + frac) / count);
    }
    return v;
  };

  // Windows far off the strongest path, both signs, each with a random fraction
  auto wide = [&](double near, double far) {
    std::vector<double> v;
    for (double base : {-far, -near, near, far}) {
      const double frac = std::uniform_real_distribution<double>(0.0, 1.0)(pick);
      v.push_back(base + (base < 0 ? -frac : frac));
    }
    return v;
  };

  // Both signs from lo to hi samples, alternating, each with a random place in its share
  auto both_signs = [&](double lo, double hi, int count) {
    std::vector<double> v;
    for (int i = 0; i < count; i++) {
      const double frac = std::uniform_real_distribution<double>(0.0, 1.0)(pick);
      const double mag = lo + (hi - lo) * (i / 2 + frac) / ((count + 1) / 2);
      v.push_back(i % 2 ? mag : -mag);
    }
    return v;
  };

  auto make = [](const char* name, bool is_8k, std::vector<double> offsets) {
    Case c;
    c.name = name;
    c.is_8k = is_8k;
    c.offsets = std::move(offsets);
    return c;
  };

  std::vector<Case> cases;
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "single_8k" : "single_4k", is_8k, spread(is_8k ? 60 : 30, 9));
    c.snr_db = 45;
    c.amplitude = 6000;
    cases.push_back(c);
  }
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "noise35_8k" : "noise35_4k", is_8k, spread(is_8k ? 60 : 30, 5));
    c.amplitude = 3000;
    cases.push_back(c);
  }
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "echoes_8k" : "echoes_4k", is_8k, spread(is_8k ? 60 : 30, 9));
    c.echoes = true;
    cases.push_back(c);
  }
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "exclusion_8k" : "exclusion_4k", is_8k, spread(is_8k ? 60 : 30, 5));
    c.echoes = true;
    c.snr_db = is_8k ? 35 : 45;
    c.centre_band = true;
    c.missing = 0.05;
    c.symbols = 10;
    c.empty_symbols = 2;
    cases.push_back(c);
  }
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "filling_8k" : "filling_4k", is_8k, spread(is_8k ? 60 : 30, 9));
    c.echoes = true;
    c.symbols = 10;
    c.empty_symbols = 1;
    c.filling = true;
    cases.push_back(c);
  }
  {
    Case c = make("restart", true, spread(40, 3));
    c.snr_db = 45;
    c.missing = 0.02;
    c.symbols = 12;
    c.restart_symbol = 4;
    c.amplitude = 4000;
    cases.push_back(c);
  }
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "far_8k" : "far_4k", is_8k, near_echo(120, is_8k ? 6 : 8));
    c.symbols = 16;
    c.echo_delay = 120;
    c.echo_db = -6;
    c.settle = kSettledFar;
    c.seeds = 1;
    cases.push_back(c);
  }
  for (bool with_echoes : {false, true}) {
    for (bool is_8k : {true, false}) {
      const char* name = with_echoes ? (is_8k ? "wide_echoes_8k" : "wide_echoes_4k") : (is_8k ? "wide_8k" : "wide_4k");
      Case c = make(name, is_8k, is_8k ? wide(300, 1000) : wide(150, 400));
      c.echoes = with_echoes;
      c.symbols = 18;
      c.settle = kSettledFar;
      c.seeds = 1;
      if (is_8k) c.seeds_beyond = 1000;
      cases.push_back(c);
    }
  }
  for (bool is_8k : {true, false}) {
    const double near = is_8k ? 300 : 150, far = is_8k ? 1000 : 400;
    Case c = make(is_8k ? "gapless_8k" : "gapless_4k", is_8k, {wide(near, far)[0], wide(near, far)[3]});
    c.echoes = true;
    c.symbols = 18;
    c.settle = kSettledFar;
    c.gapless = true;
    c.seeds = 1;
    if (is_8k) c.seeds_beyond = far;
    cases.push_back(c);
  }
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "equal_8k" : "equal_4k", is_8k, near_echo(is_8k ? 150 : 75, 4));
    c.symbols = 16;
    c.echo_delay = is_8k ? 300 : 150;
    c.equal = true;
    c.seeds = 1;
    cases.push_back(c);
  }
  // One path inside the coarse window's pull-in but beyond kSeedFar (8K), which the windows
  // must bring in without a seed
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "pullin_8k" : "pullin_4k", is_8k, is_8k ? both_signs(66, 90, 4) : both_signs(30, 40, 4));
    c.symbols = 10;
    c.seeds = 0;
    cases.push_back(c);
  }
  // One path with the link echoes 48 to 80 samples off in 4K, beyond the stated pull-in but
  // mostly within kSeedFar of the search result
  {
    Case c = make("between_4k", false, both_signs(48, 80, 4));
    c.echoes = true;
    c.symbols = 18;
    c.settle = kSettledFar;
    c.seeds = 1;
    cases.push_back(c);
  }
  // 4K, the direct path 56 to 80 samples off with a -3 dB echo 96 samples behind it, so the
  // fine window can settle on the echo and the search result lies one or two candidates away
  {
    Case c = make("near_seed_4k", false, both_signs(56, 80, 4));
    c.echo_delay = 96;
    c.echo_db = -3;
    c.symbols = 18;
    c.settle = kSettledFar;
    c.seeds = 1;
    cases.push_back(c);
  }
  // A 24 MHz channel at the band centre, the rest excluded, from beyond the pull-in
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "narrow_8k" : "narrow_4k", is_8k, is_8k ? both_signs(300, 301, 2) : both_signs(150, 151, 2));
    c.active_band = is_8k ? 960 : 480;
    c.limit = 0.01;
    c.symbols = 18;
    c.settle = kSettledFar;
    c.seeds = 1;
    cases.push_back(c);
  }
  // A path far off, then a relock in the middle of a symbol (8K) or a new epoch (4K) with the
  // direct path 96 to 144 samples late and a -6 dB echo 120 samples behind it, near d
  for (bool is_8k : {true, false}) {
    Case c = make(is_8k ? "relock_8k" : "relock_epoch_4k", is_8k, is_8k ? both_signs(300, 301, 2) : both_signs(150, 151, 2));
    c.relock_offsets = near_echo(120, 2);
    c.restart_symbol = 6;
    c.restart_beat = 16;
    c.relock_epoch = !is_8k;
    c.echo_delay = 120;
    c.echo_db = -6;
    c.symbols = 6 + 1 + kSettledFar + 2;
    c.settle = kSettledFar;
    c.seeds = 1;
    cases.push_back(c);
  }

  // Early fill at the far starts of the acquisition set (4K: 72 samples, 512 prefix; 8K: 202
  // samples, 1,024 prefix), both signs, from a store of 1, 2, 4 or 8 scattered-pilot phases in
  // the first symbol with a scale, with the link echoes and with the acquisition set's directed
  // channels. The symbol period is set by the prefix.
  for (bool is_8k : {true, false}) {
    for (int prefix : {192, 1024}) {
      Case c = make(is_8k ? (prefix == 192 ? "early_8k_192" : "early_8k_1024") : (prefix == 192 ? "early_4k_192" : "early_4k_1024"),
                    is_8k, {});
      c.early = true;
      c.prefix = prefix;
      c.symbols = kEarlySymbols;
      c.settle = kEarlySettled;
      c.seeds = 1;
      c.seed_symbol = kEarlySeed;
      const int room = is_8k ? 1024 - 128 - 64 : 192 - 64 - 32;
      std::vector<Echo> link;
      const double fractions[3] = {0.15, 0.45, 0.9};
      const double levels[3] = {-12.0, -18.0, -24.0};
      for (int i = 0; i < 3; i++) link.push_back(Echo{int(room * fractions[i]), levels[i]});
      struct Channel {
        double start;
        std::vector<Echo> echoes;
        double snr_db;
      };
      std::vector<Channel> channels;
      if (is_8k) {
        channels = {{202, link, 35}, {202, {{600, -3.0}}, 45}, {143, {{671, -7.8}, {691, -7.8}, {711, -7.8}}, 35}};
      } else {
        channels = {{72, link, 35}, {72, {{248, -7.8}, {268, -7.8}, {288, -7.8}}, 35}};
      }
      for (int phases : {1, 2, 4, 8}) {
        for (const Channel& ch : channels) {
          for (double sign : {1.0, -1.0}) {
            const double frac = std::uniform_real_distribution<double>(-0.5, 0.5)(pick);
            c.offsets.push_back(sign * (ch.start + frac));
            c.trial_phases.push_back(phases);
            c.trial_echoes.push_back(ch.echoes);
            c.trial_snr.push_back(ch.snr_db);
          }
        }
      }
      cases.push_back(c);
    }
  }

  // A path beyond the sparse span, +-300 samples in 4K, with a store that keeps one to three
  // phases: the search finds its image 512 samples away, the fine window may settle on it and
  // pass the trust test, and o_ok must still never be set
  {
    Case c = make("image_4k", false, {});
    c.early = true;
    c.held_store = true;
    c.symbols = kEarlySymbols;
    for (int phases : {1, 2, 3}) {
      for (double sign : {1.0, -1.0}) {
        const double frac = std::uniform_real_distribution<double>(-0.5, 0.5)(pick);
        c.offsets.push_back(sign * (300.0 + frac));
        c.trial_phases.push_back(phases);
      }
    }
    cases.push_back(c);
  }

  // Each case draws from its place in the list, so that a case run alone sees its stimulus
  int failed = 0, ran = 0;
  for (size_t i = 0; i < cases.size(); i++) {
    const Case& c = cases[i];
    if (!only.empty() && c.name != only) continue;
    std::printf("%s\n", c.name.c_str());
    Bench bench(seed + i);
    if (!bench.run(c)) failed++;
    ran++;
  }
  if (ran == 0) {
    std::printf("FAIL no case ran\n");
    return 1;
  }
  std::printf("%d of %d cases passed\n", ran - failed, ran);
  return failed ? 1 : 0;
}
