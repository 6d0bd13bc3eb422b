// End-to-end links on one channel
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

void e2e(Env& env, const LinkSpec& spec, int symbols) {
  reset_and_check_id(env);
  auto rig = make_rig("ch0", spec, seed_from_name(env.name()));
  env.write_ok(chan_addr(0, JDB_INT_ENABLE), 1u << JDB_EV_LOCK);
  env.write_ok(JDB_IRQ_ENABLE, 1);
  bring_up(env, 0, rig->tables, link_live_settings(rig->tables.fft_size, rig->tables.prefix));
  rig->attach(env, 0);

  // Reliability against the true per-subcarrier SNR
  double echo_power = 0.0;
  for (const auto& echo : rig->channel.config().echoes) echo_power += std::norm(echo.gain);
  ChannelRig* raw = rig.get();
  rig->checker.true_snr_db = [raw, echo_power, spec](int k) {
    return spec.snr_db + db10(std::norm(raw->channel.channel_gain(k, raw->tables.fft_size)) / echo_power);
  };

  const int period = rig->tables.sp.period;
  run_symbols(env, *rig, symbols, period + 16 + symbols + 8);
  check_acquisition(*rig);
  check_no_drops(env, 0);
  check_mer(*rig, period, 0.5);

  // Acquisition result and lock interrupt
  const uint32_t result = env.read_ok(chan_addr(0, JDB_ACQ_RESULT));
  const uint32_t found_prefix = jdb_get(result, JDB_ACQ_RESULT_PREFIX_SHIFT, JDB_ACQ_RESULT_PREFIX_MASK);
  if (found_prefix != static_cast<uint32_t>(spec.prefix) || (result & JDB_ACQ_RESULT_MODE)) {
    fail(format("ACQ_RESULT 0x%08x, expected 4K and prefix %d", result, spec.prefix));
  }
  if (!(env.read_ok(JDB_IRQ_STATUS) & 1) || !env.dut().top.o_irq) fail("lock did not raise the interrupt");
  env.write_ok(chan_addr(0, JDB_INT_STATUS), 1u << JDB_EV_LOCK);
  env.step(2);
  if (env.dut().top.o_irq) fail("o_irq still high two cycles after INT_STATUS was cleared");

  // Symbols counted against symbols seen, with the output held still
  env.monitor[0].policy.probability = 0.0;
  env.step(64);
  rig->drain(env);
  const uint32_t counted = read_counter(env, 0, JDB_EV_SYMBOL_OUT);
  if (counted != rig->reports.size()) fail(format("SYMBOL_OUT reads %u, %zu symbols seen", counted, rig->reports.size()));
  env.monitor[0].policy.probability = 1.0;
  const uint32_t locks = read_counter(env, 0, JDB_EV_LOCK);
  const uint32_t mismatches = read_counter(env, 0, JDB_EV_MODE_MISMATCH);
  if (locks != 1 || mismatches != 0) fail(format("LOCK count %u, MODE_MISMATCH count %u", locks, mismatches));

  // Reliability: mean error over the symbols after three periods
  double error = 0.0;
  int cells = 0, zero = 0;
  for (size_t i = 3 * period; i < rig->reports.size(); i++) {
    error += rig->reports[i].reliability_error * rig->reports[i].reliability_cells;
    cells += rig->reports[i].reliability_cells;
    zero += rig->reports[i].reliability_zero;
  }
  const double mean = cells ? error / cells : 0.0;
  note(format("reliability: mean error %+.2f dB over %d data cells, %d cells at 0; MER register %.2f dB", mean, cells, zero,
              (env.read_ok(chan_addr(0, JDB_MER)) & JDB_MER_MASK) / 4.0));
  if (cells == 0 || std::fabs(mean) > 3.0 || zero > cells / 100) {
    fail(format("reliability off the true SNR by %+.2f dB on average, %d of %d data cells at 0", mean, zero, cells + zero));
  }

  uint32_t corrections = read_counter(env, 0, JDB_EV_INT_CORRECTION);
  uint32_t cuts = read_counter(env, 0, JDB_EV_FRAME_CUT);
  uint32_t window_drops = read_counter(env, 0, JDB_EV_WINDOW_DROP);
  uint32_t losses = read_counter(env, 0, JDB_EV_LOSS_OF_LOCK);
  uint32_t saturations = read_counter(env, 0, JDB_EV_FFT_SATURATION);
  note(format("corrections=%u cuts=%u window_drops=%u losses=%u saturations=%u, input samples clipped %lld", corrections, cuts,
              window_drops, losses, saturations, static_cast<long long>(rig->channel.clipped())));
  if (cuts || window_drops || losses || saturations) {
    fail(format("errors counted on a clean link: cuts %u, window drops %u, losses %u, FFT saturations %u", cuts, window_drops,
                losses, saturations));
  }
}

Register e2e_4k_cp192("e2e_4k_cp192", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  e2e(env, spec, 120);
});

Register e2e_4k_cp1024("e2e_4k_cp1024", 1, 3000000, [](Env& env) {
  LinkSpec spec;
  spec.prefix = 1024;
  spec.rolloff = 128;
  spec.backoff = 64;
  spec.snr_db = 35.0;
  e2e(env, spec, 100);
});

}  // namespace
}  // namespace jdb
