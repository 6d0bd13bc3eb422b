// Carrier and timing loops in closed loop with a symbol-rate model of the NCO and resampler
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_loop.h"
#include "verilated.h"

namespace {

constexpr long kWatchdogCycles = 5'000'000;
constexpr int kSymbolCycles = 64;
constexpr int kLatency = 3;
// Timing noise of one fit, in samples
constexpr double kFitNoise = 0.002;
constexpr double kTwo31 = 2147483648.0;
constexpr double kTwo32 = 4294967296.0;
constexpr int64_t kStepNominal = 0x80000000LL;

// Symbols from a fit to the window end its correction lands on, as the build sets them
#ifdef TB_LOOP_APPLY_4K
constexpr int kApply4k = TB_LOOP_APPLY_4K;
constexpr int kApply8k = TB_LOOP_APPLY_8K;
#else
constexpr int kApply4k = 0;
constexpr int kApply8k = 0;
#endif
constexpr bool kLeadBuild = kApply4k > 0 || kApply8k > 0;

enum State { kSearch = 0, kCoarse = 1, kPilotLock = 2, kFill = 3, kTrack = 4 };

struct Gains {
  int car_kp;
  int car_ki;
  int tim_kp;
  int tim_ki;
};

struct Settings {
  bool mode_8k = true;
  int prefix = 1024;
  Gains acq = {364, 273, 9830, 9};
  Gains track = {182, 91, 13107, 14};
  int gear_count = 20;
  bool couple = false;
  int32_t couple_ratio = 0x15D867C4;
  int fit_threshold = 30000;
};

int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

int32_t wrap32(int64_t value) { return static_cast<int32_t>(static_cast<uint32_t>(value)); }

int64_t sat32(int64_t value) { return std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, value)); }

// Fit delays are Q13.19 samples wrapping at 8,192, the loop's timing words Q8.24 and the
// alignment totals Q12.20. The timing error is -delay less the landed alignment modulo
// 8,192 samples, saturated to the word. The drift and the jump wrap at 128 samples.
constexpr double kDelayScale = 524288.0;

int64_t timing_error(int32_t delay, int64_t landed) {
  const int64_t range = int64_t(1) << 37;
  int64_t wide = (-int64_t(delay) * 32 - landed * 16) % range;
  if (wide >= range / 2) wide -= range;
  if (wide < -range / 2) wide += range;
  return std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, wide));
}

int64_t drift_error(int32_t delay_delta, int64_t jump) {
  return wrap32(-int64_t(delay_delta) * 32 - jump * 16);
}

// One loop update from the tracking document, on the block's own previous outputs
struct LoopModel {
  static constexpr int64_t kPieceMax = 0xE00000;
  int64_t prop = 0;
  int64_t couple = 0;
  bool pulled = false;
  bool refined = false;
  int64_t pull_first = 0;
  int repull_hold = 0;
  bool remain_next = false;
  int quiet = 0;
  int64_t repull_amount = 0;
  int64_t repull_drift = 0;
  bool after_catch = false;
  bool average_next = false;
  int64_t remain_drift = 0;
  int64_t drift_sum = 0;
  int catch_symbol = 0;
  bool trim_next = false;
  int trim_from = 0;
  int64_t remain_half = 0;
  int64_t mix = 0;
  int repulls = 0;
  int trims = 0;
  int averages = 0;
  // Symbols from a fit to the window end its correction lands on (APPLY_4K, APPLY_8K)
  int lead = 0;

  struct Out {
    int64_t freq;
    int64_t step;
    int64_t adj;
  };

  Out update(const Settings& s, bool track, int64_t freq_prev, int64_t step_prev,
             int32_t phase_delta, int64_t drift, int64_t e_tim, bool single, int symbol) {
    const Gains& g = track ? s.track : s.acq;
    const int64_t e_car = phase_delta;
    const int64_t integral = freq_prev - prop + floor_shift(g.car_ki * e_car, 24);
    prop = floor_shift(g.car_kp * e_car, 24);
    Out out;
    out.freq = integral + prop;
    int64_t tim_int = step_prev - kStepNominal - couple;
    const int64_t length = (s.mode_8k ? 8192 : 4096) + s.prefix;
    const int64_t recip = (int64_t(1) << 32) / length;

    // In the tracking gear a drift beyond 1/16 sample per symbol catches up at once: the
    // step moves by the drift and the phase step takes out the error, the drift of the
    // windows before the landing and the half window the fit measures at. The next fit adds
    // the remainder, and with a lead of two or more the fit after it moves the step to the
    // mean of the two drifts. The fits after that up to the landing make no timing update,
    // and the first fit whose window follows the mean's landing trims the step by its own
    // drift, less the share of the mean's change that the half window before the landing
    // ran without. The trim places the windows the same way, the fits up to its own landing
    // are quiet again, and no catch-up follows for eight fits. The pull-in and its
    // refinement place the windows the same way. A drift over several symbols, after one
    // without a pass, never catches up.
    auto clamp_adj = [](int64_t error) {
      return std::max(-kPieceMax, std::min(kPieceMax, error)) * 128;
    };
    const int64_t half = floor_shift(drift * recip, s.mode_8k ? 20 : 21);
    out.adj = floor_shift(g.tim_kp * e_tim, 9);
    if (repull_hold > 0) repull_hold--;
    const bool over = track && single && repull_hold == 0 && !remain_next && !average_next &&
                      !trim_next && quiet == 0 && std::llabs(drift) > (int64_t(1) << 20);
    const bool trim_due = trim_next && quiet == 0 && symbol >= trim_from;
    if (trim_due) trim_next = false;
    if (over || (!track && !pulled)) {
      repull_amount = floor_shift(drift * recip, 25);
      repull_drift = drift;
      tim_int += repull_amount;
      out.adj = clamp_adj(e_tim + lead * drift + half);
      remain_next = true;
      after_catch = over;
      catch_symbol = symbol;
      if (over) {
        repull_hold = 8;
        repulls++;
      }
    } else if (remain_next && after_catch && !single) {
      // The catch-up's remainder over several symbols: a quiet fit
      out.adj = 0;
      remain_next = false;
      quiet = std::max(lead - 1, 0);
    } else if (remain_next) {
      const int64_t amount = floor_shift(drift * recip, 25);
      tim_int += amount - repull_amount;
      out.adj = clamp_adj(e_tim - repull_drift + lead * drift + half);
      remain_next = false;
      if (after_catch && lead >= 2) {
        average_next = true;
        repull_amount = amount;
        remain_drift = drift;
        remain_half = half;
        drift_sum = repull_drift + drift;
      } else {
        quiet = std::max(lead - 1, 0);
      }
    } else if (average_next && (!single || symbol > catch_symbol + lead)) {
      // The mean over several symbols, or with windows after the catch-up's landing
      out.adj = 0;
      average_next = false;
      quiet = lead - 2;
    } else if (average_next) {
      const int64_t mean = floor_shift(remain_drift + drift, 1);
      const int64_t mean_half = floor_shift(mean * recip, s.mode_8k ? 20 : 21);
      tim_int += floor_shift(mean * recip, 25) - repull_amount;
      out.adj = clamp_adj(e_tim - drift_sum + lead * mean + mean_half);
      mix = mean_half - remain_half;
      average_next = false;
      quiet = lead - 2;
      averages++;
      trim_next = true;
      trim_from = symbol + lead + 1;
    } else if (trim_due && single) {
      // The half window before the mean's landing ran at the remainder's step. The step
      // change is seven eighths of the rate restart's limit at most.
      const int64_t trim_drift = drift - mix;
      const int64_t trim_max = s.mode_8k ? 448 : 896;
      tim_int += std::max(-trim_max, std::min(trim_max, floor_shift(trim_drift * recip, 25)));
      out.adj = clamp_adj(e_tim + lead * trim_drift +
                          floor_shift(trim_drift * recip, s.mode_8k ? 20 : 21));
      quiet = lead;
      trims++;
    } else if (quiet > 0) {
      out.adj = 0;
      quiet--;
    } else if ((!pulled || track) && repull_hold == 0) {
      tim_int += floor_shift(g.tim_ki * e_tim, 16);
    }
    couple = s.couple ? floor_shift(out.freq * int64_t(s.couple_ratio), 31) : 0;
    out.step = kStepNominal + tim_int + couple;

    // Pull-in on the first usable fit: the step becomes nominal less the measured drift
    // per output sample. The second usable fit sets it to the mean of the two.
    if (!track && !pulled) {
      pull_first = floor_shift(drift * recip, 25);
      out.step = kStepNominal + pull_first;
      pulled = true;
    } else if (!track && !refined) {
      out.step = kStepNominal + floor_shift(pull_first, 1) + floor_shift(floor_shift(drift * recip, 25), 1);
      refined = true;
    }
    return out;
  }

  void reset() {
    const int keep = lead;
    *this = LoopModel();
    lead = keep;
  }
};

class Bench {
 public:
  Bench(const Settings& s, uint64_t seed) : s_(s), rng_(seed), ctx_(new VerilatedContext),
        dut_(new Vtb_loop(ctx_.get())) {
    dut_->i_clk = 0;
    dut_->i_rst_n = 0;
    dut_->i_state = kSearch;
    // Every cycle is a window end unless a case drives the windows itself
    dut_->i_window_end = 1;
    dut_->i_window_symbol = 0;
    lead_ = s_.mode_8k ? kApply8k : kApply4k;
    model_.lead = lead_;
    apply_settings();
    for (int i = 0; i < 6; i++) tick();
    dut_->i_rst_n = 1;
    for (int i = 0; i < 4; i++) tick();
  }

  ~Bench() { dut_->final(); }

  void apply_settings() {
    dut_->i_car_kp_acq = s_.acq.car_kp;
    dut_->i_car_ki_acq = s_.acq.car_ki;
    dut_->i_tim_kp_acq = s_.acq.tim_kp;
    dut_->i_tim_ki_acq = s_.acq.tim_ki;
    dut_->i_car_kp_track = s_.track.car_kp;
    dut_->i_car_ki_track = s_.track.car_ki;
    dut_->i_tim_kp_track = s_.track.tim_kp;
    dut_->i_tim_ki_track = s_.track.tim_ki;
    dut_->i_gear_count = s_.gear_count;
    dut_->i_couple = s_.couple;
    dut_->i_couple_ratio = static_cast<uint32_t>(s_.couple_ratio);
    dut_->i_fit_threshold = s_.fit_threshold;
  }

  void tick() {
    dut_->i_clk = 1;
    dut_->eval();
    if (dut_->o_nco_step) nco_steps_++;
    if (dut_->o_res_adj_valid) {
      adj_pulses_++;
      last_adj_ = int32_t(dut_->o_res_adj);
      pulses_.push_back({cycles_, last_adj_, false});
    }
    if (dut_->o_res_skip_valid) {
      const int64_t skip = int64_t(int32_t(uint32_t(dut_->o_res_skip) << 19) >> 19);
      pulses_.push_back({cycles_, skip, true});
    }
    if (dut_->o_nco_adj_valid) nco_pulses_.push_back({cycles_, int32_t(dut_->o_nco_adj), false});
    if (dut_->i_res_valid) outputs_.push_back(cycles_);
    dut_->i_clk = 0;
    dut_->eval();
    cycles_++;
  }

  // A resampler adjustment (Q2.30 input samples) or a skip (whole input samples)
  struct Pulse {
    long cycle;
    int64_t value;
    bool skip;
  };

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void set_state(int state) {
    dut_->i_state = state;
    if (state == kSearch) model_.reset();
    if (state != kFill && state != kTrack) {
      model_.pulled = false;
      model_.refined = false;
      model_.repull_hold = 0;
      model_.remain_next = false;
      model_.average_next = false;
      model_.trim_next = false;
      model_.quiet = 0;
      history_.clear();
      pending_.clear();
    }
  }

  int64_t freq() const { return int32_t(dut_->o_nco_freq); }
  int64_t step() const { return uint32_t(dut_->o_res_step); }
  // Loop state ahead of the queue, the same as the outputs without a lead
  int64_t loop_freq() const { return int32_t(dut_->o_loop_freq); }
  int64_t loop_step() const { return uint32_t(dut_->o_loop_step); }
  int64_t loop_adj() const { return int32_t(dut_->o_loop_adj); }

  // Acquisition result: the loop takes the fractional offset and restarts its state
  void acq_found(bool mode_8k, int angle) {
    dut_->i_acq_found = 1;
    dut_->i_acq_mode = mode_8k;
    dut_->i_acq_cfo_angle = angle & 0xFFFF;
    dut_->i_acq_prefix = s_.prefix;
    tick();
    dut_->i_acq_found = 0;
    model_.reset();
    history_.clear();
    pending_.clear();
  }

  void int_corr(int d) {
    dut_->i_int_corr_valid = 1;
    dut_->i_int_corr = d & 0x1F;
    tick();
    dut_->i_int_corr_valid = 0;
  }

  // One fit; returns false on a mismatch against the model
  bool fit(bool ok, int quality, int32_t phase_delta, int32_t delay_delta, int32_t phase,
           int32_t delay, bool use_track_gains, bool expect_update) {
    const int64_t freq_prev = loop_freq();
    const int64_t step_prev = loop_step();
    const int64_t out_freq_prev = freq();
    const int64_t out_step_prev = step();
    const long adj_before = adj_pulses_;
    const uint32_t pred_phase_prev = dut_->o_pred_phase;
    dut_->i_fit_valid = 1;
    dut_->i_fit_ok = ok;
    dut_->i_fit_quality = quality;
    dut_->i_fit_phase_delta = static_cast<uint32_t>(phase_delta);
    dut_->i_fit_delay_delta = static_cast<uint32_t>(delay_delta);
    dut_->i_fit_phase = static_cast<uint32_t>(phase);
    dut_->i_fit_delay = static_cast<uint32_t>(delay);
    // Symbols count up, and the free-running window ends follow the fitted symbol
    const int symbol = next_symbol_;
    dut_->i_fit_symbol = symbol;
    dut_->i_window_symbol = symbol;
    const bool locked_now = dut_->i_state == kFill || dut_->i_state == kTrack;
    const bool single = locked_now && last_symbol_ >= 0 && next_symbol_ == last_symbol_ + 1;
    last_symbol_ = locked_now ? next_symbol_ : -1;
    next_symbol_++;
    tick();
    dut_->i_fit_valid = 0;
    idle(kSymbolCycles);
    if (cycles_ > kWatchdogCycles) return fail("cycle watchdog");

    const bool locked = dut_->i_state == kFill || dut_->i_state == kTrack;
    const uint32_t want_pred = ok && locked ? uint32_t(phase_delta) : (locked ? pred_phase_prev : 0);
    if (dut_->o_pred_phase != want_pred) return fail("prediction not the last ok phase_delta");
    char why[200];
    long adj_expected = adj_before;
    if (!check_landing(symbol, out_freq_prev, out_step_prev, adj_before, adj_expected)) return false;
    if (lead_ == 0 && (freq() != loop_freq() || step() != loop_step())) {
      return fail("outputs differ from the loop state without a lead");
    }
    if (!expect_update) {
      if (loop_freq() != freq_prev || loop_step() != step_prev || adj_pulses_ != adj_expected) {
        return fail("loop updated on a fit it must skip");
      }
      return true;
    }

    // Corrections in flight and the phase step landed on this window, from the last four
    // updates as the loop keeps them
    int64_t e_car = phase_delta;
    int64_t e_tim = timing_error(delay, 0);
    int64_t drift = drift_error(delay_delta, 0);
    if (lead_ > 0) {
      const int64_t length = (s_.mode_8k ? 8192 : 4096) + s_.prefix;
      int64_t comp_freq = 0, comp_adj = 0, landed = 0;
      for (const Kept& kept : history_) {
        if (kept.target >= symbol) {
          comp_freq = sat32(comp_freq + kept.freq_change);
          comp_adj = sat32(comp_adj + kept.adj);
        }
        if (kept.target + 1 == symbol) landed = kept.adj >> 7;
      }
      e_car = wrap32(e_car - wrap32(comp_freq * length));
      e_tim = sat32(e_tim - (comp_adj >> 7));
      drift = sat32(drift + landed);
    }
    const LoopModel::Out want =
        model_.update(s_, use_track_gains, freq_prev, step_prev, int32_t(e_car), drift, e_tim, single, symbol);
    if (std::llabs(loop_freq() - want.freq) > 2) {
      std::snprintf(why, sizeof why, "frequency %lld, model %lld", (long long)loop_freq(),
                    (long long)want.freq);
      return fail(why);
    }
    const int64_t adj = lead_ > 0 ? loop_adj() : last_adj_;
    const long adj_want = lead_ > 0 ? adj_expected : adj_before + 1;
    if (adj_pulses_ != adj_want || std::llabs(adj - want.adj) > 1) {
      std::snprintf(why, sizeof why, "phase step %lld (%ld pulses), model %lld", (long long)adj,
                    adj_pulses_ - adj_before, (long long)want.adj);
      return fail(why);
    }
    model_step_ = want.step;
    if (std::llabs(loop_step() - want.step) > 3) {
      std::snprintf(why, sizeof why, "step %lld, model %lld", (long long)loop_step(),
                    (long long)want.step);
      return fail(why);
    }
    if (lead_ > 0) {
      if (history_.size() == 4) history_.pop_front();
      history_.push_back({symbol + lead_, wrap32(loop_freq() - freq_prev), loop_adj()});
      pending_.push_back({symbol + lead_, loop_freq(), loop_step(), loop_adj()});
    }
    return true;
  }

  // With a lead, the update queued D fits ago lands at this symbol's window end, and
  // nothing else changes the outputs
  bool check_landing(int symbol, int64_t freq_prev, int64_t step_prev, long adj_before, long& adj_expected) {
    if (lead_ == 0) return true;
    if (!pending_.empty() && pending_.front().target == symbol) {
      const Queued due = pending_.front();
      pending_.pop_front();
      adj_expected++;
      if (freq() != due.freq || step() != due.step || adj_pulses_ != adj_expected || last_adj_ != due.adj) {
        char why[200];
        std::snprintf(why, sizeof why, "landing at symbol %d: frequency %lld, step %lld, phase step %lld "
                      "(%ld pulses), queued %lld, %lld, %lld", symbol, (long long)freq(), (long long)step(),
                      (long long)last_adj_, adj_pulses_ - adj_before, (long long)due.freq,
                      (long long)due.step, (long long)due.adj);
        return fail(why);
      }
    } else if (freq() != freq_prev || step() != step_prev || adj_pulses_ != adj_before) {
      return fail("outputs changed at a window end with no landing due");
    }
    return true;
  }

  // A symbol without a pass: its window ends, and no fit arrives
  bool window_only() {
    const int symbol = next_symbol_;
    const int64_t freq_prev = freq();
    const int64_t step_prev = step();
    const long adj_before = adj_pulses_;
    dut_->i_window_symbol = symbol;
    next_symbol_++;
    tick();
    idle(kSymbolCycles);
    long adj_expected = adj_before;
    return check_landing(symbol, freq_prev, step_prev, adj_before, adj_expected);
  }

  bool fail(const std::string& why) {
    if (failure_.empty()) failure_ = why;
    return false;
  }

  const std::string& failure() const { return failure_; }
  Vtb_loop& dut() { return *dut_; }
  long cycles() const { return cycles_; }
  std::vector<Pulse>& pulses() { return pulses_; }
  std::vector<Pulse>& nco_pulses() { return nco_pulses_; }
  std::vector<long>& outputs() { return outputs_; }
  long nco_steps() const { return nco_steps_; }
  long adj_pulses() const { return adj_pulses_; }
  int64_t last_adj() const { return last_adj_; }
  bool gear() const { return dut_->o_gear; }
  int repulls() const { return model_.repulls; }
  int averages() const { return model_.averages; }
  int trims() const { return model_.trims; }
  int lead() const { return lead_; }
  int64_t model_step() const { return model_step_; }
  Settings& settings() { return s_; }
  std::mt19937_64& rng() { return rng_; }

 private:
  Settings s_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_loop> dut_;
  LoopModel model_;
  std::string failure_;
  long cycles_ = 0;
  int next_symbol_ = 0;
  int last_symbol_ = -1;
  long nco_steps_ = 0;
  long adj_pulses_ = 0;
  int64_t last_adj_ = 0;
  int64_t model_step_ = kStepNominal;
  int lead_ = 0;
  // Updates kept for the in-flight compensation, and those still queued
  struct Kept {
    int target;
    int64_t freq_change;
    int64_t adj;
  };
  struct Queued {
    int target;
    int64_t freq;
    int64_t step;
    int64_t adj;
  };
  std::deque<Kept> history_;
  std::deque<Queued> pending_;
  std::vector<Pulse> pulses_;
  std::vector<Pulse> nco_pulses_;
  std::vector<long> outputs_;
};

uint64_t seed_of(const std::string& name) {
  uint64_t h = 1469598103934665603ULL;
  for (char c : name) h = (h ^ uint8_t(c)) * 1099511628211ULL;
  return h;
}

bool report(const std::string& name, bool pass, const std::string& why) {
  if (pass) {
    std::printf("PASS %s\n", name.c_str());
  } else {
    std::printf("FAIL %s: %s\n", name.c_str(), why.c_str());
  }
  return pass;
}

// Frequency words from the acquisition and from integer corrections
bool test_steps(const std::string& name) {
  Settings s;
  Bench bench(s, seed_of(name));
  std::uniform_int_distribution<int> angle(-32768, 32767);
  for (int trial = 0; trial < 40; trial++) {
    const bool mode_8k = trial & 1;
    const int n = mode_8k ? 8192 : 4096;
    const int a = trial < 2 ? (trial ? -32768 : 32767) : angle(bench.rng());
    bench.set_state(kSearch);
    bench.idle(3);
    const long steps = bench.nco_steps();
    bench.acq_found(mode_8k, a);
    bench.idle(3);
    const int64_t want = int64_t(a) * 65536 / n;
    if (bench.freq() != want) {
      return report(name, false, "acquisition frequency " + std::to_string(bench.freq()) +
                                     " for angle " + std::to_string(a) + ", expected " +
                                     std::to_string(want));
    }
    if (bench.step() != kStepNominal) return report(name, false, "step not nominal after acquisition");
    if (bench.nco_steps() != steps + 1) return report(name, false, "no single o_nco_step on acquisition");
    bench.set_state(kCoarse);
    std::uniform_int_distribution<int> offset(-8, 8);
    for (int c = 0; c < 2; c++) {
      int d = offset(bench.rng());
      if (d == 0) d = c ? -8 : 8;
      const int64_t before = bench.freq();
      const long steps_before = bench.nco_steps();
      bench.int_corr(d);
      bench.idle(3);
      const int64_t delta = bench.freq() - before;
      if (delta != int64_t(d) * (int64_t(1) << 32) / n) {
        return report(name, false, "correction " + std::to_string(d) + " moved the frequency by " +
                                       std::to_string(delta));
      }
      if (bench.nco_steps() != steps_before + 1) {
        return report(name, false, "no single o_nco_step on a correction");
      }
    }
  }
  return report(name, true, "");
}

// Estimator restarts from rate corrections. A landing that moves the step by 2^10 (4K) or
// 2^9 (8K) or more restarts from the first window after it. The step before the first
// landing is the nominal step that the loop holds at lock.
struct RateRestart {
  int64_t limit;
  int64_t last = kStepNominal;
  int restarts = 0;

  explicit RateRestart(bool mode_8k) : limit(mode_8k ? 512 : 1024) {}

  bool land(int64_t step) {
    const bool large = std::llabs(step - last) >= limit;
    last = step;
    if (large) restarts++;
    return large;
  }
};

// Symbol-rate plant: clock offset, carrier offset, and the loop outputs applied kLatency
// symbols after the symbol they were measured on, or on the next symbol when the loop's own
// queue holds them for its lead
struct Plant {
  double ppm = 10.0;
  // A clock step inside the drift of one fit: that fit's windows drift by the share of the
  // symbol at the new offset
  int step_symbol = -1;
  double step_share = 1.0;
  double ppm_before = 0.0;
  // A symbol without a pass, whose window still ends, and symbols whose fits are all usable
  int cut_symbol = -1;
  int sure_from = -1;
  int sure_to = -1;
  double carrier = 0.0;
  double tau = 0.0;
  double phase = 0.0;
  double tau_ref = 0.0;
  double phase_ref = 0.0;
  double last_delay = 0.0;
  double last_phase = 0.0;
  std::deque<double> freq_queue;
  std::deque<double> step_queue;
  std::deque<double> adj_queue;
};

struct Trace {
  double tau_peak = 0.0;
  double tau_end = 0.0;
  double carrier_end = 0.0;
  double tau_rms_end = 0.0;
  std::vector<double> step_error_ppm;
};

// Locked run: acquisition, one correction, lock, then fits every symbol
bool closed_loop(const std::string& name, Bench& bench, Plant& plant, int symbols,
                 const std::function<void(int, Plant&)>& event, Trace& trace,
                 double acq_error_subcarriers) {
  const Settings& s = bench.settings();
  const int n = s.mode_8k ? 8192 : 4096;
  const double length = n + s.prefix;
  std::normal_distribution<double> noise(0.0, 1.0);

  // Acquisition reads the fractional offset with an error, and then one integer correction
  const double sub = plant.carrier * n;
  const double frac = sub - std::round(sub) + acq_error_subcarriers;
  const int angle = static_cast<int>(std::lround(frac * 65536.0));
  bench.set_state(kSearch);
  bench.idle(4);
  bench.acq_found(s.mode_8k, angle);
  bench.set_state(kCoarse);
  bench.idle(10);
  const int integer = static_cast<int>(std::round(sub));
  if (integer != 0) bench.int_corr(std::max(-8, std::min(8, integer)));
  bench.set_state(kPilotLock);
  bench.idle(10);

  // Without a lead the loop applies every correction at once and the plant holds it back,
  // and with one the loop's own queue does
  const int latency = bench.lead() > 0 ? 1 : kLatency;
  for (int i = 0; i < latency; i++) {
    plant.freq_queue.push_back(bench.freq() / kTwo32);
    plant.step_queue.push_back(double(bench.step()));
    plant.adj_queue.push_back(0.0);
  }

  bench.set_state(kFill);
  int fits = 0;
  double sq_sum = 0.0;
  int sq_count = 0;
  std::uniform_int_distribution<int> percent(0, 99);
  for (int m = 0; m < symbols; m++) {
    event(m, plant);
    if (m == 8) bench.set_state(kTrack);

    // Plant: this symbol's window uses the outputs from the latency before
    const double freq = plant.freq_queue.front();
    const double step = plant.step_queue.front();
    const double adj = plant.adj_queue.front();
    plant.freq_queue.pop_front();
    plant.step_queue.pop_front();
    plant.adj_queue.pop_front();
    // The first fit is measured against the store of the symbol before, whose own fit
    // found an empty store, so it already carries one symbol's drift
    const double ideal = kTwo31 * (1.0 + plant.ppm * 1e-6);
    const double share = m == plant.step_symbol ? plant.step_share : 1.0;
    const double drift_ideal = kTwo31 * (1.0 + (share * plant.ppm + (1.0 - share) * plant.ppm_before) * 1e-6);
    if (m == 0) {
      plant.tau_ref = plant.tau;
      plant.phase_ref = plant.phase;
    }
    plant.tau -= (step - drift_ideal) / kTwo31 * length + adj / kTwo31;
    plant.phase += (plant.carrier - freq) * length;
    const double delay = -(plant.tau - plant.tau_ref) + kFitNoise * noise(bench.rng());
    const double phase = plant.phase - plant.phase_ref + 0.0005 * noise(bench.rng());
    const double phase_delta = phase - plant.last_phase;
    const double delay_delta = delay - plant.last_delay;
    const long adj_count = bench.adj_pulses();
    if (m == plant.cut_symbol) {
      if (!bench.window_only()) return report(name, false, "symbol " + std::to_string(m) + ": " + bench.failure());
      plant.freq_queue.push_back(bench.freq() / kTwo32);
      plant.step_queue.push_back(double(bench.step()));
      plant.adj_queue.push_back(bench.adj_pulses() != adj_count ? double(bench.last_adj()) : 0.0);
      trace.step_error_ppm.push_back((double(bench.step()) - ideal) / kTwo31 * 1e6);
      continue;
    }
    plant.last_phase = phase;
    plant.last_delay = delay;

    // An occasional failed fit, which the loops skip
    const bool sure = m >= plant.sure_from && m <= plant.sure_to;
    const bool ok = m < 3 || percent(bench.rng()) >= 5 || sure;
    const bool low = ok && percent(bench.rng()) < 3 && !sure;
    const int quality = low ? s.fit_threshold - 1 : 60000;
    const bool track_gains = fits >= s.gear_count;
    const int32_t phase_word = wrap32(std::llround((phase - std::round(phase)) * kTwo32));
    const int32_t delta_word = wrap32(std::llround((phase_delta - std::round(phase_delta)) * kTwo32));
    if (!bench.fit(ok, quality, delta_word, wrap32(std::llround(delay_delta * kDelayScale)),
                   phase_word, wrap32(std::llround(delay * kDelayScale)), track_gains,
                   ok && !low)) {
      return report(name, false, "symbol " + std::to_string(m) + ": " + bench.failure());
    }
    fits++;
    if (bench.gear() != (fits >= s.gear_count && fits > 0) && m > 0) {
      return report(name, false, "gear " + std::to_string(bench.gear()) + " after " +
                                     std::to_string(fits) + " fits");
    }
    plant.freq_queue.push_back(bench.freq() / kTwo32);
    plant.step_queue.push_back(double(bench.step()));
    plant.adj_queue.push_back(bench.adj_pulses() != adj_count ? double(bench.last_adj()) : 0.0);

    trace.step_error_ppm.push_back((double(bench.step()) - ideal) / kTwo31 * 1e6);

    const double tau_error = plant.tau - plant.tau_ref;
    trace.tau_peak = std::max(trace.tau_peak, std::fabs(tau_error));
    trace.tau_end = std::fabs(tau_error);
    trace.carrier_end = std::fabs(plant.carrier - freq) * length;
    if (m >= symbols - 100) {
      sq_sum += tau_error * tau_error;
      sq_count++;
    }
  }
  trace.tau_rms_end = std::sqrt(sq_sum / std::max(sq_count, 1));
  return true;
}

bool test_track(const std::string& name, bool couple, double ppm, double carrier_subcarriers,
                bool reverse) {
  Settings s;
  s.couple = couple;
  Bench bench(s, seed_of(name));
  Plant plant;
  const int n = s.mode_8k ? 8192 : 4096;
  plant.ppm = ppm;
  plant.carrier = carrier_subcarriers / n;
  if (couple) {
    // One crystal: the carrier offset follows the clock offset through the ratio
    plant.carrier = ppm * 1e-6 / (s.couple_ratio / 1073741824.0);
  }
  Trace trace;
  double peak_after_step = 0.0;
  const int symbols = reverse ? 400 : 300;
  auto event = [&](int m, Plant& p) {
    if (reverse && m == 200) {
      p.ppm = -p.ppm;
    }
    if (reverse && m > 200) {
      peak_after_step = std::max(peak_after_step, std::fabs(p.tau - p.tau_ref));
    }
  };
  if (!closed_loop(name, bench, plant, symbols, event, trace, 0.01)) return false;
  std::printf("  %s: peak timing %.3f, after step %.3f, final %.4f, rms %.4f sample, carrier %.5f turn, %d re-pulls\n",
              name.c_str(), trace.tau_peak, peak_after_step, trace.tau_end, trace.tau_rms_end,
              trace.carrier_end, bench.repulls());
  // The clock step is met by exactly one re-pull, and steady tracking never re-pulls
  if (bench.repulls() != (reverse ? 1 : 0)) return report(name, false, "re-pulls do not follow the clock steps");
  if (trace.tau_rms_end > 0.02) return report(name, false, "timing error did not settle");
  if (trace.carrier_end > 0.002) return report(name, false, "carrier error did not settle");
  if (trace.tau_peak > 1.0) return report(name, false, "timing error over one sample");
  if (couple) {
    // The coupled term carries the clock offset and leaves the integral near zero
    const int64_t coupled = (bench.freq() * int64_t(s.couple_ratio)) >> 31;
    const double integral = double(bench.step() - kStepNominal - coupled);
    const double needed = kTwo31 * ppm * 1e-6;
    std::printf("  %s: coupled term %lld, integral %.0f, offset needs %.0f\n", name.c_str(),
                (long long)coupled, integral, needed);
    if (std::fabs(integral) > 0.1 * std::fabs(needed)) {
      return report(name, false, "coupled term does not carry the clock offset");
    }
  }
  return report(name, true, "");
}

// Clock step with the receiver's leads: the catch-up, its remainder and the mean of two
// drifts against the model, fit by fit, through the correction queue and the in-flight
// compensation. The step falls inside the drift of one fit, which sees the given share of
// it. Once the mean has landed and while the integral holds, the step must be within three
// standard deviations of the mean's noise of the plant's clock, and every mean must be
// followed by a trim, which the model checks like every other update. A symbol without a pass
// where the mean's fit would be leaves the remainder's step, within the noise of one drift.
// One where the remainder's fit would be leaves the rest to a second catch-up after the
// hold, which is then checked the same way.
// Every fit from the step to three symbols past the checked one is usable, so that the
// sequence falls on the fits the case names.
bool test_catch(const std::string& name, bool mode_8k, int prefix, double ppm, double share, int cut = -1,
                int catches = 1, int settle = 7) {
  constexpr int kStepAt = 200;
  Settings s;
  s.mode_8k = mode_8k;
  s.prefix = prefix;
  Bench bench(s, seed_of(name));
  if (bench.lead() < 2) return report(name, false, "the build has no lead of two or more");
  Plant plant;
  plant.ppm = ppm;
  plant.carrier = 0.3 / (mode_8k ? 8192 : 4096);
  Trace trace;
  auto event = [&](int m, Plant& p) {
    if (m == kStepAt) {
      p.ppm_before = p.ppm;
      p.ppm = -p.ppm;
      p.step_symbol = m;
      p.step_share = share;
      p.sure_from = m;
      p.sure_to = m + settle + 3;
      if (cut >= 0) p.cut_symbol = m + cut;
    }
  };
  if (!closed_loop(name, bench, plant, 400, event, trace, 0.01)) return false;
  const double length = (mode_8k ? 8192 : 4096) + prefix;
  const int means = cut == 2 ? 0 : 1;
  const double bound = 3.0 * kFitNoise * std::sqrt(2.0) / (means ? 2.0 : 1.0) / length * 1e6;
  const double settled = trace.step_error_ppm[kStepAt + settle];
  std::printf("  %s: lead %d, step error %.3f ppm %d symbols after the step (bound %.3f), final timing %.4f, rms %.4f "
              "sample, %d catch-ups, %d means, %d trims\n",
              name.c_str(), bench.lead(), settled, settle, bound, trace.tau_end, trace.tau_rms_end, bench.repulls(),
              bench.averages(), bench.trims());
  if (bench.repulls() != catches || bench.averages() != means) {
    return report(name, false, "the clock step must be met by " + std::to_string(catches) + " catch-ups and " +
                                   std::to_string(means) + " means");
  }
  if (bench.trims() != means) return report(name, false, "every mean must be followed by a trim");
  if (std::fabs(settled) > bound) return report(name, false, "step not within the mean's noise of the clock");
  if (trace.tau_rms_end > 0.02) return report(name, false, "timing error did not settle");
  if (trace.tau_peak > 1.0) return report(name, false, "timing error over one sample");
  return report(name, true, "");
}

// Estimator restarts in every gear: a 20 ppm clock step in TRACK restarts from the first
// window after the catch-up lands, and steady tracking never restarts
bool test_rate_restart(const std::string& name, bool mode_8k, int prefix) {
  constexpr int kStepAt = 200;
  constexpr int kSteadyFrom = 60;
  Settings s;
  s.mode_8k = mode_8k;
  s.prefix = prefix;
  Bench bench(s, seed_of(name));
  Vtb_loop& d = bench.dut();
  Plant plant;
  plant.ppm = 10.0;
  plant.carrier = 0.3 / (mode_8k ? 8192 : 4096);
  Trace trace;
  RateRestart rate(mode_8k);
  int restart = 0;
  int steady_restarts = 0;
  int step_restart = -1;
  long last_updates = 0;
  std::string error;
  auto event = [&](int m, Plant& p) {
    if (m == kStepAt) p.ppm = -p.ppm;
    if (m == 0 || !error.empty()) return;

    // Fit m - 1 has landed by now, as the bench's windows end every cycle
    if (bench.adj_pulses() != last_updates && rate.land(bench.model_step())) {
      restart = m;
      if (m >= kSteadyFrom && m <= kStepAt) steady_restarts++;
      if (m > kStepAt && step_restart < 0) step_restart = m;
    }
    last_updates = bench.adj_pulses();
    if (!d.o_restart_valid || d.o_restart_symbol != restart) {
      error = "symbol " + std::to_string(m) + ": restart " + std::to_string(d.o_restart_valid) +
              " at " + std::to_string(d.o_restart_symbol) + ", model " + std::to_string(restart);
    }
  };
  if (!closed_loop(name, bench, plant, 300, event, trace, 0.01)) return false;
  std::printf("  %s: %d rate restarts, last at symbol %d, first after the step at %d, %d in steady tracking\n",
              name.c_str(), rate.restarts, restart, step_restart, steady_restarts);
  if (!error.empty()) return report(name, false, error);
  if (steady_restarts != 0) return report(name, false, "steady tracking restarted the estimator");
  if (step_restart < 0 || step_restart > kStepAt + 3) {
    return report(name, false, "no restart within three symbols of the clock step");
  }
  return report(name, true, "");
}

// Pull-in from the first measured drifts: from the update of the second ok fit on, which
// refines the pull of the first, the step must be within 0.5 ppm of the plant's clock
bool test_pull(const std::string& name, bool mode_8k, int prefix, double ppm) {
  constexpr int kPullFits = 1;
  constexpr double kPullPpm = 0.5;
  Settings s;
  s.mode_8k = mode_8k;
  s.prefix = prefix;
  Bench bench(s, seed_of(name));
  Plant plant;
  plant.ppm = ppm;
  plant.carrier = 0.2 / (mode_8k ? 8192 : 4096);
  Trace trace;
  if (!closed_loop(name, bench, plant, 60, [](int, Plant&) {}, trace, 0.01)) return false;
  double worst = 0.0;
  for (size_t f = kPullFits; f < trace.step_error_ppm.size(); f++) {
    worst = std::max(worst, std::fabs(trace.step_error_ppm[f]));
  }
  std::printf("  %s: step error %.2f ppm at the first ok fit, %.3f ppm worst from fit %d on\n",
              name.c_str(), trace.step_error_ppm[0], worst, kPullFits);
  if (worst > kPullPpm) return report(name, false, "step not pulled in to the clock offset");
  return report(name, true, "");
}

// Gear shift after gear_count fits, and no update outside fill and track
bool test_gear(const std::string& name) {
  Settings s;
  s.gear_count = 5;
  s.track = {1000, 600, 20000, 40};
  Bench bench(s, seed_of(name));
  bench.set_state(kSearch);
  bench.idle(3);
  bench.acq_found(true, 1234);
  bench.set_state(kPilotLock);
  bench.idle(3);
  if (!bench.fit(true, 60000, 1 << 24, 0, 0, 1 << 20, false, false)) {
    return report(name, false, "before lock: " + bench.failure());
  }
  bench.set_state(kFill);
  std::uniform_int_distribution<int> small(-(1 << 26), 1 << 26);
  for (int f = 0; f < 9; f++) {
    if (bench.gear() != (f >= s.gear_count)) {
      return report(name, false, "gear " + std::to_string(bench.gear()) + " after " +
                                     std::to_string(f) + " fits");
    }
    if (!bench.fit(true, 60000, small(bench.rng()), 0, 0, small(bench.rng()) >> 9,
                   f >= s.gear_count, true)) {
      return report(name, false, "fit " + std::to_string(f) + ": " + bench.failure());
    }
  }
  bench.set_state(kSearch);
  bench.idle(3);
  if (bench.freq() != 0 || bench.step() != kStepNominal || bench.gear()) {
    return report(name, false, "search did not return the loops to nominal");
  }
  return report(name, true, "");
}

// Window alignment as the tracking document gives it: what a measurement issues, which
// window end it lands on, and the skip and piece the resampler receives. Offsets, steps and
// totals are Q12.20 samples. A late step is at most L/2 - 32 samples, and an early one is
// issued whole up to 2,047 samples.
struct AlignModel {
  static constexpr int64_t kDead = int64_t(1) << 12;
  static constexpr int64_t kFull = int64_t(1) << 20;
  static constexpr int64_t kEarlyMax = int64_t(2047) << 20;
  int64_t late_max = 0;
  int delay_symbols = 0;
  int64_t issued = 0;
  int last_target = -1;
  int64_t margin = kFull;
  int64_t early_margin = kFull;
  std::map<int, int64_t> by_target;
  std::map<int, int64_t> remain_by_target;

  static int64_t late_limit(int prefix) { return (int64_t(prefix) << 19) - (int64_t(32) << 20); }

  // Window ends with a step of a sample or more that a move of offset samples takes
  static int gaps(int prefix, double offset) {
    const int64_t word = std::llround(offset * 1048576.0);
    if (word <= 0) return 1;
    return int((word + late_limit(prefix) - 1) / late_limit(prefix));
  }

  void measure(int symbol, int64_t offset, int last_window_end) {
    const int64_t remain = offset - issued;
    if (std::llabs(remain) <= kDead) return;
    int64_t step = remain;
    if (remain > late_max) {
      step = late_max;
    } else if (remain < -kEarlyMax) {
      step = -kEarlyMax;
    } else if (std::llabs(remain) <= kFull) {
      step = floor_shift(remain, 2);
    }
    int target = std::max(symbol + delay_symbols, last_target + 1);
    target = std::max(target, last_window_end + 1);
    by_target[target] = step;
    remain_by_target[target] = remain;
    issued += step;
    last_target = target;
  }

  // Sum of the alignments whose window end comes before symbol m's window
  int64_t landed_before(int m) const {
    int64_t sum = 0;
    for (const auto& [target, amount] : by_target) {
      if (target < m) sum += amount;
    }
    return sum;
  }

  int64_t amount(int target) const {
    const auto it = by_target.find(target);
    return it == by_target.end() ? 0 : it->second;
  }

  // A step landing from windows later than the backoff or earlier than a sixteenth of the
  // roll-off (each at least one sample) from the target restarts the estimator in FILL.
  // Every earlier step has landed by then, so that distance is the remainder the step was
  // issued from.
  bool restarts(int target) const {
    const auto it = remain_by_target.find(target);
    return it != remain_by_target.end() && (it->second > margin || it->second < -early_margin);
  }

  // What the resampler receives, positive later, so a late window moves back: minus twice
  // the step in input samples, as a skip of whole inputs rounded to nearest and then a
  // piece of the rest in Q2.30
  std::vector<Bench::Pulse> pulses(int target) const {
    std::vector<Bench::Pulse> out;
    const int64_t inputs = -2 * amount(target);
    const int64_t skip = floor_shift(inputs + (int64_t(1) << 19), 20);
    const int64_t rest = inputs - skip * (int64_t(1) << 20);
    if (skip != 0) out.push_back({0, skip, true});
    if (rest != 0) out.push_back({0, rest * 1024, false});
    return out;
  }
};

// Issue timing of the resampler as its page defines it, run on the loop's adjustments and
// skips in the gap between windows. Pairs arrive with the input, an output issues while the
// pairs count is not negative and appears 12 cycles later, every issue adds the step and the
// pending adjustment to the position, a skip of K > 0 takes K pairs off the count, and a skip
// of -K makes the next K updates take a further -1.0.
struct ResamplerRate {
  static constexpr int64_t kOne = int64_t(1) << 30;
  static constexpr int kLatency = 12;
  static constexpr int kLagMax = 3;
  int64_t count = 0;
  int64_t frac = 0;
  int64_t advance = 2;
  int64_t adjust = 0;
  int64_t back_left = 0;
  bool back_pending = false;
  long run_end = -1;
  std::deque<long> pipe;
  std::string error;

  // Steady state at a window end: outputs in flight at the output rate of the input pattern
  void restart(long cycle, int spacing) {
    count = -1;
    frac = 0;
    advance = 2;
    adjust = 0;
    back_left = 0;
    back_pending = false;
    run_end = -1;
    pipe.clear();
    for (long at = cycle + 1; at <= cycle + kLatency; at += spacing) pipe.push_back(at);
  }

  // One cycle with the loop's outputs of that cycle; true when an output appears
  bool cycle_step(long cycle, bool pair, uint32_t step, const Vtb_loop& d) {
    const bool issue = count >= 0;
    int64_t count_next = count + (pair ? 1 : 0) - (issue ? advance : 0);
    int64_t adjust_next = issue ? 0 : adjust;
    bool back_next = issue ? false : back_pending;
    if (issue && back_left > 0) {
      adjust_next = -kOne;
      back_next = true;
      back_left--;
    }
    if (d.o_res_skip_valid) {
      const int64_t skip = int64_t(int32_t(uint32_t(d.o_res_skip) << 19) >> 19);
      if (back_left > 0 || back_pending || d.o_res_adj_valid) error = "skip during a run or beside an adjustment";
      if (skip > 0) count_next -= skip;
      if (skip < 0) {
        adjust_next -= kOne;
        back_next = true;
        back_left = -skip - 1;
      }
    }
    if (d.o_res_adj_valid) adjust_next += int32_t(d.o_res_adj);
    if (issue) {
      pipe.push_back(cycle + kLatency);
      if (back_pending) run_end = cycle + kLatency;
      const int64_t sum = frac + int64_t(step) + adjust;
      if (sum < 0 || sum >= 5 * kOne) error = "step plus adjustment outside 0 to 4 samples";
      advance = sum >> 30;
      frac = sum & (kOne - 1);
    }
    count = count_next;
    adjust = adjust_next;
    back_pending = back_next;
    if (count > kLagMax) error = "more spare pairs than the line holds";
    if (!pipe.empty() && pipe.front() == cycle) {
      pipe.pop_front();
      return true;
    }
    return false;
  }
};

// Resampler input in the gap between windows: unbroken, or one valid input in three with
// one stall of 2,400 cycles
enum class Input { kPlain, kGaps };

// The gap of one prefix after a window end: the loop's adjustments and skips drive the
// resampler model until prefix outputs have appeared, and the window then opens. Returns
// the outputs that appeared after the last adjustment, skip or run of the gap.
long run_gap(Bench& bench, ResamplerRate& res, int prefix, Input input, std::string& error) {
  constexpr int kStall = 2400;
  Vtb_loop& d = bench.dut();
  std::uniform_int_distribution<int> third(0, 2);
  res.restart(bench.cycles(), input == Input::kGaps ? 6 : 2);
  const size_t first = bench.pulses().size();
  std::vector<long> seen;
  bool stalled = input != Input::kGaps;
  int outputs = 0;
  while (outputs < prefix) {
    bool pair = true;
    if (input == Input::kGaps) {
      if (!stalled && outputs == prefix / 3) {
        for (int i = 0; i < kStall; i++) {
          d.i_res_valid = res.cycle_step(bench.cycles(), false, uint32_t(bench.step()), d);
          if (d.i_res_valid) {
            outputs++;
            seen.push_back(bench.cycles());
          }
          bench.tick();
        }
        stalled = true;
      }
      pair = third(bench.rng()) == 0;
    }
    d.i_res_valid = res.cycle_step(bench.cycles(), pair, uint32_t(bench.step()), d);
    if (d.i_res_valid) {
      outputs++;
      seen.push_back(bench.cycles());
    }
    bench.tick();
  }
  d.i_res_valid = 0;
  if (!res.error.empty()) error = res.error;
  long end = res.run_end;
  if (bench.pulses().size() > first) end = std::max(end, bench.pulses().back().cycle);
  return std::count_if(seen.begin(), seen.end(), [&](long cycle) { return cycle > end; });
}

struct AlignCase {
  bool mode_8k;
  int prefix;
  double offset;
  double ppm;
  Input input;
  int track_from;
  int backoff;
  // Restarts from alignment landings: -1 any number, 0 none, 1 at least one
  int want_restarts;
  int rolloff = 0;
};

// Alignment in closed loop: windows late by a fixed offset in the store frame, a clock
// offset for the loop to track, and the resampler adjustments moving the plant. The
// pieces, the prediction, the loop's outputs, the applied total and the estimator restart
// symbol are checked against the models, and the windows must end on the offset. Two
// symbols get no pass, as after a cut frame, while the first steps land.
bool test_align(const std::string& name, const AlignCase& c) {
  constexpr int kSymbols = 70;
  constexpr int kLateFrom = 30;
  constexpr int kLateTo = 36;
  const bool mode_8k = c.mode_8k;
  const int prefix = c.prefix;
  const int skip_from = mode_8k ? 3 : 5;
  const int skip_to = skip_from + 2;
  constexpr int kBodyCycles = 300;
  Settings s;
  s.mode_8k = mode_8k;
  s.prefix = prefix;
  s.gear_count = 4;
  Bench bench(s, seed_of(name));
  Vtb_loop& d = bench.dut();
  const int n = mode_8k ? 8192 : 4096;
  const double length = n + prefix;
  const double ideal = kTwo31 * (1.0 + c.ppm * 1e-6);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::uniform_real_distribution<double> jitter(-0.01, 0.01);
  std::uniform_int_distribution<int> percent(0, 99);
  AlignModel align;
  align.delay_symbols = mode_8k ? 2 : 4;
  align.late_max = AlignModel::late_limit(prefix);
  align.margin = c.backoff > 0 ? int64_t(c.backoff) << 20 : AlignModel::kFull;
  align.early_margin = std::max(align.margin, int64_t(c.rolloff) << 16);
  LoopModel loop;
  char why[240];

  d.i_window_end = 0;
  d.i_backoff = c.backoff;
  d.i_rolloff = c.rolloff;
  bench.set_state(kSearch);
  bench.idle(4);
  // A carrier of 5.1875 subcarriers, so that every skip moves the NCO phase
  bench.acq_found(mode_8k, 0x3000);
  bench.set_state(kPilotLock);
  bench.int_corr(5);
  bench.idle(40);
  bench.set_state(kFill);

  double tau = 0.0;
  double tau_ref = 0.0;
  double last_delay = 0.0;
  int fits = 0;
  int64_t clean_pred = 0;
  int last_pass = -1;
  int last_fit = -1;
  bool prop_pending = false;
  LoopModel::Out prop_want{};
  double late_sq = 0.0;
  int late_count = 0;
  int landings = 0;
  int nco_steps = 0;
  int last_landing = -1;
  double after_landing = 0.0;
  ResamplerRate res;
  int restart = 1;
  int restarts = 0;
  RateRestart rate(mode_8k);
  long min_margin = prefix;
  size_t most_adjustments = 0;

  for (int m = 0; m < kSymbols; m++) {
    if (m == c.track_from) bench.set_state(kTrack);

    // Window end of symbol m-1, then the gap of one prefix before window m opens
    if (m > 0) {
      const size_t first = bench.pulses().size();
      const size_t nco_first = bench.nco_pulses().size();
      d.i_window_end = 1;
      d.i_window_symbol = m - 1;
      bench.tick();
      d.i_window_end = 0;
      std::string gap_error;
      const long margin = run_gap(bench, res, prefix, c.input, gap_error);
      if (!gap_error.empty()) {
        std::snprintf(why, sizeof why, "window end %d: resampler model: %s", m - 1, gap_error.c_str());
        return report(name, false, why);
      }
      const size_t last = bench.pulses().size();
      if (last > first) {
        min_margin = std::min(min_margin, margin);
        most_adjustments = std::max(most_adjustments, last - first);
      }
      d.i_window_start = 1;
      d.i_window_symbol = m;
      bench.tick();
      d.i_window_start = 0;

      std::vector<Bench::Pulse> want;
      if (prop_pending) want.push_back({0, prop_want.adj, false});
      const std::vector<Bench::Pulse> landing = align.pulses(m - 1);
      want.insert(want.end(), landing.begin(), landing.end());
      if (last - first != want.size()) {
        std::snprintf(why, sizeof why, "window end %d: %zu adjustments and skips, model %zu", m - 1,
                      last - first, want.size());
        return report(name, false, why);
      }
      double moved = 0.0;
      for (size_t i = 0; i < want.size(); i++) {
        const Bench::Pulse& pulse = bench.pulses()[first + i];
        const bool is_prop = prop_pending && i == 0;
        if (pulse.skip != want[i].skip || std::llabs(pulse.value - want[i].value) > (is_prop ? 1 : 0)) {
          std::snprintf(why, sizeof why, "window end %d: %s %zu is %lld, model %s %lld", m - 1,
                        pulse.skip ? "skip" : "adjustment", i, (long long)pulse.value,
                        want[i].skip ? "skip" : "adjustment", (long long)want[i].value);
          return report(name, false, why);
        }
        // Three resampler outputs issued after the previous adjustment or skip must have
        // appeared, and after a backward skip its run as well
        if (i > 0) {
          const Bench::Pulse& before = bench.pulses()[first + i - 1];
          const long from = before.cycle + 13;
          const long need = 3 + (before.skip && before.value < 0 ? -before.value : 0);
          const long outputs_between = std::count_if(bench.outputs().begin(), bench.outputs().end(),
                                                     [&](long cycle) { return cycle >= from && cycle < pulse.cycle; });
          if (outputs_between < need) {
            std::snprintf(why, sizeof why, "window end %d: %zu after %ld outputs, %ld needed", m - 1,
                          i, outputs_between, need);
            return report(name, false, why);
          }
        }
        const double shift = pulse.skip ? double(pulse.value) / 2.0 : double(pulse.value) / kTwo31;
        tau -= shift;
        if (!is_prop) moved += shift;
      }
      if (std::fabs(moved) >= 1.0) {
        landings++;
        last_landing = m - 1;
      }

      // Every skip moves the NCO phase by F K / 2 turns within its gap, so the symbols after
      // it keep their common phase
      std::vector<int64_t> want_nco;
      for (size_t i = first; i < last; i++) {
        if (bench.pulses()[i].skip) want_nco.push_back(wrap32(floor_shift(bench.freq() * bench.pulses()[i].value, 1)));
      }
      if (bench.nco_pulses().size() - nco_first != want_nco.size()) {
        std::snprintf(why, sizeof why, "window end %d: %zu NCO phase steps, model %zu", m - 1,
                      bench.nco_pulses().size() - nco_first, want_nco.size());
        return report(name, false, why);
      }
      for (size_t i = 0; i < want_nco.size(); i++) {
        if (bench.nco_pulses()[nco_first + i].value != want_nco[i]) {
          std::snprintf(why, sizeof why, "window end %d: NCO phase step %lld, model %lld", m - 1,
                        (long long)bench.nco_pulses()[nco_first + i].value, (long long)want_nco[i]);
          return report(name, false, why);
        }
        nco_steps++;
      }
      bench.outputs().clear();
      if (prop_pending) {
        if (std::llabs(bench.freq() - prop_want.freq) > 2 || std::llabs(bench.step() - prop_want.step) > 3) {
          std::snprintf(why, sizeof why, "symbol %d: frequency %lld step %lld, model %lld %lld", m - 1,
                        (long long)bench.freq(), (long long)bench.step(), (long long)prop_want.freq,
                        (long long)prop_want.step);
          return report(name, false, why);
        }
        if (rate.land(prop_want.step)) restart = std::max(restart, m);
        prop_pending = false;
      }
      if (int64_t(int32_t(d.o_align_total)) != align.landed_before(m)) {
        std::snprintf(why, sizeof why, "window end %d: applied alignment %d, model %lld", m - 1,
                      int32_t(d.o_align_total), (long long)align.landed_before(m));
        return report(name, false, why);
      }

      // A landing from beyond the margin before TRACK moves the restart past its window. The
      // pull of the first fit lands on symbol 0 here (no lead), so the restart is at least 1.
      if (m < c.track_from && align.restarts(m - 1)) {
        restart = std::max(restart, m);
        restarts++;
      }
      if (!d.o_restart_valid || d.o_restart_symbol != restart) {
        std::snprintf(why, sizeof why, "window end %d: restart %d at symbol %d, model %d", m - 1,
                      int(d.o_restart_valid), int(d.o_restart_symbol), restart);
        return report(name, false, why);
      }
    }

    // Window m at the step in effect, measured from the window before it
    if (m == 0) tau_ref = tau;
    tau -= (double(bench.step()) - ideal) / kTwo31 * length;
    if (m > 0 && last_landing == m - 1) after_landing = c.offset - (tau - tau_ref);

    // A cut frame: the window was there, but the symbol gets no pass and no measurement
    if (m >= skip_from && m < skip_to) {
      bench.idle(kSymbolCycles + kBodyCycles);
      continue;
    }

    // Pass 1 of symbol m: the prediction is the drift plus every jump that landed since
    // the window of the previous pass
    const int64_t jump = align.landed_before(m) - (last_pass < 0 ? 0 : align.landed_before(last_pass));
    d.i_p1_symbol = m;
    bench.idle(2);
    const int64_t want_pred = wrap32(clean_pred - floor_shift(jump, 1));
    if (int64_t(int32_t(d.o_pred_delay)) != want_pred) {
      std::snprintf(why, sizeof why, "symbol %d: prediction %d, model %lld", m, int32_t(d.o_pred_delay),
                    (long long)want_pred);
      return report(name, false, why);
    }
    d.i_p1_start = 1;
    bench.tick();
    d.i_p1_start = 0;
    last_pass = m;

    // Fit of symbol m against the store frame set by symbol 0, in Q13.19
    const double delay = -(tau - tau_ref) + 0.002 * noise(bench.rng());
    const double delay_delta = delay - last_delay;
    last_delay = delay;
    const int32_t delay_word = wrap32(std::llround(delay * kDelayScale));
    const int32_t delta_word = wrap32(std::llround(delay_delta * kDelayScale));
    const bool ok = m < 3 || percent(bench.rng()) >= 5;
    const bool track = fits >= s.gear_count;
    const bool single = last_fit >= 0 && m == last_fit + 1;
    last_fit = m;
    const int64_t freq_prev = bench.freq();
    const int64_t step_prev = bench.step();
    d.i_fit_valid = 1;
    d.i_fit_ok = ok;
    d.i_fit_quality = 60000;
    d.i_fit_symbol = m;
    d.i_fit_phase_delta = 0;
    d.i_fit_phase = 0;
    d.i_fit_delay_delta = static_cast<uint32_t>(delta_word);
    d.i_fit_delay = static_cast<uint32_t>(delay_word);
    bench.tick();
    d.i_fit_valid = 0;
    bench.idle(kSymbolCycles);
    fits++;
    if (ok) {
      // The loop sees the fit without the alignment that had landed by its window
      prop_want = loop.update(s, track, freq_prev, step_prev, 0, drift_error(delta_word, jump),
                              timing_error(delay_word, align.landed_before(m)), single, m);
      prop_pending = true;
      clean_pred = wrap32(int64_t(delta_word) + floor_shift(jump, 1));
    }

    // Alignment measurement of symbol m, or of an older symbol to force a late target
    const int measured = (m >= kLateFrom && m < kLateTo) ? m - align.delay_symbols : m;
    const bool align_ok = percent(bench.rng()) >= 10;
    const double reading = c.offset + jitter(bench.rng());
    const int64_t reading_word = std::llround(reading * 1048576.0);
    d.i_align_valid = 1;
    d.i_align_symbol = measured;
    d.i_align_ok = align_ok;
    d.i_align_offset = static_cast<uint32_t>(wrap32(reading_word));
    bench.tick();
    d.i_align_valid = 0;
    bench.idle(kBodyCycles);
    if (align_ok) align.measure(measured, reading_word, m - 1);

    // Where the window really sits against the offset, from the plant
    const double late = c.offset - (tau - tau_ref);
    if (m >= kSymbols - 20) {
      late_sq += late * late;
      late_count++;
    }
  }

  const double late_rms = std::sqrt(late_sq / late_count);
  const int want_landings = AlignModel::gaps(prefix, c.offset);
  std::printf("  %s: applied %.4f samples for an offset of %.4f in %d gaps (%d stated), %.4f off after the last, "
              "window error %.4f rms over the last %d, %d restarts, at most %zu adjustments and skips in a gap, "
              "ending %ld outputs before the window at the least\n",
              name.c_str(), int32_t(d.o_align_total) / 1048576.0, c.offset, landings, want_landings,
              after_landing, late_rms, late_count, restarts, most_adjustments, min_margin);
  if (landings != want_landings) return report(name, false, "move not landed in the stated number of gaps");
  if (nco_steps == 0 || bench.freq() == 0) return report(name, false, "no NCO phase step checked");
  // Parts of a sample go as quarter steps, so after the last whole-sample landing the window
  // is within one sample of the target
  if (std::fabs(after_landing) > 1.0) return report(name, false, "windows not in place after the last landing");
  if (c.want_restarts == 0 && restarts != 0) return report(name, false, "a landing inside the margin restarted");
  if (c.want_restarts == 1 && restarts == 0) return report(name, false, "no restart for a landing beyond the margin");
  if (late_rms > 0.02) return report(name, false, "windows did not settle on the offset");

  bench.set_state(kSearch);
  bench.idle(4);
  if (d.o_align_total != 0 || d.o_pred_delay != 0 || d.o_restart_valid) {
    return report(name, false, "search did not clear the alignment");
  }
  return report(name, true, "");
}

// Alignment across a relock with the window symbols high in their 16-bit count. Steps land
// from symbol 0 on, the windows then run on in TRACK without measurements, and the relock
// comes at relock_from. The count runs on through the relock while the alignment starts
// again from zero, so the first step after it must still land on the window end D_A
// symbols after its measurement.
struct RelockCase {
  bool mode_8k;
  int prefix;
  int relock_from;
  double offset_before;
  double offset_after;
};

bool align_relock_run(const std::string& name, const RelockCase& c) {
  constexpr int kMeasured = 10;
  constexpr int kLanded = 18;
  constexpr int kUnlocked = 5;
  constexpr int kAfter = 16;
  constexpr int kBodyCycles = 300;
  Settings s;
  s.mode_8k = c.mode_8k;
  s.prefix = c.prefix;
  Bench bench(s, seed_of(name) + c.relock_from);
  Vtb_loop& d = bench.dut();
  const int delay_symbols = c.mode_8k ? 2 : 4;
  const int relock_from = c.relock_from;
  const int relock_to = relock_from + kUnlocked;
  const int last = relock_to + kAfter;
  auto fresh = [&]() {
    AlignModel model;
    model.delay_symbols = delay_symbols;
    model.late_max = AlignModel::late_limit(c.prefix);
    return model;
  };
  AlignModel align = fresh();
  ResamplerRate res;
  int first_after = -1;
  char why[240];

  d.i_window_end = 0;
  d.i_backoff = 0;
  d.i_rolloff = 0;
  bench.set_state(kSearch);
  bench.idle(4);
  bench.acq_found(c.mode_8k, 0);
  bench.set_state(kPilotLock);
  bench.idle(40);
  bench.set_state(kFill);

  for (int m = 0; m < last; m++) {
    if (m == 4) bench.set_state(kTrack);

    // Relock: SEARCH, a new acquisition and FILL, while the windows go on counting
    if (m == relock_from) bench.set_state(kSearch);
    if (m == relock_from + 2) {
      bench.acq_found(c.mode_8k, 0);
      bench.set_state(kPilotLock);
    }
    if (m == relock_to) {
      bench.set_state(kFill);
      align = fresh();
    }
    const bool locked = m < relock_from || m >= relock_to;
    const bool measure = locked && (m < kMeasured || m >= relock_to);
    const bool quiet = m >= kLanded && m < relock_from - 2;

    // Window end of symbol m-1, then the gap of one prefix before window m opens. The long
    // run in TRACK has no step in flight and gets a short gap.
    if (m > 0) {
      const size_t first = bench.pulses().size();
      d.i_window_end = 1;
      d.i_window_symbol = (m - 1) & 0xFFFF;
      bench.tick();
      d.i_window_end = 0;
      if (quiet) {
        d.i_res_valid = 1;
        bench.tick();
        d.i_res_valid = 0;
        bench.tick();
      } else {
        std::string gap_error;
        run_gap(bench, res, c.prefix, Input::kPlain, gap_error);
        if (!gap_error.empty()) {
          std::snprintf(why, sizeof why, "window end %d: resampler model: %s", m - 1, gap_error.c_str());
          return report(name, false, why);
        }
      }
      d.i_window_start = 1;
      d.i_window_symbol = m & 0xFFFF;
      bench.tick();
      d.i_window_start = 0;

      // The first step after the relock, named by the measurement of first_after
      const int64_t total = int32_t(d.o_align_total);
      if (first_after >= 0 && m - 1 == first_after + delay_symbols && total == 0) {
        std::snprintf(why, sizeof why,
                      "first step after the relock at symbol %d did not land on window end %d",
                      first_after & 0xFFFF, (m - 1) & 0xFFFF);
        return report(name, false, why);
      }

      const std::vector<Bench::Pulse> want = locked ? align.pulses(m - 1) : std::vector<Bench::Pulse>();
      const size_t count = bench.pulses().size() - first;
      if (count != want.size()) {
        std::snprintf(why, sizeof why, "window end %d: %zu adjustments and skips, model %zu", m - 1, count,
                      want.size());
        return report(name, false, why);
      }
      for (size_t i = 0; i < want.size(); i++) {
        const Bench::Pulse& pulse = bench.pulses()[first + i];
        if (pulse.skip != want[i].skip || pulse.value != want[i].value) {
          std::snprintf(why, sizeof why, "window end %d: %s %zu is %lld, model %s %lld", m - 1,
                        pulse.skip ? "skip" : "adjustment", i, (long long)pulse.value,
                        want[i].skip ? "skip" : "adjustment", (long long)want[i].value);
          return report(name, false, why);
        }
      }
      const int64_t want_total = locked ? align.landed_before(m) : 0;
      if (total != want_total) {
        std::snprintf(why, sizeof why, "window end %d: applied alignment %lld, model %lld", m - 1,
                      (long long)total, (long long)want_total);
        return report(name, false, why);
      }
    }
    if (!measure) {
      if (!quiet) bench.idle(kBodyCycles);
      continue;
    }

    // Alignment measurement of symbol m
    const double offset = m < relock_from ? c.offset_before : c.offset_after;
    const int64_t offset_word = std::llround(offset * 1048576.0);
    d.i_align_valid = 1;
    d.i_align_symbol = m & 0xFFFF;
    d.i_align_ok = 1;
    d.i_align_offset = static_cast<uint32_t>(wrap32(offset_word));
    bench.tick();
    d.i_align_valid = 0;
    bench.idle(kBodyCycles);
    align.measure(m, offset_word, m - 1);
    if (m >= relock_to && first_after < 0) first_after = m;
  }

  // Steps above one sample go whole, so the total ends on the offset exactly
  const int64_t total = int32_t(d.o_align_total);
  std::printf("  %s: relock at symbol %d, first step after it at %d landing on %d, applied %.4f samples "
              "for an offset of %.4f\n",
              name.c_str(), relock_from, first_after & 0xFFFF,
              (first_after + delay_symbols) & 0xFFFF, total / 1048576.0, c.offset_after);
  if (total != std::llround(c.offset_after * 1048576.0)) {
    return report(name, false, "alignment after the relock did not reach the offset");
  }
  return true;
}

bool test_align_relock(const std::string& name) {
  const bool at_40000 = align_relock_run(name, {true, 1024, 40000, 100.25, -70.5});
  const bool at_65000 = align_relock_run(name, {false, 192, 65000, 30.25, -30.5});
  return at_40000 && at_65000 && report(name, true, "");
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
  std::vector<Case> cases = {
      {"loop_steps", test_steps},
      {"loop_gear", test_gear},
      {"loop_track_p10", [](const std::string& n) { return test_track(n, false, 10.0, 0.3, false); }},
      {"loop_track_m10", [](const std::string& n) { return test_track(n, false, -10.0, -2.4, false); }},
      {"loop_clock_reversal", [](const std::string& n) { return test_track(n, false, 10.0, 0.45, true); }},
      {"loop_coupled_p10", [](const std::string& n) { return test_track(n, true, 10.0, 0.0, false); }},
      {"loop_pull_p10", [](const std::string& n) { return test_pull(n, true, 1024, 10.0); }},
      {"loop_pull_m10", [](const std::string& n) { return test_pull(n, true, 1024, -10.0); }},
      {"loop_pull_4k_p10", [](const std::string& n) { return test_pull(n, false, 192, 10.0); }},
      {"loop_pull_4k_m10", [](const std::string& n) { return test_pull(n, false, 192, -10.0); }},
      {"loop_coupled_m10", [](const std::string& n) { return test_track(n, true, -10.0, 0.0, false); }},
      {"loop_rate_restart_8k", [](const std::string& n) { return test_rate_restart(n, true, 1024); }},
      {"loop_rate_restart_4k", [](const std::string& n) { return test_rate_restart(n, false, 192); }},
      {"loop_align_8k", [](const std::string& n) { return test_align(n, {true, 1024, 14.22, 5.0, Input::kPlain, 6, 0, 1}); }},
      {"loop_align_8k_inside", [](const std::string& n) { return test_align(n, {true, 1024, 14.22, 5.0, Input::kPlain, 6, 32, 0}); }},
      {"loop_align_4k", [](const std::string& n) { return test_align(n, {false, 192, -6.3, -5.0, Input::kPlain, 6, 0, 1}); }},
      {"loop_align_4k_inside", [](const std::string& n) { return test_align(n, {false, 192, -6.3, -5.0, Input::kPlain, 6, 8, 0}); }},
      {"loop_align_4k_beyond", [](const std::string& n) { return test_align(n, {false, 192, -6.3, -5.0, Input::kPlain, 6, 4, 1, 64}); }},
      {"loop_align_4k_early_kept", [](const std::string& n) { return test_align(n, {false, 192, -6.3, -5.0, Input::kPlain, 6, 0, 0, 112}); }},
      {"loop_align_8k_late_beyond", [](const std::string& n) { return test_align(n, {true, 1024, 14.22, 5.0, Input::kPlain, 6, 8, 1, 1024}); }},
      {"loop_align_far_8k", [](const std::string& n) { return test_align(n, {true, 1024, 1100.37, 5.0, Input::kPlain, 12, 128, 1}); }},
      {"loop_align_far_8k_gaps", [](const std::string& n) { return test_align(n, {true, 1024, -1023.61, -5.0, Input::kGaps, 12, 0, 1}); }},
      {"loop_align_far_4k", [](const std::string& n) { return test_align(n, {false, 192, -48.71, -2.0, Input::kPlain, 14, 0, 1}); }},
      {"loop_align_far_4k_gaps", [](const std::string& n) { return test_align(n, {false, 192, 47.29, 5.0, Input::kGaps, 14, 16, 1}); }},
      {"loop_align_early_limit", [](const std::string& n) { return test_align(n, {true, 1024, -2047.9, 2.0, Input::kPlain, 12, 64, 1}); }},
      {"loop_align_relock", test_align_relock},
  };

  // Moves of half a prefix and of the prefix less the backoff, late and early, in both sizes
  // at the shortest and longest prefixes, with unbroken input and with input gaps. The reading
  // jitter gives the landings a piece after the skip. The clock offset is 2 ppm, because at
  // 4K with the 192 prefix and 5 ppm the bench's own tracking noise is already 0.017 to 0.02
  // sample rms without any move (loop_align_4k).
  struct Move {
    bool mode_8k;
    int prefix;
    int backoff;
  };
  const Move moves[] = {{false, 192, 16}, {false, 1024, 64}, {true, 192, 64}, {true, 1024, 8}};
  for (const Move& mv : moves) {
    for (int kind = 0; kind < 4; kind++) {
      for (const Input input : {Input::kPlain, Input::kGaps}) {
        const bool late = kind % 2 == 0;
        const double size = kind < 2 ? mv.prefix / 2.0 : double(mv.prefix - mv.backoff);
        const double offset = late ? size : -size;
        const std::string label = std::string("loop_move_") + (mv.mode_8k ? "8k_" : "4k_") +
                                  std::to_string(mv.prefix) + (late ? "_late" : "_early") +
                                  (kind < 2 ? "_half" : "_far") + (input == Input::kGaps ? "_gaps" : "");
        const AlignCase align_case{mv.mode_8k, mv.prefix, offset, late ? 2.0 : -2.0, input, 12, mv.backoff, 1};
        cases.push_back({strdup(label.c_str()), [align_case](const std::string& n) { return test_align(n, align_case); }});
      }
    }
  }
  // The build with the receiver's leads runs only the cases that need the queue
  const std::vector<Case> lead_cases = {
      {"loop_catch_8k_part", [](const std::string& n) { return test_catch(n, true, 1024, 10.0, 0.5); }},
      {"loop_catch_8k_whole", [](const std::string& n) { return test_catch(n, true, 1024, -10.0, 0.2); }},
      {"loop_catch_4k_part", [](const std::string& n) { return test_catch(n, false, 192, -10.0, 0.8); }},
      {"loop_catch_4k_whole", [](const std::string& n) { return test_catch(n, false, 192, 10.0, 0.5); }},
      {"loop_catch_8k_cut", [](const std::string& n) { return test_catch(n, true, 1024, 10.0, 0.5, 2); }},
      {"loop_catch_8k_cut_remainder", [](const std::string& n) { return test_catch(n, true, 1024, 10.0, 0.5, 1, 2, 14); }},
  };
  if (kLeadBuild) cases = lead_cases;

  int failed = 0, ran = 0;
  for (const Case& c : cases) {
    if (!only.empty() && only != c.name) continue;
    if (!c.run(c.name)) failed++;
    ran++;
  }
  if (ran == 0) {
    std::printf("FAIL test-loop: no case named %s\n", only.c_str());
    return 1;
  }
  return failed ? 1 : 0;
}
