// Port access to jdb_rx_top for either channel count
#pragma once

#include <cstdint>

#include "Vjdb_rx_top.h"

#ifndef JDB_DV_CHANNELS
#error "JDB_DV_CHANNELS must match the NUM_CHANNELS the model was built with"
#endif

namespace jdb {

constexpr int NUM_CHANNELS = JDB_DV_CHANNELS;

class Dut {
 public:
  Vjdb_rx_top top;

  void set_bit(uint8_t& field, int ch, bool value) {
    field = static_cast<uint8_t>((field & ~(1u << ch)) | (static_cast<unsigned>(value) << ch));
  }
  static bool get_bit(uint8_t field, int ch) { return (field >> ch) & 1u; }

  void set_chan_rst_n(int ch, bool value) { set_bit(top.i_chan_rst_n, ch, value); }
  void set_sample_valid(int ch, bool value) { set_bit(top.i_sample_valid, ch, value); }
  void set_tready(int ch, bool value) { set_bit(top.i_axis_tready, ch, value); }
  bool sample_valid(int ch) const { return get_bit(top.i_sample_valid, ch); }
  bool sample_ready(int ch) const { return get_bit(top.o_sample_ready, ch); }
  bool tready(int ch) const { return get_bit(top.i_axis_tready, ch); }
  bool tvalid(int ch) const { return get_bit(top.o_axis_tvalid, ch); }
  bool tlast(int ch) const { return get_bit(top.o_axis_tlast, ch); }

#if JDB_DV_CHANNELS == 1
  void set_sample(int, uint32_t value) { top.i_sample = value; }
  uint64_t tdata(int) const { return top.o_axis_tdata; }
  uint16_t tuser(int) const { return top.o_axis_tuser; }
#else
  void set_sample(int ch, uint32_t value) {
    uint64_t mask = 0xffffffffull << (32 * ch);
    top.i_sample = (top.i_sample & ~mask) | (static_cast<uint64_t>(value) << (32 * ch));
  }
  uint64_t tdata(int ch) const {
    return (static_cast<uint64_t>(top.o_axis_tdata[2 * ch + 1]) << 32) | top.o_axis_tdata[2 * ch];
  }
  uint16_t tuser(int ch) const { return static_cast<uint16_t>(top.o_axis_tuser >> (16 * ch)); }
#endif
};

}  // namespace jdb
