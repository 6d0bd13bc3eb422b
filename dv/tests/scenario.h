// Shared set-up and measurement for the top-level tests
#pragma once

#include <functional>
#include <memory>

#include "firmware.h"
#include "rig.h"

namespace jdb {

struct LinkSpec {
  int fft_size = 4096;
  int prefix = 192;
  int rolloff = 64;
  int backoff = 32;
  double snr_db = 45.0;
  double headroom_db = 12.0;       // full scale over the input's total RMS
  double cfo = 0.3;
  double ppm = 10.0;
  bool echoes = true;
  bool interferer = true;
  double interferer_db = 25.0;      // above a data cell, about 5 dB below FFT saturation
  double interferer_offset = 0.0;  // from the centre of its band, in subcarriers
  int pattern_start = -1;          // random when negative
  std::vector<int> echo_delays;    // three delays in place of the default spread
  std::vector<cplx> echo_gains;    // with one delay each, any number of echoes at these gains
  double start_offset = -1.0;      // tx sample time of the first input sample, random when negative
  bool suffix = true;              // cyclic suffix over the roll-off
};

// Tables with an exclusion band holding the interferer
TableSet link_tables(const LinkSpec& spec);
// Three echoes and no interferer, at 8K with the 1,024 prefix, roll-off 128 and backoff 64
LinkSpec clean_link_spec(int fft_size);
// The mer_8k link: 8K, 1,024 prefix, echoes to 950 samples, four exclusion bands, 45 dB
LinkSpec mer_8k_spec();
TableSet mer_8k_tables(const LinkSpec& spec);
ChannelConfig link_channel(const LinkSpec& spec, const TableSet& tables, Rng& rng);
std::unique_ptr<ChannelRig> make_rig(const std::string& label, const LinkSpec& spec, uint64_t seed,
                                     const TableSet* override_tables = nullptr);

// First access in the first cycle out of a global reset, then the table sweep
void reset_and_check_id(Env& env, int cycles = 16);

// Status registers and counters as NOTE lines, for a failure report
void dump_status(Env& env, int ch);

// STATE as the test reads it every 2,048 cycles, noted when it changes
void trace_state(Env& env, ChannelRig& rig);

// Steps until the rig has `count` more checked symbols, calling the trace every 256 cycles
void run_symbols(Env& env, ChannelRig& rig, int count, int64_t limit_symbols, bool with_ideal = true,
                 const std::function<void(Env&, ChannelRig&)>& trace = trace_state);
void run_all(Env& env, std::vector<ChannelRig*> rigs, int64_t cycles, bool with_ideal = true);

// Failure line naming every miss
std::string join_misses(const std::vector<std::string>& misses);

// Reliability reference of every cell: the link's SNR scaled by |H_k|^2 over the mean channel power
void set_true_snr(ChannelRig& rig, double snr_db);

// Acquisition time in symbols from the first input sample to the first output beat
double acquisition_symbols(const ChannelRig& rig);
void check_acquisition(const ChannelRig& rig);
void check_mer(const ChannelRig& rig, size_t skip, double margin_db);
void check_no_drops(Env& env, int ch);

// Runs a one-channel link that is already programmed and attached, then checks it end to
// end: acquisition, every symbol against the model, MER, the acquisition result, the lock
// interrupt, the counters and the reliability against the true SNR
void check_clean_link(Env& env, ChannelRig& rig, const LinkSpec& spec, int symbols);

}  // namespace jdb

namespace jdb {

// Programs and enables one channel and starts its input
std::unique_ptr<ChannelRig> start_link(Env& env, int ch, const std::string& label, const LinkSpec& spec,
                                       uint64_t seed, const TableSet* tables = nullptr);

// Tables change from output symbol number `from` (unwrapped) in both the
// transmitter and the model; the caller commits the same tables at `from`.
void schedule_change(ChannelRig& rig, int64_t from, const TableSet& tables);

// Symbol numbers skipped between checked symbols, from report `first` on
int64_t symbol_gaps(const ChannelRig& rig, size_t first);
// Fails on any such gap, for a link on which no symbol may be dropped
void check_no_gaps(const ChannelRig& rig, size_t first);

// Sum of the counters that drop whole symbols
uint32_t dropped_symbols(Env& env, int ch);

void expect_state(Env& env, int ch, int state, const std::string& when);

// Runs `body` and ends any failure of it with the check's name in brackets
void with_check(const std::string& check, const std::function<void()>& body);

// Runs `body` on a new model whose power-up state comes from `random_seed`, for a test that
// needs several. Returns its failure, or an empty string.
std::string run_on_new_model(Env& env, int random_seed, uint64_t seed, const std::function<void(Env&)>& body);
void pulse_channel_reset_port(Env& env, int ch, int cycles);
// Returns the channel's state read in the first cycle after the release
ChannelState pulse_channel_reset_register(Env& env, int ch, int cycles);

}  // namespace jdb
