// Seeded blind-acquisition cases at the top level
#include <algorithm>
#include <cmath>
#include <map>
#include <string>
#include <vector>

#include "registry.h"
#include "scenario.h"
#include "timing_probe.h"

namespace jdb {
namespace {

// What a case must show beyond the checks of the set
enum class Expect {
  Set,         // the checks of the set
  Far,         // the set's checks, from an acquisition beyond the discriminator's pull-in
  Untrusted,   // no alignment trusted: WINDOW_ALIGN 0 and the windows kept where acquired
  FirstValid,  // found mode and prefix and the first output limit only, the rest reported
};

struct AcqDraw {
  uint64_t seed = 0;
  int fft_size = 4096;
  int prefix = 192;
  int rolloff = 0;
  int backoff = 0;
  double cfo = 0.0;
  double ppm = 0.0;
  double snr_db = 45.0;
  std::vector<int> echo_delays;
  std::vector<cplx> echo_gains;  // default levels when empty
  double start_offset = -1.0;    // random when negative
  bool suffix = true;
  Expect expect = Expect::Set;
  std::string label;             // rig seed name of a directed case
};

// The draw has its own generator, so a seed gives the same case under any name
AcqDraw draw_case(uint64_t seed, int force_fft_size = 0) {
  Rng rng(seed_from_name(format("acq_set/%llu", static_cast<unsigned long long>(seed))));
  static const int prefixes[] = {192, 256, 512, 768, 1024};
  AcqDraw draw;
  draw.seed = seed;
  draw.fft_size = rng.range(0, 1) ? 8192 : 4096;
  if (force_fft_size) draw.fft_size = force_fft_size;
  draw.prefix = prefixes[rng.range(0, 4)];

  // Roll-off zero in one case of eight and equal to the prefix in one of eight
  const int pick = rng.range(0, 7);
  draw.rolloff = pick == 0 ? 0 : pick == 1 ? draw.prefix : rng.range(1, draw.prefix - 1);
  const int clean = draw.prefix - draw.rolloff;
  draw.backoff = rng.range(0, std::min(64, clean / 2));

  // Echoes within the prefix less roll-off and backoff, so neither receiver sees them as ISI
  const int room = std::max(3, clean - draw.backoff);
  for (int i = 0; i < 3; i++) draw.echo_delays.push_back(rng.range(1, room));
  std::sort(draw.echo_delays.begin(), draw.echo_delays.end());

  draw.cfo = rng.uniform() - 0.5;
  draw.ppm = 20.0 * rng.uniform() - 10.0;
  draw.snr_db = rng.range(0, 1) ? 45.0 : 35.0;
  return draw;
}

std::string describe(const AcqDraw& draw) {
  std::string echoes;
  for (size_t i = 0; i < draw.echo_delays.size(); i++) {
    echoes += format("%s%d", i ? "/" : "", draw.echo_delays[i]);
    if (!draw.echo_gains.empty()) echoes += format(" at %.1f dB", db10(std::norm(draw.echo_gains[i])));
  }
  const std::string name = draw.label.empty() ? format("seed %llu", static_cast<unsigned long long>(draw.seed)) : draw.label;
  return format("%s: %dK, prefix %d, roll-off %d, backoff %d, carrier %+.3f, clock %+.2f ppm, echoes %s, %.0f dB%s", name.c_str(),
                draw.fft_size / 1024, draw.prefix, draw.rolloff, draw.backoff, draw.cfo, draw.ppm, echoes.c_str(), draw.snr_db,
                draw.suffix ? "" : ", no suffix");
}

LinkSpec draw_spec(const AcqDraw& draw) {
  LinkSpec spec;
  spec.fft_size = draw.fft_size;
  spec.prefix = draw.prefix;
  spec.rolloff = draw.rolloff;
  spec.backoff = draw.backoff;
  spec.snr_db = draw.snr_db;
  spec.cfo = draw.cfo;
  spec.ppm = draw.ppm;
  spec.echoes = true;
  spec.echo_delays = draw.echo_delays;
  spec.echo_gains = draw.echo_gains;
  spec.start_offset = draw.start_offset;
  spec.suffix = draw.suffix;
  spec.interferer = false;
  return spec;
}

std::string rig_name(const AcqDraw& draw) {
  if (!draw.label.empty()) return "acq_set/rig/" + draw.label;
  return format("acq_set/rig/%llu", static_cast<unsigned long long>(draw.seed));
}

// Share of the received power in the direct path
double direct_share(const AcqDraw& draw) {
  double total = 1.0;
  for (const cplx& gain : draw.echo_gains) total += std::norm(gain);
  return 1.0 / total;
}

// Output symbols the checks need: one pattern period for MER, one more for the window
int symbols_needed(int period) { return 2 * period; }

// Windows drift with the clock until the store frame is fixed, at most until the first output
double drift_allowance(const AcqDraw& draw, double first_output) {
  return 1.0 + std::fabs(draw.ppm) * 1e-6 * (draw.fft_size + draw.prefix) * std::max(0.0, first_output);
}

// Every check runs and every miss goes into the one failure line
void check_case(Env& env, const ChannelRig& rig, const AcqDraw& draw, std::vector<std::string>& misses) {
  const int period = rig.tables.sp.period;
  const bool first_valid_only = draw.expect == Expect::FirstValid;

  // Mode and prefix found blindly
  const uint32_t result = env.read_ok(chan_addr(rig.ch, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  const bool found_8k = (result & JDB_ACQ_RESULT_MODE) != 0;
  const uint32_t mismatches = read_counter(env, rig.ch, JDB_EV_MODE_MISMATCH);
  if (found_prefix != static_cast<uint32_t>(draw.prefix) || found_8k != (draw.fft_size == 8192)) {
    misses.push_back(format("found %dK prefix %u [acq_result]", found_8k ? 8 : 4, found_prefix));
  }
  if (mismatches) misses.push_back(format("MODE_MISMATCH count %u [mode_mismatch]", mismatches));

  // First valid symbol
  const double first = acquisition_symbols(rig);
  const double limit = period + 16;
  if (first < 0 || first > limit) misses.push_back(format("first output after %.2f symbols against %.0f [first_output]", first, limit));

  // MER of the first pattern period of output
  const std::vector<SymbolReport> opening(rig.reports.begin(), rig.reports.begin() + period);
  const MerSummary mer = summarize(opening, 0);
  if (!first_valid_only && (mer.symbols == 0 || mer.dut_db < mer.ideal_db - 0.5)) {
    misses.push_back(format("MER %.2f dB against %.2f dB over the first %d symbols [first_mer]", mer.dut_db, mer.ideal_db, period));
  }

  // MER from one pattern period after the first output on, for the directed cases
  const MerSummary later = summarize(rig.reports, period);
  const bool directed = draw.expect == Expect::Far || draw.expect == Expect::Untrusted;
  if (directed && (later.symbols == 0 || later.dut_db < later.ideal_db - 0.5)) {
    misses.push_back(format("MER %.2f dB against %.2f dB from symbol %d on [later_mer]", later.dut_db, later.ideal_db, period));
  }

  // Window at the FFT input over the next pattern period
  const WindowTiming timing = window_timing(env, rig, period);
  const bool at_backoff = draw.expect == Expect::Set || draw.expect == Expect::Far;
  if (at_backoff && timing.rms >= 0.02) {
    misses.push_back(format("window %.4f sample rms from the backoff (mean %+.4f) [window]", timing.rms, timing.mean));
  }
  const WindowTiming whole = window_timing(env, rig, 0);
  const uint32_t align_raw = env.read_ok(chan_addr(rig.ch, JDB_WINDOW_ALIGN));
  const double align = window_align_samples(align_raw);

  // The alignment's shift against the windows' own move since the acquisition
  const double acquired = acquired_window_error(env, rig);
  const double moved = acquired - timing.mean;
  const double allowance = drift_allowance(draw, first);
  if (draw.expect == Expect::Far) {
    if (align_raw == 0) misses.push_back(format("WINDOW_ALIGN 0 with the acquired window %+.2f samples off [window_align]", acquired));
    if (align_raw != 0 && std::fabs(align - moved) > allowance) {
      misses.push_back(format("WINDOW_ALIGN %+.3f against a move of %+.3f samples (allowed %.2f) [window_align]", align, moved, allowance));
    }
  }
  if (draw.expect == Expect::Untrusted) {
    if (align_raw != 0) misses.push_back(format("WINDOW_ALIGN %+.3f, expected 0 [window_align]", align));
    if (std::fabs(moved) > allowance) {
      misses.push_back(format("windows moved %+.3f samples from where acquired (allowed %.2f) [window_moved]", moved, allowance));
    }
  }

  note(format("%s | found %dK/%u, mismatches %u | first output %.2f symbols (limit %.0f) | MER %.2f dB, ideal %.2f dB, "
              "from symbol %d on %.2f dB, ideal %.2f dB | window rms %.4f, mean %+.4f, peak %.4f over symbols %d to %d, "
              "peak %.4f from the first | WINDOW_ALIGN %+.3f | acquired window %+.2f, moved %+.3f",
              describe(draw).c_str(), found_8k ? 8 : 4, found_prefix, mismatches, first, limit, mer.dut_db, mer.ideal_db, period,
              later.dut_db, later.ideal_db, timing.rms, timing.mean, timing.peak, period, period + timing.symbols - 1,
              whole.peak, align, acquired, moved));
}

void report(const AcqDraw& draw, const std::vector<std::string>& misses) {
  if (misses.empty()) return;
  std::string text;
  for (const auto& miss : misses) text += (text.empty() ? "" : "; ") + miss;
  fail(format("%dK prefix %d roll-off %d: %s", draw.fft_size / 1024, draw.prefix, draw.rolloff, text.c_str()));
}

// Search time and the course of WINDOW_ALIGN, read with STATE every 2,048 cycles
struct AlignTrace {
  double search_end = -1.0;  // symbol periods from the first input sample
  double align = 0.0;
  double last_change = -1.0;
  int changes = 0;
};

double periods_since_start(const Env& env, const ChannelRig& rig) {
  if (rig.first_sample_cycle < 0) return 0.0;
  return static_cast<double>(env.cycle() - rig.first_sample_cycle) / rig.symbol_cycles();
}

void trace_channel(Env& env, ChannelRig& rig, AlignTrace& trace) {
  if (env.cycle() < rig.next_trace) return;
  rig.next_trace = env.cycle() + 2048;
  const uint32_t value = env.read_ok(chan_addr(rig.ch, JDB_STATE));
  const double when = periods_since_start(env, rig);
  if (value != rig.last_state) {
    rig.last_state = value;
    note(format("%s cycle %lld symbol period %.1f: STATE 0x%08x (state %u, epoch %u)", rig.label.c_str(),
                static_cast<long long>(env.cycle()), when, value, value & JDB_STATE_STATE_MASK,
                (value & JDB_STATE_EPOCH_MASK) >> JDB_STATE_EPOCH_SHIFT));
  }
  if (trace.search_end < 0 && (value & JDB_STATE_STATE_MASK) != JDB_CH_SEARCH) trace.search_end = when;

  // This read draws no random delay, so every other access sees the same delays as without it
  const bool delays = env.axil.random_delays;
  env.axil.random_delays = false;
  const double align = window_align_samples(env.read_ok(chan_addr(rig.ch, JDB_WINDOW_ALIGN)));
  env.axil.random_delays = delays;
  if (align != trace.align) {
    note(format("%s symbol period %.2f: WINDOW_ALIGN %+.3f (state %u)", rig.label.c_str(), when, align,
                value & JDB_STATE_STATE_MASK));
    trace.align = align;
    trace.last_change = when;
    trace.changes++;
  }
}

// Where the first output windows started, and when the search and the alignment ended
void note_trace(const Env& env, const ChannelRig& rig, const AlignTrace& trace) {
  const double first = acquisition_symbols(rig);
  note(format("search ended by symbol period %.2f | WINDOW_ALIGN changed %d times, last to %+.3f at symbol period %.2f, "
              "%+.2f symbols from the first output at %.2f",
              trace.search_end, trace.changes, trace.align, trace.last_change,
              trace.changes ? trace.last_change - first : 0.0, first));
  if (rig.reports.empty()) return;

  std::map<uint16_t, ProbeWindow> latest;
  for (const auto& window : probe_windows(rig.ch)) latest[window.symbol] = window;
  std::string errors;
  const size_t count = std::min<size_t>(rig.reports.size(), rig.tables.sp.period);
  for (size_t i = 0; i < count; i++) {
    auto found = latest.find(rig.reports[i].symbol);
    errors += found == latest.end() ? std::string(" none") : format(" %+.2f", probe_window_error(env, rig, found->second));
  }
  note(format("windows of the first %zu output symbols from the backoff (samples):%s", count, errors.c_str()));
}

void one_channel(Env& env, const AcqDraw& draw) {
  note(describe(draw));
  if (!draw.echo_gains.empty()) note(format("direct path %.1f %% of the received power", 100.0 * direct_share(draw)));
  const int last_echo = *std::max_element(draw.echo_delays.begin(), draw.echo_delays.end());
  const bool directed = draw.expect == Expect::Far || draw.expect == Expect::Untrusted;
  if (directed && last_echo + draw.rolloff + draw.backoff > draw.prefix) {
    fail(format("echo at %d samples reaches past the prefix less roll-off and backoff", last_echo));
  }
  reset_and_check_id(env);
  const LinkSpec spec = draw_spec(draw);
  auto rig = start_link(env, 0, "ch0", spec, seed_from_name(rig_name(draw)));
  const int period = rig->tables.sp.period;

  // A run that stops early still shows where the acquisition put the windows
  AlignTrace trace;
  try {
    run_symbols(env, *rig, symbols_needed(period), 3 * period + 16 + 40, true,
                [&trace](Env& e, ChannelRig& r) { trace_channel(e, r, trace); });
  } catch (const TestFailure&) {
    try {
      note_trace(env, *rig, trace);
      note(format("acquired window %+.2f samples, WINDOW_ALIGN %+.3f", acquired_window_error(env, *rig),
                  window_align_samples(env.read_ok(chan_addr(0, JDB_WINDOW_ALIGN)))));
    } catch (const TestFailure& also) {
      note(format("no acquired window: %s", also.what()));
    }
    throw;
  }
  check_no_drops(env, 0);
  note_trace(env, *rig, trace);

  std::vector<std::string> misses;
  check_case(env, *rig, draw, misses);
  report(draw, misses);
}

// Channel 1 locks first and streams at the 192 prefix, then channel 0 acquires its draw
void beside_load(Env& env, const AcqDraw& draw, int load_fft_size) {
  note(describe(draw));
  reset_and_check_id(env);
  LinkSpec load;
  load.fft_size = load_fft_size;
  load.interferer = false;
  load.cfo = -0.35;
  auto busy = start_link(env, 1, "ch1", load, seed_from_name(format("acq_set/load/%llu", static_cast<unsigned long long>(draw.seed))));
  run_symbols(env, *busy, 1, busy->tables.sp.period + 40);
  const size_t busy_before = busy->reports.size();

  auto rig = start_link(env, 0, "ch0", draw_spec(draw), seed_from_name(rig_name(draw)));
  const int period = rig->tables.sp.period;
  const int64_t end = env.cycle() + (3 * period + 16 + 40) * rig->symbol_cycles();
  while (rig->reports.size() < static_cast<size_t>(symbols_needed(period))) {
    if (env.cycle() > end) {
      dump_status(env, 0);
      fail(format("ch0: %zu of %d symbols checked beside the load", rig->reports.size(), symbols_needed(period)));
    }
    env.step(256);
    busy->drain(env);
    rig->drain(env);
  }

  std::vector<std::string> misses;
  check_case(env, *rig, draw, misses);

  // The loaded channel goes on undisturbed
  for (int ch = 0; ch < 2; ch++) check_no_drops(env, ch);
  const uint32_t drops = dropped_symbols(env, 1);
  const int64_t gaps = symbol_gaps(*busy, 0);
  const uint32_t losses = read_counter(env, 1, JDB_EV_LOSS_OF_LOCK);
  note(format("ch1 %zu symbols while ch0 acquired, %u dropped, %lld missing, %u losses of lock", busy->reports.size() - busy_before,
              drops, static_cast<long long>(gaps), losses));
  if (drops || gaps || losses) misses.push_back(format("ch1 dropped %u, missing %lld, lost lock %u times [load_stream]", drops,
                                                       static_cast<long long>(gaps), losses));
  const MerSummary busy_mer = summarize(busy->reports, busy->tables.sp.period);
  note(format("ch1 MER %.2f dB, ideal %.2f dB over %d symbols", busy_mer.dut_db, busy_mer.ideal_db, busy_mer.symbols));
  if (busy_mer.symbols == 0 || busy_mer.dut_db < busy_mer.ideal_db - 0.5) {
    misses.push_back(format("ch1 MER %.2f dB against %.2f dB [load_mer]", busy_mer.dut_db, busy_mer.ideal_db));
  }

  // The sources call into the rigs, which end here
  for (int ch = 0; ch < 2; ch++) {
    env.source[ch].enabled = false;
    env.source[ch].generator = nullptr;
    env.monitor[ch].symbols.clear();
  }
  report(draw, misses);
}

int64_t one_channel_watchdog(const AcqDraw& draw) { return 2 * (draw.fft_size + draw.prefix) * 80; }

// Directed cases with one strong late echo or a cluster, all inside the prefix less roll-off
// and backoff. The direct path stays the strongest and holds well over half the power, but
// the prefix correlation is pulled late, beyond the discriminator's pull-in. Phases are drawn
// from the label.
AcqDraw far_case(const std::string& label, int fft_size, int prefix, int rolloff, int backoff,
                 std::vector<std::pair<int, double>> echoes, double cfo, double ppm, double snr_db) {
  AcqDraw draw;
  draw.label = label;
  draw.fft_size = fft_size;
  draw.prefix = prefix;
  draw.rolloff = rolloff;
  draw.backoff = backoff;
  draw.cfo = cfo;
  draw.ppm = ppm;
  draw.snr_db = snr_db;
  Rng phases(seed_from_name("acq_set/phases/" + label));
  for (const auto& [delay, level_db] : echoes) {
    draw.echo_delays.push_back(delay);
    draw.echo_gains.push_back(std::polar(std::pow(10.0, level_db / 20.0), 2.0 * PI * phases.uniform()));
  }
  draw.expect = Expect::Far;
  return draw;
}

// The 4K link with the 512 prefix and four paths on which a blind search ran late. The first
// path is 30 samples ahead of the strongest, so all four are given and the channel adds no
// direct path of its own.
AcqDraw burst_case(const std::string& label, double start_offset) {
  AcqDraw draw;
  draw.label = label;
  draw.fft_size = 4096;
  draw.prefix = 512;
  draw.rolloff = 256;
  draw.backoff = 73;
  draw.cfo = 0.07;
  draw.ppm = 5.7;
  draw.snr_db = 41.8;
  draw.start_offset = start_offset;
  Rng phases(seed_from_name("acq_set/phases/" + label));
  const std::vector<std::pair<int, double>> paths = {{0, -10.8}, {30, 0.0}, {48, -12.0}, {143, -15.1}};
  for (const auto& [delay, level_db] : paths) {
    draw.echo_delays.push_back(delay);
    const double angle = delay == 30 ? 0.0 : 2.0 * PI * phases.uniform();
    draw.echo_gains.push_back(std::polar(std::pow(10.0, level_db / 20.0), angle));
  }
  draw.expect = Expect::FirstValid;
  return draw;
}

// Blind search on one channel with the other idle, with the pattern, tone, coupling,
// candidates and lock and gear settings of that link
void burst_channel(Env& env, const AcqDraw& draw, int ch, int idle_cycles) {
  note(describe(draw));
  note(format("%.1f dB SNR, tone 10 dB above a data cell, pattern 4/1/4, EST_HALF 0, input from %d cycles after the enable",
              draw.snr_db, idle_cycles));
  reset_and_check_id(env);
  LinkSpec spec = draw_spec(draw);
  spec.interferer = true;
  spec.interferer_db = 10.0;
  TableSet tables = link_tables(spec);
  tables.sp.spacing = 4;
  tables.sp.shift = 1;
  tables.sp.period = 4;
  tables.est_half = 0;
  auto rig = make_rig(format("ch%d", ch), spec, seed_from_name(rig_name(draw)), &tables);
  const int period = rig->tables.sp.period;

  // Live settings, LOCK_THRESHOLD 1.5 as on the other links with pilots on every 4th subcarrier
  LiveSettings live = link_live_settings(tables.fft_size, tables.prefix);
  live.couple = true;
  live.couple_ratio = 0x15D867C4;
  live.acq = (live.acq & ~JDB_ACQ_CAND_COUNT_MASK) | jdb_field(2, JDB_ACQ_CAND_COUNT_SHIFT, JDB_ACQ_CAND_COUNT_MASK);
  live.lock = jdb_field(0x1800, JDB_LOCK_THRESHOLD_SHIFT, JDB_LOCK_THRESHOLD_MASK) |
              jdb_field(4, JDB_LOCK_CONFIRM_SHIFT, JDB_LOCK_CONFIRM_MASK) |
              jdb_field(2, JDB_LOCK_MAX_CORRECTIONS_SHIFT, JDB_LOCK_MAX_CORRECTIONS_MASK);
  live.gear = jdb_field(14, 0, JDB_GEAR_COUNT_MASK);
  env.write_ok(chan_addr(ch, JDB_CAND_PREFIX(0)), 768);
  env.write_ok(chan_addr(ch, JDB_CAND_PREFIX(1)), 512);
  bring_up(env, ch, rig->tables, live);
  env.step(idle_cycles);
  rig->attach(env, ch);

  // Search length and first output are noted even when the run stops early
  AlignTrace trace;
  try {
    run_symbols(env, *rig, symbols_needed(period), 3 * period + 16 + 40, true,
                [&trace](Env& e, ChannelRig& r) { trace_channel(e, r, trace); });
  } catch (const TestFailure&) {
    note(format("search ended by symbol period %.2f, first output after %.2f symbols", trace.search_end,
                acquisition_symbols(*rig)));
    throw;
  }
  check_no_drops(env, ch);
  note_trace(env, *rig, trace);
  const uint32_t found = read_counter(env, ch, JDB_EV_ACQ_FOUND);
  note(format("search length %.2f symbols, first output after %.2f symbols (limit %d), ACQ_FOUND %u", trace.search_end,
              acquisition_symbols(*rig), period + 16, found));

  std::vector<std::string> misses;
  if (found == 0) misses.push_back("output with no ACQ_FOUND counted [acq_found]");
  check_case(env, *rig, draw, misses);
  report(draw, misses);
}

// The xorshift generator of the acquisition unit test's sweep, seeded as there
class SweepDraw {
 public:
  explicit SweepDraw(uint32_t seed) : state_(0x9E3779B9u ^ (seed * 2654435761u)) {
    if (state_ == 0) state_ = 1;
  }
  int draw(int low, int high) {
    state_ ^= state_ << 13;
    state_ ^= state_ >> 17;
    state_ ^= state_ << 5;
    return low + static_cast<int>(state_ % (static_cast<uint32_t>(high - low) + 1u));
  }

 private:
  uint32_t state_;
};

// A case of that sweep: mode, prefix, roll-off, start phase, carrier offset and three echoes at
// -12, -18 and -24 dB, at 35 dB and no clock offset. The sweep has no backoff, so we take half
// of what the last echo leaves of the clean prefix, at most 64.
AcqDraw sweep_case(int seed, bool suffix) {
  static const int prefixes[] = {192, 256, 512, 768, 1024};
  static const double levels_db[] = {-12.0, -18.0, -24.0};
  static const double fractions[] = {0.15, 0.45, 0.9};
  SweepDraw rng(static_cast<uint32_t>(seed));
  AcqDraw draw;
  draw.label = format("%s_%d", suffix ? "sfx_seed" : "seed", seed);
  draw.fft_size = rng.draw(0, 1) == 1 ? 8192 : 4096;
  draw.prefix = prefixes[rng.draw(0, 4)];
  const int pick = rng.draw(0, 7);
  draw.rolloff = pick == 0 ? 0 : pick <= 2 ? draw.prefix : rng.draw(0, draw.prefix);
  draw.start_offset = rng.draw(0, draw.fft_size + draw.prefix - 1);
  draw.cfo = (rng.draw(0, 100000) - 50000.0) / 100000.0;
  const int room = std::max(4, draw.prefix - draw.rolloff);
  for (int e = 0; e < 3; e++) {
    draw.echo_delays.push_back(std::max(1, static_cast<int>(room * fractions[e])));
    const double angle = 2.0 * PI * rng.draw(0, 65535) / 65536.0;
    draw.echo_gains.push_back(std::polar(std::pow(10.0, levels_db[e] / 20.0), angle));
  }
  draw.backoff = std::min(64, std::max(0, (draw.prefix - draw.rolloff - draw.echo_delays.back()) / 2));
  draw.snr_db = 35.0;
  draw.ppm = 0.0;
  draw.suffix = suffix;
  draw.expect = Expect::FirstValid;
  return draw;
}

// The ten slowest searches of the sweep, plain and with the suffix (Acquisition page)
const std::vector<std::pair<int, bool>> slow_seeds = {
    {2302, false}, {1848, true}, {1537, false}, {3554, true}, {2041, true},
    {445, false},  {3516, true}, {1169, true},  {3198, true}, {1693, true},
};

// Seeds of the long set, and seeds that missed, replayed under their own names
constexpr int SET_SEEDS = 24;
constexpr int SET_LOAD_SEEDS = 3;
const std::vector<int> directed_seeds = {1, 2, 6, 9, 11, 13, 14, 16, 17, 18, 22, 24};
const std::vector<int> directed_load_seeds = {};

// Forty more seeds of the set, drawn once from /dev/urandom and never used for tuning
const std::vector<uint64_t> new_seeds = {
    4181099462u, 3349604926u, 250979976u, 2161892453u, 3439896727u, 858891417u, 3898078089u, 3000625709u,
    1036153936u, 2483282116u, 3679633675u, 59609031u, 1271968237u, 4025704610u, 933044546u, 4142828493u,
    2416924244u, 306460014u, 768897035u, 3580564728u, 1394881730u, 3481508462u, 3759145913u, 3316396647u,
    2517930737u, 253583000u, 4005323050u, 449235499u, 85424612u, 1655511877u, 3976282497u, 895926775u,
    3263748740u, 1613906111u, 2439652270u, 2614439991u, 2403551796u, 2117560721u, 252550081u, 3443414798u,
};

struct SetRegistration {
  SetRegistration() {
    for (int seed = 1; seed <= SET_SEEDS; seed++) {
      const AcqDraw draw = draw_case(seed);
      Register(format("acq_set_%d", seed).c_str(), 1, one_channel_watchdog(draw),
               [draw](Env& env) { one_channel(env, draw); }, Set::Long);
    }
    for (int seed : directed_seeds) {
      const AcqDraw draw = draw_case(seed);
      Register(format("acq_set_seed_%d", seed).c_str(), 1, one_channel_watchdog(draw),
               [draw](Env& env) { one_channel(env, draw); }, Set::Long);
    }
    for (uint64_t seed : new_seeds) {
      const AcqDraw draw = draw_case(seed);
      Register(format("acq_set_new_%llu", static_cast<unsigned long long>(seed)).c_str(), 1, one_channel_watchdog(draw),
               [draw](Env& env) { one_channel(env, draw); }, Set::Long);
    }
    for (int seed = 1; seed <= SET_LOAD_SEEDS; seed++) {
      const AcqDraw draw = draw_case(1000 + seed);
      Register(format("acq_set_load_%d", 1000 + seed).c_str(), 2, one_channel_watchdog(draw) + 2 * (8192 + 192) * 40,
               [draw](Env& env) { beside_load(env, draw, 8192); }, Set::Long);
    }
    for (int seed : directed_load_seeds) {
      const AcqDraw draw = draw_case(seed);
      Register(format("acq_set_load_seed_%d", seed).c_str(), 2, one_channel_watchdog(draw) + 2 * (8192 + 192) * 40,
               [draw](Env& env) { beside_load(env, draw, 8192); }, Set::Long);
    }

    // Acquisitions beyond the discriminator's pull-in, and an echo as strong as the direct path
    const AcqDraw far_8k = far_case("far_8k", 8192, 1024, 320, 64, {{600, -3.0}}, 0.213, -4.3, 45.0);
    Register("acq_set_far_8k", 1, one_channel_watchdog(far_8k), [far_8k](Env& env) { one_channel(env, far_8k); }, Set::Long);
    const AcqDraw far_8k_cluster =
        far_case("far_8k_cluster", 8192, 1024, 256, 48, {{671, -7.8}, {691, -7.8}, {711, -7.8}}, -0.371, 6.2, 35.0);
    Register("acq_set_far_8k_cluster", 1, one_channel_watchdog(far_8k_cluster),
             [far_8k_cluster](Env& env) { one_channel(env, far_8k_cluster); }, Set::Long);
    const AcqDraw far_4k = far_case("far_4k", 4096, 512, 128, 32, {{248, -7.8}, {268, -7.8}, {288, -7.8}}, 0.142, 7.5, 35.0);
    Register("acq_set_far_4k", 1, one_channel_watchdog(far_4k), [far_4k](Env& env) { one_channel(env, far_4k); }, Set::Long);
    Register("acq_set_ci_far_4k", 1, one_channel_watchdog(far_4k), [far_4k](Env& env) { one_channel(env, far_4k); });

    // Equal power, so the nulls of the channel sit halfway between subcarriers (bins 64 apart)
    AcqDraw equal = far_case("equal_echo", 4096, 1024, 128, 32, {{64, 0.0}}, -0.262, 3.1, 45.0);
    equal.echo_gains[0] = std::polar(1.0, PI * (1.0 + 1.0 / 64.0));
    equal.expect = Expect::Untrusted;
    Register("acq_set_equal_echo", 1, one_channel_watchdog(equal), [equal](Env& env) { one_channel(env, equal); }, Set::Long);

    // The label's data, noise and path phases with this start phase put a weak burst of the
    // lag metric about a quarter symbol in front of a true peak. The FFT starts frames only on
    // its 4,096-cycle blocks, so we hold the input off for half a block after the enable,
    // which puts the first output in the later of the two blocks it can fall in.
    const AcqDraw burst = burst_case("metric_burst_149", 512.0);
    Register("acq_set_metric_burst", 1, one_channel_watchdog(burst), [burst](Env& env) { burst_channel(env, burst, 0, 2048); });

    for (const auto& [seed, suffix] : slow_seeds) {
      const AcqDraw draw = sweep_case(seed, suffix);
      Register(format("acq_set_slow_%s", draw.label.c_str()).c_str(), 1, one_channel_watchdog(draw),
               [draw](Env& env) { one_channel(env, draw); }, Set::Long);
    }

    // CI cases with the FFT size pinned and the rest drawn
    const AcqDraw ci_4k = draw_case(9001, 4096);
    Register("acq_set_ci_4k", 1, one_channel_watchdog(ci_4k), [ci_4k](Env& env) { one_channel(env, ci_4k); });
    const AcqDraw ci_8k = draw_case(9002, 8192);
    Register("acq_set_ci_8k", 1, one_channel_watchdog(ci_8k), [ci_8k](Env& env) { one_channel(env, ci_8k); });
    const AcqDraw ci_load = draw_case(9003, 4096);
    Register("acq_set_ci_load", 2, one_channel_watchdog(ci_load) + 2 * (4096 + 192) * 40,
             [ci_load](Env& env) { beside_load(env, ci_load, 4096); });
  }
};

SetRegistration registration;

}  // namespace
}  // namespace jdb
