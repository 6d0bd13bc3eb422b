// Channel from the transmitter to the 409.6 Msps receiver input
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "dsp.h"
#include "transmitter.h"

namespace jdb {

struct Echo {
  int delay = 0;  // 204.8 Msps samples
  cplx gain;
};

struct ChannelConfig {
  std::vector<Echo> echoes;               // the direct path is added unless given
  double snr_db = 45.0;                   // per subcarrier, data cells, average channel
  double cfo_subcarriers = 0.0;           // of the first table set's spacing
  double sco_ppm = 0.0;
  double phase_noise_step = 1e-5;         // rad rms per input sample
  double interferer_db = -200.0;          // above a data cell, per bin
  double interferer_index = 0.0;          // subcarrier index, may be fractional
  double headroom_db = 12.0;              // full scale over RMS
  double start_offset = 0.0;              // tx sample time of the first input sample
};

struct ClockSegment {
  int64_t first = 0;   // input sample index
  double position;     // tx sample time at `first`
  double step;         // tx samples per input sample
};

class Channel {
 public:
  Channel(const ChannelConfig& config, Transmitter& tx, uint64_t seed);

  // Next 409.6 Msps input sample as {im, re} 16-bit, and its index
  uint32_t next();
  int64_t produced() const { return produced_; }

  // Changes the clock offset from the next sample on
  void set_sco_ppm(double ppm);
  // A fade: signal and interferer gone, noise still there
  void set_muted(bool muted) { muted_ = muted; }

  // Truth for the ideal receiver
  double position(int64_t m) const;
  double rx_index_at(double tx_time) const;
  double carrier_phase(int64_t m) const;
  double phase_noise(int64_t m) const;
  cplx channel_gain(int k, int fft_size) const;
  double scale() const { return scale_; }
  const std::vector<int16_t>& stored_re() const { return rx_re_; }
  const std::vector<int16_t>& stored_im() const { return rx_im_; }
  int64_t clipped() const { return clipped_; }
  const ChannelConfig& config() const { return config_; }

 private:
  cplx echoed(int64_t n);

  ChannelConfig config_;
  Transmitter& tx_;
  Rng rng_;
  SincKernel kernel_;
  std::vector<double> weights_;
  std::deque<cplx> echo_buffer_;
  int64_t echo_base_ = 0;
  std::vector<ClockSegment> segments_;
  double next_position_;
  double cfo_step_;
  double scale_;
  double noise_var_;
  double interferer_amplitude_;
  double interferer_step_;
  double pn_phase_ = 0.0;
  bool muted_ = false;
  int64_t produced_ = 0;
  int64_t clipped_ = 0;
  std::vector<int16_t> rx_re_;
  std::vector<int16_t> rx_im_;
  std::vector<float> pn_log_;
};

}  // namespace jdb
