// FFT admissions around a reset of a channel that waits for the shared FFT
#include <string>
#include <vector>

#include "failure.h"
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Our own copy of the admission rule, fed by the scheduler probe. At each decision a channel
// passed over at an earlier admission goes first, then 4K before 8K, round robin within the
// class, and nothing is admitted in the block that carries the second half of an 8K frame. A
// channel loses its passed-over place when it is reset.
struct AdmissionModel {
  bool on = false;
  uint32_t passed = 0;
  uint32_t lost = 0;  // places taken by a reset, kept until the channel is admitted again
  int last = -1;
  bool blocked = false;
  bool waiting = false;  // a decision whose start has not been seen yet
  uint32_t eligible = 0;
  uint32_t short_frames = 0;
  uint32_t expected = 0;
  uint32_t first_choice = 0;  // the whole preferred class, for the first admission
  int64_t decisions = 0;
  int64_t admissions[NUM_CHANNELS] = {};
  int64_t resets[NUM_CHANNELS] = {};
  int64_t passed_over[NUM_CHANNELS] = {};
  int64_t place_decisions = 0;  // decisions that a kept place would have changed
  std::vector<std::string> errors;

  void error(const std::string& text) {
    if (errors.size() < 8) errors.push_back(text);
  }

  uint32_t preferred(uint32_t ready, uint32_t first) const {
    if (ready & first) return ready & first;
    if (ready & short_frames) return ready & short_frames;
    return ready;
  }

  int pick(uint32_t ready, uint32_t first) const {
    const uint32_t choice = preferred(ready, first);
    const int from = last < 0 ? 0 : last;
    for (int step = 1; step <= NUM_CHANNELS; step++) {
      const int candidate = (from + step) % NUM_CHANNELS;
      if (choice & (1u << candidate)) return candidate;
    }
    return -1;
  }

  void decision(int64_t cycle, uint32_t ready, uint32_t short_mask) {
    if (!on) return;
    if (waiting && expected) error(format("cycle %lld: no admission after the last decision", static_cast<long long>(cycle)));
    decisions++;
    eligible = ready;
    short_frames = short_mask;
    expected = 0;
    first_choice = 0;
    if (!blocked && ready) {
      const int grant = pick(ready, passed);
      expected = 1u << grant;
      first_choice = preferred(ready, passed);
      if (last >= 0 && pick(ready, passed | lost) != grant) place_decisions++;
    }
    blocked = false;
    waiting = true;
  }

  void start(int64_t cycle, uint32_t channels) {
    if (!on) return;
    const bool one = channels && !(channels & (channels - 1));
    if (!waiting || !one) {
      error(format("cycle %lld: admission %x away from a decision or of more than one channel", static_cast<long long>(cycle),
                   channels));
      return;
    }
    const bool right = (last < 0) ? (channels & first_choice) != 0 : channels == expected;
    if (!right) {
      error(format("cycle %lld: channel mask %x admitted, %x expected (eligible %x, passed over %x, 4K %x)",
                   static_cast<long long>(cycle), channels, expected, eligible, passed, short_frames));
    }
    int grant = 0;
    while (!(channels & (1u << grant))) grant++;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) {
      if ((eligible & ~channels) & (1u << ch)) passed_over[ch]++;
    }
    passed = (passed | eligible) & ~channels;
    lost &= ~channels;
    last = grant;
    blocked = !(short_frames & channels);
    admissions[grant]++;
    waiting = false;
  }

  void reset(int channel) {
    if (!on) return;
    const uint32_t bit = 1u << channel;
    lost |= passed & bit;
    passed &= ~bit;
    resets[channel]++;
  }
};

AdmissionModel& model() {
  static AdmissionModel admissions;
  return admissions;
}

void check_model(const AdmissionModel& admissions) {
  if (!admissions.errors.empty()) {
    fail(format("%zu admission faults, first: %s", admissions.errors.size(), admissions.errors.front().c_str()));
  }
}

// Channel 0 streams 4K and channel 1 8K, both at the 192 prefix. Each time the scheduler takes
// channel 0 ahead of a ready frame of channel 1, we reset channel 1 at the port. Had it kept
// its place, its next frame would go ahead of the next 4K frame.
constexpr int RESETS = 3;

Register sched_reset_order("sched_reset_order", 2, 6000000, [](Env& env) {
  reset_and_check_id(env);
  AdmissionModel& admissions = model();
  admissions = AdmissionModel();
  admissions.on = true;

  LinkSpec steady_spec;
  auto steady = start_link(env, 0, "ch0", steady_spec, seed_from_name(env.name() + "/0"));
  LinkSpec waiting_spec;
  waiting_spec.fft_size = 8192;
  waiting_spec.cfo = -0.2;
  waiting_spec.ppm = -7.0;
  auto waiting = start_link(env, 1, "ch1", waiting_spec, seed_from_name(env.name() + "/1"));
  run_symbols(env, *steady, 4, steady->tables.sp.period + 24);

  auto advance = [&] {
    env.step(256);
    steady->drain(env);
    env.monitor[1].symbols.clear();
    check_model(admissions);
  };

  // Channel 1 is reset as soon as it is passed over, then must come back to the FFT
  const int64_t wait_limit = 40 * waiting->symbol_cycles();
  for (int i = 0; i < RESETS; i++) {
    const int64_t passed_before = admissions.passed_over[1];
    const int64_t since = env.cycle();
    while (admissions.passed_over[1] == passed_before || !(admissions.passed & 2u)) {
      if (env.cycle() - since > wait_limit) fail(format("channel 1 not passed over within %lld cycles", static_cast<long long>(wait_limit)));
      advance();
    }
    pulse_channel_reset_port(env, 1, 50);
    if (admissions.resets[1] != i + 1) fail(format("probe saw %lld channel 1 resets, %d made", static_cast<long long>(admissions.resets[1]), i + 1));
    const int64_t admitted_before = admissions.admissions[1];
    while (admissions.admissions[1] == admitted_before) {
      if (env.cycle() - since > 2 * wait_limit) fail("channel 1 not admitted again after its reset");
      advance();
    }
  }

  // Channel 0 as in the other isolation tests
  run_symbols(env, *steady, 4, 30);
  check_model(admissions);
  note(format("%lld decisions, admissions %lld and %lld, channel 1 passed over %lld times and reset %lld times",
              static_cast<long long>(admissions.decisions), static_cast<long long>(admissions.admissions[0]),
              static_cast<long long>(admissions.admissions[1]), static_cast<long long>(admissions.passed_over[1]),
              static_cast<long long>(admissions.resets[1])));
  note(format("%lld decisions would have gone the other way with the place kept",
              static_cast<long long>(admissions.place_decisions)));
  if (admissions.place_decisions == 0) fail("no decision depended on the place that a reset took, so the rule went unchecked");

  const int64_t gaps = symbol_gaps(*steady, 0);
  const uint32_t drops = dropped_symbols(env, 0);
  const uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  note(format("ch0 symbols %zu, gaps %lld, drops %u, losses %u", steady->reports.size(), static_cast<long long>(gaps), drops, losses));
  if (gaps || drops || losses) {
    fail(format("channel 0 disturbed: %lld symbols missing, %u dropped, %u losses of lock", static_cast<long long>(gaps), drops, losses));
  }
  check_mer(*steady, steady->tables.sp.period, 0.5);
  check_no_drops(env, 0);
  admissions.on = false;
});

}  // namespace
}  // namespace jdb

// Declared here rather than through the model's DPI header, which a build without the probes lacks
extern "C" {
void jdb_sched_probe_decision(long long cycle, int eligible, int short_frames);
void jdb_sched_probe_start(long long cycle, int channels);
void jdb_sched_probe_reset(long long cycle, int channel);
}

void jdb_sched_probe_decision(long long cycle, int eligible, int short_frames) {
  jdb::model().decision(cycle, static_cast<uint32_t>(eligible), static_cast<uint32_t>(short_frames));
}

void jdb_sched_probe_start(long long cycle, int channels) { jdb::model().start(cycle, static_cast<uint32_t>(channels)); }

void jdb_sched_probe_reset(long long cycle, int channel) {
  static_cast<void>(cycle);
  jdb::model().reset(channel);
}
