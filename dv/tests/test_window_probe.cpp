// Window placement against the channel model over roll-off, backoff and FFT size
#include <algorithm>
#include <cmath>
#include <map>
#include <vector>

#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

constexpr int FRAC_BITS = 30;

struct WindowCase {
  int fft_size;
  int prefix;
  int rolloff;
  int backoff;
  std::vector<int> echo_delays;  // none when empty
  double snr_db = 50.0;
};

// Window start error of one checked symbol, in 204.8 Msps samples, positive when late
double window_error(const ChannelRig& rig, const std::map<uint16_t, int64_t>& start, const SymbolReport& report) {
  auto found = start.find(report.symbol);
  if (found == start.end()) fail(format("timing probe saw no window for output symbol %u", report.symbol));
  const int64_t whole = found->second >> FRAC_BITS;
  const double frac = std::ldexp(static_cast<double>(found->second & ((int64_t{1} << FRAC_BITS) - 1)), -FRAC_BITS);
  const double sampled = rig.channel.position(whole) + frac * (rig.channel.position(whole + 1) - rig.channel.position(whole));
  const TxSymbol& sent = rig.tx.symbols()[report.tx_symbol];
  return sampled - (sent.start + sent.prefix - rig.tables.backoff);
}

// High SNR and no interferer, so the acquisition bound is the only slack. The first window
// must meet the bound that the acquisition unit test puts on the boundary, because the
// window starts exactly L - B after it.
void probe_case(Env& env, const WindowCase& test) {
  LinkSpec spec;
  spec.fft_size = test.fft_size;
  spec.prefix = test.prefix;
  spec.rolloff = test.rolloff;
  spec.backoff = test.backoff;
  spec.snr_db = test.snr_db;
  spec.echoes = !test.echo_delays.empty();
  spec.echo_delays = test.echo_delays;
  spec.interferer = false;

  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  run_symbols(env, *rig, 24, rig->tables.sp.period + 16 + 30);

  // Window starts by symbol number
  std::map<uint16_t, int64_t> start;
  for (const auto& window : probe_windows(0)) start[window.symbol] = window.position;

  std::vector<double> errors;
  for (const auto& report : rig->reports) errors.push_back(window_error(*rig, start, report));
  double sum = 0.0;
  for (double error : errors) sum += error;
  const double mean = sum / errors.size();
  const auto [low, high] = std::minmax_element(errors.begin(), errors.end());

  const uint32_t boundary = env.read_ok(chan_addr(0, JDB_ACQ_BOUNDARY)) & JDB_ACQ_BOUNDARY_MASK;
  const int clean = test.prefix - test.rolloff;
  const int lead = 1 + clean / 16 + test.rolloff / 256;
  const double align = window_align_samples(env.read_ok(chan_addr(0, JDB_WINDOW_ALIGN)));
  note(format("%dK L=%d rolloff=%d B=%d echoes=%zu: ACQ_BOUNDARY %u, lead %d, WINDOW_ALIGN %+.3f, window error first %+.3f, "
              "last %+.3f, mean %+.3f, range %+.3f to %+.3f over %zu symbols",
              test.fft_size / 1024, test.prefix, test.rolloff, test.backoff, test.echo_delays.size(), boundary, lead, align,
              errors.front(), errors.back(), mean, *low, *high, errors.size()));

  const double early_limit = 2 + (clean > 32 ? clean / 4 : 8);
  if (errors.front() > 4.0 || errors.front() < -early_limit) {
    fail(format("first window %+.3f samples from the prefix less backoff, allowed %+.0f to +4", errors.front(), -early_limit));
  }
}

struct ProbeRegistration {
  ProbeRegistration() {
    // The last two carry the echoes of the long timing run and of the 8K MER run
    static const WindowCase cases[] = {
        {4096, 192, 0, 0},
        {4096, 192, 0, 48},
        {4096, 192, 96, 0},
        {4096, 192, 96, 48},
        {4096, 192, 192, 0},
        {4096, 192, 192, 48},
        {8192, 256, 0, 0},
        {8192, 256, 0, 64},
        {8192, 256, 128, 0},
        {8192, 256, 128, 64},
        {8192, 256, 256, 0},
        {8192, 256, 256, 64},
        {8192, 1024, 0, 64},
        {8192, 1024, 128, 64},
        {8192, 1024, 128, 64, {124, 374, 748}, 35.0},
        {8192, 1024, 64, 8, {143, 428, 950}, 45.0},
    };
    for (const WindowCase& test : cases) {
      const std::string name = format("window_probe_%dk_l%d_r%d_b%d%s", test.fft_size / 1024, test.prefix, test.rolloff,
                                      test.backoff, test.echo_delays.empty() ? "" : "_echoes");
      const int64_t limit = 2 * (test.fft_size + test.prefix) * 80;
      Register(name.c_str(), 1, limit, [test](Env& env) { probe_case(env, test); }, Set::Long);
    }
  }
};

ProbeRegistration registration;

}  // namespace
}  // namespace jdb
