#include "ideal_rx.h"

namespace jdb {

namespace {
constexpr int TAPS = 256;
}

IdealReceiver::IdealReceiver(const Transmitter& tx, const Channel& channel)
    : tx_(tx), channel_(channel), kernel_(TAPS, 0.26, 9.0, 4096) {}

IdealSymbol IdealReceiver::receive(int64_t tx_symbol, int backoff) const {
  IdealSymbol result;
  const TxSymbol& sent = tx_.symbols().at(tx_symbol);
  const TableSet& tables = tx_.tables(sent.table_id);
  const int n = sent.fft_size;
  const auto& re = channel_.stored_re();
  const auto& im = channel_.stored_im();
  const int64_t stored = static_cast<int64_t>(re.size());
  const double window_start = sent.start + sent.prefix - backoff;

  // Carrier removed once over the span the interpolator reads
  const int64_t low = static_cast<int64_t>(std::floor(channel_.rx_index_at(window_start))) - TAPS / 2;
  const int64_t high = static_cast<int64_t>(std::ceil(channel_.rx_index_at(window_start + n))) + TAPS / 2;
  if (low < 0 || high >= stored) return result;
  std::vector<cplx> baseband(high - low + 1);
  for (int64_t m = low; m <= high; m++) {
    baseband[m - low] = cplx(re[m], im[m]) * std::polar(1.0 / channel_.scale(), -channel_.carrier_phase(m));
  }

  // Resample at the transmitter's sample times
  std::vector<cplx> samples(n);
  std::vector<double> weights(TAPS);
  double pn_sum = 0.0;
  for (int i = 0; i < n; i++) {
    double r = channel_.rx_index_at(window_start + i);
    int64_t base = static_cast<int64_t>(std::floor(r));
    int64_t first = base - TAPS / 2 + 1;
    kernel_.weights(r - base, weights.data());
    cplx value = 0.0;
    const cplx* source = &baseband[first - low];
    for (int t = 0; t < TAPS; t++) value += weights[t] * source[t];
    samples[i] = value;
    pn_sum += channel_.phase_noise(base);
  }
  const double common_phase = pn_sum / n;

  fft(samples, false);

  // Equalize with the true channel, backoff ramp and common phase
  result.equalized.assign(n, 0.0);
  for (int k = 0; k < n; k++) {
    CellType type = tables.cell(k, sent.pattern_index);
    if (type == CellType::Excluded) continue;
    int bin = index_to_bin(k, n);
    cplx reference = channel_.channel_gain(k, n) * std::polar(1.0, -2.0 * PI * bin * backoff / n + common_phase);
    cplx value = samples[bin] / reference;
    result.equalized[k] = value;
    if (type == CellType::Data) {
      cplx sent_cell(sent.cells[k]);
      result.error_power += std::norm(value - sent_cell);
      result.signal_power += std::norm(sent_cell);
      result.cells++;
    }
  }
  result.valid = true;
  return result;
}

double residual_delay(const std::vector<cplx>& equalized, const TxSymbol& sent, const TableSet& tables) {
  // Weighted least squares of phase on subcarrier index
  double sw = 0, sk = 0, sp = 0, skk = 0, skp = 0;
  for (int k = 0; k < sent.fft_size; k++) {
    CellType type = tables.cell(k, sent.pattern_index);
    if (type == CellType::Excluded) continue;
    cplx sent_cell(sent.cells[k]);
    if (std::norm(sent_cell) < 1e-9 || std::norm(equalized[k]) < 1e-12) continue;
    double phase = std::arg(equalized[k] * std::conj(sent_cell));
    double w = std::norm(sent_cell);
    sw += w;
    sk += w * k;
    sp += w * phase;
    skk += w * k * k;
    skp += w * k * phase;
  }
  double det = sw * skk - sk * sk;
  if (sw <= 0 || det <= 0) return 0.0;
  double slope = (sw * skp - sk * sp) / det;
  // A delay of d samples turns subcarrier k by -2 pi k d / N
  return -slope * sent.fft_size / (2.0 * PI);
}

}  // namespace jdb
