#include "env.h"

#include <cstdarg>
#include <cstdio>

extern "C" {
#include "jdb_regs.h"
}

namespace jdb {

Env::Env(const std::string& test_name, uint64_t seed, int64_t watchdog_cycles)
    : name_(test_name), rng_(seed), watchdog_(watchdog_cycles), dut_(new Dut) {
  Dut& d = *dut_;
  d.top.i_clk = 0;
  d.top.i_rst_n = 0;
  d.top.i_chan_rst_n = 0;
  d.top.i_sample_valid = 0;
  d.top.i_axis_tready = 0;
  d.top.i_axil_awvalid = 0;
  d.top.i_axil_wvalid = 0;
  d.top.i_axil_bready = 0;
  d.top.i_axil_arvalid = 0;
  d.top.i_axil_rready = 0;
  d.top.i_axil_awprot = 0;
  d.top.i_axil_arprot = 0;
  d.top.i_axil_wstrb = 0xf;
  // Assertions wait for the end of the power-on reset, because the state they
  // read is random until the first reset edges. Later resets keep them on.
  Verilated::assertOn(false);
  for (int ch = 0; ch < NUM_CHANNELS; ch++) {
    d.set_chan_rst_n(ch, true);
    reset_previous_[ch] = true;
  }
  d.top.eval();
}

Env::~Env() { dut_->top.final(); }

bool& keep_asserts_off() {
  static bool off = false;
  return off;
}

void Env::violation(const std::string& message) {
  if (violation_count_++ == 0) first_violation_ = message;
}

void Env::assert_global_reset() {
  global_reset_ = true;
  for (bool& bit : reg_reset_) bit = false;
  for (auto& mon : monitor) {
    if (!mon.partial.beats.empty()) {
      mon.truncated_by_reset++;
      mon.cut.push_back(std::move(mon.partial));
    }
    mon.partial = OutSymbol();
    mon.reset_age = -1;
    mon.cut_pending = false;
  }
  if (axil.current) {
    axil.current->resp = -1;
    axil.current->done = true;
    axil.current.reset();
  }
  if (axil.side_read) {
    axil.side_read->resp = -1;
    axil.side_read->done = true;
    axil.side_read.reset();
  }
  for (auto& op : axil_queue_) {
    op->resp = -1;
    op->done = true;
  }
  axil_queue_.clear();
}
void Env::release_global_reset() { global_reset_ = false; }

void Env::global_reset(int cycles) {
  assert_global_reset();
  // A manager in reset drives its valids low from the first reset cycle
  dut_->top.i_axil_awvalid = 0;
  dut_->top.i_axil_wvalid = 0;
  dut_->top.i_axil_arvalid = 0;
  dut_->top.i_axil_bready = 0;
  dut_->top.i_axil_rready = 0;
  for (int ch = 0; ch < NUM_CHANNELS; ch++) dut_->set_tready(ch, false);
  dut_->top.i_rst_n = 0;
  dut_->top.eval();
  step(cycles);
  release_global_reset();
  dut_->top.i_rst_n = 1;
  dut_->top.eval();
  if (!keep_asserts_off()) Verilated::assertOn(true);
}

void Env::set_channel_reset_port(int ch, bool in_reset) {
  port_reset_[ch] = in_reset;
  dut_->set_chan_rst_n(ch, !in_reset);
  dut_->top.eval();
}

void Env::step(int64_t count) {
  for (int64_t i = 0; i < count; i++) {
    observe();
    Verilated::defaultContextp()->timeInc(1);
    dut_->top.i_clk = 1;
    dut_->top.eval();
    cycle_++;
    drive();
    Verilated::defaultContextp()->timeInc(1);
    dut_->top.i_clk = 0;
    dut_->top.eval();
    if (cycle_ > watchdog_) fail(format("watchdog expired at cycle %lld", static_cast<long long>(cycle_)));
    if (Verilated::gotFinish()) fail(format("assertion failed or $finish at cycle %lld (message above)", static_cast<long long>(cycle_)));
  }
}

void Env::run_until(const std::function<bool()>& done, int64_t limit, const std::string& what) {
  const int64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) fail(format("timeout after %lld cycles waiting for %s", static_cast<long long>(limit), what.c_str()));
    step();
  }
}

// Handshakes are taken from the settled inputs and outputs just before the edge
void Env::observe() {
  Dut& d = *dut_;

  // Nothing is accepted or offered from the second cycle of a global reset
  global_reset_age_ = global_reset_ ? global_reset_age_ + 1 : 0;
  if (global_reset_age_ >= 2 && cycle_ >= ready_check_from_) {
    const bool axil_active = d.top.o_axil_awready || d.top.o_axil_wready || d.top.o_axil_arready ||
                             d.top.o_axil_bvalid || d.top.o_axil_rvalid;
    if (axil_active) fail(format("AXI4-Lite ready or response high in global reset at cycle %lld", static_cast<long long>(cycle_)));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) {
      if (d.tvalid(ch)) fail(format("channel %d TVALID high in global reset at cycle %lld", ch, static_cast<long long>(cycle_)));
    }
  }
  follow_register_reset();
  for (int ch = 0; ch < NUM_CHANNELS; ch++) {
    // o_sample_ready is the channel's reset one cycle late, so a sample refused in the
    // first cycle after a reset is expected, and one refused later is lost data
    SampleSource& src = source[ch];
    const bool in_reset = channel_in_reset(ch);
    if (d.sample_valid(ch)) {
      const bool ready = d.sample_ready(ch);
      if (ready) {
        src.accepted++;
        if (in_reset) src.accepted_in_reset++;
      } else if (reset_previous_[ch]) {
        src.lost_in_reset++;
      } else {
        src.dropped++;
        src.last_drop_cycle = cycle_;
      }
      src.has_current = false;
    }

    if (cycle_ >= ready_check_from_ && d.sample_ready(ch) == reset_previous_[ch]) {
      violation(format("channel %d o_sample_ready is %d at cycle %lld, one cycle after reset was %s", ch,
                  d.sample_ready(ch), static_cast<long long>(cycle_), reset_previous_[ch] ? "active" : "inactive"));
    }
    reset_previous_[ch] = in_reset;

    StreamMonitor& mon = monitor[ch];
    const bool valid = d.tvalid(ch);
    const bool ready = d.tready(ch);
    const uint64_t data = d.tdata(ch);
    const bool last = d.tlast(ch);
    const uint16_t user = d.tuser(ch);
    const bool held = mon.previous_valid && !mon.previous_ready;
    if (in_reset && !global_reset_) {
      mon.reset_age++;
    } else if (mon.reset_age >= 0) {
      // The symbol cut by the channel reset is closed here, never merged with the next.
      // A beat still held from before the reset is its last part.
      mon.reset_age = -1;
      if (held && valid) {
        mon.cut_pending = true;
      } else if (!mon.partial.beats.empty()) {
        mon.truncated_by_reset++;
        mon.cut.push_back(std::move(mon.partial));
        mon.partial = OutSymbol();
      }
    }
    if (valid && mon.reset_age >= 1 && !held) {
      fail(format("channel %d presents a new beat while in reset (cycle %lld)", ch, static_cast<long long>(cycle_)));
    }
    if (held && !global_reset_) {
      mon.stable_checks++;
      if (!valid) fail(format("channel %d TVALID fell without a handshake at cycle %lld", ch, static_cast<long long>(cycle_)));
      if (data != mon.previous_data || last != mon.previous_last || user != mon.previous_user) {
        fail(format("channel %d beat changed while stalled at cycle %lld: %016llx -> %016llx", ch,
                    static_cast<long long>(cycle_), static_cast<unsigned long long>(mon.previous_data),
                    static_cast<unsigned long long>(data)));
      }
    }
    if (valid && ready) {
      Beat beat{data, last, user, cycle_};
      mon.partial.beats.push_back(beat);
      mon.beats++;
      const uint64_t fields[3] = {data, static_cast<uint64_t>(last), static_cast<uint64_t>(user)};
      for (uint64_t field : fields) {
        for (int byte = 0; byte < 8; byte++) {
          mon.digest = (mon.digest ^ ((field >> (8 * byte)) & 0xff)) * 0x100000001b3ull;
        }
      }
      if (last) {
        mon.partial.end_cycle = cycle_;
        mon.symbols.push_back(std::move(mon.partial));
        mon.partial = OutSymbol();
      } else if (mon.cut_pending) {
        mon.truncated_by_reset++;
        mon.cut.push_back(std::move(mon.partial));
        mon.partial = OutSymbol();
      }
      mon.cut_pending = false;
    }
    mon.previous_valid = valid && !global_reset_;
    mon.previous_ready = ready;
    mon.previous_data = data;
    mon.previous_last = last;
    mon.previous_user = user;
  }
  observe_axil();
}

void Env::drive() {
  Dut& d = *dut_;
  for (int ch = 0; ch < NUM_CHANNELS; ch++) {
    SampleSource& src = source[ch];
    const bool on = src.enabled && src.generator && cycle_ >= src.gap_until;
    if (on && !src.has_current) {
      src.current = src.generator();
      src.has_current = true;
    }
    d.set_sample_valid(ch, on);
    if (on) d.set_sample(ch, src.current);

    StreamMonitor& mon = monitor[ch];
    ReadyPolicy& policy = mon.policy;
    bool ready;
    if (cycle_ < policy.stall_until) {
      ready = false;
    } else if (policy.stall_chance > 0.0 && rng_.chance(policy.stall_chance)) {
      policy.stall_until = cycle_ + rng_.range(policy.stall_min, policy.stall_max);
      ready = false;
    } else {
      ready = policy.probability >= 1.0 || rng_.chance(policy.probability);
    }
    d.set_tready(ch, ready);
  }
  drive_axil();
}

// AXI4-Lite manager

std::shared_ptr<AxiLiteManager::Op> Env::start_write(uint32_t addr, uint32_t data, uint32_t strb) {
  auto op = std::make_shared<AxiLiteManager::Op>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  axil_queue_.push_back(op);
  if (!axil.current) drive_axil();
  dut_->top.eval();
  return op;
}

std::shared_ptr<AxiLiteManager::Op> Env::start_read(uint32_t addr) {
  auto op = std::make_shared<AxiLiteManager::Op>();
  op->addr = addr;
  axil_queue_.push_back(op);
  if (!axil.current) drive_axil();
  dut_->top.eval();
  return op;
}

std::shared_ptr<AxiLiteManager::Op> Env::start_side_read(uint32_t addr) {
  if (axil.side_read || (axil.current && !axil.current->write)) fail("a side read needs the read channels free");
  auto op = std::make_shared<AxiLiteManager::Op>();
  op->addr = addr;
  op->issue_cycle = cycle_;
  axil.side_read = op;
  axil.side_addr_done = false;
  drive_axil();
  dut_->top.eval();
  return op;
}

void Env::wait(const std::shared_ptr<AxiLiteManager::Op>& op) {
  // A table read may wait up to one symbol for the datapath to leave the table
  run_until([&] { return op->done; }, 40000, format("AXI4-Lite %s at 0x%05x", op->write ? "write" : "read", op->addr));
}

uint32_t Env::read(uint32_t addr, int* resp) {
  auto op = start_read(addr);
  wait(op);
  if (resp) *resp = op->resp;
  return op->rdata;
}

int Env::write(uint32_t addr, uint32_t data, uint32_t strb) {
  auto op = start_write(addr, data, strb);
  wait(op);
  return op->resp;
}

void Env::write_ok(uint32_t addr, uint32_t data) {
  int resp = write(addr, data);
  if (resp != 0) fail(format("write to 0x%05x returned response %d", addr, resp));
}

uint32_t Env::read_ok(uint32_t addr) {
  int resp = 0;
  uint32_t value = read(addr, &resp);
  if (resp != 0) fail(format("read of 0x%05x returned response %d", addr, resp));
  return value;
}

void Env::drive_axil() {
  Dut& d = *dut_;
  AxiLiteManager& m = axil;
  if (!m.current && !m.side_read && !axil_queue_.empty() && !global_reset_) {
    m.current = axil_queue_.front();
    axil_queue_.pop_front();
    m.current->issue_cycle = cycle_;
    m.aw_done = m.w_done = m.addr_done = false;
    const int spread = m.random_delays ? 3 : 0;
    m.aw_start = cycle_ + (spread ? rng_.range(0, spread) : 0);
    m.w_start = cycle_ + (spread ? rng_.range(0, spread) : 0);
    m.resp_ready_at = 0;
  }
  d.top.i_axil_awvalid = 0;
  d.top.i_axil_wvalid = 0;
  d.top.i_axil_arvalid = 0;
  d.top.i_axil_bready = 0;
  d.top.i_axil_rready = 0;
  if (m.side_read) {
    if (!m.side_addr_done) {
      d.top.i_axil_arvalid = 1;
      d.top.i_axil_araddr = m.side_read->addr;
    } else {
      d.top.i_axil_rready = 1;
    }
  }
  if (!m.current) return;
  auto& op = *m.current;
  if (op.write) {
    if (!m.aw_done && cycle_ >= m.aw_start) {
      d.top.i_axil_awvalid = 1;
      d.top.i_axil_awaddr = op.addr;
    }
    if (!m.w_done && cycle_ >= m.w_start) {
      d.top.i_axil_wvalid = 1;
      d.top.i_axil_wdata = op.data;
      d.top.i_axil_wstrb = op.strb;
    }
    if (m.aw_done && m.w_done) {
      if (m.resp_ready_at == 0) m.resp_ready_at = cycle_ + (m.random_delays ? rng_.range(0, 2) : 0);
      d.top.i_axil_bready = cycle_ >= m.resp_ready_at;
    }
  } else {
    if (!m.addr_done) {
      d.top.i_axil_arvalid = 1;
      d.top.i_axil_araddr = op.addr;
    } else {
      if (m.resp_ready_at == 0) m.resp_ready_at = cycle_ + (m.random_delays ? rng_.range(0, 2) : 0);
      d.top.i_axil_rready = cycle_ >= m.resp_ready_at;
    }
  }
}

// A full-strobe write to CHAN_RESET reaches the channel in the cycle in which its
// response is first offered, whatever the response
void Env::follow_register_reset() {
  Dut& d = *dut_;
  if (global_reset_ || !axil.current || !axil.current->write) return;
  if (!axil.aw_done || !axil.w_done || !d.top.o_axil_bvalid || axil.bvalid_prev) return;
  const AxiLiteManager::Op& op = *axil.current;
  const uint32_t page = (op.addr >> 16) & 3u;
  if (page == 0 || page > NUM_CHANNELS || (op.addr & 0xfffcu) != JDB_CHAN_RESET || op.strb != 0xf) return;
  const int ch = static_cast<int>(page) - 1;
  const bool set = (op.data & 1u) != 0;
  if (set && !reg_reset_[ch]) reg_reset_start_[ch] = cycle_;
  if (!set && reg_reset_[ch]) reg_reset_end_[ch] = cycle_;
  reg_reset_[ch] = set;
}

void Env::observe_axil() {
  Dut& d = *dut_;
  AxiLiteManager& m = axil;
  const bool bvalid = d.top.o_axil_bvalid;
  const bool rvalid = d.top.o_axil_rvalid;
  if (!global_reset_) {
    // Responses hold until taken
    if (m.bvalid_prev && !m.bready_prev) {
      if (!bvalid || d.top.o_axil_bresp != m.bresp_prev) fail(format("BVALID or BRESP changed while stalled at cycle %lld", static_cast<long long>(cycle_)));
    }
    if (m.rvalid_prev && !m.rready_prev) {
      if (!rvalid || d.top.o_axil_rdata != m.rdata_prev || d.top.o_axil_rresp != m.rresp_prev) {
        fail(format("RVALID or RDATA changed while stalled at cycle %lld", static_cast<long long>(cycle_)));
      }
    }
    const bool write_open = m.current && m.current->write;
    const bool read_open = (m.current && !m.current->write && m.addr_done) || (m.side_read && m.side_addr_done);
    if (bvalid && !(write_open && m.aw_done && m.w_done)) fail(format("BVALID with no write outstanding at cycle %lld", static_cast<long long>(cycle_)));
    if (rvalid && !read_open) fail(format("RVALID with no read outstanding at cycle %lld", static_cast<long long>(cycle_)));
  }
  m.bvalid_prev = bvalid && !global_reset_;
  m.rvalid_prev = rvalid && !global_reset_;
  m.bready_prev = d.top.i_axil_bready;
  m.rready_prev = d.top.i_axil_rready;
  m.bresp_prev = d.top.o_axil_bresp;
  m.rresp_prev = d.top.o_axil_rresp;
  m.rdata_prev = d.top.o_axil_rdata;

  if (global_reset_) return;
  if (m.side_read) {
    auto& side = *m.side_read;
    if (d.top.i_axil_arvalid && d.top.o_axil_arready && !m.side_addr_done) {
      m.side_addr_done = true;
    } else if (m.side_addr_done && d.top.i_axil_rready && rvalid) {
      side.rdata = d.top.o_axil_rdata;
      side.resp = d.top.o_axil_rresp;
      side.done = true;
      side.done_cycle = cycle_;
      m.side_read.reset();
    }
  }
  if (!m.current) return;
  auto& op = *m.current;
  if (op.write) {
    if (d.top.i_axil_awvalid && d.top.o_axil_awready) m.aw_done = true;
    if (d.top.i_axil_wvalid && d.top.o_axil_wready) m.w_done = true;
    if (d.top.i_axil_bready && bvalid) {
      op.resp = d.top.o_axil_bresp;
      op.done = true;
    }
  } else {
    if (d.top.i_axil_arvalid && d.top.o_axil_arready) {
      m.addr_done = true;
    } else if (d.top.i_axil_rready && rvalid) {
      op.rdata = d.top.o_axil_rdata;
      op.resp = d.top.o_axil_rresp;
      op.done = true;
    }
  }
  if (op.done) {
    op.done_cycle = cycle_;
    m.current.reset();
  }
}

}  // namespace jdb
