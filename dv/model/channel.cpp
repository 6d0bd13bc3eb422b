#include "channel.h"

#include <algorithm>

namespace jdb {

namespace {
constexpr int INTERP_TAPS = 128;
constexpr int PN_DECIMATION = 64;
}  // namespace

Channel::Channel(const ChannelConfig& config, Transmitter& tx, uint64_t seed)
    : config_(config), tx_(tx), rng_(seed), kernel_(INTERP_TAPS, 0.5, 10.0, 4096), weights_(INTERP_TAPS) {
  if (config_.echoes.empty() || config_.echoes[0].delay != 0) {
    config_.echoes.insert(config_.echoes.begin(), Echo{0, cplx(1.0, 0.0)});
  }
  const TableSet& tables = tx_.tables(0);
  const int n = tables.fft_size;

  segments_.push_back(ClockSegment{0, config_.start_offset, 0.5 * (1.0 + config_.sco_ppm * 1e-6)});
  next_position_ = config_.start_offset;
  cfo_step_ = 2.0 * PI * config_.cfo_subcarriers / (2.0 * n);

  double echo_power = 0.0;
  for (const auto& echo : config_.echoes) echo_power += std::norm(echo.gain);

  // Average signal power per tx sample from the first symbol's cell classes
  double cell_power = 0.0;
  for (int k = 0; k < n; k++) {
    CellType type = tables.cell(k, 0);
    if (type == CellType::ContinuousPilot || type == CellType::ScatteredPilot) {
      cell_power += tables.pilot_amplitude * tables.pilot_amplitude;
    } else if (type != CellType::Excluded) {
      cell_power += 1.0;
    }
  }
  const double signal_power = cell_power / n * echo_power;

  // Noise over the full 409.6 MHz: half of it falls in the 204.8 MHz band
  noise_var_ = 2.0 * echo_power / from_db10(config_.snr_db);

  // A tone of amplitude c puts c^2 N into its bin
  interferer_amplitude_ = std::sqrt(from_db10(config_.interferer_db) * echo_power / n);
  interferer_step_ = 2.0 * PI * (config_.interferer_index - n / 2) / n;

  const double total = signal_power + noise_var_ + interferer_amplitude_ * interferer_amplitude_;
  scale_ = 32767.0 * std::pow(10.0, -config_.headroom_db / 20.0) / std::sqrt(total);
}

void Channel::set_sco_ppm(double ppm) {
  segments_.push_back(ClockSegment{produced_, next_position_, 0.5 * (1.0 + ppm * 1e-6)});
}

cplx Channel::echoed(int64_t n) {
  if (n < 0) return 0.0;
  while (echo_base_ + static_cast<int64_t>(echo_buffer_.size()) <= n) {
    int64_t index = echo_base_ + static_cast<int64_t>(echo_buffer_.size());
    cplx sum = 0.0;
    for (const auto& echo : config_.echoes) {
      int64_t source = index - echo.delay;
      if (source >= 0) sum += echo.gain * tx_.sample(source);
    }
    echo_buffer_.push_back(sum);
  }
  return echo_buffer_[n - echo_base_];
}

uint32_t Channel::next() {
  const double position = next_position_;
  const int64_t base = static_cast<int64_t>(std::floor(position));
  const double frac = position - base;

  // Drop history that no later output can need
  const int64_t oldest = base - INTERP_TAPS / 2 + 1;
  while (echo_base_ < oldest && !echo_buffer_.empty()) {
    echo_buffer_.pop_front();
    echo_base_++;
  }
  int max_delay = 0;
  for (const auto& echo : config_.echoes) max_delay = std::max(max_delay, echo.delay);
  tx_.release_before(oldest - max_delay - 1);

  // Interpolation to the receiver's clock
  kernel_.weights(frac, weights_.data());
  cplx value = 0.0;
  for (int i = 0; i < INTERP_TAPS; i++) value += weights_[i] * echoed(oldest + i);

  // Interferer rides with the signal, then carrier offset and phase noise
  if (interferer_amplitude_ > 0.0) value += std::polar(interferer_amplitude_, interferer_step_ * position);
  if (muted_) value = 0.0;
  if (produced_ % PN_DECIMATION == 0) pn_log_.push_back(static_cast<float>(pn_phase_));
  value *= std::polar(1.0, cfo_step_ * produced_ + pn_phase_);
  pn_phase_ += config_.phase_noise_step * rng_.gauss();
  value += std::sqrt(noise_var_) * rng_.cgauss();

  // Scale and quantize
  value *= scale_;
  auto quantize = [this](double x) {
    double r = std::round(x);
    if (r > 32767.0 || r < -32768.0) clipped_++;
    return static_cast<int16_t>(std::min(32767.0, std::max(-32768.0, r)));
  };
  int16_t re = quantize(value.real());
  int16_t im = quantize(value.imag());
  rx_re_.push_back(re);
  rx_im_.push_back(im);

  produced_++;
  next_position_ += segments_.back().step;
  return (static_cast<uint32_t>(static_cast<uint16_t>(im)) << 16) | static_cast<uint16_t>(re);
}

double Channel::position(int64_t m) const {
  auto after = std::upper_bound(segments_.begin(), segments_.end(), m,
                                [](int64_t value, const ClockSegment& s) { return value < s.first; });
  const ClockSegment& segment = *(after - 1);
  return segment.position + (m - segment.first) * segment.step;
}

double Channel::rx_index_at(double tx_time) const {
  const ClockSegment* found = &segments_.front();
  for (const auto& segment : segments_) {
    if (segment.position <= tx_time) found = &segment;
  }
  return found->first + (tx_time - found->position) / found->step;
}

double Channel::carrier_phase(int64_t m) const { return cfo_step_ * m; }

double Channel::phase_noise(int64_t m) const {
  size_t slot = static_cast<size_t>(m / PN_DECIMATION);
  if (slot + 1 >= pn_log_.size()) return pn_log_.empty() ? 0.0 : pn_log_.back();
  double mix = static_cast<double>(m % PN_DECIMATION) / PN_DECIMATION;
  return pn_log_[slot] + mix * (pn_log_[slot + 1] - pn_log_[slot]);
}

cplx Channel::channel_gain(int k, int fft_size) const {
  const int bin = index_to_bin(k, fft_size);
  cplx gain = 0.0;
  for (const auto& echo : config_.echoes) gain += echo.gain * std::polar(1.0, -2.0 * PI * bin * echo.delay / fft_size);
  return gain;
}

}  // namespace jdb
