// Checks of the bench itself: reference generator, ideal receiver and output checker
#include "estimator_coefs.h"
#include "registry.h"
#include "scenario.h"

namespace jdb {
namespace {

std::vector<uint64_t> encode(const ChannelRig& rig, int64_t tx_symbol, const IdealSymbol& ideal, uint16_t number,
                             std::vector<bool>& last, std::vector<uint16_t>& user) {
  const TxSymbol& sent = rig.tx.symbols()[tx_symbol];
  const TableSet& tables = rig.tx.tables(sent.table_id);
  std::vector<uint64_t> data;
  for (int k = 0; k < sent.fft_size; k++) {
    CellType type = tables.cell(k, sent.pattern_index);
    if (type == CellType::Excluded) continue;
    cplx value = ideal.equalized[k] * OUTPUT_UNIT;
    uint64_t re = static_cast<uint16_t>(static_cast<int16_t>(std::lround(value.real())));
    uint64_t im = static_cast<uint16_t>(static_cast<int16_t>(std::lround(value.imag())));
    data.push_back(re | (im << 16) | (uint64_t{100} << 32) | (static_cast<uint64_t>(k) << 40) |
                   (static_cast<uint64_t>(type) << 53));
  }
  last.assign(data.size(), false);
  last.back() = true;
  user.assign(data.size(), number);
  return data;
}

Register model_selfcheck("model_selfcheck", 1, 1000, [](Env& env) {
  // Reference generator against the worked example
  LfsrConfig example{0x9, 0x1, 4};
  std::vector<uint8_t> bits = lfsr_sequence(example, 5);
  const uint8_t expected[5] = {0, 0, 0, 1, 1};
  for (int i = 0; i < 5; i++) {
    if (bits[i] != expected[i]) fail(format("LFSR example bit %d is %d", i, bits[i]));
  }

  // Smoothing sets as programmed: each reproduces the channel of any delay up to the prefix
  for (int n : {4096, 8192}) {
    for (int prefix : {192, 1024}) {
      std::vector<int32_t> table = estimator_table(n, prefix, 8);
      auto taps_at = [&](int entry, int count) {
        std::vector<double> taps;
        for (int i = 0; i < count; i++) taps.push_back(table[entry + i] / 32768.0);
        return taps;
      };
      double worst = smoothing_error(taps_at(0, 17), -8, n, prefix);
      for (int d = 0; d < 8; d++) worst = std::max(worst, smoothing_error(taps_at(32 + 16 * d, d + 9), -d, n, prefix));
      if (worst > from_db10(-70.0)) fail(format("smoothing set error %.1f dB for N %d, prefix %d", db10(worst), n, prefix));
    }
  }

  // Ideal receiver at the link's SNR
  LinkSpec spec;
  auto rig = make_rig("model", spec, seed_from_name(env.name()));
  const int64_t samples = 2 * (rig->tables.fft_size + rig->tables.prefix) * 14;
  for (int64_t i = 0; i < samples; i++) rig->channel.next();
  double error = 0, signal = 0;
  for (int s = 2; s < 10; s++) {
    IdealSymbol ideal = rig->ideal.receive(s, rig->tables.backoff);
    if (!ideal.valid) fail(format("ideal receiver has no samples for symbol %d", s));
    error += ideal.error_power;
    signal += ideal.signal_power;
  }
  const double mer = db10(signal / error);
  note(format("ideal MER %.2f dB at %.1f dB SNR", mer, spec.snr_db));
  if (std::fabs(mer - spec.snr_db) > 1.0) fail(format("ideal receiver MER %.2f dB, SNR %.1f dB", mer, spec.snr_db));

  // The checker passes a correct stream and catches each kind of fault
  std::vector<bool> last;
  std::vector<uint16_t> user;
  for (int s = 2; s < 6; s++) {
    IdealSymbol ideal = rig->ideal.receive(s, rig->tables.backoff);
    auto data = encode(*rig, s, ideal, static_cast<uint16_t>(s + 100), last, user);
    rig->checker.check(data, last, user, 0, false);
  }
  if (rig->checker.tx_offset() != -100) fail("checker aligned to the wrong sent symbol");

  struct Fault {
    const char* name;
    std::function<void(std::vector<uint64_t>&, std::vector<bool>&, std::vector<uint16_t>&)> apply;
  };
  const std::vector<Fault> faults = {
      {"missing beat", [](auto& d, auto& l, auto& u) { d.erase(d.begin() + 7); l.erase(l.begin() + 7); u.erase(u.begin() + 7); }},
      {"swapped beats", [](auto& d, auto&, auto&) { std::swap(d[20], d[21]); }},
      {"wrong type", [](auto& d, auto&, auto&) { d[30] ^= uint64_t{1} << 53; }},
      {"early tlast", [](auto&, auto& l, auto&) { l[40] = true; }},
      {"tuser change", [](auto&, auto&, auto& u) { u[50]++; }},
      {"nonzero pad", [](auto& d, auto&, auto&) { d[60] |= uint64_t{1} << 60; }},
  };
  int symbol = 6;
  for (const auto& fault : faults) {
    IdealSymbol ideal = rig->ideal.receive(symbol, rig->tables.backoff);
    auto data = encode(*rig, symbol, ideal, static_cast<uint16_t>(symbol + 100), last, user);
    symbol++;
    fault.apply(data, last, user);
    bool caught = false;
    try {
      rig->checker.check(data, last, user, 0, false);
    } catch (const TestFailure&) {
      caught = true;
    }
    if (!caught) fail(format("checker missed a %s", fault.name));
  }
});

}  // namespace
}  // namespace jdb
