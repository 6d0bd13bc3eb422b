// MER register against the testbench's own MER, and the MER threshold, counter and interrupt
#include <algorithm>
#include <cmath>

#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

// Tolerance of the Symbol MER section of the specification
constexpr double MER_TOLERANCE_DB = 1.0;

struct MerReading {
  double register_db = 0.0;
  double bench_db = 0.0;
  uint32_t raw = 0;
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

// Threshold, counter and interrupt on a 45 dB link. Each change is made just after a
// symbol, so that the next symbol is the first to meet it.
void mer_threshold(Env& env) {
  reset_and_check_id(env);
  LinkSpec spec;
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(env.name()));
  run_symbols(env, *rig, 1, rig->tables.sp.period + 24);
  std::vector<MerReading> readings;
  for (int i = 0; i < 16; i++) readings.push_back(next_symbol(env, *rig));

  const uint32_t counter = chan_addr(0, JDB_COUNTER(JDB_EV_MER_LOW));
  const uint32_t bit = 1u << JDB_EV_MER_LOW;
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), bit);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  auto arm = [&](uint32_t threshold) {
    env.write_ok(chan_addr(0, JDB_MER_THRESHOLD), threshold);
    if (env.read_ok(chan_addr(0, JDB_MER_THRESHOLD)) != threshold) fail("MER_THRESHOLD does not read back");
    env.write_ok(counter, 0);
    env.write_ok(chan_addr(0, JDB_INT_STATUS), bit);
  };
  auto interrupt = [&] {
    const bool status = (env.read_ok(chan_addr(0, JDB_INT_STATUS)) & bit) != 0;
    const bool irq = env.dut().top.o_irq != 0;
    if (status != irq) fail(format("MER_LOW status %d but o_irq %d", status, irq));
    return status;
  };
  const int run = 8;

  // Below every symbol: nothing counts
  std::vector<uint32_t> raws;
  for (const auto& reading : readings) raws.push_back(reading.raw);
  std::sort(raws.begin(), raws.end());
  const uint32_t below = raws.front() > 24 ? raws.front() - 24 : 0;
  next_symbol(env, *rig);
  arm(below);
  std::vector<uint32_t> recent;
  for (int i = 0; i < run; i++) {
    const MerReading reading = next_symbol(env, *rig);
    if (reading.raw < below) fail(format("MER fell to %.2f dB during the threshold check", reading.register_db));
    recent.push_back(reading.raw);
  }
  if (read_counter(env, 0, JDB_EV_MER_LOW) != 0 || interrupt()) fail("MER_LOW counted or interrupted below the running MER");

  // Just above the median of the latest symbols, so that readings at the median count:
  // the count follows the symbols' own readings
  std::sort(recent.begin(), recent.end());
  const uint32_t threshold = recent[recent.size() / 2] + 1;
  arm(threshold);
  int expected = 0;
  bool cleared = false;
  for (int i = 0; i < 3 * run; i++) {
    const MerReading reading = next_symbol(env, *rig);
    if (reading.raw < threshold) expected++;
    const bool status = interrupt();
    if (status != (expected > 0 && !cleared)) fail(format("MER_LOW status %d after %d low symbols", status, expected));
    if (status) {
      cleared = true;
      env.write_ok(chan_addr(0, JDB_INT_STATUS), bit);
      env.step(2);
      if (env.dut().top.o_irq) fail("o_irq high after INT_STATUS was cleared");
    }
  }
  const uint32_t counted = read_counter(env, 0, JDB_EV_MER_LOW);
  note(format("threshold %.2f dB: %u counted, %d of %d symbols below it", threshold / 4.0, counted, expected, 3 * run));
  if (counted != static_cast<uint32_t>(expected)) fail(format("MER_LOW reads %u, %d symbols below the threshold", counted, expected));
  if (expected == 0 || expected == 3 * run) fail("the threshold by the median split no symbols, so the compare went unchecked");

  // Above every symbol: each counts, the interrupt comes once, and again after a counter clear
  const uint32_t above = raws.back() + 24;
  arm(above);
  for (int i = 0; i < run; i++) {
    const MerReading reading = next_symbol(env, *rig);
    if (reading.raw >= above) fail(format("MER rose to %.2f dB during the threshold check", reading.register_db));
    if (i == 0) {
      if (!interrupt()) fail("no MER_LOW interrupt after the first low symbol");
      env.write_ok(chan_addr(0, JDB_INT_STATUS), bit);
      if (interrupt()) fail("MER_LOW status still set after its clear");
    } else if (interrupt()) {
      fail(format("MER_LOW interrupted again at low symbol %d without a counter clear", i + 1));
    }
  }
  if (read_counter(env, 0, JDB_EV_MER_LOW) != static_cast<uint32_t>(run)) {
    fail(format("MER_LOW reads %u after %d low symbols", read_counter(env, 0, JDB_EV_MER_LOW), run));
  }
  env.write_ok(counter, 0);
  next_symbol(env, *rig);
  if (!interrupt() || read_counter(env, 0, JDB_EV_MER_LOW) != 1) fail("clearing MER_LOW did not re-arm its interrupt");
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
