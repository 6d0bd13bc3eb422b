#include "tables.h"

#include <algorithm>
#include <fstream>
#include <sstream>
#include <stdexcept>


namespace jdb {

const char* cell_type_name(CellType type) {
  switch (type) {
    case CellType::Data: return "data";
    case CellType::Plc: return "plc";
    case CellType::ContinuousPilot: return "cp";
    case CellType::ScatteredPilot: return "sp";
    case CellType::Excluded: return "excluded";
  }
  return "?";
}

std::vector<uint8_t> lfsr_sequence(const LfsrConfig& config, int count) {
  std::vector<uint8_t> bits(count, 0);
  const int length = std::min(config.length, 16);
  if (length <= 0) return bits;
  const uint32_t mask = (1u << length) - 1u;
  uint32_t state = config.seed & mask;
  for (int i = 0; i < count; i++) {
    bits[i] = (state >> (length - 1)) & 1u;
    uint32_t feedback = __builtin_parity(state & config.poly & mask);
    state = ((state << 1) | feedback) & mask;
  }
  return bits;
}

void TableSet::exclude_range(int first, int last) {
  for (int k = std::max(first, 0); k <= std::min(last, fft_size - 1); k++) excluded[k] = 1;
}

bool TableSet::is_cp(int k) const {
  return std::binary_search(cp_list.begin(), cp_list.end(), k);
}

bool TableSet::is_sp(int k, int pattern_index) const {
  if (sp.spacing == 0) return false;
  int phase = (k - sp.offset - sp.shift * (pattern_index % sp.period)) % sp.spacing;
  if (phase < 0) phase += sp.spacing;
  return phase == 0;
}

CellType TableSet::cell(int k, int pattern_index) const {
  if (is_excluded(k)) return CellType::Excluded;
  if (is_cp(k)) return CellType::ContinuousPilot;
  if (is_plc(k)) return CellType::Plc;
  if (is_sp(k, pattern_index)) return CellType::ScatteredPilot;
  return CellType::Data;
}

int TableSet::active_count() const {
  int count = 0;
  for (int k = 0; k < fft_size; k++) count += excluded[k] ? 0 : 1;
  return count;
}

TableSet load_tables(const std::string& path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open table file " + path);
  TableSet tables;
  bool sized = false;
  std::string line;
  while (std::getline(in, line)) {
    auto hash = line.find('#');
    if (hash != std::string::npos) line.resize(hash);
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key)) continue;
    if (key == "fft_size") {
      fields >> tables.fft_size;
      tables.excluded.assign(tables.fft_size, 0);
      tables.scale = (tables.fft_size == 8192) ? 0x135a : 0x1ab4;
      sized = true;
    } else if (!sized) {
      throw std::runtime_error(path + ": fft_size must come first");
    } else if (key == "prefix") {
      fields >> tables.prefix;
    } else if (key == "rolloff") {
      fields >> tables.rolloff;
    } else if (key == "backoff") {
      fields >> tables.backoff;
    } else if (key == "cp") {
      int k;
      while (fields >> k) tables.cp_list.push_back(k);
    } else if (key == "exclude") {
      int first, last;
      fields >> first >> last;
      tables.exclude_range(first, last);
    } else if (key == "sp") {
      fields >> tables.sp.spacing >> tables.sp.shift >> tables.sp.offset >> tables.sp.period;
    } else if (key == "plc") {
      fields >> tables.plc_start >> tables.plc_width;
    } else if (key == "scale") {
      fields >> std::hex >> tables.scale >> std::dec;
    } else if (key == "est") {
      fields >> tables.est_half >> tables.est_avg_acq >> tables.est_avg_track >> tables.est_noise_avg >> tables.est_age_limit;
    } else if (key == "pilot_amplitude") {
      fields >> tables.pilot_amplitude;
    } else if (key == "cp_lfsr") {
      fields >> std::hex >> tables.cp_lfsr.poly >> tables.cp_lfsr.seed >> std::dec >> tables.cp_lfsr.length;
    } else if (key == "sp_lfsr") {
      fields >> std::hex >> tables.sp_lfsr.poly >> tables.sp_lfsr.seed >> std::dec >> tables.sp_lfsr.length;
    } else {
      throw std::runtime_error(path + ": unknown key " + key);
    }
  }
  std::sort(tables.cp_list.begin(), tables.cp_list.end());
  return tables;
}

}  // namespace jdb
