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
  const int64_t samples = 2 * (rig->tables.fft_size + rig->tables.prefix) * 20;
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

  auto first_data_beat = [](const std::vector<uint64_t>& data, size_t from) {
    size_t beat = from;
    while (beat < data.size() && ((data[beat] >> 53) & 3) != static_cast<uint64_t>(CellType::Data)) beat++;
    if (beat == data.size()) fail("no data beat to corrupt");
    return beat;
  };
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
      {"data beat with I and Q signs flipped", [&](auto& d, auto&, auto&) { d[first_data_beat(d, d.size() / 2)] ^= 0x80008000ull; }},
      {"symbol numbered one ahead", [](auto&, auto&, auto& u) { for (auto& number : u) number++; }},
      {"symbol numbered as the one before", [](auto&, auto&, auto& u) { for (auto& number : u) number--; }},
  };

  // Each fault goes to its own checker, aligned on the symbol before, so that a rejection
  // can only come from the fault. The same symbol without the fault must pass first.
  int symbol = 6;
  for (const auto& fault : faults) {
    auto offered = [&](bool faulty) {
      OutputChecker checker("model", rig->tx, rig->ideal, rig->banks);
      for (int s = symbol - 1; s <= symbol; s++) {
        IdealSymbol ideal = rig->ideal.receive(s, rig->tables.backoff);
        auto data = encode(*rig, s, ideal, static_cast<uint16_t>(s + 100), last, user);
        if (s == symbol && faulty) fault.apply(data, last, user);
        try {
          checker.check(data, last, user, 0, false);
        } catch (const TestFailure& failure) {
          if (s != symbol) fail(format("checker refused the clean symbol before the %s", fault.name));
          return std::string(failure.what());
        }
      }
      return std::string();
    };
    const std::string clean = offered(false);
    if (!clean.empty()) fail(format("checker refused symbol %d without the %s: %s", symbol, fault.name, clean.c_str()));
    const std::string reason = offered(true);
    if (reason.empty()) fail(format("checker missed a %s", fault.name));
    note(format("%s caught: %s", fault.name, reason.c_str()));
    symbol++;
  }
});

}  // namespace
}  // namespace jdb
