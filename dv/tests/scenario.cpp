#include "scenario.h"

#include <algorithm>
#include <cmath>

#include "registry.h"
#include "verilated.h"

namespace jdb {

TableSet link_tables(const LinkSpec& spec) {
  TableSet tables = load_tables(spec.fft_size == 8192 ? "dv/tests/cases/link_8k.tables" : "dv/tests/cases/link_4k.tables");
  tables.prefix = spec.prefix;
  tables.rolloff = spec.rolloff;
  tables.backoff = spec.backoff;
  return tables;
}

LinkSpec clean_link_spec(int fft_size) {
  LinkSpec spec;
  spec.fft_size = fft_size;
  spec.interferer = false;
  if (fft_size == 8192) {
    spec.prefix = 1024;
    spec.rolloff = 128;
    spec.backoff = 64;
  }
  return spec;
}

LinkSpec mer_8k_spec() {
  LinkSpec spec;
  spec.fft_size = 8192;
  spec.prefix = 1024;
  spec.rolloff = 64;
  spec.backoff = 8;
  spec.snr_db = 45.0;
  spec.echo_delays = {143, 428, 950};
  return spec;
}

TableSet mer_8k_tables(const LinkSpec& spec) {
  TableSet tables = link_tables(spec);
  tables.exclude_range(1000, 1063);
  tables.exclude_range(5200, 5231);
  tables.exclude_range(6400, 6400);
  tables.cp_list.erase(std::remove_if(tables.cp_list.begin(), tables.cp_list.end(),
                                      [&](int k) { return tables.is_excluded(k); }),
                       tables.cp_list.end());
  return tables;
}

ChannelConfig link_channel(const LinkSpec& spec, const TableSet& tables, Rng& rng) {
  ChannelConfig config;
  config.snr_db = spec.snr_db;
  config.headroom_db = spec.headroom_db;
  config.cfo_subcarriers = spec.cfo;
  config.sco_ppm = spec.ppm;
  if (spec.echoes && !spec.echo_gains.empty()) {
    if (spec.echo_gains.size() != spec.echo_delays.size()) fail("echo gains and delays differ in number");
    for (size_t i = 0; i < spec.echo_gains.size(); i++) config.echoes.push_back(Echo{spec.echo_delays[i], spec.echo_gains[i]});
  } else if (spec.echoes) {
    // Three echoes that end inside the prefix less roll-off and backoff
    const int room = spec.prefix - spec.rolloff - spec.backoff;
    const double fractions[3] = {0.15, 0.45, 0.9};
    const double levels_db[3] = {-12.0, -18.0, -24.0};
    for (int i = 0; i < 3; i++) {
      int delay = std::max(1, static_cast<int>(room * fractions[i]));
      if (spec.echo_delays.size() == 3) delay = spec.echo_delays[i];
      config.echoes.push_back(Echo{delay, std::polar(std::pow(10.0, levels_db[i] / 20.0), 2.0 * PI * rng.uniform())});
    }
  }
  if (spec.interferer) {
    const int scale = spec.fft_size / 4096;
    config.interferer_db = spec.interferer_db;
    config.interferer_index = (1400 + 1463) * scale / 2 + spec.interferer_offset;
  }
  config.start_offset = rng.uniform() * (tables.fft_size + tables.prefix);
  if (spec.start_offset >= 0.0) config.start_offset = spec.start_offset;
  return config;
}

std::unique_ptr<ChannelRig> make_rig(const std::string& label, const LinkSpec& spec, uint64_t seed,
                                     const TableSet* override_tables) {
  Rng rng(seed);
  TableSet tables = override_tables ? *override_tables : link_tables(spec);
  ChannelConfig config = link_channel(spec, tables, rng);
  int pattern_start = spec.pattern_start >= 0 ? spec.pattern_start : rng.range(0, tables.sp.period - 1);
  note(format("%s seed=0x%llx pattern_start=%d start_offset=%.2f%s", label.c_str(),
              static_cast<unsigned long long>(seed), pattern_start, config.start_offset, spec.suffix ? "" : " no suffix"));
  auto rig = std::make_unique<ChannelRig>(label, tables, config, seed, pattern_start);
  rig->tx.set_suffix(spec.suffix);
  return rig;
}

void reset_and_check_id(Env& env, int cycles) {
  env.axil.random_delays = false;
  env.global_reset(cycles);
  uint32_t id = env.read_ok(JDB_GLOBAL_BASE + JDB_ID);
  env.axil.random_delays = true;
  if (id != JDB_ID_VALUE) fail(format("ID read in the first cycle after reset gave 0x%08x", id));
  uint32_t channels = env.read_ok(JDB_GLOBAL_BASE + JDB_NUM_CHANNELS) & JDB_NUM_CHANNELS_MASK;
  if (static_cast<int>(channels) != NUM_CHANNELS) fail(format("NUM_CHANNELS reads %u", channels));
  for (int ch = 0; ch < NUM_CHANNELS; ch++) wait_tables_idle(env, ch);
}

void dump_status(Env& env, int ch) {
  auto r = [&](uint32_t offset) { return env.read_ok(chan_addr(ch, offset)); };
  note(format("channel %d: STATE 0x%08x ACQ_RESULT 0x%08x ACQ_BOUNDARY %u ACQ_CFO 0x%08x NCO_FREQ %d RESAMPLER_STEP 0x%08x "
              "MER 0x%x FIT_PHASE %d FIT_DELAY %d WINDOW_ALIGN %+.3f COMMIT_STATUS 0x%x",
              ch, r(JDB_STATE), r(JDB_ACQ_RESULT), r(JDB_ACQ_BOUNDARY), r(JDB_ACQ_CFO), static_cast<int32_t>(r(JDB_NCO_FREQ)),
              r(JDB_RESAMPLER_STEP), r(JDB_MER), static_cast<int32_t>(r(JDB_FIT_PHASE)), static_cast<int32_t>(r(JDB_FIT_DELAY)),
              window_align_samples(r(JDB_WINDOW_ALIGN)),
              r(JDB_COMMIT_STATUS)));
  std::string counters;
  const char* names[JDB_EV_COUNT] = {"lock", "loss", "window_drop", "cut", "collision", "saturation", "late", "mismatch",
                                     "symbol_out", "int_correction", "acq_found", "mer_low"};
  for (uint32_t e = 0; e < JDB_EV_COUNT; e++) counters += format(" %s=%u", names[e], read_counter(env, ch, static_cast<int>(e)));
  note(format("channel %d counters:%s", ch, counters.c_str()));
}

// Channel state changes as NOTE lines, sampled every 2,048 cycles
void trace_state(Env& env, ChannelRig& rig) {
  if (env.cycle() < rig.next_trace) return;
  rig.next_trace = env.cycle() + 2048;
  const uint32_t value = env.read_ok(chan_addr(rig.ch, JDB_STATE));
  if (value == rig.last_state) return;
  rig.last_state = value;
  note(format("%s cycle %lld symbol period %.1f: STATE 0x%08x (state %u, epoch %u)", rig.label.c_str(),
              static_cast<long long>(env.cycle()),
              rig.first_sample_cycle < 0 ? 0.0 : static_cast<double>(env.cycle() - rig.first_sample_cycle) / rig.symbol_cycles(),
              value, value & JDB_STATE_STATE_MASK, (value & JDB_STATE_EPOCH_MASK) >> JDB_STATE_EPOCH_SHIFT));
}

void run_symbols(Env& env, ChannelRig& rig, int count, int64_t limit_symbols, bool with_ideal,
                 const std::function<void(Env&, ChannelRig&)>& trace) {
  const size_t target = rig.reports.size() + count;
  const int64_t end = env.cycle() + limit_symbols * rig.symbol_cycles();
  // A stream that stops for longer than acquisition may take fails early
  const int64_t stall_limit = (rig.tables.sp.period + 40) * rig.symbol_cycles();
  int64_t last_progress = env.cycle();
  size_t seen = rig.reports.size();
  while (rig.reports.size() < target) {
    if (env.cycle() >= end || env.cycle() - last_progress > stall_limit) {
      dump_status(env, rig.ch);
      ChannelState state = read_state(env, rig.ch);
      fail(format("%s: %zu of %d symbols checked after %.0f symbol periods (state %d, epoch %d, offset %d)",
                  rig.label.c_str(), rig.reports.size() + count - target, count,
                  static_cast<double>(env.cycle() - (end - limit_symbols * rig.symbol_cycles())) / rig.symbol_cycles(),
                  state.state, state.epoch, state.int_offset));
    }
    env.step(256);
    rig.drain(env, with_ideal);
    trace(env, rig);
    if (rig.reports.size() != seen) {
      seen = rig.reports.size();
      last_progress = env.cycle();
    }
  }
}

void run_all(Env& env, std::vector<ChannelRig*> rigs, int64_t cycles, bool with_ideal) {
  const int64_t end = env.cycle() + cycles;
  while (env.cycle() < end) {
    env.step(256);
    for (auto* rig : rigs) rig->drain(env, with_ideal);
  }
}

std::string join_misses(const std::vector<std::string>& misses) {
  std::string text;
  for (const auto& miss : misses) text += (text.empty() ? "" : "; ") + miss;
  return text;
}

void set_true_snr(ChannelRig& rig, double snr_db) {
  double echo_power = 0.0;
  for (const auto& echo : rig.channel.config().echoes) echo_power += std::norm(echo.gain);
  ChannelRig* raw = &rig;
  rig.checker.true_snr_db = [raw, echo_power, snr_db](int k) {
    return snr_db + db10(std::norm(raw->channel.channel_gain(k, raw->tables.fft_size)) / echo_power);
  };
}

double acquisition_symbols(const ChannelRig& rig) {
  if (rig.first_output_cycle < 0 || rig.first_sample_cycle < 0) return -1.0;
  return static_cast<double>(rig.first_output_cycle - rig.first_sample_cycle) / rig.symbol_cycles();
}

void check_acquisition(const ChannelRig& rig) {
  const double symbols = acquisition_symbols(rig);
  const double limit = rig.tables.sp.period + 16;
  note(format("%s acquisition %.2f symbols (limit %.0f)", rig.label.c_str(), symbols, limit));
  if (symbols < 0 || symbols > limit) fail(format("%s: first output after %.2f symbols, limit %.0f", rig.label.c_str(), symbols, limit));
}

void check_mer(const ChannelRig& rig, size_t skip, double margin_db) {
  MerSummary summary = summarize(rig.reports, skip);
  note(format("%s MER %.2f dB, ideal %.2f dB, rms delay %.4f samples over %d symbols; output gain %.4f at %+.4f rad, "
              "MER %.2f dB with that gain removed",
              rig.label.c_str(), summary.dut_db, summary.ideal_db, summary.rms_delay, summary.symbols, std::abs(summary.gain),
              std::arg(summary.gain), summary.corrected_db));
  note(format("%s MER within 8 subcarriers of an exclusion %.2f dB, ideal %.2f dB", rig.label.c_str(), summary.edge_db,
              summary.edge_ideal_db));
  if (summary.symbols == 0) fail(rig.label + ": no symbols for the MER check");
  if (summary.dut_db < summary.ideal_db - margin_db) {
    fail(format("%s: MER %.2f dB is more than %.1f dB below the ideal receiver's %.2f dB", rig.label.c_str(),
                summary.dut_db, margin_db, summary.ideal_db));
  }
}

void check_no_drops(Env& env, int ch) {
  if (env.source[ch].dropped != 0) {
    fail(format("channel %d refused %lld samples outside reset, last at cycle %lld", ch,
                static_cast<long long>(env.source[ch].dropped), static_cast<long long>(env.source[ch].last_drop_cycle)));
  }
}

}  // namespace jdb

namespace jdb {

std::unique_ptr<ChannelRig> start_link(Env& env, int ch, const std::string& label, const LinkSpec& spec,
                                       uint64_t seed, const TableSet* tables) {
  auto rig = make_rig(label, spec, seed, tables);
  bring_up(env, ch, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  rig->attach(env, ch);
  return rig;
}

void schedule_change(ChannelRig& rig, int64_t from, const TableSet& tables) {
  rig.banks.apply_at(from, tables);
  rig.tx.schedule_tables(from + rig.checker.tx_offset(), tables);
}

int64_t symbol_gaps(const ChannelRig& rig, size_t first) {
  int64_t gaps = 0;
  for (size_t i = first + 1; i < rig.reports.size(); i++) {
    int step = static_cast<uint16_t>(rig.reports[i].symbol - rig.reports[i - 1].symbol);
    gaps += step - 1;
  }
  return gaps;
}

void check_no_gaps(const ChannelRig& rig, size_t first) {
  const int64_t gaps = symbol_gaps(rig, first);
  if (gaps) fail(format("%s: %lld symbol numbers missing from the stream", rig.label.c_str(), static_cast<long long>(gaps)));
}

uint32_t dropped_symbols(Env& env, int ch) {
  return read_counter(env, ch, JDB_EV_WINDOW_DROP) + read_counter(env, ch, JDB_EV_FRAME_CUT) +
         read_counter(env, ch, JDB_EV_BANK_COLLISION);
}

void with_check(const std::string& check, const std::function<void()>& body) {
  try {
    body();
  } catch (const TestFailure& failure) {
    fail(std::string(failure.what()) + " [" + check + "]");
  }
}

std::string run_on_new_model(Env& env, int random_seed, uint64_t seed, const std::function<void(Env&)>& body) {
  // Verilator adds a model to a context only at time 0, and the earlier models are not run again
  Verilated::defaultContextp()->time(0);
  Verilated::defaultContextp()->randSeed(random_seed);
  Env local(env.name(), seed, 8000000);
  try {
    body(local);
    note(format("model with power-up state %d ran %lld cycles", random_seed, static_cast<long long>(local.cycle())));
    if (local.violations()) {
      fail(format("%lld port timing faults, first: %s", static_cast<long long>(local.violations()), local.first_violation().c_str()));
    }
  } catch (const TestFailure& failure) {
    // A failed assertion leaves gotFinish set, which would stop the next model at once
    Verilated::gotFinish(false);
    return format("power-up state +verilator+seed+%d, cycle %lld: %s", random_seed, static_cast<long long>(local.cycle()),
                  failure.what());
  }
  return "";
}

void expect_state(Env& env, int ch, int state, const std::string& when) {
  ChannelState seen = read_state(env, ch);
  if (seen.state != state) fail(format("channel %d in state %d %s, expected %d", ch, seen.state, when.c_str(), state));
}

void pulse_channel_reset_port(Env& env, int ch, int cycles) {
  env.set_channel_reset_port(ch, true);
  env.step(cycles);
  env.set_channel_reset_port(ch, false);
}

ChannelState pulse_channel_reset_register(Env& env, int ch, int cycles) {
  env.write_ok(chan_addr(ch, JDB_CHAN_RESET), JDB_CHAN_RESET_RESET);
  env.step(cycles);
  env.write_ok(chan_addr(ch, JDB_CHAN_RESET), 0);

  // First access straight after the reset is released
  env.axil.random_delays = false;
  ChannelState state = read_state(env, ch);
  env.axil.random_delays = true;
  return state;
}

void check_clean_link(Env& env, ChannelRig& rig, const LinkSpec& spec, int symbols) {
  // Reliability against the true per-subcarrier SNR
  double echo_power = 0.0;
  for (const auto& echo : rig.channel.config().echoes) echo_power += std::norm(echo.gain);
  ChannelRig* raw = &rig;
  rig.checker.true_snr_db = [raw, echo_power, spec](int k) {
    return spec.snr_db + db10(std::norm(raw->channel.channel_gain(k, raw->tables.fft_size)) / echo_power);
  };

  const int period = rig.tables.sp.period;
  run_symbols(env, rig, symbols, period + 16 + symbols + 8);
  const int ch = rig.ch;
  check_acquisition(rig);
  check_no_drops(env, ch);
  check_mer(rig, period, 0.5);

  // Acquisition result and lock interrupt
  const uint32_t result = env.read_ok(chan_addr(ch, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  const bool found_8k = (result & JDB_ACQ_RESULT_MODE) != 0;
  if (found_prefix != static_cast<uint32_t>(spec.prefix) || found_8k != (spec.fft_size == 8192)) {
    fail(format("ACQ_RESULT 0x%08x, expected %dK and prefix %d", result, spec.fft_size / 1024, spec.prefix));
  }
  if (!(env.read_ok(JDB_IRQ_STATUS) & (1u << ch)) || !env.dut().top.o_irq) fail("lock did not raise the interrupt");
  env.write_ok(chan_addr(ch, JDB_INT_STATUS), 1u << JDB_EV_LOCK);
  env.step(2);
  if (env.dut().top.o_irq) fail("o_irq still high two cycles after INT_STATUS was cleared");

  // Symbols counted against symbols seen, with the output held still
  env.monitor[ch].policy.probability = 0.0;
  env.step(64);
  rig.drain(env);
  const uint32_t counted = read_counter(env, ch, JDB_EV_SYMBOL_OUT);
  if (counted != rig.reports.size()) fail(format("SYMBOL_OUT reads %u, %zu symbols seen", counted, rig.reports.size()));
  env.monitor[ch].policy.probability = 1.0;
  const uint32_t locks = read_counter(env, ch, JDB_EV_LOCK);
  const uint32_t mismatches = read_counter(env, ch, JDB_EV_MODE_MISMATCH);
  if (locks != 1 || mismatches != 0) fail(format("LOCK count %u, MODE_MISMATCH count %u", locks, mismatches));

  // Reliability: mean error over the symbols after three periods
  double error = 0.0;
  int cells = 0, zero = 0;
  for (size_t i = 3 * period; i < rig.reports.size(); i++) {
    error += rig.reports[i].reliability_error * rig.reports[i].reliability_cells;
    cells += rig.reports[i].reliability_cells;
    zero += rig.reports[i].reliability_zero;
  }
  const double mean = cells ? error / cells : 0.0;
  note(format("reliability: mean error %+.2f dB over %d data cells, %d cells at 0; MER register %.2f dB", mean, cells, zero,
              (env.read_ok(chan_addr(ch, JDB_MER)) & JDB_MER_MASK) / 4.0));
  if (cells == 0 || std::fabs(mean) > 3.0 || zero > cells / 100) {
    fail(format("reliability off the true SNR by %+.2f dB on average, %d of %d data cells at 0", mean, zero, cells + zero));
  }

  uint32_t corrections = read_counter(env, ch, JDB_EV_INT_CORRECTION);
  uint32_t cuts = read_counter(env, ch, JDB_EV_FRAME_CUT);
  uint32_t window_drops = read_counter(env, ch, JDB_EV_WINDOW_DROP);
  uint32_t collisions = read_counter(env, ch, JDB_EV_BANK_COLLISION);
  uint32_t losses = read_counter(env, ch, JDB_EV_LOSS_OF_LOCK);
  uint32_t saturations = read_counter(env, ch, JDB_EV_FFT_SATURATION);
  const int64_t gaps = symbol_gaps(rig, 0);
  note(format("corrections=%u cuts=%u window_drops=%u collisions=%u losses=%u saturations=%u, symbols missing %lld, "
              "input samples clipped %lld",
              corrections, cuts, window_drops, collisions, losses, saturations, static_cast<long long>(gaps),
              static_cast<long long>(rig.channel.clipped())));
  if (cuts || window_drops || collisions || losses || saturations) {
    fail(format("errors counted on a clean link: cuts %u, window drops %u, bank collisions %u, losses %u, FFT saturations %u",
                cuts, window_drops, collisions, losses, saturations));
  }

  // SYMBOL_OUT counts only symbols that came out, so a dropped one shows only as a gap
  if (gaps) fail(format("%lld symbol numbers missing from the stream of a clean link", static_cast<long long>(gaps)));
}

}  // namespace jdb
