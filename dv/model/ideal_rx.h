// Double-precision receiver given the true channel, clock and carrier
#pragma once

#include <vector>

#include "channel.h"
#include "transmitter.h"

namespace jdb {

struct IdealSymbol {
  bool valid = false;
  std::vector<cplx> equalized;  // by subcarrier index, zero where not active
  double error_power = 0.0;     // data cells
  double signal_power = 0.0;
  int cells = 0;
};

class IdealReceiver {
 public:
  IdealReceiver(const Transmitter& tx, const Channel& channel);

  // FFT window placed `backoff` samples before the end of the prefix
  IdealSymbol receive(int64_t tx_symbol, int backoff) const;

 private:
  const Transmitter& tx_;
  const Channel& channel_;
  SincKernel kernel_;
};

// Phase slope fit of equalized cells against the sent cells, in samples of delay
double residual_delay(const std::vector<cplx>& equalized, const TxSymbol& sent, const TableSet& tables);

}  // namespace jdb
