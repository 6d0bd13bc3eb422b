// Register-level programming of a channel, as firmware would do it
#pragma once

#include <cmath>
#include <cstdint>

#include "env.h"
#include "tables.h"

extern "C" {
#include "jdb_regs.h"
}

namespace jdb {

struct LiveSettings {
  bool blind = true;
  bool couple = false;
  uint32_t acq = JDB_ACQ_RESET_VALUE;
  uint32_t car_gain_acq = JDB_CAR_GAIN_ACQ_RESET_VALUE;
  uint32_t car_gain_track = JDB_CAR_GAIN_TRACK_RESET_VALUE;
  uint32_t tim_gain_acq = JDB_TIM_GAIN_ACQ_RESET_VALUE;
  uint32_t tim_gain_track = JDB_TIM_GAIN_TRACK_RESET_VALUE;
  uint32_t gear = JDB_GEAR_RESET_VALUE;
  uint32_t couple_ratio = 0;
  uint32_t lock = JDB_LOCK_RESET_VALUE;
  uint32_t loss = JDB_LOSS_RESET_VALUE;
};

LiveSettings link_live_settings(int fft_size, int prefix);

struct ChannelState {
  int state = 0;
  int epoch = 0;
  int int_offset = 0;
  int sp_phase = 0;
};

inline uint32_t chan_addr(int ch, uint32_t offset) { return JDB_CHAN_REG(ch, offset); }

// WINDOW_ALIGN in OFDM samples, signed Q12.20, positive when the windows moved earlier
inline double window_align_samples(uint32_t raw) { return std::ldexp(static_cast<double>(static_cast<int32_t>(raw)), -20); }

void wait_tables_idle(Env& env, int ch);
void program_shadow(Env& env, int ch, const TableSet& tables);
void program_live(Env& env, int ch, const LiveSettings& live);
void commit(Env& env, int ch, uint16_t symbol);
void cancel(Env& env, int ch);
void enable_channel(Env& env, int ch, const LiveSettings& live);
ChannelState read_state(Env& env, int ch);
uint32_t commit_status(Env& env, int ch);
uint32_t read_counter(Env& env, int ch, int event);

// Global reset, table sweep, shadow written and committed, channel enabled
void bring_up(Env& env, int ch, const TableSet& tables, const LiveSettings& live);

}  // namespace jdb
