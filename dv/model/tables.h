// One table set as firmware programs it, and the per-subcarrier rules
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace jdb {

enum class CellType { Data = 0, Plc = 1, ContinuousPilot = 2, ScatteredPilot = 3, Excluded = 4 };

const char* cell_type_name(CellType type);

struct LfsrConfig {
  uint32_t poly = 0;
  uint32_t seed = 1;
  int length = 11;
};

// Reference bit sequence, one bit per subcarrier from index 0
std::vector<uint8_t> lfsr_sequence(const LfsrConfig& config, int count);

struct ScatteredPattern {
  int spacing = 8;
  int shift = 1;
  int offset = 0;
  int period = 8;
};

struct TableSet {
  int fft_size = 4096;
  int prefix = 192;
  int rolloff = 64;
  int backoff = 32;
  std::vector<int> cp_list;
  ScatteredPattern sp;
  double pilot_amplitude = 2.0;
  std::vector<uint8_t> excluded;
  int plc_start = 0;
  int plc_width = 0;
  LfsrConfig cp_lfsr;
  LfsrConfig sp_lfsr;

  int scale = 0x02b4;  // the FFT description's schedule for 4K, 0x035a for 8K
  std::vector<int32_t> coefficients;  // estimator table, empty leaves it as it is

  // Estimator settings
  int est_half = 8;
  int est_avg_acq = 1;
  int est_avg_track = 3;
  int est_noise_avg = 3;
  int est_age_limit = 24;

  void exclude_range(int first, int last);
  bool is_excluded(int k) const { return excluded[k] != 0; }
  bool is_cp(int k) const;
  bool is_plc(int k) const { return plc_width > 0 && k >= plc_start && k < plc_start + plc_width; }
  bool is_sp(int k, int pattern_index) const;
  CellType cell(int k, int pattern_index) const;
  int active_count() const;
};

// Text form kept in tests/cases: "key value..." lines
TableSet load_tables(const std::string& path);

}  // namespace jdb
