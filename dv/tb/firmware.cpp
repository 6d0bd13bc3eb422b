#include "firmware.h"

#include <cmath>

#include "estimator_coefs.h"

namespace jdb {

// Loop gains in the formats of the tracking description, scaled by the
// symbol length. A gain named as a fraction removes that fraction of the
// measured error per symbol.
LiveSettings link_live_settings(int fft_size, int prefix) {
  LiveSettings live;
  const double symbol = fft_size + prefix;
  auto gains = [](double kp, double ki) {
    uint32_t p = static_cast<uint32_t>(std::min(65535.0, std::max(0.0, std::round(kp))));
    uint32_t i = static_cast<uint32_t>(std::min(65535.0, std::max(1.0, std::round(ki))));
    return jdb_field(p, JDB_GAIN_KP_SHIFT, JDB_GAIN_KP_MASK) | jdb_field(i, JDB_GAIN_KI_SHIFT, JDB_GAIN_KI_MASK);
  };
  const double carrier = 16777216.0 / symbol;
  const double timing = 8388608.0 / symbol;
  live.car_gain_acq = gains(0.0, 0.5 * carrier);
  live.car_gain_track = gains(0.0, 0.1 * carrier);
  live.tim_gain_acq = gains(0.15 * 65535.0, 0.01 * timing);
  live.tim_gain_track = gains(0.08 * 65535.0, 0.004 * timing);

  // Lock at a best trial of twice the mean, the reset value: with pilots at A = 2
  // the true trial reads about 2.6 times the mean
  live.lock = jdb_field(0x2000, JDB_LOCK_THRESHOLD_SHIFT, JDB_LOCK_THRESHOLD_MASK) |
              jdb_field(2, JDB_LOCK_CONFIRM_SHIFT, JDB_LOCK_CONFIRM_MASK) |
              jdb_field(4, JDB_LOCK_MAX_CORRECTIONS_SHIFT, JDB_LOCK_MAX_CORRECTIONS_MASK);
  return live;
}


void wait_tables_idle(Env& env, int ch) {
  const int64_t limit = env.cycle() + 20000;
  while (true) {
    uint32_t status = env.read_ok(chan_addr(ch, JDB_TABLE_STATUS));
    if ((status & (JDB_TABLE_STATUS_EXPAND_BUSY | JDB_TABLE_STATUS_INIT_BUSY)) == 0) return;
    if (env.cycle() > limit) fail(format("channel %d TABLE_STATUS stayed busy (0x%x)", ch, status));
    env.step(16);
  }
}

void program_shadow(Env& env, int ch, const TableSet& t) {
  auto w = [&](uint32_t offset, uint32_t value) { env.write_ok(chan_addr(ch, offset), value); };

  // Scalars
  w(JDB_MODE, t.fft_size == 8192 ? JDB_MODE_8K : 0);
  w(JDB_PREFIX, t.prefix & JDB_PREFIX_MASK);
  w(JDB_ROLLOFF, t.rolloff & JDB_PREFIX_MASK);
  w(JDB_BACKOFF, t.backoff & JDB_PREFIX_MASK);
  w(JDB_SCALE, t.scale & JDB_SCALE_MASK);
  w(JDB_SP_PATTERN, jdb_field(t.sp.spacing, JDB_SP_SPACING_SHIFT, JDB_SP_SPACING_MASK) |
                        jdb_field(t.sp.shift, JDB_SP_SHIFT_SHIFT, JDB_SP_SHIFT_MASK));
  w(JDB_SP_PHASE, jdb_field(t.sp.offset, JDB_SP_OFFSET_SHIFT, JDB_SP_OFFSET_MASK) |
                      jdb_field(t.sp.period, JDB_SP_PERIOD_SHIFT, JDB_SP_PERIOD_MASK));
  w(JDB_PILOT_GAIN, static_cast<uint32_t>(std::lround(32768.0 / t.pilot_amplitude)) & JDB_PILOT_GAIN_MASK);
  w(JDB_PLC, jdb_field(t.plc_start, JDB_PLC_START_SHIFT, JDB_PLC_START_MASK) |
                 jdb_field(t.plc_width, JDB_PLC_WIDTH_SHIFT, JDB_PLC_WIDTH_MASK));
  w(JDB_CP_LFSR_POLY, t.cp_lfsr.poly);
  w(JDB_CP_LFSR_SEED, t.cp_lfsr.seed);
  w(JDB_CP_LFSR_LENGTH, t.cp_lfsr.length);
  w(JDB_SP_LFSR_POLY, t.sp_lfsr.poly);
  w(JDB_SP_LFSR_SEED, t.sp_lfsr.seed);
  w(JDB_SP_LFSR_LENGTH, t.sp_lfsr.length);
  w(JDB_EST, jdb_field(t.est_half, JDB_EST_HALF_SHIFT, JDB_EST_HALF_MASK) |
                 jdb_field(t.est_avg_acq, JDB_EST_AVG_ACQ_SHIFT, JDB_EST_AVG_ACQ_MASK) |
                 jdb_field(t.est_avg_track, JDB_EST_AVG_TRACK_SHIFT, JDB_EST_AVG_TRACK_MASK) |
                 jdb_field(t.est_noise_avg, JDB_EST_NOISE_AVG_SHIFT, JDB_EST_NOISE_AVG_MASK));
  w(JDB_EST_AGE_LIMIT, t.est_age_limit & JDB_EST_AGE_LIMIT_MASK);

  // Tables
  for (size_t i = 0; i < JDB_CP_LIST_ENTRIES; i++) {
    uint32_t k = i < t.cp_list.size() ? static_cast<uint32_t>(t.cp_list[i]) : 0u;
    w(JDB_CP_LIST(i), k & JDB_CP_LIST_INDEX_MASK);
  }
  w(JDB_CP_COUNT, static_cast<uint32_t>(t.cp_list.size()));
  for (uint32_t word = 0; word < JDB_EXCL_WORDS; word++) {
    uint32_t bits = 0;
    for (int b = 0; b < 32; b++) {
      int k = static_cast<int>(word * 32 + b);
      if (k < t.fft_size && t.excluded[k]) bits |= 1u << b;
    }
    w(JDB_EXCL(word), bits);
  }
  const std::vector<int32_t> coefficients =
      t.coefficients.empty() ? estimator_table(t.fft_size, t.prefix, t.est_half) : t.coefficients;
  for (size_t i = 0; i < coefficients.size() && i < JDB_COEF_ENTRIES; i++) {
    w(JDB_COEF(i), static_cast<uint32_t>(coefficients[i]) & JDB_COEF_MASK);
  }
  wait_tables_idle(env, ch);
}

void program_live(Env& env, int ch, const LiveSettings& live) {
  auto w = [&](uint32_t offset, uint32_t value) { env.write_ok(chan_addr(ch, offset), value); };
  w(JDB_ACQ, live.acq);
  w(JDB_CAR_GAIN_ACQ, live.car_gain_acq);
  w(JDB_CAR_GAIN_TRACK, live.car_gain_track);
  w(JDB_TIM_GAIN_ACQ, live.tim_gain_acq);
  w(JDB_TIM_GAIN_TRACK, live.tim_gain_track);
  w(JDB_GEAR, live.gear);
  w(JDB_COUPLE_RATIO, live.couple_ratio);
  w(JDB_LOCK, live.lock);
  w(JDB_LOSS, live.loss);
}

void commit(Env& env, int ch, uint16_t symbol) { env.write_ok(chan_addr(ch, JDB_COMMIT), jdb_commit_word(symbol)); }

void cancel(Env& env, int ch) { env.write_ok(chan_addr(ch, JDB_COMMIT), JDB_COMMIT_CANCEL); }

void enable_channel(Env& env, int ch, const LiveSettings& live) {
  uint32_t ctrl = JDB_CTRL_ENABLE | (live.blind ? JDB_CTRL_BLIND : 0) | (live.couple ? JDB_CTRL_COUPLE : 0);
  env.write_ok(chan_addr(ch, JDB_CTRL), ctrl);
}

ChannelState read_state(Env& env, int ch) {
  uint32_t value = env.read_ok(chan_addr(ch, JDB_STATE));
  ChannelState state;
  state.state = static_cast<int>(jdb_get(value, JDB_STATE_STATE_SHIFT, JDB_STATE_STATE_MASK));
  state.epoch = static_cast<int>(jdb_get(value, JDB_STATE_EPOCH_SHIFT, JDB_STATE_EPOCH_MASK));
  int offset = static_cast<int>(jdb_get(value, JDB_STATE_INT_OFFSET_SHIFT, JDB_STATE_INT_OFFSET_MASK));
  state.int_offset = (offset & 0x10) ? offset - 32 : offset;
  state.sp_phase = static_cast<int>(jdb_get(value, JDB_STATE_SP_PHASE_SHIFT, JDB_STATE_SP_PHASE_MASK));
  return state;
}

uint32_t commit_status(Env& env, int ch) { return env.read_ok(chan_addr(ch, JDB_COMMIT_STATUS)); }

uint32_t read_counter(Env& env, int ch, int event) { return env.read_ok(chan_addr(ch, JDB_COUNTER(event))); }

void bring_up(Env& env, int ch, const TableSet& tables, const LiveSettings& live) {
  program_shadow(env, ch, tables);
  commit(env, ch, 0);
  program_live(env, ch, live);
  enable_channel(env, ch, live);
}

}  // namespace jdb
