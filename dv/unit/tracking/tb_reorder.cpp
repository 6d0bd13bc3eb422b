// Symbol banks: reservations, frame filter, both passes and the symbol-done events
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>

#include "Vjdb_reorder.h"
#include "verilated.h"

namespace {

constexpr int kStateTrack = 4;
constexpr int kPads = 8;

uint64_t make_tag(int channel, int epoch, int symbol, int mode, int bank, bool cut) {
  return (uint64_t(channel) << 51) | (uint64_t(epoch) << 47) | (uint64_t(symbol) << 31) |
         (uint64_t(mode) << 30) | (uint64_t(bank) << 16) | uint64_t(cut);
}

uint64_t bin_value(int symbol, int bin) {
  uint64_t re = (symbol * 7919 + bin * 3) & 0x3ffff;
  uint64_t im = (symbol * 104729 + bin * 5 + 1) & 0x3ffff;
  return (im << 18) | re;
}

int failures = 0;

void check(bool cond, const char* what, long cycle) {
  if (!cond) {
    if (failures < 10) std::printf("FAIL at cycle %ld: %s\n", cycle, what);
    failures++;
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto* top = new Vjdb_reorder;
  std::mt19937 rng(7);
  long cycle = 0;
  int sym_done = 0, collisions = 0, cuts = 0, p2_done = 0;
  std::deque<int> p1_reads;
  int beats = 0;
  int p2_symbol = -1;
  bool p2_running = false;
  int pass_state = 0;
  int p1_count = 0;

  auto tick = [&]() {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
    cycle++;
    sym_done += top->o_sym_done;
    collisions += top->o_bank_collision;
    cuts += top->o_frame_cut;
    p2_done += top->o_p2_done;

    // Pass 1: read a few subcarriers, check them three cycles later, then finish. A request
    // recorded after an edge was sampled at that edge.
    if (top->o_p1_start) {
      pass_state = 1;
      p1_count = 0;
      p2_symbol = int((top->o_p1_tag >> 31) & 0xffff);
    }
    p1_reads.push_back(top->i_p1_rd_en ? int(top->i_p1_rd_addr) : -1);
    if (p1_reads.size() > 2) {
      int addr = p1_reads.front();
      p1_reads.pop_front();
      if (addr >= 0) {
        int bin = (addr + 2048) & 4095;
        check(top->o_p1_rd_data == bin_value(p2_symbol, bin), "pass-1 read data", cycle);
      }
    }
    top->i_p1_rd_en = 0;
    top->i_p1_done = 0;
    if (pass_state == 1) {
      if (p1_count < 40) {
        top->i_p1_rd_en = 1;
        top->i_p1_rd_addr = rng() & 4095;
        p1_count++;
      } else if (p1_count == 40 + 5) {
        top->i_p1_done = 1;
        pass_state = 2;
      } else {
        p1_count++;
      }
    }

    // Pass 2: every subcarrier in order, then the pads
    if (top->o_p2_start) {
      check(top->o_p2_emit, "emit in track", cycle);
      p2_running = true;
      beats = 0;
    }
    uint64_t beat = top->o_p2_beat;
    if ((beat >> 52) & 1) {
      int index = int((beat >> 36) & 0x1fff);
      bool pad = (beat >> 51) & 1;
      bool first = (beat >> 50) & 1;
      bool last = (beat >> 49) & 1;
      check(p2_running, "beat outside pass 2", cycle);
      check(index == (beats & 0x1fff), "beat index", cycle);
      check(pad == (beats >= 4096), "pad flag", cycle);
      check(first == (beats == 0) && last == (beats == 4095), "first and last", cycle);
      uint64_t expect = pad ? 0 : bin_value(p2_symbol, (index + 2048) & 4095);
      check((beat & 0xfffffffffULL) == expect, "pass-2 data", cycle);
      beats++;
    }
    if (top->o_p2_done) {
      check(beats == 4096 + kPads, "beat count", cycle);
      p2_running = false;
      pass_state = 0;
    }
    top->i_p2_space_ok = (rng() % 4) != 0;
  };

  auto send_frame = [&](int channel, int epoch, int symbol, bool discard, bool cut) {
    for (int j = 0; j < 4096; j++) {
      int bin = (j * 1237) & 4095;
      top->i_fft_valid = 1;
      top->i_fft_first = j == 0;
      top->i_fft_last = j == 4095;
      top->i_fft_bin_num = bin;
      top->i_fft_bin = bin_value(symbol, bin);
      top->i_fft_tag = make_tag(channel, epoch, symbol, 0, symbol & 1, cut);
      top->i_fft_discard = discard;
      top->i_fft_sat = 0;
      tick();
    }
    top->i_fft_valid = 0;
  };

  // A frame of either size, with a check after every beat
  auto fill_frame = [&](int epoch, int symbol, int mode, const std::function<void(int)>& after) {
    int size = mode ? 8192 : 4096;
    for (int j = 0; j < size; j++) {
      int bin = (j * 1237) & (size - 1);
      top->i_fft_valid = 1;
      top->i_fft_first = j == 0;
      top->i_fft_last = j == size - 1;
      top->i_fft_bin_num = bin;
      top->i_fft_bin = bin_value(symbol, bin);
      top->i_fft_tag = make_tag(0, epoch, symbol, mode, symbol & 1, false);
      top->i_fft_discard = 0;
      top->i_fft_sat = 0;
      tick();
      top->i_admit = 0;
      after(j);
    }
    top->i_fft_valid = 0;
  };

  top->i_fft_valid = 0;
  top->i_fft_first = 0;
  top->i_fft_last = 0;
  top->i_fft_discard = 0;
  top->i_fft_sat = 0;
  top->i_admit = 0;
  top->i_p1_rd_en = 0;
  top->i_p1_done = 0;
  top->i_p2_space_ok = 0;
  top->i_state = kStateTrack;
  top->i_epoch = 3;
  top->i_rst_n = 0;
  for (int i = 0; i < 5; i++) tick();
  top->i_rst_n = 1;
  tick();

  // Two reservations, then frames: other channel, discarded, good, cut, good
  check(top->o_bank_avail, "bank free after reset", cycle);
  top->i_admit = 1;
  tick();
  check(top->o_bank_avail, "second bank free", cycle);
  tick();
  top->i_admit = 0;
  check(!top->o_bank_avail, "both banks reserved", cycle);
  send_frame(1, 3, 10, false, false);
  send_frame(0, 3, 11, true, false);
  check(sym_done == 0, "ignored frames leave no event", cycle);
  send_frame(0, 3, 12, false, false);
  send_frame(0, 3, 13, false, true);
  for (int i = 0; i < 20; i++) tick();
  check(cuts == 1 && sym_done == 1, "cut frame freed", cycle);
  check(top->o_bank_avail, "cut bank free again", cycle);

  // A frame without a reservation collides
  send_frame(0, 3, 14, false, false);
  check(collisions == 1, "collision", cycle);

  // Let the good symbol finish both passes
  for (int i = 0; i < 12000 && p2_done == 0; i++) tick();
  check(p2_done == 1 && sym_done == 3, "pass 2 done and symbol done", cycle);
  check(!top->o_pass_busy, "idle after pass 2", cycle);

  // Stale epoch at the frame end: freed without passes
  top->i_admit = 1;
  tick();
  top->i_admit = 0;
  top->i_epoch = 4;
  send_frame(0, 3, 16, false, false);
  for (int i = 0; i < 20; i++) tick();
  check(sym_done == 4 && !top->o_pass_busy, "stale epoch freed", cycle);

  // Release lead. A 4K bank in its last 64 beats of fill counts free only while no pass runs
  // or waits. Symbol 20 shows the lead, 21 fills while 20 is in its pass and gets none, and
  // 22 takes one reservation more in its lead, for 24, which must not collide.
  int p2_before = p2_done;
  int collisions_before = collisions;
  auto run_until_p2 = [&](int count) {
    for (int i = 0; i < 30000 && p2_done < p2_before + count; i++) tick();
    check(p2_done == p2_before + count, "pass 2 done", cycle);
  };
  auto lead_fill = [&](int symbol, bool lead_admit) {
    fill_frame(4, symbol, 0, [&, lead_admit](int j) {
      bool lead = j >= 4096 - 64 && !(lead_admit && j > 4096 - 50);
      check(top->o_bank_avail == (j == 0 || lead), "4K bank free in its last 64 beats", cycle);
      if (j == 0 || (lead_admit && j == 4096 - 50)) top->i_admit = 1;
    });
  };

  top->i_admit = 1;
  tick();
  top->i_admit = 0;
  lead_fill(20, false);
  fill_frame(4, 21, 0, [&](int j) {
    if (j == 1) {
      check(top->o_bank_avail, "bank of symbol 20 in its pass", cycle);
      top->i_admit = 1;
    }
    if (j > 1) check(!top->o_bank_avail, "no lead while a pass runs", cycle);
  });
  check(top->o_pass_busy, "pass of symbol 20 still running", cycle);
  run_until_p2(2);
  lead_fill(22, true);
  check(!top->o_bank_avail, "both reservations held", cycle);
  fill_frame(4, 23, 0, [](int) {});
  run_until_p2(3);
  fill_frame(4, 24, 0, [](int) {});
  run_until_p2(5);
  check(collisions == collisions_before, "no collision after a reservation in the lead", cycle);

  // An 8K bank gets no lead. The frame's stale epoch frees it without passes.
  top->i_admit = 1;
  tick();
  top->i_admit = 0;
  fill_frame(3, 25, 1, [&](int j) {
    if (j == 0) top->i_admit = 1;
    if (j > 0) check(!top->o_bank_avail, "no lead for an 8K bank", cycle);
  });
  for (int i = 0; i < 20; i++) tick();
  check(collisions == collisions_before && top->o_bank_avail, "8K bank freed", cycle);

  top->final();
  delete top;
  if (failures) {
    std::printf("FAIL: %d checks\n", failures);
    return 1;
  }
  std::printf("PASS: symbol banks, %ld cycles\n", cycle);
  return 0;
}
