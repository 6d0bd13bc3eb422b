// Estimator unit test: drives pass 2, pass 1 and the sweep, and checks every output
// against a model written from the estimator description.
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_chest.h"
#include "verilated.h"

namespace {

// Three-path channel of the restart runs, pilots near a quarter of full scale
std::complex<double> three_path_channel(int k, int n) {
  const double f = double(k - n / 2) / n;
  return 9000.0 * (std::complex<double>(1.0) + std::polar(0.25, -2 * M_PI * f * 14 + 0.7) +
                   std::polar(0.125, -2 * M_PI * f * 43 + 2.0));
}

constexpr int N_MAX = 8192;
constexpr int HALF_MAX = 8;
constexpr int COEF_ONE = 1 << 15;
constexpr int64_t NOISE_MAX = (int64_t(1) << 27) - 1;
constexpr int WEIGHT_MIN = 1 << 13;
constexpr int CH_PILOT_LOCK = 2;
constexpr int CH_FILL = 3;
constexpr int CH_TRACK = 4;

int64_t floor_div_pow2(int64_t value, int shift) {
  return value >= 0 ? (value >> shift) : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

int sext18(uint32_t v) { return int(v << 14) >> 14; }

// Store entry as the description defines it
struct Entry {
  int h_re = 0;
  int h_im = 0;
  bool valid = false;
  uint16_t symbol = 0;
  uint16_t noise = 0;
  int count = 0;  // pilots in the running mean, less one, up to 7
};

// 1/m in Q1.16 for the m-th pilot of a running mean
int mean_share(int m) {
  static const int share[] = {0, 0, 32768, 21845, 16384, 13107, 10923, 9362, 8192};
  return share[m];
}

struct Info {
  bool excluded = false;
  bool is_cp = false;
  bool is_sp = false;
  bool is_plc = false;
  bool cp_ref = false;
  bool sp_ref = false;
  int bits() const {
    return (excluded << 5) | (is_cp << 4) | (is_sp << 3) | (is_plc << 2) | (cp_ref << 1) | sp_ref;
  }
};

struct SymbolCfg {
  int n = 4096;
  uint16_t symbol = 0;
  int bank = 0;
  int state = CH_TRACK;
  int gear = 1;
  int half = 8;
  bool restart = false;
  uint16_t restart_symbol = 0;
  // Skip over a catch-up, open from before the start, or from 20 cycles into the pass as
  // the loop opens it for the pass of its own fit symbol
  bool skip_valid = false;
  bool skip_late = false;
  uint16_t skip_symbol = 0;
};

constexpr int SKIP_RISE = 20;

struct Settings {
  int gain = 21845;
  int avg_acq = 1;
  int avg_track = 3;
  int noise_avg = 2;
  int age_limit = 6;
};

struct Expected {
  int index;
  int bin_re, bin_im;
  int info;
  bool est_valid;
  bool est_filled = false;
  int est_re, est_im;
  double est_exact_re, est_exact_im;
  int noise;
  bool last = false;
};

int64_t noise_value(uint16_t noise) { return int64_t(noise & 0xfff) << (noise >> 12); }

// Pass 1 drops a pilot whose residual energy reaches 2^-3 of its power, both taken on
// their leading one, with a negative part as its ones' complement
bool p1_outlier(const Entry& e) {
  if ((e.noise & 0xfff) == 0) return false;
  auto lead = [](int64_t v) {
    int p = -1;
    while (v) {
      v >>= 1;
      p++;
    }
    return p;
  };
  const int64_t magnitude = std::max<int64_t>(e.h_re < 0 ? -e.h_re - 1 : e.h_re, e.h_im < 0 ? -e.h_im - 1 : e.h_im);
  return lead(noise_value(e.noise)) + 3 >= 2 * std::max(lead(magnitude), 0);
}

uint16_t noise_pack(int64_t value) {
  int lead = 63 - __builtin_clzll(uint64_t(value));
  int exponent = lead >= 12 ? lead - 11 : 0;
  return uint16_t((exponent << 12) | (value >> exponent));
}

class Model {
 public:
  std::vector<Entry> store = std::vector<Entry>(N_MAX);
  std::vector<std::vector<int>> coef = std::vector<std::vector<int>>(2, std::vector<int>(256, 0));
  double mer_ratio = 0.0;  // sum of each pilot's noise over its channel power
  int restarted = 0;       // pilots of the last pass that restarted a live entry
  bool spent = false;      // the restart symbol a pass found beyond the age limit
  uint16_t spent_symbol = 0;
  bool skip_open = false;  // a catch-up under way
  bool skip_held = false;  // a catch-up's skip and restart symbol in force
  bool skip_after = false;
  uint16_t skip_symbol = 0;
  uint16_t skip_end = 0;
  bool skipped = false;    // the last pass skipped the store update
  int skipped_single = 0;  // pilots of the last pass that skipped an entry with one pilot
  int mer_terms = 0;
  int steady_terms = 0;  // tracking-gear updates past the running mean
  int filled = 0;        // holes filled from their nearest valid entries

  void sweep() {
    for (auto& e : store) e = Entry();
  }

  // Least-squares estimate of one pilot component
  static int least_squares(const Info& in, int y, const Settings& set) {
    const int sign = (in.is_cp ? in.cp_ref : in.sp_ref) ? -1 : 1;
    const int64_t v = floor_div_pow2(int64_t(sign) * y * set.gain + (1 << 14), 15);
    return int(std::min<int64_t>(std::max<int64_t>(v, -(1 << 17)), (1 << 17) - 1));
  }

  // Update of a fresh entry by its pilot, with the pilot's MER term. Returns whether the
  // update joined the running mean.
  bool measure(Entry& e, const Info& in, std::complex<int> bin, const Settings& set, int avg) {
    int d_re = least_squares(in, bin.real(), set) - e.h_re;
    int d_im = least_squares(in, bin.imag(), set) - e.h_im;
    // Running mean while 1/m is at least 2^-a, then 2^-a
    const int m = e.count + 2;
    const bool running = e.count < 7 && (1 << avg) >= m;
    const int share = running ? mean_share(m) : 1 << (16 - avg);
    auto step = [&](int d) { return int(floor_div_pow2(int64_t(d) * share + (1 << 15), 16)); };
    e.h_re += step(d_re);
    e.h_im += step(d_im);
    int64_t x = std::min<int64_t>(int64_t(d_re) * d_re + int64_t(d_im) * d_im, NOISE_MAX);
    // Residual scaled to the variance of one pilot estimate, for the average and the MER
    const int64_t residual = std::max<int64_t>(x, 1);
    const int64_t kept =
        running ? residual - ((residual * mean_share(m)) >> 16) : residual - (residual >> (avg + 1));
    int64_t r = kept;
    if (e.noise != 0) {
      int64_t old = noise_value(e.noise);
      const int64_t half = set.noise_avg ? int64_t(1) << (set.noise_avg - 1) : 0;
      r = old + floor_div_pow2(kept - old + half, set.noise_avg);
    }
    if (r < 1) {
      std::printf("model: noise average %lld below one\n", static_cast<long long>(r));
      std::exit(2);
    }
    e.noise = noise_pack(r);
    const double power = double(e.h_re) * e.h_re + double(e.h_im) * e.h_im;
    // Ratios are kept with 28 fraction bits, at least one LSB, below 2^12
    const double lsb = std::ldexp(1.0, -28);
    const double ratio_max = std::ldexp(1.0, 12) - lsb;
    mer_ratio += power == 0.0 ? ratio_max : std::min(std::max(double(kept) / power, lsb), ratio_max);
    if (running) ++e.count;
    ++mer_terms;
    return running;
  }

  // Skip inputs as the estimator registers them, open or not
  void take_skip(const SymbolCfg& sym, bool open) {
    if (!sym.gear) {
      skip_open = false;
      skip_held = false;
      return;
    }
    skip_open = open;
    if (open) {
      skip_held = true;
      skip_symbol = sym.skip_symbol;
      skip_end = sym.restart_symbol;
      const uint16_t ahead = uint16_t(sym.restart_symbol - sym.skip_symbol);
      skip_after = ahead >= 1 && ahead <= 0x8000;
    } else if (sym.restart_symbol != skip_end) {
      skip_held = false;
    }
  }

  // Pass 2 over one symbol; returns the expected stream in index order
  std::vector<Expected> pass(const SymbolCfg& sym, const Settings& set, const std::vector<Info>& info,
                             const std::vector<std::complex<int>>& bins) {
    const int n = sym.n;
    const int avg = sym.gear ? set.avg_track : set.avg_acq;
    const bool learn = sym.state == CH_FILL || sym.state == CH_TRACK;

    // Only a pass at or after the restart symbol restarts. A restart symbol that a pass finds
    // more than the age limit (or 16,384 symbols) behind it is dropped until the symbol
    // moves, because no live entry can predate it.
    const uint16_t distance = uint16_t(sym.symbol - sym.restart_symbol);
    const bool past = distance < 0x8000 && (distance >= 0x4000 || distance > set.age_limit);
    const bool reached = distance < 0x8000;
    take_skip(sym, sym.skip_valid && !sym.skip_late);
    // A catch-up's own restart symbol only restarts the entries from the symbol before its fit
    const bool owned = skip_held && !skip_open && sym.restart_symbol == skip_end && skip_after;
    const uint16_t low_symbol = uint16_t(skip_symbol - 1);
    const bool restart = sym.restart && reached && !past && !(spent && spent_symbol == sym.restart_symbol);
    if (past && sym.gear && skip_held && !skip_open) skip_held = false;
    if (past) {
      spent = true;
      spent_symbol = sym.restart_symbol;
    } else if (spent_symbol != sym.restart_symbol) {
      spent = false;
    }
    // From the catch-up's fit, every pass skips while the catch-up is under way and then
    // up to the restart symbol, but never beyond the age limit past the fit symbol
    if (sym.skip_valid && sym.skip_late) take_skip(sym, true);
    const uint16_t skip_distance = uint16_t(sym.symbol - skip_symbol);
    skipped = skip_held && skip_distance < 0x8000 && skip_distance <= set.age_limit &&
              (skip_open || uint16_t(sym.symbol - skip_end) >= 0x8000);
    restarted = 0;
    skipped_single = 0;
    mer_ratio = 0.0;
    mer_terms = 0;
    steady_terms = 0;
    filled = 0;

    // Update every entry the pass touches
    for (int k = 0; k < n; ++k) {
      Entry& e = store[k];
      const Info& in = info[k];
      uint16_t age = uint16_t(sym.symbol - e.symbol);
      bool fresh = e.valid && age < 0x8000 && age <= set.age_limit;
      bool update = learn && (in.is_cp || in.is_sp) && !in.excluded;
      // A pilot restarts an entry last written before the restart symbol
      if (update && !skipped && restart && uint16_t(e.symbol - sym.restart_symbol) >= 0x8000 &&
          !(owned && uint16_t(e.symbol - low_symbol) >= 0x8000) && fresh) {
        fresh = false;
        restarted++;
      }
      // A skipped pass leaves the store as a pass without pilots would, and takes the MER
      // from the update it would have made
      if (update && skipped && fresh) {
        skipped_single += e.noise == 0;
        Entry scratch = e;
        measure(scratch, in, bins[k], set, avg);
        continue;
      }
      if (!update || skipped) {
        if (!fresh) {
          e.valid = false;
          e.noise = 0;
          e.count = 0;
        }
        continue;
      }
      if (!fresh) {
        e.h_re = least_squares(in, bins[k].real(), set);
        e.h_im = least_squares(in, bins[k].imag(), set);
        e.noise = 0;
        e.count = 0;
      } else {
        const bool running = measure(e, in, bins[k], set, avg);
        if (!running && sym.gear) ++steady_terms;
      }
      e.valid = true;
      e.symbol = sym.symbol;
    }

    // Smoothing
    std::vector<Expected> out(n);
    const int half = std::min(sym.half, HALF_MAX);
    auto usable = [&](int k) { return k >= 0 && k < n && !info[k].excluded; };
    for (int m = 0; m < n; ++m) {
      Expected& x = out[m];
      x.index = m;
      x.bin_re = bins[m].real();
      x.bin_im = bins[m].imag();
      x.info = info[m].bits();
      const Entry& own = store[m];
      x.noise = own.noise;
      x.est_valid = false;
      x.est_re = x.est_im = 0;
      if (!usable(m)) continue;
      // Around a valid entry a hole ends the run like an exclusion
      auto reach = [&](int k) { return usable(k) && (store[k].valid || !own.valid); };
      int left = 0;
      while (left < HALF_MAX && reach(m - left - 1)) ++left;
      int right = 0;
      while (right < HALF_MAX && reach(m + right + 1)) ++right;
      const auto& table = coef[sym.bank];
      std::vector<int> w(2 * HALF_MAX + 1, 0);
      if (half == 0) {
        w[HALF_MAX] = COEF_ONE;
      } else if (left >= half && right >= half) {
        for (int i = -half; i <= half; ++i) w[i + HALF_MAX] = table[HALF_MAX + i];
      } else if (right >= half) {
        int d = left;
        for (int i = -d; i <= half; ++i) w[i + HALF_MAX] = table[32 + 16 * d + i + d];
      } else if (left >= half) {
        int d = right;
        for (int i = -half; i <= d; ++i) w[i + HALF_MAX] = table[32 + 16 * d - i + d];
      } else {
        w[HALF_MAX] = COEF_ONE;
      }
      int64_t weight = 0;
      int64_t acc_re = 0, acc_im = 0;
      for (int i = -HALF_MAX; i <= HALF_MAX; ++i) {
        int c = w[i + HALF_MAX];
        if (c == 0) continue;
        if (!usable(m + i)) {
          std::printf("model: tap %d of bin %d leaves the segment\n", i, m);
          std::exit(2);
        }
        if (!store[m + i].valid) continue;
        weight += c;
        acc_re += int64_t(c) * store[m + i].h_re;
        acc_im += int64_t(c) * store[m + i].h_im;
      }
      // A hole with too little weight interpolates between the nearest valid entries of its
      // segment within HALF_MAX, each weighted by the distance to the other
      if (weight < WEIGHT_MIN && !own.valid) {
        auto nearest = [&](int step) {
          for (int i = 1; i <= HALF_MAX && usable(m + step * i); ++i) {
            if (store[m + step * i].valid) return i;
          }
          return 0;
        };
        const int dl = nearest(-1);
        const int dr = nearest(1);
        if (dl || dr) {
          const int wl = dl ? (dr ? dr : 1) : 0;
          const int wr = dr ? (dl ? dl : 1) : 0;
          weight = wl + wr;
          acc_re = acc_im = 0;
          if (dl) {
            acc_re += int64_t(wl) * store[m - dl].h_re;
            acc_im += int64_t(wl) * store[m - dl].h_im;
          }
          if (dr) {
            acc_re += int64_t(wr) * store[m + dr].h_re;
            acc_im += int64_t(wr) * store[m + dr].h_im;
          }
          ++filled;
          x.est_filled = true;
        } else {
          continue;
        }
      } else if (weight < WEIGHT_MIN) {
        continue;
      }
      x.est_valid = true;
      x.est_exact_re = double(acc_re) / double(weight);
      x.est_exact_im = double(acc_im) / double(weight);
      auto clip = [](double v) { return std::min(std::max(v, -131071.0), 131071.0); };
      x.est_exact_re = clip(x.est_exact_re);
      x.est_exact_im = clip(x.est_exact_im);
    }
    return out;
  }
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_chest> dut;
  uint64_t cycle = 0;
  int errors = 0;

  struct P1Read {
    uint64_t due;
    int addr;
  };
  std::vector<P1Read> p1_reads;
  std::vector<std::complex<int>> p1_seen = std::vector<std::complex<int>>(N_MAX);
  int p1_answers = 0;
  int p1_usable_answers = 0;
  std::vector<Expected> seen;
  std::vector<int> mer_seen;
  Model* model = nullptr;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vtb_chest(context.get()));
    dut->i_clk = 0;
    idle_inputs();
  }

  // One pass-1 read, checked when its data comes back three cycles later
  void read_pass1(int addr) {
    dut->i_p1_rd_en = 1;
    dut->i_p1_rd_addr = addr;
    p1_reads.push_back({cycle + 3, addr});
    tick();
  }

  // Every pass-1 read issued so far must have been answered
  void end_pass1_reads() {
    for (int i = 0; i < 8; ++i) tick();
    if (!p1_reads.empty()) fail("pass-1 reads unanswered");
    p1_reads.clear();
  }

  void idle_inputs() {
    dut->i_sweep = 0;
    dut->i_coef_we = 0;
    dut->i_p2_start = 0;
    dut->i_valid = 0;
    dut->i_pad = 0;
    dut->i_first = 0;
    dut->i_last = 0;
    dut->i_p1_rd_en = 0;
  }

  void fail(const char* what) {
    if (errors < 20) std::printf("cycle %llu: %s\n", (unsigned long long)cycle, what);
    ++errors;
  }

  // One clock; outputs are sampled just before the rising edge
  void tick() {
    dut->i_clk = 0;
    dut->eval();
    sample();
    dut->i_clk = 1;
    dut->eval();
    ++cycle;
    idle_inputs();
  }

  void sample() {
    if (!dut->i_rst_n) return;
    if (dut->o_valid) {
      Expected x;
      x.index = dut->o_index;
      x.bin_re = sext18(dut->o_bin_re);
      x.bin_im = sext18(dut->o_bin_im);
      x.info = dut->o_info;
      x.est_valid = dut->o_est_valid;
      x.est_filled = dut->o_est_filled;
      x.est_re = sext18(dut->o_est_re);
      x.est_im = sext18(dut->o_est_im);
      x.noise = dut->o_noise;
      x.last = dut->o_last;
      if (dut->o_pad) fail("output beat marked pad");
      if (bool(dut->o_first) != (x.index == 0)) fail("first flag wrong");
      seen.push_back(x);
    } else if (dut->o_est_valid || dut->o_est_filled) {
      fail("estimate valid without a beat");
    }
    if (dut->o_mer_valid) mer_seen.push_back(dut->o_mer);
    if (dut->o_bank_error) fail("coefficient read from another bank");
    // Pass-1 answers, compared every cycle
    int p1_addr = -1;
    bool p1_usable = false;
    for (size_t i = 0; i < p1_reads.size();) {
      if (p1_reads[i].due == cycle) {
        p1_addr = p1_reads[i].addr;
        const Entry& e = model->store[p1_addr];
        p1_usable = e.valid && !p1_outlier(e);
        p1_seen[p1_addr] = {sext18(dut->o_p1_re), sext18(dut->o_p1_im)};
        ++p1_answers;
        p1_usable_answers += p1_usable;
        if (e.valid && (sext18(dut->o_p1_re) != e.h_re || sext18(dut->o_p1_im) != e.h_im)) {
          char text[160];
          std::snprintf(text, sizeof text, "pass-1 read of %d: %d,%d expected %d,%d", p1_addr,
                        sext18(dut->o_p1_re), sext18(dut->o_p1_im), e.h_re, e.h_im);
          fail(text);
        }
        p1_reads.erase(p1_reads.begin() + long(i));
      } else {
        ++i;
      }
    }
    if (bool(dut->o_p1_valid) != p1_usable) {
      char text[120];
      if (p1_addr < 0) {
        std::snprintf(text, sizeof text, "pass-1 valid: set with no read due");
      } else {
        std::snprintf(text, sizeof text, "pass-1 valid: read of %d gives %d, expected %d", p1_addr,
                      int(dut->o_p1_valid), int(p1_usable));
      }
      fail(text);
    }
  }
};

// Settings of one symbol, with the cycle of its pass (negative before the start)
void apply_settings(Vtb_chest* dut, const Settings& s, const SymbolCfg& sym, int pass_cycle = SKIP_RISE) {
  dut->i_gain = s.gain;
  dut->i_half = sym.half;
  dut->i_avg_acq = s.avg_acq;
  dut->i_avg_track = s.avg_track;
  dut->i_noise_avg = s.noise_avg;
  dut->i_age_limit = s.age_limit;
  dut->i_state = sym.state;
  dut->i_gear = sym.gear;
  dut->i_restart = sym.restart;
  dut->i_restart_symbol = sym.restart_symbol;
  dut->i_skip_valid = sym.skip_valid && (!sym.skip_late || pass_cycle >= SKIP_RISE);
  dut->i_skip_symbol = sym.skip_symbol;
}

// Optional +name=value override of a run setting
int plusarg(VerilatedContext* context, const char* name, int fallback) {
  const std::string prefix = std::string(name) + "=";
  const std::string match = context->commandArgsPlusMatch(prefix.c_str());
  if (match.empty()) return fallback;
  return std::atoi(match.c_str() + 1 + prefix.size());
}


// Pass 2 of one symbol: the symbol's settings for 8 cycles, as the loop sets them at a window
// end long before the pass, the start, 130 idle cycles, the beats with random gaps and the
// pads, and 60 cycles for the pipeline to drain
void drive_pass(Bench& bench, const Settings& set, const SymbolCfg& sym, const std::vector<Info>& info,
                const std::vector<std::complex<int>>& bins, double busy, bool sweep_mid, std::mt19937& rng) {
  Vtb_chest* dut = bench.dut.get();
  const int n = sym.n;
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };
  bench.seen.clear();
  bench.mer_seen.clear();
  for (int i = 0; i < 8; ++i) {
    apply_settings(dut, set, sym, -1);
    bench.tick();
  }
  apply_settings(dut, set, sym, 0);
  dut->i_p2_start = 1;
  dut->i_p2_symbol = sym.symbol;
  dut->i_p2_bank = sym.bank;
  dut->i_p2_mode = n == 8192;
  bench.tick();
  for (int i = 1; i <= 130; ++i) {
    apply_settings(dut, set, sym, i);
    bench.tick();
  }
  for (int k = 0; k < n + HALF_MAX; ++k) {
    while (!chance(busy)) {
      apply_settings(dut, set, sym);
      bench.tick();
    }
    apply_settings(dut, set, sym);
    dut->i_valid = 1;
    dut->i_pad = k >= n;
    dut->i_first = k == 0;
    dut->i_last = k == n - 1;
    dut->i_index = k < n ? k : 0;
    dut->i_bin_re = k < n ? uint32_t(bins[k].real()) & 0x3ffff : 0;
    dut->i_bin_im = k < n ? uint32_t(bins[k].imag()) & 0x3ffff : 0;
    dut->i_info = k < n ? info[k].bits() : 0;
    if (sweep_mid && k == n / 2) dut->i_sweep = 1;
    bench.tick();
  }
  for (int i = 0; i < 60; ++i) {
    apply_settings(dut, set, sym);
    bench.tick();
  }
}

// The stream of one symbol against the model: beats, flags and noise exactly, the smoothed
// estimate and the MER within their bounds. Returns the number of valid estimates.
int compare_pass(Bench& bench, const Model& model, const Settings& set, const std::vector<Expected>& expect, int s,
                 double* worst) {
  const int n = int(expect.size());
  if (int(bench.seen.size()) != n) {
    char text[96];
    std::snprintf(text, sizeof text, "symbol %d: %zu beats out, %d expected", s, bench.seen.size(), n);
    bench.fail(text);
  }
  int valid_count = 0;
  for (size_t i = 0; i < bench.seen.size() && i < expect.size(); ++i) {
    const Expected& got = bench.seen[i];
    const Expected& want = expect[i];
    char text[200];
    if (got.index != want.index || got.bin_re != want.bin_re || got.bin_im != want.bin_im ||
        got.info != want.info) {
      std::snprintf(text, sizeof text, "symbol %d beat %zu: index, bin or class wrong", s, i);
      bench.fail(text);
      continue;
    }
    if (got.last != (i + 1 == size_t(n))) {
      std::snprintf(text, sizeof text, "symbol %d beat %zu: last flag %d", s, i, int(got.last));
      bench.fail(text);
    }
    if (got.est_filled != want.est_filled) {
      std::snprintf(text, sizeof text, "symbol %d bin %d: filled flag %d, expected %d", s, want.index,
                    int(got.est_filled), int(want.est_filled));
      bench.fail(text);
    }
    if (got.est_valid != want.est_valid) {
      std::snprintf(text, sizeof text, "symbol %d bin %d: estimate valid %d, expected %d", s, want.index,
                    got.est_valid, want.est_valid);
      bench.fail(text);
      continue;
    }
    if (got.noise != want.noise) {
      std::snprintf(text, sizeof text, "symbol %d bin %d: noise %04x, expected %04x", s, want.index,
                    got.noise, want.noise);
      bench.fail(text);
    }
    if (!want.est_valid) continue;
    ++valid_count;
    // Bound: half an LSB of final rounding, one LSB for the floored pre-shift and the
    // recip's relative error of 2^-16
    double bound_re = 1.5 + std::abs(want.est_exact_re) * std::ldexp(1.0, -15);
    double bound_im = 1.5 + std::abs(want.est_exact_im) * std::ldexp(1.0, -15);
    double err_re = std::abs(got.est_re - want.est_exact_re);
    double err_im = std::abs(got.est_im - want.est_exact_im);
    *worst = std::max(*worst, std::max(err_re, err_im));
    if (err_re > bound_re || err_im > bound_im) {
      std::snprintf(text, sizeof text, "symbol %d bin %d: estimate %d,%d expected %.2f,%.2f", s, want.index,
                    got.est_re, got.est_im, want.est_exact_re, want.est_exact_im);
      bench.fail(text);
    }
  }

  // MER, within one quarter-decibel step of the exact ratio
  if (model.mer_terms == 0) {
    if (!bench.mer_seen.empty()) bench.fail("MER reported without residuals");
  } else if (bench.mer_seen.size() != 1) {
    bench.fail("MER not reported once");
  } else {
    const double g = set.gain / 32768.0;
    double exact = 40.0 * std::log10(g * g * model.mer_terms / model.mer_ratio);
    if (std::abs(bench.mer_seen[0] - std::max(exact, 0.0)) > 1.0) {
      char text[96];
      std::snprintf(text, sizeof text, "symbol %d: MER %d quarter dB, expected %.2f", s, bench.mer_seen[0], exact);
      bench.fail(text);
    }
  }
  return valid_count;
}


// Pilot map of the restart runs: scattered pilots on residue s of the period, continuous
// pilots every 61st bin, and the band edges and one band excluded
std::vector<Info> restart_pilot_map(int n, int s, int period, std::mt19937& rng) {
  std::vector<Info> info(n);
  for (int k = 0; k < n; ++k) {
    Info& in = info[k];
    in.excluded = k < 44 || k >= n - 44 || (k >= 1200 && k < 1264);
    in.is_sp = (k % period) == (s % period);
    in.is_cp = (k % 61) == 0;
    in.cp_ref = ((k * 7919) >> 3) & 1;
    in.sp_ref = std::uniform_real_distribution<double>(0.0, 1.0)(rng) < 0.5;
  }
  return info;
}

// Bins of the restart runs through the three-path channel, with the window offset by
// offset samples, derotated by fitted, and interference of the given power ratio (0 for
// none) before the noise. The draws come in the same order whatever the options.
std::vector<std::complex<int>> restart_bins(const std::vector<Info>& info, double amplitude, double interference,
                                            double noise, double offset, double fitted, std::mt19937& rng,
                                            std::normal_distribution<double>& gauss) {
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };
  const int n = int(info.size());
  std::vector<std::complex<int>> bins(n);
  for (int k = 0; k < n; ++k) {
    const double f = double(k - n / 2) / n;
    std::complex<double> x;
    if (info[k].is_cp || info[k].is_sp) {
      x = amplitude * ((info[k].is_cp ? info[k].cp_ref : info[k].sp_ref) ? -1.0 : 1.0);
    } else {
      x = {chance(0.5) ? 0.7 : -0.7, chance(0.5) ? 0.7 : -0.7};
    }
    std::complex<double> y = three_path_channel(k, n) * x * std::polar(1.0, 2 * M_PI * f * offset);
    if (interference > 0.0) y += std::abs(y) * std::sqrt(interference / 2) * std::complex<double>(gauss(rng), gauss(rng));
    y += noise * std::complex<double>(gauss(rng), gauss(rng));
    y *= std::polar(1.0, -2 * M_PI * f * fitted);
    if (info[k].excluded) y = 0.0;
    bins[k] = {int(std::lround(y.real())), int(std::lround(y.imag()))};
  }
  return bins;
}

// Window moves in FILL. Each leg forms its bins from a three-path channel seen through
// windows at an offset u (samples, positive late) and derotates them by the fitted delay,
// u less the first symbol's offset plus fit noise, as pass 2 does. The store frame is then
// that of the leg's first symbol whatever the windows do. At the landing symbol the
// offset jumps. In the kept legs the restart symbol stays at the pulled step's. In the
// interference leg the windows before the landing take in intersymbol interference, and
// the restart symbol moves to the landing symbol, as the loop's rule gives it.
struct MoveLeg {
  const char* name;
  double before;
  double after;
  bool interference;
};

int run_moves(Bench& bench, Model& model, const Settings& set, std::mt19937& rng) {
  constexpr int kPeriod = 4;
  constexpr int kPull = 2;
  constexpr int kLanding = 6;
  constexpr int kFill = 12;
  constexpr int kSymbols = 20;
  constexpr double kFitNoise = 0.002;
  constexpr double kNoise = 40.0;
  constexpr double kInterference = 0.003;
  // Entries within -40 dB of the channel power, rms over the band, against about -45 dB
  // from the noise and fit noise of one pilot
  const double kBound = 0.01;
  const double amplitude = 1.5;
  const int n = 4096;
  Vtb_chest* dut = bench.dut.get();
  std::normal_distribution<double> gauss(0.0, 1.0);
  const MoveLeg legs[] = {
      {"integer move, store kept", -20.0, -8.0, false},
      {"fractional move, store kept", -3.0, -8.37, false},
      {"move after interference, store restarted", 40.0, 0.0, true},
  };
  const int errors_before = bench.errors;
  uint16_t number = 300;

  for (const MoveLeg& leg : legs) {
    const int leg_errors = bench.errors;
    // Each leg starts from an empty store
    dut->i_sweep = 1;
    bench.tick();
    while (dut->o_sweep_busy) bench.tick();
    model.sweep();
    const uint16_t first = number;
    const uint16_t landing = uint16_t(first + kLanding);
    double worst_kept = 0.0;
    double before_landing = 0.0;

    for (int s = 0; s < kSymbols; ++s, ++number) {
      SymbolCfg sym;
      sym.n = n;
      sym.symbol = number;
      sym.bank = 0;
      sym.state = s < kFill ? CH_FILL : CH_TRACK;
      sym.gear = s < kFill ? 0 : 1;
      sym.restart = sym.gear == 0;
      // Before the pull every pilot restarts its entry, as in the channel
      if (s < kPull) {
        sym.restart_symbol = number;
      } else if (leg.interference && s >= kLanding - 2) {
        sym.restart_symbol = landing;
      } else {
        sym.restart_symbol = uint16_t(first + kPull);
      }
      const double offset = s < kLanding ? leg.before : leg.after;
      const double fitted = offset - leg.before + kFitNoise * gauss(rng);
      const bool interfered = leg.interference && s < kLanding;

      const std::vector<Info> info = restart_pilot_map(n, s, kPeriod, rng);
      const std::vector<std::complex<int>> bins =
          restart_bins(info, amplitude, interfered ? kInterference : 0.0, kNoise, offset, fitted, rng, gauss);

      const std::vector<Expected> expect = model.pass(sym, set, info, bins);
      drive_pass(bench, set, sym, info, bins, 0.8, false, rng);
      double worst = 0.0;
      compare_pass(bench, model, set, expect, s, &worst);

      // Restarted entries read zero noise after their first pilot, continued ones do not
      int restarted = 0;
      int continued = 0;
      for (const Expected& got : bench.seen) {
        const Info& in = info[got.index];
        if (in.excluded || !(in.is_sp || in.is_cp)) continue;
        if (got.noise == 0) {
          ++restarted;
        } else {
          ++continued;
        }
      }
      char text[200];
      const bool first_refresh = s >= kLanding && s < kLanding + kPeriod;
      if (!leg.interference && s >= kLanding && restarted != 0) {
        std::snprintf(text, sizeof text, "%s, symbol %d: %d pilots restarted their entries after the move", leg.name, s,
                      restarted);
        bench.fail(text);
      }
      if (leg.interference && first_refresh) {
        // Every scattered pilot meets an entry from before the landing, and so does every
        // continuous pilot in the landing symbol
        for (const Expected& got : bench.seen) {
          const Info& in = info[got.index];
          const bool stale = in.is_cp ? s == kLanding : in.is_sp;
          if (in.excluded || !stale || got.noise == 0) continue;
          std::snprintf(text, sizeof text, "%s, symbol %d bin %d: entry from the windows with interference kept",
                        leg.name, s, got.index);
          bench.fail(text);
          break;
        }
      }

      // Every entry through pass 1, against the channel in the store frame
      for (int k = 44; k < n - 44; ++k) bench.read_pass1(k);
      bench.end_pass1_reads();
      double error = 0.0;
      double power = 0.0;
      int entries = 0;
      for (int k = 44; k < n - 44; ++k) {
        if (!model.store[k].valid) continue;
        const double f = double(k - n / 2) / n;
        const std::complex<double> truth =
            three_path_channel(k, n) * amplitude * (set.gain / 32768.0) * std::polar(1.0, 2 * M_PI * f * leg.before);
        const std::complex<double> entry(bench.p1_seen[k].real(), bench.p1_seen[k].imag());
        error += std::norm(entry - truth);
        power += std::norm(truth);
        ++entries;
      }
      const double ratio = entries ? std::sqrt(error / power) : 1.0;
      if (s == kLanding - 1) before_landing = ratio;
      const bool settled = leg.interference ? s >= kLanding + kPeriod - 1 : s >= kLanding;
      if (settled) worst_kept = std::max(worst_kept, ratio);
      if (settled && ratio > kBound) {
        std::snprintf(text, sizeof text, "%s, symbol %d: entries %.1f dB from the channel in the store frame, limit %.1f dB",
                      leg.name, s, 20 * std::log10(ratio), 20 * std::log10(kBound));
        bench.fail(text);
      }
      std::printf("%s, symbol %2d: offset %+7.2f, restart symbol %u, %4d pilots continued, %4d restarted, "
                  "entries %6.1f dB from the channel\n", leg.name, s, offset, sym.restart_symbol, continued, restarted,
                  20 * std::log10(ratio));
    }

    // The interference must have been visible, or the leg proves nothing
    if (leg.interference && before_landing <= kBound) {
      bench.fail("interference leg: the entries before the landing were already within the limit");
    }
    std::printf("%s: worst %.1f dB after the move, %d errors\n", leg.name, 20 * std::log10(worst_kept),
                bench.errors - leg_errors);
  }
  return bench.errors - errors_before;
}


// In-place radix-2 transform, forward with sign -1, unnormalized
void fft(std::vector<std::complex<double>>& a, int sign) {
  const size_t n = a.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const std::complex<double> step = std::polar(1.0, sign * 2 * M_PI / double(len));
    for (size_t i = 0; i < n; i += len) {
      std::complex<double> w = 1.0;
      for (size_t j = 0; j < len / 2; ++j) {
        const std::complex<double> u = a[i + j];
        const std::complex<double> v = a[i + j + len / 2] * w;
        a[i + j] = u + v;
        a[i + j + len / 2] = u - v;
        w *= step;
      }
    }
  }
}

// Interference that an early window takes in from an echo of 7/9 of the direct path's power
// at the end of the room, e samples into a roll-off taper of R (Channel estimator page)
double taper_limit(int e, int roll, int n) {
  double sum = 0.0;
  for (int j = 0; j < e; ++j) {
    const double w = (1.0 - std::cos(M_PI * (j + 0.5) / roll)) / 2;
    sum += w * w;
  }
  return 7.0 / 9.0 * 2.0 * sum / n;
}

// Early windows in the time domain. The symbols are built as the transmitter builds them,
// with the prefix, a rising taper over the roll-off and the cyclic suffix falling over the
// next symbol's prefix, and one echo of 7/9 of the direct path's power sits at the end of
// the room that the backoff leaves (L - R - B). The windows are cut e samples early from that
// stream, transformed in double precision and derotated into the first symbol's frame, and
// then move onto the backoff with the store kept. There is no noise, so what the entries
// written from the early windows hold beyond the channel is the interference.
struct TaperLeg {
  const char* name;
  int early;
  bool within;
};

// A restart symbol held in the tracking gear, as the loop holds it after a clock step. The
// passes run on past the age limit, and then the count jumps by 2^15 symbols, as it would
// over a long run, so that the restart symbol reads as ahead of every entry. From the
// second pass after the jump the entries are live again, and no pilot may restart one.
int run_retire(Bench& bench, Model& model, const Settings& set, std::mt19937& rng) {
  constexpr int kBefore = 12;
  constexpr int kAfter = 8;
  constexpr uint16_t kRestart = 1000;
  const int n = 4096;
  Vtb_chest* dut = bench.dut.get();
  const int errors_before = bench.errors;
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  dut->i_sweep = 1;
  bench.tick();
  dut->i_sweep = 0;
  while (dut->o_sweep_busy) bench.tick();
  model.sweep();

  int late_restarts = 0;
  int averaged = 0;
  for (int s = 0; s < kBefore + kAfter; ++s) {
    SymbolCfg sym;
    sym.n = n;
    sym.symbol = uint16_t(s < kBefore ? kRestart - 4 + s : kRestart + 0x8000 + s);
    sym.state = CH_TRACK;
    sym.gear = 1;
    sym.restart = true;
    sym.restart_symbol = kRestart;
    std::vector<Info> info(n);
    std::vector<std::complex<int>> bins(n);
    for (int k = 0; k < n; ++k) {
      Info& in = info[k];
      in.excluded = k < 44 || k >= n - 44;
      in.is_sp = (k % 4) == (s % 4);
      in.is_cp = (k % 61) == 0;
      in.sp_ref = (k * 31 + s) & 1;
      in.cp_ref = ((k * 7919) >> 3) & 1;
      const std::complex<double> h = 6000.0 * std::polar(1.0, -2 * M_PI * k * 60.0 / n);
      std::complex<double> y = (in.is_cp || in.is_sp) ? h * 1.5 * double((in.is_cp ? in.cp_ref : in.sp_ref) ? -1 : 1)
                                                      : h * std::complex<double>(0.7, -0.7);
      y += std::complex<double>(uniform(-60, 60), uniform(-60, 60));
      bins[k] = {int(std::lround(y.real())), int(std::lround(y.imag()))};
    }
    const std::vector<Expected> expect = model.pass(sym, set, info, bins);
    drive_pass(bench, set, sym, info, bins, 0.8, false, rng);
    double worst = 0.0;
    compare_pass(bench, model, set, expect, 100 + s, &worst);
    if (s >= kBefore + 1) {
      late_restarts += model.restarted;
      averaged += model.mer_terms;
    }
    std::printf("retire, symbol %5u, restart symbol %u: %d pilots restarted their entries, %d averaged\n",
                sym.symbol, sym.restart_symbol, model.restarted, model.mer_terms);
  }
  if (late_restarts != 0 || averaged == 0) {
    char text[160];
    std::snprintf(text, sizeof text, "retire: %d pilots restarted and %d averaged after the jump", late_restarts,
                  averaged);
    bench.fail(text);
  }
  return bench.errors - errors_before;
}

// Skip over a clock-step catch-up in the tracking gear. The catch-up's fit symbol opens the
// skip 20 cycles into its own pass. The catch-up's landing then moves the restart symbol to
// the next pass, which must still skip and restart nothing, and the remainder's landing
// moves it on by three. The skip closes before the pass ahead of that restart symbol, which
// still skips. The windows from the fit symbol to the restart symbol carry inter-carrier
// interference. A later rate restart then moves the restart symbol on. After the skip a
// pilot must restart its entry exactly when the symbol before the fit wrote it last or it
// is past the age limit, its age counted from its last update. In the kept leg the age
// limit spans the skip, every entry must come through the skipped passes with its value,
// and the store must hold nothing of the skipped windows. In the aged leg the age limit is
// shorter than the scattered-pilot period plus the skip, so the entries whose pilot fell
// in the skip retire. In the third leg a rate restart two symbols before the fit restarts
// the entries of those two symbols, so the skipped passes meet entries that hold one pilot
// and no noise average, which they must keep as they are.
struct SkipLeg {
  const char* name;
  int age_limit;
  bool kept;
  int rate_restart;  // symbol of a rate restart before the fit, or -1
};

int run_skip(Bench& bench, Model& model, const Settings& base, std::mt19937& rng) {
  constexpr int kPeriod = 4;
  constexpr int kPull = 2;
  constexpr int kGear = 6;
  constexpr int kCatch = 12;
  constexpr int kLanding = 13;
  constexpr int kRestart = 16;
  constexpr int kLater = 24;
  constexpr int kSymbols = 28;
  constexpr double kNoise = 40.0;
  constexpr double kInterference = 0.003;
  constexpr double kBound = 0.01;
  constexpr double kMerDrop = 6.0;
  const double amplitude = 1.5;
  const int n = 4096;
  Vtb_chest* dut = bench.dut.get();
  std::normal_distribution<double> gauss(0.0, 1.0);
  const SkipLeg legs[] = {
      {"skip, store kept", 24, true, -1},
      {"skip, entries aged out", 6, false, -1},
      {"skip, entries one pilot from a restart", 24, true, kCatch - 2},
  };
  const int errors_before = bench.errors;
  uint16_t number = 500;

  for (const SkipLeg& leg : legs) {
    const int leg_errors = bench.errors;
    Settings set = base;
    set.age_limit = leg.age_limit;
    dut->i_sweep = 1;
    bench.tick();
    while (dut->o_sweep_busy) bench.tick();
    model.sweep();
    const uint16_t first = number;
    std::vector<std::complex<int>> before(n);
    std::vector<bool> before_valid(n);
    double mer_before = 0.0;
    double mer_skipped = 1e9;
    int skipped_passes = 0;
    int aged_restarts = 0;
    int stale_restarts = 0;
    int skipped_single = 0;
    // Last pass that wrote each entry, from the pilot map and the skip
    std::vector<int> last_write(n, -1000);

    for (int s = 0; s < kSymbols; ++s, ++number) {
      SymbolCfg sym;
      sym.n = n;
      sym.symbol = number;
      sym.state = s < kGear ? CH_FILL : CH_TRACK;
      sym.gear = s < kGear ? 0 : 1;
      sym.restart = true;
      if (s < kPull) {
        sym.restart_symbol = number;
      } else if (leg.rate_restart >= 0 && s >= leg.rate_restart && s < kLanding) {
        sym.restart_symbol = uint16_t(first + leg.rate_restart);
      } else if (s < kLanding) {
        sym.restart_symbol = uint16_t(first + kPull);
      } else if (s == kLanding) {
        sym.restart_symbol = uint16_t(first + kLanding);
      } else if (s < kLater) {
        sym.restart_symbol = uint16_t(first + kRestart);
      } else {
        sym.restart_symbol = uint16_t(first + kLater);
      }
      sym.skip_valid = s >= kCatch && s < kRestart - 1;
      sym.skip_late = s == kCatch;
      sym.skip_symbol = uint16_t(first + kCatch);
      const bool interfered = s >= kCatch && s < kRestart;

      const std::vector<Info> info = restart_pilot_map(n, s, kPeriod, rng);
      const std::vector<std::complex<int>> bins =
          restart_bins(info, amplitude, interfered ? kInterference : 0.0, kNoise, 0.0, 0.0, rng, gauss);

      const std::vector<Expected> expect = model.pass(sym, set, info, bins);
      const bool skipped = model.skipped;
      skipped_single += model.skipped_single;
      drive_pass(bench, set, sym, info, bins, 0.8, false, rng);
      double worst = 0.0;
      compare_pass(bench, model, set, expect, s, &worst);
      const double mer = bench.mer_seen.empty() ? 0.0 : bench.mer_seen[0] / 4.0;
      char text[200];

      // The skip covers exactly the passes from the catch-up's fit to the restart symbol
      if (skipped != (s >= kCatch && s < kRestart)) {
        std::snprintf(text, sizeof text, "%s, symbol %d: model %s the store update", leg.name, s,
                      skipped ? "skips" : "makes");
        bench.fail(text);
      }
      if (s == kCatch - 1) mer_before = mer;
      if (skipped) {
        ++skipped_passes;
        mer_skipped = std::min(mer_skipped, mer);
      }

      // Pilots that met an entry with no noise average restarted it or found it aged out
      int restarted = 0;
      int wrong = 0;
      for (const Expected& got : bench.seen) {
        const Info& in = info[got.index];
        if (in.excluded || !(in.is_sp || in.is_cp)) continue;
        const int last = last_write[got.index];
        const bool aged = s - last > leg.age_limit;
        const bool stale = last == kCatch - 1;
        if (got.noise == 0) {
          ++restarted;
          if (s >= kRestart && s < kLater) {
            aged_restarts += aged;
            stale_restarts += stale && !aged;
          }
        }
        if (s >= kRestart && s < kLater && (got.noise == 0) != (aged || stale)) ++wrong;
        if (!skipped) last_write[got.index] = s;
      }
      if (wrong) {
        std::snprintf(text, sizeof text, "%s, symbol %d: %d pilots restarted or kept their entries against the rule",
                      leg.name, s, wrong);
        bench.fail(text);
      }
      if (s == kLater && restarted == 0) {
        std::snprintf(text, sizeof text, "%s, symbol %d: no pilot restarted its entry at the later restart symbol",
                      leg.name, s);
        bench.fail(text);
      }

      // Every entry through pass 1, against the snapshot before the skip and the channel
      for (int k = 44; k < n - 44; ++k) bench.read_pass1(k);
      bench.end_pass1_reads();
      if (s == kCatch - 1) {
        before = bench.p1_seen;
        for (int k = 0; k < n; ++k) before_valid[k] = model.store[k].valid;
      }
      int changed = 0;
      if (leg.kept && skipped) {
        for (int k = 44; k < n - 44; ++k) {
          if (before_valid[k] && (!model.store[k].valid || bench.p1_seen[k] != before[k])) ++changed;
        }
      }
      if (changed) {
        std::snprintf(text, sizeof text, "%s, symbol %d: %d entries changed in a skipped pass", leg.name, s, changed);
        bench.fail(text);
      }
      double error = 0.0;
      double power = 0.0;
      for (int k = 44; k < n - 44; ++k) {
        if (!model.store[k].valid) continue;
        const std::complex<double> truth = three_path_channel(k, n) * amplitude * (set.gain / 32768.0);
        const std::complex<double> entry(bench.p1_seen[k].real(), bench.p1_seen[k].imag());
        error += std::norm(entry - truth);
        power += std::norm(truth);
      }
      const double ratio = power > 0.0 ? std::sqrt(error / power) : 1.0;
      if (leg.kept && s >= kGear && ratio > kBound) {
        std::snprintf(text, sizeof text, "%s, symbol %d: entries %.1f dB from the channel, limit %.1f dB", leg.name, s,
                      20 * std::log10(ratio), 20 * std::log10(kBound));
        bench.fail(text);
      }
      std::printf("%s, symbol %2d: restart symbol %u, skip %s, MER %6.2f dB, %4d pilots restarted, "
                  "entries %6.1f dB from the channel\n", leg.name, s, sym.restart_symbol, skipped ? "yes" : "no ",
                  mer, restarted, 20 * std::log10(ratio));
    }

    // The skipped passes still report their MER, and it must show the interference, or the
    // leg proves nothing about the store
    char text[200];
    if (skipped_passes != kRestart - kCatch || !(mer_skipped < mer_before - kMerDrop)) {
      std::snprintf(text, sizeof text, "%s: %d passes skipped, MER %.2f dB in them against %.2f dB before", leg.name,
                    skipped_passes, mer_skipped, mer_before);
      bench.fail(text);
    }
    if (leg.rate_restart >= 0 && skipped_single == 0) {
      std::snprintf(text, sizeof text, "%s: no skipped pass met an entry with one pilot", leg.name);
      bench.fail(text);
    }
    if (stale_restarts == 0 || (leg.kept ? aged_restarts != 0 : aged_restarts == 0)) {
      std::snprintf(text, sizeof text, "%s: %d entries of the symbol before the fit and %d aged entries restarted",
                    leg.name, stale_restarts, aged_restarts);
      bench.fail(text);
    }
    std::printf("%s: %d passes skipped, MER %.2f dB before and at worst %.2f dB in them, %d entries of the symbol "
                "before the fit and %d aged entries restarted, %d pilots skipped an entry with one pilot, %d errors\n",
                leg.name, skipped_passes, mer_before, mer_skipped, stale_restarts, aged_restarts, skipped_single,
                bench.errors - leg_errors);
  }
  return bench.errors - errors_before;
}

int run_taper(Bench& bench, Model& model, const Settings& set, std::mt19937& rng) {
  constexpr int n = 4096;
  constexpr int kPrefix = 1024;
  constexpr int kRoll = 687;
  constexpr int kBackoff = 8;
  constexpr int kRoom = kPrefix - kRoll - kBackoff;
  constexpr int kPeriod = 4;
  constexpr int kLanding = 6;
  constexpr int kSymbols = 10;
  constexpr int kLength = n + kPrefix;
  constexpr double kScale = 9000.0;
  const double amplitude = 1.5;
  const std::complex<double> echo = std::polar(std::sqrt(7.0 / 9.0), 1.0);
  Vtb_chest* dut = bench.dut.get();
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };
  const TaperLeg legs[] = {
      {"windows R/16 early, store kept", kRoll / 16, true},
      {"windows 3R/16 early", 3 * kRoll / 16, false},
  };
  const double limit = taper_limit(kRoll / 16, kRoll, n);
  const int errors_before = bench.errors;
  uint16_t number = 400;

  for (const TaperLeg& leg : legs) {
    dut->i_sweep = 1;
    bench.tick();
    while (dut->o_sweep_busy) bench.tick();
    model.sweep();
    const uint16_t first = number;

    // Cells of every symbol, one more in front for the first window's interference
    std::vector<std::vector<Info>> infos(kSymbols + 1, std::vector<Info>(n));
    std::vector<std::vector<std::complex<double>>> cells(kSymbols + 1, std::vector<std::complex<double>>(n));
    for (int m = 0; m <= kSymbols; ++m) {
      for (int k = 0; k < n; ++k) {
        Info& in = infos[m][k];
        in.excluded = k < 44 || k >= n - 44 || (k >= 1200 && k < 1264);
        in.is_sp = (k % kPeriod) == ((m + kPeriod - 1) % kPeriod);
        in.is_cp = (k % 61) == 0;
        in.cp_ref = ((k * 7919) >> 3) & 1;
        in.sp_ref = chance(0.5);
        std::complex<double>& x = cells[m][k];
        if (in.excluded) {
          x = 0.0;
        } else if (in.is_cp || in.is_sp) {
          x = amplitude * ((in.is_cp ? in.cp_ref : in.sp_ref) ? -1.0 : 1.0);
        } else {
          x = {chance(0.5) ? 0.7 : -0.7, chance(0.5) ? 0.7 : -0.7};
        }
      }
    }

    // Transmitted stream and the two paths
    const int total = (kSymbols + 1) * kLength + kRoll + kRoom + 1;
    std::vector<std::complex<double>> tx(total), rx(total);
    for (int m = 0; m <= kSymbols; ++m) {
      std::vector<std::complex<double>> body(n);
      for (int k = 0; k < n; ++k) body[(k - n / 2 + n) % n] = cells[m][k] * kScale / double(n);
      fft(body, 1);
      for (int i = 0; i < kLength + kRoll; ++i) {
        double weight = 1.0;
        if (i < kRoll) {
          weight = 0.5 * (1.0 - std::cos(M_PI * (i + 0.5) / kRoll));
        } else if (i >= kLength) {
          weight = 0.5 * (1.0 + std::cos(M_PI * (i - kLength + 0.5) / kRoll));
        }
        tx[m * kLength + i] += weight * body[((i - kPrefix) % n + n) % n];
      }
    }
    for (int t = 0; t < total; ++t) rx[t] = tx[t] + (t >= kRoom ? echo * tx[t - kRoom] : 0.0);

    double measured_before = 0.0;
    double bins_before = 0.0;
    for (int s = 0; s < kSymbols; ++s, ++number) {
      SymbolCfg sym;
      sym.n = n;
      sym.symbol = number;
      sym.state = CH_FILL;
      sym.gear = 0;
      sym.restart = true;
      sym.restart_symbol = first;
      const int offset = s < kLanding ? -leg.early : 0;
      const int start = (s + 1) * kLength + kPrefix - kBackoff + offset;
      std::vector<std::complex<double>> window(rx.begin() + start, rx.begin() + start + n);
      fft(window, -1);

      // Bins in the first symbol's frame, and the interference in them against the direct path
      const std::vector<Info>& info = infos[s + 1];
      std::vector<std::complex<int>> bins(n);
      double interference = 0.0;
      double direct = 0.0;
      for (int k = 0; k < n; ++k) {
        const double f = double(k - n / 2) / n;
        const std::complex<double> y = window[(k - n / 2 + n) % n];
        const std::complex<double> path = 1.0 + echo * std::polar(1.0, -2 * M_PI * f * kRoom);
        const std::complex<double> clean =
            kScale * cells[s + 1][k] * path * std::polar(1.0, 2 * M_PI * f * (offset - kBackoff));
        if (!info[k].excluded) {
          interference += std::norm(y - clean);
          direct += std::norm(kScale * cells[s + 1][k]);
        }
        const std::complex<double> turned = y * std::polar(1.0, -2 * M_PI * f * (offset + leg.early));
        bins[k] = info[k].excluded ? std::complex<int>()
                                   : std::complex<int>(int(std::lround(turned.real())), int(std::lround(turned.imag())));
      }

      const std::vector<Expected> expect = model.pass(sym, set, info, bins);
      drive_pass(bench, set, sym, info, bins, 0.8, false, rng);
      double worst = 0.0;
      compare_pass(bench, model, set, expect, s, &worst);

      // Every entry through pass 1, against the channel in the store frame
      for (int k = 44; k < n - 44; ++k) bench.read_pass1(k);
      bench.end_pass1_reads();
      double error = 0.0;
      double power = 0.0;
      for (int k = 44; k < n - 44; ++k) {
        if (!model.store[k].valid) continue;
        const double f = double(k - n / 2) / n;
        const std::complex<double> path = 1.0 + echo * std::polar(1.0, -2 * M_PI * f * kRoom);
        const double gain = kScale * amplitude * set.gain / 32768.0;
        const std::complex<double> truth = gain * path * std::polar(1.0, 2 * M_PI * f * (-leg.early - kBackoff));
        const std::complex<double> entry(bench.p1_seen[k].real(), bench.p1_seen[k].imag());
        error += std::norm(entry - truth);
        power += gain * gain;
      }
      const double ratio = error / power;
      if (s == kLanding - 1) {
        measured_before = ratio;
        bins_before = interference / direct;
      }
      std::printf("%s, symbol %d: offset %+d, interference %6.1f dB in the bins, entries %6.1f dB from the channel\n",
                  leg.name, s, offset, 10 * std::log10(interference / direct), 10 * std::log10(ratio));
    }

    // The store written from the early windows holds at most the taper's limit
    char text[200];
    const double bound = taper_limit(leg.early, kRoll, n);
    std::printf("%s: e = %d, limit I(e) %.1f dB, bins %.1f dB, entries %.1f dB before the landing\n", leg.name,
                leg.early, 10 * std::log10(bound), 10 * std::log10(bins_before), 10 * std::log10(measured_before));
    if (leg.within && !(measured_before < 2.0 * limit)) {
      std::snprintf(text, sizeof text, "%s: entries %.1f dB from the channel, over I(R/16) %.1f dB + 3 dB", leg.name,
                    10 * std::log10(measured_before), 10 * std::log10(limit));
      bench.fail(text);
    }
    if (!leg.within && !(measured_before > limit)) {
      std::snprintf(text, sizeof text, "%s: entries %.1f dB from the channel, not above I(R/16) %.1f dB", leg.name,
                    10 * std::log10(measured_before), 10 * std::log10(limit));
      bench.fail(text);
    }
  }
  return bench.errors - errors_before;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  Vtb_chest* dut = bench.dut.get();
  Model model;
  bench.model = &model;
  std::mt19937 rng(20251);
  auto uniform = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  auto chance = [&](double p) { return uniform(0.0, 1.0) < p; };
  Settings set;
  set.avg_track = plusarg(bench.context.get(), "avg_track", set.avg_track);
  const int symbols = plusarg(bench.context.get(), "symbols", 16);
  const bool moves = plusarg(bench.context.get(), "moves", 0) != 0;
  const bool overridden = set.avg_track != Settings().avg_track || symbols != 16;
  if (set.avg_track < 0 || set.avg_track > 15 || symbols < 6) {
    std::printf("bad settings: tracking shift %d, %d symbols\n", set.avg_track, symbols);
    return 2;
  }
  if (overridden) std::printf("settings: tracking shift %d, %d symbols\n", set.avg_track, symbols);
  SymbolCfg idle_sym;
  apply_settings(dut, set, idle_sym);

  // Reset, then the sweep must clear whatever the RAM held
  dut->i_rst_n = 0;
  for (int i = 0; i < 16; ++i) bench.tick();
  dut->i_rst_n = 1;
  bench.tick();
  if (!dut->o_sweep_busy) bench.fail("no sweep after reset");
  int sweep_cycles = 0;
  while (dut->o_sweep_busy && sweep_cycles < 10000) {
    bench.tick();
    ++sweep_cycles;
  }
  if (dut->o_sweep_busy) bench.fail("reset sweep never ends");

  // Coefficient tables: a triangle in the centre and irregular edge sets with negative taps
  for (int b = 0; b < 2; ++b) {
    auto& t = model.coef[b];
    double total = 0.0;
    for (int i = -HALF_MAX; i <= HALF_MAX; ++i) total += HALF_MAX + 1 - std::abs(i) + b;
    for (int i = -HALF_MAX; i <= HALF_MAX; ++i)
      t[HALF_MAX + i] = int(std::lround(COEF_ONE * (HALF_MAX + 1 - std::abs(i) + b) / total));
    for (int d = 0; d < HALF_MAX; ++d)
      for (int j = 0; j < 16; ++j) t[32 + 16 * d + j] = int(std::lround(COEF_ONE * uniform(-0.15, 0.35)));
    for (int a = 0; a < 256; ++a) {
      dut->i_coef_we = 1;
      dut->i_coef_wbank = b;
      dut->i_coef_waddr = a;
      dut->i_coef_wdata = uint32_t(t[a]) & 0x3ffff;
      bench.tick();
    }
  }

  if (plusarg(bench.context.get(), "skip", 0) != 0) {
    const int errors = run_skip(bench, model, set, rng);
    dut->final();
    if (errors) {
      std::printf("FAIL chest skip: %d errors\n", errors);
      return 1;
    }
    std::printf("PASS chest skip: %llu cycles\n", (unsigned long long)bench.cycle);
    return 0;
  }

  if (plusarg(bench.context.get(), "retire", 0) != 0) {
    const int errors = run_retire(bench, model, set, rng);
    dut->final();
    if (errors) {
      std::printf("FAIL chest retire: %d errors\n", errors);
      return 1;
    }
    std::printf("PASS chest retire: %llu cycles\n", (unsigned long long)bench.cycle);
    return 0;
  }

  if (moves) {
    const int errors = run_moves(bench, model, set, rng) + run_taper(bench, model, set, rng);
    dut->final();
    if (errors) {
      std::printf("FAIL chest moves: %d errors\n", errors);
      return 1;
    }
    std::printf("PASS chest moves: %llu cycles\n", (unsigned long long)bench.cycle);
    return 0;
  }

  // A smooth two-path channel, scaled so pilots sit near a quarter of full scale
  const double amplitude = 1.5;
  auto channel = [](int k, int n) {
    double f = double(k) / n;
    return 9000.0 * std::polar(1.0, -2 * M_PI * f * 80) + 3000.0 * std::polar(1.0, -2 * M_PI * f * 230 + 1.0);
  };

  uint16_t symbol_number = 65528;
  int bad_symbols = 0;
  int steady_updates = 0;
  int filled_holes = 0;
  for (int s = 0; s < symbols; ++s, ++symbol_number) {
    const int before = bench.errors;
    SymbolCfg sym;
    sym.n = s >= symbols - 2 ? 8192 : 4096;
    sym.symbol = symbol_number;
    sym.bank = (s / 3) % 2;
    sym.state = s == 0 ? CH_FILL : (s == 7 ? CH_PILOT_LOCK : CH_TRACK);
    sym.gear = s < 3 ? 0 : 1;
    sym.half = (s == 5) ? 3 : (s == 9 ? 0 : 8);
    const int n = sym.n;

    // Map: band edges, a wide band, single bins, a 5-bin and a 12-bin segment. The PLC
    // (8 bins in 4K, 16 in 8K) and the bins beside exclusions at 3001 and 3412 never carry
    // pilots, so they stay holes.
    const int plc_width = n == 8192 ? 16 : 8;
    auto never_pilot = [&](int k) { return (k >= 2200 && k < 2200 + plc_width) || k == 3001 || k == 3412; };
    std::vector<Info> info(n);
    for (int k = 0; k < n; ++k) {
      Info& in = info[k];
      in.excluded = k < 44 || k >= n - 44 || (k >= 1200 && k < 1264) || k == 700 || k == 2500 ||
                    k == 3000 || k == 3006 || k == 3400 || k == 3413;
      in.is_sp = (k % 4) == (s % 4);
      in.is_cp = (k % 61) == 0;
      in.is_plc = k >= 2200 && k < 2200 + plc_width;
      in.cp_ref = ((k * 7919) >> 3) & 1;
      in.sp_ref = chance(0.5);
      // A region that never carries pilots, and one whose pilots stop and age out
      if (k >= 1800 && k < 1811) in.is_sp = in.is_cp = false;
      if (k >= 2000 && k < 2100 && s >= 4) in.is_sp = in.is_cp = false;
      if (never_pilot(k)) in.is_sp = in.is_cp = false;
    }
    std::vector<std::complex<int>> bins(n);
    for (int k = 0; k < n; ++k) {
      std::complex<double> h = channel(k, n);
      std::complex<double> y;
      if (info[k].is_cp || info[k].is_sp) {
        int sign = (info[k].is_cp ? info[k].cp_ref : info[k].sp_ref) ? -1 : 1;
        y = h * amplitude * double(sign);
      } else {
        y = h * std::complex<double>(chance(0.5) ? 0.7 : -0.7, chance(0.5) ? 0.7 : -0.7);
      }
      y += std::complex<double>(uniform(-60, 60), uniform(-60, 60));
      bins[k] = {int(std::lround(y.real())), int(std::lround(y.imag()))};
    }
    std::vector<Expected> expect = model.pass(sym, set, info, bins);
    steady_updates += model.steady_terms;
    filled_holes += model.filled;

    // Every one of these holes has valid entries in reach and must leave with an estimate
    for (int k = 0; k < n; ++k) {
      if (never_pilot(k) && !expect[k].est_valid) {
        char text[96];
        std::snprintf(text, sizeof text, "symbol %d bin %d: hole left without an estimate", s, k);
        bench.fail(text);
      }
    }

    // Pass 2
    const bool sweep_in_pass = (s == symbols - 5);
    const double busy = (s % 3 == 0) ? 1.0 : 0.6;
    drive_pass(bench, set, sym, info, bins, busy, sweep_in_pass, rng);
    double worst = 0.0;
    const int valid_count = compare_pass(bench, model, set, expect, s, &worst);
    std::printf("symbol %2d number %5u N %d W %d state %d: %d estimates, %d filled, worst error %.2f LSB, MER %s\n",
                s, sym.symbol, n, sym.half, sym.state, valid_count, model.filled, worst,
                bench.mer_seen.empty() ? "-" : std::to_string(bench.mer_seen[0] / 4.0).c_str());

    // The sweep asked for during the pass runs after it
    if (sweep_in_pass) {
      if (!dut->o_sweep_busy) bench.fail("sweep request lost during the pass");
      int wait = 0;
      while (dut->o_sweep_busy && wait < 10000) {
        bench.tick();
        ++wait;
      }
      if (dut->o_sweep_busy) bench.fail("sweep never ends");
      model.sweep();
    }

    // Pass-1 reads of random entries, back to back
    for (int i = 0; i < 64; ++i) {
      bench.read_pass1(std::uniform_int_distribution<int>(0, n - 1)(rng));
    }
    bench.end_pass1_reads();
    if (bench.errors != before) ++bad_symbols;
  }

  dut->final();

  // The noise scale past the running mean is only checked if some entry got there
  if (steady_updates == 0) bench.fail("no pilot update reached the steady state of the tracking average");
  if (filled_holes == 0) bench.fail("no hole was filled from its neighbours");
  std::printf("pass-1 reads: %d answered, %d of them valid\n", bench.p1_answers, bench.p1_usable_answers);
  if (bench.p1_usable_answers == 0 || bench.p1_usable_answers == bench.p1_answers)
    bench.fail("pass-1 reads never saw both a valid and an invalid entry");
  if (overridden)
    std::printf("tracking shift %d: %d steady-state pilot updates\n", set.avg_track, steady_updates);
  if (bench.errors) {
    std::printf("FAIL chest: %d errors in %d of %d symbols\n", bench.errors, bad_symbols, symbols);
    return 1;
  }
  std::printf("PASS chest: %d symbols, %llu cycles\n", symbols, (unsigned long long)bench.cycle);
  return 0;
}
