#include "rig.h"

namespace jdb {

ChannelRig::ChannelRig(const std::string& name, const TableSet& t, const ChannelConfig& config, uint64_t seed,
                       int pattern_start)
    : tables(t),
      tx(t, seed, pattern_start),
      channel(config, tx, seed ^ 0x9e3779b97f4a7c15ull),
      ideal(tx, channel),
      banks(t),
      checker(name, tx, ideal, banks),
      label(name) {}

void ChannelRig::attach(Env& env, int channel_number) {
  ch = channel_number;
  env.source[ch].generator = [this, &env] {
    if (first_sample_cycle < 0) first_sample_cycle = env.cycle();
    return channel.next();
  };
  env.source[ch].enabled = true;
}

int ChannelRig::drain(Env& env, bool with_ideal) {
  int count = 0;
  auto& symbols = env.monitor[ch].symbols;
  while (!symbols.empty()) {
    OutSymbol symbol = std::move(symbols.front());
    symbols.pop_front();
    if (first_output_cycle < 0) first_output_cycle = symbol.beats.front().cycle;
    std::vector<uint64_t> data;
    std::vector<bool> last;
    std::vector<uint16_t> user;
    for (const auto& beat : symbol.beats) {
      data.push_back(beat.data);
      last.push_back(beat.last);
      user.push_back(beat.user);
    }
    reports.push_back(checker.check(data, last, user, symbol.end_cycle, with_ideal));
    count++;
  }
  return count;
}

}  // namespace jdb
