// Window start times reported by the bound timing probe
#pragma once

#include <cstdint>
#include <vector>

#include "rig.h"

namespace jdb {

struct ProbeWindow {
  uint16_t symbol = 0;
  uint8_t epoch = 0;
  int resets = 0;        // channel resets before the window, counted from the first window on
  int64_t position = 0;  // input samples since the channel reset, 30 fraction bits
};

struct WindowTiming {
  int symbols = 0;
  double mean = 0.0;  // 204.8 Msps samples, positive when the window starts late
  double rms = 0.0;
  double spread = 0.0;  // rms about the mean
  double peak = 0.0;
};

const std::vector<ProbeWindow>& probe_windows(int ch);

// Window starts of the checked output symbols from `skip` on, against the channel model
WindowTiming window_timing(const Env& env, const ChannelRig& rig, size_t skip);

// Start of any probed window against the nearest sent symbol's prefix less the backoff, in
// 204.8 Msps samples, positive when late. It also covers windows that never reach the output.
double probe_window_error(const Env& env, const ChannelRig& rig, const ProbeWindow& window);

// First window of the last schedule in a list of probed windows. A schedule ends only with a
// return to search, which steps the epoch, or with a channel reset, so a change of either
// starts a new one and an alignment move of any size does not.
size_t schedule_start(const std::vector<ProbeWindow>& list);

// Error of the first window after the last acquisition, where the schedule was last replaced.
// The last window's epoch must be the one of the last STATE polled in lock.
double acquired_window_error(const Env& env, const ChannelRig& rig);

}  // namespace jdb
