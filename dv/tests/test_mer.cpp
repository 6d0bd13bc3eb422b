// MER register against the testbench's own MER, and the MER threshold, counter and interrupt
#include <algorithm>
#include <cmath>
#include <memory>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Tighter than the 1.5 dB of the Symbol MER section of the specification
constexpr double MER_TOLERANCE_DB = 1.0;

struct MerReading {
  double register_db = 0.0;
  double bench_db = 0.0;
  uint32_t raw = 0;
  uint16_t symbol = 0;
};

// Waits for the next output symbol, then reads MER straight after its last beat. The
// register already holds that symbol's MER, and the next one is a whole pass away.
MerReading next_symbol(Env& env, ChannelRig& rig) {
  env.run_until([&] { return !env.monitor[rig.ch].symbols.empty(); }, 4 * rig.symbol_cycles(), "an output symbol");
  env.axil.random_delays = false;
  const uint32_t raw = env.read_ok(chan_addr(rig.ch, JDB_MER)) & JDB_MER_MASK;
  env.axil.random_delays = true;
  const size_t before = rig.reports.size();
  if (rig.drain(env) != 1) fail("more than one symbol completed while MER was read");
  const SymbolReport& report = rig.reports[before];
  if (report.error_power <= 0.0 || report.signal_power <= 0.0) fail("symbol without data cells for the MER");
  MerReading reading;
  reading.raw = raw;
  reading.register_db = raw / 4.0;
  reading.bench_db = db10(report.signal_power / report.error_power);
  reading.symbol = report.symbol;
  return reading;
}

uint32_t quarter_db(double db) { return static_cast<uint32_t>(std::lround(std::max(0.0, db) * 4.0)); }

void mer_register(Env& env, const LinkSpec& spec, int symbols) {
  reset_and_check_id(env);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  const int period = rig->tables.sp.period;

  // Steady state, one pattern period after the first output symbol
  run_symbols(env, *rig, period + 1, period + 16 + 24);

  // Register against the bench, symbol by symbol
  double worst = 0.0, sum = 0.0, register_mean = 0.0, bench_mean = 0.0;
  int outside = 0, last_outside = -1;
  for (int i = 0; i < symbols; i++) {
    const MerReading reading = next_symbol(env, *rig);
    const double difference = reading.register_db - reading.bench_db;
    sum += difference;
    register_mean += reading.register_db / symbols;
    bench_mean += reading.bench_db / symbols;
    if (std::fabs(difference) > std::fabs(worst)) worst = difference;
    if (std::fabs(difference) > MER_TOLERANCE_DB) {
      outside++;
      last_outside = i;
    }
  }
  note(format("MER register %.2f dB, testbench %.2f dB on the same %d symbols, mean difference %+.2f dB, worst %+.2f dB, "
              "%d symbols outside %.1f dB, the last %d symbols after the first checked",
              register_mean, bench_mean, symbols, sum / symbols, worst, outside, MER_TOLERANCE_DB, last_outside));
  check_no_drops(env, 0);
  if (outside) {
    fail(format("MER register off the testbench's MER of the same symbol by up to %+.2f dB (%d of %d symbols outside "
                "%.1f dB)", worst, outside, symbols, MER_TOLERANCE_DB));
  }
}

// White noise added to the input over a random half of the sent symbols, so that their
// MER sits several decibels below the rest, as under impulse noise
void add_noise_bursts(Env& env, ChannelRig& rig, double snr_db, uint64_t seed) {
  struct Bursts {
    Rng rng;
    std::vector<bool> noisy;
    size_t current = 0;
    double sigma = 0.0;
  };
  auto bursts = std::make_shared<Bursts>(Bursts{Rng(seed), {}, 0, 0.0});
  double echo_power = 0.0;
  for (const auto& echo : rig.channel.config().echoes) echo_power += std::norm(echo.gain);
  bursts->sigma = rig.channel.scale() * std::sqrt(2.0 * echo_power / from_db10(snr_db));

  auto clean = env.source[rig.ch].generator;
  ChannelRig* link = &rig;
  env.source[rig.ch].generator = [bursts, clean, link] {
    const uint32_t sample = clean();
    const auto& sent = link->tx.symbols();
    const double time = link->channel.position(link->channel.produced() - 1);
    while (bursts->current + 1 < sent.size() && sent[bursts->current + 1].start <= time) bursts->current++;
    while (bursts->noisy.size() <= bursts->current) bursts->noisy.push_back(bursts->rng.chance(0.5));
    if (!bursts->noisy[bursts->current]) return sample;

    const cplx noise = bursts->sigma * bursts->rng.cgauss();
    auto add = [](uint32_t part, double value) {
      const double sum = static_cast<int16_t>(part & 0xffff) + std::round(value);
      return static_cast<uint32_t>(static_cast<uint16_t>(static_cast<int16_t>(std::clamp(sum, -32768.0, 32767.0))));
    };
    return add(sample, noise.real()) | (add(sample >> 16, noise.imag()) << 16);
  };
}

// Outcome of the threshold compare that the model's MER of a symbol allows. The register
// may read anywhere within the specification's tolerance of the model, quarter-decibel
// rounding included, so a symbol that close to the threshold can go either way.
enum class LowExpected { Counts, Clear, Either };

LowExpected low_expected(double model_db, uint32_t threshold) {
  const double level = threshold / 4.0;
  if (model_db < level - MER_TOLERANCE_DB) return LowExpected::Counts;
  if (model_db >= level + MER_TOLERANCE_DB) return LowExpected::Clear;
  return LowExpected::Either;
}

struct PhaseCounts {
  int low = 0;
  int clear = 0;
  int either = 0;
  uint32_t counted = 0;
  double worst_difference = 0.0;  // register less model
};

// Arms a threshold just after a symbol, so that the next symbol is the first to meet it,
// then checks the MER_LOW count and interrupt after every symbol against the model's MER.
// The interrupt is cleared on its first rise and must then stay low.
PhaseCounts threshold_phase(Env& env, ChannelRig& rig, uint32_t threshold, int symbols) {
  const uint32_t counter = chan_addr(rig.ch, JDB_COUNTER(JDB_EV_MER_LOW));
  const uint32_t status_address = chan_addr(rig.ch, JDB_INT_STATUS);
  const uint32_t bit = 1u << JDB_EV_MER_LOW;
  auto interrupt = [&] {
    const bool status = (env.read_ok(status_address) & bit) != 0;
    const bool irq = env.dut().top.o_irq != 0;
    if (status != irq) fail(format("MER_LOW status %d but o_irq %d", status, irq));
    return status;
  };

  next_symbol(env, rig);
  env.write_ok(chan_addr(rig.ch, JDB_MER_THRESHOLD), threshold);
  if (env.read_ok(chan_addr(rig.ch, JDB_MER_THRESHOLD)) != threshold) fail("MER_THRESHOLD does not read back");
  env.write_ok(counter, 0);
  env.write_ok(status_address, bit);

  PhaseCounts counts;
  bool cleared = false;
  for (int i = 0; i < symbols; i++) {
    const MerReading reading = next_symbol(env, rig);
    const uint32_t counted = read_counter(env, rig.ch, JDB_EV_MER_LOW);
    if (counted != counts.counted && counted != counts.counted + 1) {
      fail(format("MER_LOW went from %u to %u over symbol %u", counts.counted, counted, reading.symbol));
    }
    const bool low = counted != counts.counted;
    counts.counted = counted;
    const double difference = reading.register_db - reading.bench_db;
    if (std::fabs(difference) > std::fabs(counts.worst_difference)) counts.worst_difference = difference;

    const LowExpected expected = low_expected(reading.bench_db, threshold);
    if (expected == LowExpected::Either) {
      counts.either++;
    } else {
      const bool should = expected == LowExpected::Counts;
      (should ? counts.low : counts.clear)++;
      if (low != should) {
        fail(format("symbol %u %s MER_LOW with a model MER of %.2f dB against a threshold of %.2f dB (MER register %.2f dB)",
                    reading.symbol, low ? "counted in" : "missing from", reading.bench_db, threshold / 4.0,
                    reading.register_db));
      }
    }

    const bool status = interrupt();
    if (status != (counted > 0 && !cleared)) fail(format("MER_LOW status %d with the counter at %u", status, counted));
    if (status) {
      cleared = true;
      env.write_ok(status_address, bit);
      env.step(2);
      if (env.dut().top.o_irq) fail("o_irq high after INT_STATUS was cleared");
      if (interrupt()) fail("MER_LOW status still set after its clear");
    }
  }
  note(format("threshold %.2f dB: %u of %d symbols counted; by the model %d below, %d clear of it and %d within %.1f dB; "
              "MER register off the model by up to %+.2f dB",
              threshold / 4.0, counts.counted, symbols, counts.low, counts.clear, counts.either, MER_TOLERANCE_DB,
              counts.worst_difference));
  return counts;
}

// Threshold, counter and interrupt on a 45 dB link with noise bursts, the expected counts
// taken from the model's MER of each symbol
void mer_threshold(Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  const uint64_t seed = seed_from_name(env.name());
  auto rig = start_link(env, 0, "ch0", spec, seed);
  add_noise_bursts(env, *rig, 38.0, seed ^ 0x5bd1e995u);
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_MER_LOW);
  env.write_ok(JDB_IRQ_ENABLE, 1);

  // Steady state, one pattern period after the first output symbol
  const int period = rig->tables.sp.period;
  run_symbols(env, *rig, period + 1, 2 * period + 24);

  // Clean symbols that follow bursts read up to about 2.5 dB low in MER, because their
  // pilot residuals are taken against averages that still hold the bursts' noise. That is
  // outside the steady state that the tolerance covers, so every threshold is kept at least
  // 3 dB from both groups.
  const double clearance = 3.0;

  // The quiet and the noisy group, split at the widest gap
  std::vector<double> levels;
  for (int i = 0; i < 16; i++) levels.push_back(next_symbol(env, *rig).bench_db);
  std::sort(levels.begin(), levels.end());
  size_t widest = 0;
  for (size_t i = 1; i + 1 < levels.size(); i++) {
    if (levels[i + 1] - levels[i] > levels[widest + 1] - levels[widest]) widest = i;
  }
  const double gap = levels[widest + 1] - levels[widest];
  note(format("model MER of 16 symbols %.2f to %.2f dB, widest gap %.2f dB from %.2f dB", levels.front(), levels.back(), gap,
              levels[widest]));
  if (gap < 2.0 * clearance) fail(format("noise bursts left a gap of only %.2f dB in the model MER", gap));
  const int run = 8;

  // Below every symbol: nothing counts
  const PhaseCounts below = threshold_phase(env, *rig, quarter_db(levels.front() - clearance), run);
  if (below.clear == 0) fail("no symbol clear of the low threshold");

  // Between the two groups: each symbol by its own MER
  const PhaseCounts split = threshold_phase(env, *rig, quarter_db(levels[widest] + gap / 2.0), 3 * run);
  if (split.low == 0 || split.clear == 0) fail("the split threshold left no symbol on one side");

  // Above every symbol: each counts, the interrupt comes once, and again after a counter clear
  const PhaseCounts above = threshold_phase(env, *rig, quarter_db(levels.back() + clearance), run);
  if (above.low == 0) fail("no symbol clearly below the high threshold");
  const PhaseCounts again = threshold_phase(env, *rig, quarter_db(levels.back() + clearance), 1);
  if (again.low != 1) fail("the symbol after the counter clear was not clearly below the threshold");
  check_no_drops(env, 0);
}

Register mer_threshold_counter("mer_threshold", 1, 4000000, mer_threshold);

Register mer_register_45db("mer_register_45db", 1, 4000000, [](Env& env) {
  LinkSpec spec;
  mer_register(env, spec, 40);
});

Register mer_register_35db("mer_register_35db", 1, 4000000, [](Env& env) {
  LinkSpec spec;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  spec.snr_db = 35.0;
  mer_register(env, spec, 40);
});

}  // namespace
}  // namespace jdb
