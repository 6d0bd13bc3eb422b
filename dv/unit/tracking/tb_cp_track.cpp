// Pass-1 fit against a double-precision weighted least-squares model
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_cp_track.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 3;
constexpr int kStateTrack = 4;
constexpr int kMinPilots = 4;
constexpr int kMulLatency = 3;
constexpr int kRecipLatency = 8;
constexpr double kTwoPi = 6.283185307179586;

struct Pilot {
  int index;
  bool ref;
  bool excluded;
  bool est_valid;
  int est_re;
  int est_im;
};

struct Request {
  bool cp_en;
  int cp_ptr;
  bool bin_en;
  int bin_addr;
  bool store_en;
  int store_addr;
};

struct Fit {
  bool ok;
  double phase;
  double delay;
  double quality;
  int weighted;
  double bound_phase;
  double bound_delay;
};

int clamp18(double v) {
  long r = std::lround(v);
  if (r > 131071) r = 131071;
  if (r < -131072) r = -131072;
  return static_cast<int>(r);
}

double wrap_turn(double t) { return t - std::floor(t + 0.5); }

uint32_t to_turn32(double turns) {
  return static_cast<uint32_t>(static_cast<int64_t>(std::llround(wrap_turn(turns) * 4294967296.0)));
}

// Delays are signed Q13.19 samples and wrap modulo 8,192 samples
constexpr double kDelayWrap = 8192.0;

double wrap_samples(double d) { return d - kDelayWrap * std::floor(d / kDelayWrap + 0.5); }

uint32_t to_q19(double samples) {
  return static_cast<uint32_t>(std::llround(std::ldexp(wrap_samples(samples), 19)));
}

double from_turn32(uint32_t v) { return static_cast<int32_t>(v) / 4294967296.0; }
double from_q19(uint32_t v) { return std::ldexp(static_cast<int32_t>(v), -19); }

double pilot_power(const Pilot& p) {
  return double(p.est_re) * p.est_re + double(p.est_im) * p.est_im;
}

// Weight of a pilot as the Tracking page defines it: |H|^2 scaled by a power of two so that
// the largest |H|^2 among the symbol's pilots lands in [2^14, 2^15), and floored
double pilot_weight(const Pilot& p, double level) {
  const int lead = static_cast<int>(std::floor(std::log2(level)));
  return std::floor(std::ldexp(pilot_power(p), 14 - lead));
}

// Bound on one residual's error in turns (Tracking page, Fixed-point error of the fit):
// CORDIC angle with its input rounding, the angle LSB, and the prediction's floor
double residual_bound(double product_mag) {
  const double length = std::min(std::ldexp(1.0, 16), product_mag / 2.0 / std::sqrt(2.0));
  const double input = 1.5 * std::sqrt(2.0);
  return (std::atan(std::ldexp(1.0, -15)) + (1.0 + input) / length) / kTwoPi +
         2.0 * std::ldexp(1.0, -18);
}

// Weighted least-squares fit of the residuals against the prediction, with the bound on
// the error of the fixed-point fit
Fit model_fit(const std::vector<Pilot>& pilots, const std::vector<int>& bin_re,
              const std::vector<int>& bin_im, int n, double phase0, double delay0, bool started) {
  struct Term {
    double w, x, r, e;
  };
  std::vector<Term> terms;
  double s0 = 0, s1 = 0, s2 = 0, t0 = 0, t1 = 0, q = 0;
  double level = 0;
  for (const Pilot& p : pilots) {
    if (!p.excluded && p.est_valid) level = std::max(level, pilot_power(p));
  }
  for (const Pilot& p : pilots) {
    if (p.excluded || !p.est_valid) continue;
    double w = pilot_weight(p, level);
    if (w == 0) continue;
    double x = double(p.index - n / 2) / n;
    double zr = double(bin_re[p.index]) * p.est_re + double(bin_im[p.index]) * p.est_im;
    double zi = double(bin_im[p.index]) * p.est_re - double(bin_re[p.index]) * p.est_im;
    double angle = std::atan2(zi, zr) / kTwoPi + (p.ref ? 0.5 : 0.0);
    double r = wrap_turn(angle - (phase0 + delay0 * x));
    terms.push_back({w, x, r, residual_bound(std::hypot(zr, zi))});
    s0 += w;
    s1 += w * x;
    s2 += w * x * x;
    t0 += w * r;
    t1 += w * x * r;
    q += w * r * r;
  }
  const int weighted = static_cast<int>(terms.size());
  Fit fit{false, started ? phase0 : 0.0, started ? delay0 : 0.0, 0.0, weighted, 0.0, 0.0};
  double det = s0 * s2 - s1 * s1;
  if (weighted < kMinPilots || det <= 0) return fit;
  double a = (s2 * t0 - s1 * t1) / det;
  double b = (s0 * t1 - s1 * t0) / det;
  double var = (q - a * t0 - b * t1) / s0;
  fit.ok = true;
  fit.phase = phase0 + a;
  fit.delay = delay0 + b;
  fit.quality = std::min(65535.0, std::max(0.0, 65536.0 * (1.0 - 16.0 * var)));

  // Residual errors through the solution, which is linear in the residuals
  double res_a = 0, res_b = 0;
  for (const Term& t : terms) {
    res_a += t.w * std::fabs(s2 - s1 * t.x) / det * t.e;
    res_b += t.w * std::fabs(s0 * t.x - s1) / det * t.e;
  }

  // Rounded terms and the normalization on S0, in weight units
  const double lsb = std::ldexp(1.0, -8);
  const int s0_lead = static_cast<int>(std::floor(std::log2(s0 / lsb)));
  const int norm_shift = 30 - s0_lead;
  const double norm = norm_shift < 8 ? std::ldexp(1.0, -norm_shift) : 0.0;
  const double d_s0 = norm;
  const double d_s1 = 0.5 * weighted * lsb + norm;
  const double d_s2 = 0.75 * weighted * lsb + norm;
  const double d_t0 = 0.5 * weighted * lsb + norm;
  const double d_t1 = 0.75 * weighted * lsb + norm;
  const double mag_a = std::fabs(a) + std::ldexp(1.0, -18);
  const double mag_b = std::fabs(b) + std::ldexp(1.0, -18);
  const double row0 = d_t0 + d_s0 * mag_a + d_s1 * mag_b;
  const double row1 = d_t1 + d_s1 * mag_a + d_s2 * mag_b;
  const double sum_a = (s2 * row0 + std::fabs(s1) * row1) / det;
  const double sum_b = (std::fabs(s1) * row0 + s0 * row1) / det;

  // Normalized determinant and numerators, reciprocal mantissa, output LSB
  const double solve_a = (1.0 + mag_a) * std::ldexp(1.0, -23) + mag_a * std::ldexp(1.0, -16);
  const double solve_b = (1.0 + mag_b) * std::ldexp(1.0, -23) + mag_b * std::ldexp(1.0, -16);
  fit.bound_phase = res_a + sum_a + solve_a + std::ldexp(1.0, -32);
  fit.bound_delay = res_b + sum_b + solve_b + std::ldexp(1.0, -19);
  return fit;
}

// Cycles from the solve start to its done. Every step takes one cycle, and a group of
// products issues one per cycle and then waits for its own last product.
int solve_cycles(bool enough_pilots) {
  auto group = [](int products) { return products + kMulLatency; };

  // Start, leading one, normalize
  int cycles = 1 + 2;
  if (!enough_pilots) return cycles + 1;

  // Sum products, determinant, its reciprocal
  cycles += group(6) + 3 + kRecipLatency;

  // Phase and delay, then the residual products
  cycles += group(2) + 1 + group(2) + 2;

  // Loss product, quality, done
  cycles += group(1) + 1 + 1;
  return cycles;
}

// Entries of a CP list that are pilots, found as the type stream finds them: walking the
// subcarriers with one list entry passed at most per subcarrier
std::vector<bool> stream_pilots(const std::vector<Pilot>& list, int n) {
  std::vector<bool> used(list.size(), false);
  size_t ptr = 0;
  for (int k = 0; k < n && ptr < list.size(); k++) {
    if (list[ptr].index <= k) {
      used[ptr] = list[ptr].index == k;
      ptr++;
    }
  }
  return used;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int mode = 0;
  unsigned seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "+mode=8k") mode = 1;
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoul(arg.substr(6));
  }
  const int n = mode ? 8192 : 4096;
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  std::normal_distribution<double> gauss(0.0, 1.0);

  // Continuous pilots, ascending, with exclusions and missing estimates
  std::vector<Pilot> pilots;
  const int count = 96;
  const int step = (n - 512) / count;
  for (int i = 0; i < count; i++) {
    Pilot p;
    p.index = 256 + i * step + static_cast<int>(uni(rng) * (step - 1));
    p.ref = uni(rng) < 0.5;
    p.excluded = uni(rng) < 0.1;
    p.est_valid = uni(rng) < 0.9;
    double mag = std::ldexp(1.0, 11) * (1.0 + 7.0 * uni(rng));
    double ang = kTwoPi * uni(rng);
    p.est_re = clamp18(mag * std::cos(ang));
    p.est_im = clamp18(mag * std::sin(ang));
    pilots.push_back(p);
  }

  // Programmed list with entries out of order, on data cells that have store estimates:
  // one below its predecessor, a repeat and the subcarrier after it, and two in a row
  std::vector<Pilot> list;
  for (int i = 0; i < count; i++) {
    list.push_back(pilots[i]);
    Pilot extra = pilots[i];
    extra.excluded = false;
    extra.est_valid = true;
    if (i == 20) {
      extra.index -= 17;
      list.push_back(extra);
    } else if (i == 40) {
      list.push_back(extra);
      extra.index++;
      list.push_back(extra);
    } else if (i == 60) {
      extra.index -= 5;
      list.push_back(extra);
      extra.index += 2;
      list.push_back(extra);
    }
  }
  const int list_count = static_cast<int>(list.size());
  const std::vector<bool> used = stream_pilots(list, n);

  // The store has one entry per subcarrier. A repeated entry reads the pilot's own, which
  // comes first in the list.
  std::vector<int> store_entry(n, -1);
  for (int i = 0; i < list_count; i++) {
    if (store_entry[list[i].index] < 0) store_entry[list[i].index] = i;
  }
  auto model_pilots = [&]() {
    std::vector<Pilot> kept;
    for (int i = 0; i < list_count; i++) {
      if (used[i]) kept.push_back(list[i]);
    }
    return kept;
  };
  pilots = model_pilots();
  if (static_cast<int>(pilots.size()) != count) {
    std::printf("FAIL: %zu of %d list entries are pilots, expected %d\n", pilots.size(), list_count, count);
    return 1;
  }

  auto* top = new Vtb_cp_track;
  top->i_state = kStateTrack;
  top->i_mode = mode;
  top->i_cp_count = list_count;
  std::deque<Request> history(kLatency, Request{});
  std::vector<int> bin_re(n, 0), bin_im(n, 0);
  long cycle = 0;
  long solve_start_cycle = -1;
  long solve_done_cycle = -1;
  int solve_starts = 0;

  auto tick = [&]() {
    Request req{static_cast<bool>(top->o_cp_rd_en), top->o_cp_rd_ptr,
                static_cast<bool>(top->o_bin_rd_en), top->o_bin_rd_addr,
                static_cast<bool>(top->o_store_rd_en), top->o_store_rd_addr};
    history.push_back(req);
    const Request& old = history.front();
    if (old.cp_en && old.cp_ptr < list_count) {
      const Pilot& p = list[old.cp_ptr];
      top->i_cp_index = p.index;
      top->i_cp_ref = p.ref;
      top->i_cp_excluded = p.excluded;
    } else {
      top->i_cp_index = rng() & (n - 1);
      top->i_cp_ref = rng() & 1;
      top->i_cp_excluded = rng() & 1;
    }
    // A request made before the reset took hold can carry any address, and reads 0
    const bool bin_outside = old.bin_en && old.bin_addr >= n;
    top->i_bin_re = (bin_outside ? 0 : old.bin_en ? bin_re[old.bin_addr] : static_cast<int>(rng())) & 0x3ffff;
    top->i_bin_im = (bin_outside ? 0 : old.bin_en ? bin_im[old.bin_addr] : static_cast<int>(rng())) & 0x3ffff;
    top->i_est_re = rng() & 0x3ffff;
    top->i_est_im = rng() & 0x3ffff;
    top->i_est_valid = rng() & 1;
    if (old.store_en) {
      top->i_est_valid = 0;
      if (old.store_addr < n && store_entry[old.store_addr] >= 0) {
        const Pilot& p = list[store_entry[old.store_addr]];
        top->i_est_re = p.est_re & 0x3ffff;
        top->i_est_im = p.est_im & 0x3ffff;
        top->i_est_valid = p.est_valid;
      }
    }
    history.pop_front();
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();

    // Solver handshake
    cycle++;
    if (top->o_solve_start) {
      solve_start_cycle = cycle;
      solve_starts++;
    }
    if (top->o_solve_done && solve_done_cycle < 0) solve_done_cycle = cycle;
  };

  // A channel reset can be a single cycle, so its length varies with the seed
  const int reset_cycles = 1 + static_cast<int>(seed % 8);
  top->i_rst_n = 0;
  top->i_p1_start = 0;
  for (int i = 0; i < reset_cycles; i++) tick();
  top->i_rst_n = 1;
  for (int i = 0; i < 4; i++) tick();

  // Symbols: a drifting phase and delay, one symbol without estimates, one poor prediction,
  // one noisy symbol for the quality and strong estimates that saturate the weights
  const int first_walk = 11;
  const int max_symbols = 200;
  const double tol_quality = 200;
  double true_phase = 0.05, true_delay = 0.2;
  double model_phase = 0, model_delay = 0;
  bool started = false;
  double carried_phase = 0, carried_delay = 0;
  uint32_t hw_phase_prev = 0;
  uint32_t hw_delay_prev = 0;
  int failures = 0;
  int schedules_checked = 0;
  std::vector<Pilot> store = list;

  // Then the windows walk as the alignment moves them: to +700 samples in jumps of 16 to
  // 64, to -700, then in jumps of 1,000 until the delay word has wrapped, and last a few
  // symbols of drift alone. The prediction carries every jump, on the Q8.24 grid of the
  // alignment steps. One symbol of the walk has no estimates and follows the prediction.
  enum class Walk { kUp, kDown, kWrap, kHold, kEnd };
  Walk walk = Walk::kUp;
  int hold_left = 3;
  auto walk_jump = [&](double delay) {
    double jump = 0.0;
    switch (walk) {
      case Walk::kUp:
        jump = std::min(16.0 + 48.0 * uni(rng), 700.0 - delay);
        if (delay + jump >= 700.0) walk = Walk::kDown;
        break;
      case Walk::kDown:
        jump = std::max(-16.0 - 48.0 * uni(rng), -700.0 - delay);
        if (delay + jump <= -700.0) walk = Walk::kWrap;
        break;
      case Walk::kWrap:
        jump = -1000.0 + uni(rng);
        if (delay + jump < -kDelayWrap / 2 - 300.0) walk = Walk::kHold;
        break;
      default:
        if (--hold_left == 0) walk = Walk::kEnd;
        break;
    }
    return std::ldexp(std::round(std::ldexp(jump, 24)), -24);
  };

  // After the walk, estimates and bins at the levels of 10 to 12 halving stages in the FFT
  // and of input 12 dB weaker, 1/8 to 1/128 of the walk's, with noise of about one LSB
  const double small_levels[] = {1.0 / 8, 1.0 / 32, 1.0 / 64, 1.0 / 128};
  const int small_count = static_cast<int>(sizeof(small_levels) / sizeof(small_levels[0]));
  int small_step = 0;
  double level = 1.0;

  int symbols = 0;
  for (int s = 0; s < max_symbols && small_step < small_count; s++) {
    symbols = s + 1;
    if (walk == Walk::kEnd) {
      level = small_levels[small_step++];
      for (Pilot& p : list) {
        p.est_re = clamp18(level * store[&p - &list[0]].est_re);
        p.est_im = clamp18(level * store[&p - &list[0]].est_im);
      }
    }
    double dphase = 0.07 + 0.01 * gauss(rng);
    double ddelay = 0.09 + 0.02 * gauss(rng);
    double jump = (s >= first_walk) ? walk_jump(true_delay) : 0.0;
    true_phase += dphase;
    true_delay += ddelay + jump;
    double pred_phase = (s == 6) ? 0.0 : 0.07;
    double pred_delay = (s == 6) ? 0.0 : 0.09 + jump;
    if (s == 0) {
      pred_phase = 0.0;
      pred_delay = 0.0;
    }
    bool no_store = (s == 4) || (s == first_walk + 5);
    if (s == 10) {
      for (Pilot& p : list) {
        p.est_re = clamp18(12.0 * p.est_re);
        p.est_im = clamp18(12.0 * p.est_im);
      }
    }
    if (s == first_walk) {
      for (Pilot& p : list) {
        p.est_re = store[&p - &list[0]].est_re;
        p.est_im = store[&p - &list[0]].est_im;
      }
    }
    for (Pilot& p : list) p.est_valid = no_store ? false : store[&p - &list[0]].est_valid;
    pilots = model_pilots();

    for (int k = 0; k < n; k++) {
      bin_re[k] = clamp18(4000 * level * gauss(rng));
      bin_im[k] = clamp18(4000 * level * gauss(rng));
    }
    for (const Pilot& p : pilots) {
      if (p.excluded) continue;
      double x = double(p.index - n / 2) / n;
      double theta = kTwoPi * (true_phase + true_delay * x);
      double sign = p.ref ? -1.0 : 1.0;
      double re = sign * (p.est_re * std::cos(theta) - p.est_im * std::sin(theta));
      double im = sign * (p.est_re * std::sin(theta) + p.est_im * std::cos(theta));
      double noise = (s == 8) ? 0.3 * std::hypot(p.est_re, p.est_im) : std::max(1.0, 40.0 * level);
      bin_re[p.index] = clamp18(re + noise * gauss(rng));
      bin_im[p.index] = clamp18(im + noise * gauss(rng));
    }

    uint32_t pred_phase_word = to_turn32(pred_phase);
    uint32_t pred_delay_word = to_q19(pred_delay);
    Fit expect = model_fit(pilots, bin_re, bin_im, n, model_phase + from_turn32(pred_phase_word),
                           model_delay + from_q19(pred_delay_word), started);

    top->i_pred_phase = pred_phase_word;
    top->i_pred_delay = pred_delay_word;
    top->i_symbol = 100 + s;
    solve_start_cycle = -1;
    solve_done_cycle = -1;
    solve_starts = 0;
    top->i_p1_start = 1;
    tick();
    top->i_p1_start = 0;
    int cycles = 0;
    while (!top->o_p1_done && cycles < 4000) {
      tick();
      cycles++;
    }
    if (!top->o_p1_done || !top->o_fit_valid) {
      std::printf("FAIL symbol %d: no fit after %d cycles\n", s, cycles);
      return 1;
    }

    double hw_phase = from_turn32(top->o_fit_phase);
    double hw_delay = from_q19(top->o_fit_delay);
    double phase_err = wrap_turn(hw_phase - expect.phase);
    double delay_err = wrap_samples(hw_delay - expect.delay);
    double quality_err = double(top->o_fit_quality) - expect.quality;
    bool delta_ok = static_cast<uint32_t>(top->o_fit_phase - hw_phase_prev) == top->o_fit_phase_delta &&
                    static_cast<uint32_t>(top->o_fit_delay - hw_delay_prev) == top->o_fit_delay_delta;

    // A failed fit follows the prediction from the hardware's own last result, so it
    // keeps the error bound of that result
    double tol_phase = expect.ok ? expect.bound_phase : carried_phase;
    double tol_delay = expect.ok ? expect.bound_delay : carried_delay;

    // The delay change against the model's, within the bounds of both fits
    double delta_err =
        wrap_samples(from_q19(top->o_fit_delay_delta) - (expect.delay - model_delay));
    bool delay_delta_ok = std::fabs(delta_err) <= tol_delay + carried_delay;

    // Solve schedule, on full solves and on those stopped by the pilot count
    bool enough_pilots = expect.weighted >= kMinPilots;
    long solve_latency = solve_done_cycle - solve_start_cycle;
    bool schedule_ok = true;
    if (expect.ok || !enough_pilots) {
      schedule_ok = (solve_starts == 1) && (solve_start_cycle >= 0) &&
                    (solve_latency == solve_cycles(enough_pilots));
      schedules_checked++;
    }

    // A bound that is not finite, from a pilot with a zero product, would pass anything
    bool bound_ok = std::isfinite(tol_phase) && std::isfinite(tol_delay);
    bool bad = (bool(top->o_fit_ok) != expect.ok) || !bound_ok ||
               !(std::fabs(phase_err) <= tol_phase) || !(std::fabs(delay_err) <= tol_delay) ||
               !delta_ok || !delay_delta_ok || top->o_fit_symbol != 100 + s ||
               (expect.ok && std::fabs(quality_err) > tol_quality) || !schedule_ok;
    std::printf("%s symbol %d: ok %d/%d phase %.6f (%.2e of %.2e) delay %.6f (%.2e of %.2e) "
                "change %.6f (%.2e) quality %u/%.0f, %d cycles, solve %ld/%d\n",
                bad ? "FAIL" : "pass", s, top->o_fit_ok, expect.ok, hw_phase, phase_err, tol_phase,
                hw_delay, delay_err, tol_delay, from_q19(top->o_fit_delay_delta), delta_err,
                top->o_fit_quality, expect.quality, cycles, solve_latency,
                solve_cycles(enough_pilots));
    failures += bad;
    hw_phase_prev = top->o_fit_phase;
    hw_delay_prev = top->o_fit_delay;
    model_phase = expect.phase;
    model_delay = expect.delay;
    started = started || expect.ok;
    carried_phase = started ? tol_phase : 0.0;
    carried_delay = started ? tol_delay : 0.0;
    tick();
  }

  top->final();
  delete top;
  if (walk != Walk::kEnd) {
    std::printf("FAIL: the walk did not finish in %d symbols\n", max_symbols);
    return 1;
  }
  if (schedules_checked < symbols / 2) {
    std::printf("FAIL: solve schedule checked on %d of %d symbols\n", schedules_checked, symbols);
    return 1;
  }
  if (failures) {
    std::printf("FAIL: %d of %d symbols\n", failures, symbols);
    return 1;
  }
  std::printf("PASS: pass-1 fit, %d symbols, %s\n", symbols, mode ? "8K" : "4K");
  return 0;
}
