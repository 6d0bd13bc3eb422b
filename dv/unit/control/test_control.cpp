// Control unit test: registers, tables, reference expansion, commits and the pass-2 stream
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "Vjdb_control_tb.h"
#include "verilated.h"
#include "jdb_regs.h"

static Vjdb_control_tb* dut;
static uint64_t cycles;
static int failures;

#define CHECK(cond, ...)                      \
    do {                                      \
        if (!(cond)) {                        \
            std::printf("FAIL %s:%d: ", __FILE__, __LINE__); \
            std::printf(__VA_ARGS__);         \
            std::printf("\n");                \
            if (++failures > 20) std::exit(1); \
        }                                     \
    } while (0)

static void tick() {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
    dut->i_sym_start = 0;
    dut->i_sym_done = 0;
    dut->i_p2_start = 0;
    dut->i_p2_valid = 0;
    dut->i_p2_done = 0;
    dut->i_sp_phase_valid = 0;
    dut->i_acq_found = 0;
    dut->i_lock = 0;
    dut->i_loss = 0;
    dut->i_cp_rd_en = 0;
    dut->i_coef_rd_en = 0;
    dut->i_mer_ready = 0;
    cycles++;
}

static uint32_t chan(uint32_t off) { return JDB_CHAN_REG(0, off); }

static int axi_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool w_first = false) {
    dut->i_axil_awaddr = addr;
    dut->i_axil_wdata = data;
    dut->i_axil_wstrb = strb;
    dut->i_axil_bready = 1;
    bool aw_done = false, w_done = false;
    if (w_first) dut->i_axil_wvalid = 1; else dut->i_axil_awvalid = 1;
    for (int guard = 0; guard < 5000; guard++) {
        dut->eval();
        bool aw_fire = dut->i_axil_awvalid && dut->o_axil_awready;
        bool w_fire = dut->i_axil_wvalid && dut->o_axil_wready;
        bool b_fire = dut->o_axil_bvalid && dut->i_axil_bready;
        int resp = dut->o_axil_bresp;
        if (getenv("AXI_TRACE")) std::printf("%llu aw %d/%d w %d/%d b %d resp %d\n", (unsigned long long)cycles, dut->i_axil_awvalid, dut->o_axil_awready, dut->i_axil_wvalid, dut->o_axil_wready, dut->o_axil_bvalid, resp);
        tick();
        if (aw_fire) { aw_done = true; dut->i_axil_awvalid = 0; }
        if (w_fire) { w_done = true; dut->i_axil_wvalid = 0; }
        if (!aw_done && !dut->i_axil_awvalid) dut->i_axil_awvalid = 1;
        if (!w_done && !dut->i_axil_wvalid) dut->i_axil_wvalid = 1;
        if (b_fire) { dut->i_axil_bready = 0; return resp; }
    }
    CHECK(false, "write to 0x%05x timed out", addr);
    return -1;
}

static uint32_t axi_read(uint32_t addr, int* resp = nullptr) {
    dut->i_axil_araddr = addr;
    dut->i_axil_arvalid = 1;
    dut->i_axil_rready = 1;
    for (int guard = 0; guard < 5000; guard++) {
        dut->eval();
        bool ar_fire = dut->i_axil_arvalid && dut->o_axil_arready;
        bool r_fire = dut->o_axil_rvalid && dut->i_axil_rready;
        uint32_t data = dut->o_axil_rdata;
        int r = dut->o_axil_rresp;
        if (getenv("AXI_TRACE")) std::printf("%llu ar %d/%d r %d b %d addr %05x\n", (unsigned long long)cycles, dut->i_axil_arvalid, dut->o_axil_arready, dut->o_axil_rvalid, dut->o_axil_bvalid, addr);
        tick();
        if (ar_fire) dut->i_axil_arvalid = 0;
        if (r_fire) {
            dut->i_axil_rready = 0;
            if (resp) *resp = r;
            return data;
        }
    }
    CHECK(false, "read of 0x%05x timed out", addr);
    return 0;
}

static void reset() {
    // Inputs start random under +verilator+rand+reset+2, so drive every one first
    dut->i_axil_awvalid = 0;
    dut->i_axil_wvalid = 0;
    dut->i_axil_bready = 0;
    dut->i_axil_arvalid = 0;
    dut->i_axil_rready = 0;
    dut->i_axil_awaddr = 0;
    dut->i_axil_araddr = 0;
    dut->i_axil_wdata = 0;
    dut->i_axil_wstrb = 0;
    dut->i_next_symbol = 0;
    dut->i_sym_number = 0;
    dut->i_sym_bank = 0;
    dut->i_sym_done_bank = 0;
    dut->i_p2_symbol = 0;
    dut->i_p2_bank = 0;
    dut->i_p2_index = 0;
    dut->i_sp_phase = 0;
    dut->i_cp_rd_bank = 0;
    dut->i_cp_rd_ptr = 0;
    dut->i_coef_rd_bank = 0;
    dut->i_coef_rd_addr = 0;
    dut->i_mer = 0;
    dut->i_datapath_read = 0;
    tick();
    dut->i_rst_n = 0;
    dut->i_chan_rst_n = 1;
    for (int i = 0; i < 4; i++) tick();
    dut->i_rst_n = 1;
}

// Reference bits from the LFSR rule of the interface specification
struct Lfsr {
    uint32_t poly, seed, length;
    std::vector<int> bits(int n) const {
        unsigned len = length > 16 ? 16 : length;
        uint32_t mask = len ? ((1u << len) - 1) : 0;
        uint32_t s = seed & mask;
        std::vector<int> out(n);
        for (int k = 0; k < n; k++) {
            out[k] = len ? (s >> (len - 1)) & 1 : 0;
            uint32_t fb = __builtin_popcount(s & poly & mask) & 1;
            s = ((s << 1) | fb) & mask;
        }
        return out;
    }
};

static void wait_expand() {
    for (int i = 0; i < 3000; i++) {
        if (!(axi_read(chan(JDB_TABLE_STATUS)) & 3)) return;
    }
    CHECK(false, "expansion never finished");
}

static void test_reset_values() {
    CHECK(axi_read(JDB_ID) == JDB_ID_VALUE, "ID");
    CHECK(axi_read(JDB_VERSION) == JDB_VERSION_VALUE, "VERSION");
    CHECK(axi_read(JDB_NUM_CHANNELS) == 1, "NUM_CHANNELS");
    CHECK(axi_read(chan(JDB_CTRL)) == JDB_CTRL_RESET_VALUE, "CTRL reset");
    CHECK(axi_read(chan(JDB_ACQ)) == JDB_ACQ_RESET_VALUE, "ACQ reset");
    CHECK(axi_read(chan(JDB_LOCK)) == JDB_LOCK_RESET_VALUE, "LOCK reset");
    CHECK(axi_read(chan(JDB_LOSS)) == JDB_LOSS_RESET_VALUE, "LOSS reset");
    CHECK(axi_read(chan(JDB_CAND_PREFIX(4))) == 1024, "CAND_PREFIX4 reset");
    CHECK(axi_read(chan(JDB_GEAR)) == JDB_GEAR_RESET_VALUE, "GEAR reset");
    CHECK(axi_read(chan(JDB_PREFIX)) == 192, "PREFIX reset");
    CHECK(axi_read(chan(JDB_SCALE)) == 0x1FFF, "SCALE reset");
    CHECK(axi_read(chan(JDB_SP_PATTERN)) == ((1u << 16) | 128), "SP_PATTERN reset");
    CHECK(axi_read(chan(JDB_PILOT_GAIN)) == 0x4000, "PILOT_GAIN reset");
    CHECK(axi_read(chan(JDB_EXCL(17))) == 0, "EXCL reset");
    CHECK(axi_read(chan(JDB_COEF(200))) == 0, "COEF reset");
    CHECK(axi_read(chan(JDB_STATE)) == (1u << JDB_STATE_EPOCH_SHIFT), "STATE after reset 0x%x",
          axi_read(chan(JDB_STATE)));
}

static void test_access_rules() {
    int resp;
    axi_read(0x00040, &resp);
    CHECK(resp == JDB_RESP_SLVERR, "unmapped global read");
    CHECK(axi_read(0x20000, &resp) == 0 && resp == JDB_RESP_SLVERR, "page 2 in the small build");
    axi_read(chan(0x3000), &resp);
    CHECK(resp == JDB_RESP_SLVERR, "unmapped table read");
    CHECK(axi_write(JDB_SCRATCH, 0x12345678, 0x3) == JDB_RESP_SLVERR, "partial strobe");
    CHECK(axi_read(JDB_SCRATCH) == 0, "partial write dropped");
    resp = axi_write(JDB_SCRATCH, 0xCAFEF00D, 0xF, true);
    CHECK(resp == JDB_RESP_OKAY, "W before AW, response %d", resp);
    CHECK(axi_read(JDB_SCRATCH) == 0xCAFEF00D, "SCRATCH");
    resp = axi_write(JDB_ID, 1);
    CHECK(resp == JDB_RESP_SLVERR, "read-only write, response %d", resp);
    CHECK(axi_write(chan(JDB_STATE), 1) == JDB_RESP_SLVERR, "status write");
    CHECK(axi_write(chan(JDB_WINDOW_ALIGN), 1) == JDB_RESP_SLVERR, "WINDOW_ALIGN write");
    axi_read(chan(JDB_WINDOW_ALIGN), &resp);
    CHECK(resp == JDB_RESP_OKAY, "WINDOW_ALIGN read, response %d", resp);
    CHECK(axi_write(chan(JDB_TABLE_STATUS), 1) == JDB_RESP_SLVERR, "table status write");
    CHECK(axi_write(chan(JDB_CAR_GAIN_TRACK), 0xBEEF1234) == JDB_RESP_OKAY, "gain write");
    CHECK(axi_read(chan(JDB_CAR_GAIN_TRACK)) == 0xBEEF1234, "gain read back");
    CHECK(axi_write(chan(JDB_COEF(3)), 0x2FFFF) == JDB_RESP_OKAY, "coef write");
    CHECK(axi_read(chan(JDB_COEF(3))) == 0xFFFEFFFF, "coef sign extension");
    CHECK(axi_write(chan(JDB_EXCL(255)), 0xA5A5F00F) == JDB_RESP_OKAY, "excl write");
    CHECK(axi_read(chan(JDB_EXCL(255))) == 0xA5A5F00F, "excl read");
    CHECK(axi_write(chan(JDB_EXCL(255)), 0) == JDB_RESP_OKAY, "excl clear");
    CHECK(axi_write(chan(JDB_PLC), 0x00FF1FFF) == JDB_RESP_OKAY, "plc write");
    CHECK(axi_read(chan(JDB_PLC)) == 0x00FF1FFF, "plc read");
}

// Channel model of the commit rules
struct CommitModel {
    bool pending = false, applied = false, late = false, seen_search = false;
    int active = 0;
    uint16_t symbol = 0;
    int inflight[2] = {0, 0};
    bool locked() const { return pending || inflight[1 - active] != 0; }
};

static bool reached(uint16_t a, uint16_t b) { return ((uint16_t)(a - b) & 0x8000) == 0; }

static uint32_t status_word(const CommitModel& m) {
    return (m.pending ? 1u : 0) | (m.applied ? 2u : 0) | (m.late ? 4u : 0) | (m.locked() ? 8u : 0) |
           (m.active ? 16u : 0);
}

static void test_commits(std::mt19937& rng) {
    CommitModel m;
    std::deque<int> flight;
    uint16_t next = 100;
    axi_write(chan(JDB_CTRL), JDB_CTRL_ENABLE);
    bool searching = true;
    dut->i_next_symbol = next;

    for (int step = 0; step < 3000; step++) {
        int op = rng() % 10;
        if (op == 0) {
            uint16_t s = next + (int)(rng() % 12) - 4;
            bool cancel = (rng() % 6) == 0;
            axi_write(chan(JDB_COMMIT), s | JDB_COMMIT_COMMIT | (cancel ? JDB_COMMIT_CANCEL : 0));
            if (cancel) {
                m.pending = false;
            } else {
                m.pending = true;
                m.symbol = s;
                m.applied = m.late = false;
                m.seen_search = searching;
            }
        } else if (op == 1) {
            axi_write(chan(JDB_COMMIT), JDB_COMMIT_CANCEL);
            m.pending = false;
        } else if (op == 2) {
            int resp = axi_write(chan(JDB_PILOT_GAIN), 0x1000 + step);
            CHECK(resp == (m.locked() ? JDB_RESP_SLVERR : JDB_RESP_OKAY), "shadow write lock, step %d", step);
        } else if (op <= 5) {
            // window starts a symbol with the bank the map offers
            dut->i_next_symbol = next;
            dut->eval();
            int bank = dut->o_next_bank;
            bool expect_new = m.pending && (m.seen_search || searching || reached(next, m.symbol));
            CHECK(bank == (expect_new ? 1 - m.active : m.active), "next bank at symbol %u", next);
            dut->i_sym_start = 1;
            dut->i_sym_number = next;
            dut->i_sym_bank = bank;
            tick();
            if (expect_new) {
                m.active = 1 - m.active;
                m.pending = false;
                m.applied = true;
                m.late = m.seen_search || searching || next != m.symbol;
            }
            m.inflight[bank]++;
            flight.push_back(bank);
            next++;
            dut->i_next_symbol = next;
            if (searching && (rng() % 4) == 0) {
                searching = false;
                dut->i_acq_found = 1;
                tick();
                CHECK(dut->o_state == JDB_CH_COARSE, "acquisition");
            }
        } else if (!flight.empty() && flight.size() > (size_t)(rng() % 4)) {
            dut->i_sym_done = 1;
            dut->i_sym_done_bank = flight.front();
            m.inflight[flight.front()]--;
            flight.pop_front();
            tick();
        } else {
            tick();
        }
        if (step % 7 == 0) {
            uint32_t st = axi_read(chan(JDB_COMMIT_STATUS));
            CHECK(st == status_word(m), "COMMIT_STATUS 0x%x, expected 0x%x at step %d", st, status_word(m), step);
        }
        if (!searching && dut->o_state == JDB_CH_SEARCH) {
            // the harness acquires at once so that later commits meet a running channel
        }
    }

    // Channel reset drops the commit and the counts
    axi_write(chan(JDB_COMMIT), (uint16_t)(next + 1000) | JDB_COMMIT_COMMIT);
    dut->i_chan_rst_n = 0;
    tick();
    tick();
    dut->i_chan_rst_n = 1;
    uint32_t st = axi_read(chan(JDB_COMMIT_STATUS));
    CHECK(st == (m.active ? 16u : 0u), "COMMIT_STATUS after channel reset 0x%x", st);
    CHECK(axi_write(chan(JDB_PILOT_GAIN), 0x4000) == JDB_RESP_OKAY, "shadow unlocked after channel reset");
}

static void test_expansion(std::mt19937& rng) {
    Lfsr cp{0x0000B400u >> 4 | 0x9, 0x1234, 13};
    cp.poly = 0x100B;
    std::vector<uint32_t> excl(256);
    for (auto& w : excl) w = rng() & rng() & rng();
    int count = 40;
    std::vector<int> list;
    int k = 5;
    for (int i = 0; i < count; i++) {
        list.push_back(k);
        k += 1 + rng() % 200;
    }
    axi_write(chan(JDB_CP_LFSR_POLY), cp.poly);
    axi_write(chan(JDB_CP_LFSR_SEED), cp.seed);
    axi_write(chan(JDB_CP_LFSR_LENGTH), cp.length);
    axi_write(chan(JDB_CP_COUNT), count);
    for (int i = 0; i < count; i++) axi_write(chan(JDB_CP_LIST(i)), list[i]);
    for (int w = 0; w < 256; w++) axi_write(chan(JDB_EXCL(w)), excl[w]);
    wait_expand();
    auto ref = cp.bits(8192);
    for (int i = 0; i < count; i++) {
        uint32_t v = axi_read(chan(JDB_CP_LIST(i)));
        int idx = list[i];
        uint32_t expect = idx | (ref[idx] << 16) | (((excl[idx / 32] >> (idx % 32)) & 1) << 17);
        CHECK(v == expect, "CP_LIST%d = 0x%x, expected 0x%x", i, v, expect);
    }
}

// Cycles from the pass-2 start to its first beat, as the pass sequencer sets them
static const int kP2Setup = 128;

// Pass-2 class stream of a committed bank against the precedence rule. A pattern index can be
// reported for this symbol during the set-up, phase_at cycles after the start. The hook is
// called before every edge with the cycle count from the start (0 in the start cycle), and
// may run whole register accesses during the set-up.
static void run_p2(uint16_t m, int bank, int n, std::vector<int>& info, int phase_at = -1,
                   int phase = 0, const std::function<void(int)>& hook = {}) {
    const uint64_t start = cycles;
    dut->i_p2_start = 1;
    dut->i_p2_symbol = m;
    dut->i_p2_bank = bank;
    if (hook) hook(0);
    tick();
    while (cycles - start < (uint64_t)kP2Setup) {
        const int i = (int)(cycles - start);
        if (i == phase_at) {
            dut->i_sp_phase_valid = 1;
            dut->i_sp_phase = phase;
        }
        if (hook) hook(i);
        tick();
    }
    info.assign(n, -1);
    for (int k = 0; k < n + 3; k++) {
        if (k < n) {
            dut->i_p2_valid = 1;
            dut->i_p2_index = k;
        }
        if (k >= 3) {
            dut->eval();
            info[k - 3] = dut->o_p2_info;
        }
        if (hook) hook((int)(cycles - start));
        tick();
    }
    dut->i_p2_done = 1;
    tick();
}

// 4K tables of one bank and the expected class of every subcarrier
struct Tables {
    static const int n = 4096;
    Lfsr cp{0x0009, 0x5, 4}, sp{0x100B, 0x1ACE, 13};
    int spacing, shift, offset, period;
    int plc_start = 1000, plc_width = 50;
    std::vector<uint32_t> excl;
    std::vector<int> list, is_cp, cp_ref, sp_ref;

    // Class word of subcarrier k for pattern index j, or with no scattered pilots for j < 0
    int expect(int k, int j) const {
        int first = j < 0 ? 0 : (offset + shift * j) % spacing;
        int ex = (excl[k / 32] >> (k % 32)) & 1;
        int c = !ex && is_cp[k];
        int plc = !ex && !c && k >= plc_start && k < plc_start + plc_width;
        int spf = j >= 0 && !ex && !c && !plc && ((k - first) % spacing + spacing) % spacing == 0;
        return (ex << 5) | (c << 4) | (plc << 3) | (spf << 2) | (cp_ref[k] << 1) | sp_ref[k];
    }
};

// Program the shadow, commit it for symbol 7 and acquire, so the commit applies at the first
// window as a late commit
static Tables setup_tables(std::mt19937& rng, int spacing, int shift, int offset, int period) {
    reset();
    Tables t;
    t.spacing = spacing;
    t.shift = shift;
    t.offset = offset;
    t.period = period;
    const int n = Tables::n;
    t.excl.assign(256, 0);
    for (int w = 0; w < 128; w++) t.excl[w] = (rng() % 4 == 0) ? (rng() & rng()) : 0;
    for (int k = 7; k < n && t.list.size() < 100; k += 11 + rng() % 60) t.list.push_back(k);
    axi_write(chan(JDB_CP_LFSR_POLY), t.cp.poly);
    axi_write(chan(JDB_CP_LFSR_SEED), t.cp.seed);
    axi_write(chan(JDB_CP_LFSR_LENGTH), t.cp.length);
    axi_write(chan(JDB_SP_LFSR_POLY), t.sp.poly);
    axi_write(chan(JDB_SP_LFSR_SEED), t.sp.seed);
    axi_write(chan(JDB_SP_LFSR_LENGTH), t.sp.length);
    axi_write(chan(JDB_SP_PATTERN), spacing | (shift << 16));
    axi_write(chan(JDB_SP_PHASE), offset | (period << 16));
    axi_write(chan(JDB_PLC), t.plc_start | (t.plc_width << 16));
    axi_write(chan(JDB_CP_COUNT), t.list.size());
    for (size_t i = 0; i < t.list.size(); i++) axi_write(chan(JDB_CP_LIST(i)), t.list[i]);
    for (int w = 0; w < 256; w++) axi_write(chan(JDB_EXCL(w)), t.excl[w]);
    wait_expand();
    axi_write(chan(JDB_COMMIT), 7 | JDB_COMMIT_COMMIT);
    axi_write(chan(JDB_CTRL), JDB_CTRL_ENABLE);
    dut->i_acq_found = 1;
    tick();

    t.cp_ref = t.cp.bits(n);
    t.sp_ref = t.sp.bits(n);
    t.is_cp.assign(n, 0);
    for (int k : t.list) t.is_cp[k] = 1;
    return t;
}

static void check_stream(const Tables& t, uint16_t m, int j, const std::vector<int>& info) {
    int bad = 0;
    for (int k = 0; k < Tables::n; k++) {
        int expect = t.expect(k, j);
        if (info[k] != expect && bad++ < 5) {
            CHECK(false, "symbol %u subcarrier %d info 0x%x, expected 0x%x (pattern index %d)", m, k,
                  info[k], expect, j);
        }
    }
}

static void test_stream(std::mt19937& rng) {
    const int n = Tables::n;
    Tables t = setup_tables(rng, 12, 5, 2, 12);
    const int period = t.period;
    const std::vector<int>& list = t.list;
    const std::vector<uint32_t>& excl = t.excl;
    const std::vector<int>& cp_ref = t.cp_ref;

    // Symbols 40..45 start before the phase is known; the phase names symbol 40
    std::deque<uint16_t> started;
    for (uint16_t m = 40; m < 46; m++) {
        dut->i_next_symbol = m;
        dut->eval();
        CHECK(dut->o_next_bank == 1, "commit pending in search applies at the first symbol");
        dut->i_sym_start = 1;
        dut->i_sym_number = m;
        dut->i_sym_bank = dut->o_next_bank;
        tick();
    }
    uint32_t st = axi_read(chan(JDB_COMMIT_STATUS));
    CHECK(st == (JDB_COMMIT_STATUS_APPLIED | JDB_COMMIT_STATUS_LATE | JDB_COMMIT_STATUS_ACTIVE_BANK),
          "late commit from search, status 0x%x", st);

    std::vector<int> info;
    run_p2(40, 1, n, info);
    dut->i_sym_done = 1;
    dut->i_sym_done_bank = 1;
    tick();
    int j0 = 9;
    dut->i_p2_symbol = 40;
    dut->i_sp_phase_valid = 1;
    dut->i_sp_phase = j0;
    tick();
    for (int i = 0; i < 400; i++) tick();

    for (uint16_t m = 41; m < 46; m++) {
        if (m == 43) {
            // a symbol freed without passes
            dut->i_sym_done = 1;
            dut->i_sym_done_bank = 1;
            tick();
            continue;
        }
        run_p2(m, 1, n, info);
        dut->i_sym_done = 1;
        dut->i_sym_done_bank = 1;
        tick();
        check_stream(t, m, (j0 + (m - 40)) % period, info);
    }

    // Pass-1 CP reads, three cycles
    for (size_t i = 0; i < list.size(); i += 7) {
        dut->i_cp_rd_en = 1;
        dut->i_cp_rd_bank = 1;
        dut->i_cp_rd_ptr = i;
        tick();
        tick();
        tick();
        dut->eval();
        int k = list[i];
        uint32_t expect = k | (cp_ref[k] << 13) | (((excl[k / 32] >> (k % 32)) & 1) << 14);
        CHECK(dut->o_cp_rd == expect, "CP read %zu = 0x%x, expected 0x%x", i, dut->o_cp_rd, expect);
    }
}

// Pattern index across dropped windows, symbols freed out of window order and a new index
// reported during a pass-2 set-up. Window symbol numbers are kept unwrapped here and sent
// modulo 2^16, so j(m) = (J + m - S) mod period holds across the wrap of the number.
static void test_drops(std::mt19937& rng) {
    Tables t = setup_tables(rng, 14, 3, 5, 14);
    std::deque<int64_t> flight;
    std::vector<int> info;
    int64_t anchor = 200;
    int anchor_index = 11;

    auto pattern_index = [&](int64_t m) { return (int)((anchor_index + (m - anchor)) % t.period); };
    auto start = [&](int64_t m) {
        dut->i_next_symbol = (uint16_t)m;
        dut->eval();
        dut->i_sym_start = 1;
        dut->i_sym_number = (uint16_t)m;
        dut->i_sym_bank = dut->o_next_bank;
        tick();
        CHECK(dut->o_next_bank == 1, "symbol %lld tagged with bank 1", (long long)m);
        flight.push_back(m);
    };
    auto done = [&](int64_t m) {
        for (auto it = flight.begin(); it != flight.end(); ++it) {
            if (*it == m) {
                flight.erase(it);
                break;
            }
        }
        dut->i_sym_done = 1;
        dut->i_sym_done_bank = 1;
        tick();
    };
    auto pass = [&](int64_t m, int j) {
        run_p2((uint16_t)m, 1, Tables::n, info);
        check_stream(t, (uint16_t)m, j, info);
        done(m);
    };

    // Before the index is known no scattered pilot is flagged
    start(200);
    start(201);
    start(202);
    pass(200, -1);
    dut->i_p2_symbol = 200;
    dut->i_sp_phase_valid = 1;
    dut->i_sp_phase = anchor_index;
    tick();

    // 203 dropped at the window, 202 dropped as a collision while 201 waits
    start(204);
    done(202);
    pass(201, pattern_index(201));

    // 205 and 206 dropped, 207 cut and freed before 204 passes
    start(207);
    done(207);
    pass(204, pattern_index(204));

    // 208 freed as stale, 209 passes with 210 and 211 still in flight
    start(208);
    start(209);
    start(210);
    done(208);
    start(211);
    pass(209, pattern_index(209));

    // A new index for 210, reported during its set-up, replaces the anchor
    anchor = 210;
    anchor_index = 3;
    run_p2(210, 1, Tables::n, info, 20, anchor_index);
    check_stream(t, 210, pattern_index(210), info);
    done(210);
    pass(211, pattern_index(211));

    // Long runs of dropped windows, up to and across the wrap of the symbol number
    const int64_t longs[] = {300, 20300, 40300, 60300, 65535, 65536 + 4, 65536 + 9000};
    for (int64_t m : longs) {
        start(m);
        pass(m, pattern_index(m));
    }

    // Output stalls that drop 32,768 to 65,535 windows, so the distance from the anchor has
    // its top bit set, each followed by the next symbol
    int64_t symbol = longs[6];
    for (int64_t gap : {32768, 65535, 40000, 49152}) {
        symbol += gap;
        start(symbol);
        pass(symbol, pattern_index(symbol));
        symbol++;
        start(symbol);
        pass(symbol, pattern_index(symbol));
    }
    CHECK(flight.empty(), "%zu symbols left in flight", flight.size());
}

// MER register, threshold, MER_LOW counter and its interrupt, against the rules of the
// Symbol MER and Interrupts sections
static void test_mer_counter() {
    const uint32_t counter = chan(JDB_COUNTER(JDB_EV_MER_LOW));
    const uint32_t bit = 1u << JDB_EV_MER_LOW;
    auto symbol = [](uint16_t mer) {
        dut->i_mer = mer;
        dut->i_mer_ready = 1;
        tick();
        for (int i = 0; i < 3; i++) tick();
    };
    auto irq_settled = []() {
        for (int i = 0; i < 3; i++) tick();
        dut->eval();
        return dut->o_irq != 0;
    };

    CHECK(axi_read(chan(JDB_MER)) == 0, "MER at reset");
    CHECK(axi_read(chan(JDB_MER_THRESHOLD)) == 0, "MER_THRESHOLD at reset");
    CHECK(axi_read(counter) == 0, "MER_LOW counter at reset");
    CHECK(axi_write(JDB_IRQ_ENABLE, 1) == JDB_RESP_OKAY, "IRQ_ENABLE");
    CHECK(axi_write(chan(JDB_INT_ENABLE), bit) == JDB_RESP_OKAY, "INT_ENABLE");

    // Threshold 0 counts nothing, and a symbol that is not output leaves MER alone
    symbol(0);
    symbol(100);
    CHECK(axi_read(chan(JDB_MER)) == 100, "MER after an output symbol");
    dut->i_mer = 7;
    for (int i = 0; i < 4; i++) tick();
    CHECK(axi_read(chan(JDB_MER)) == 100, "MER changed without a ready strobe");
    CHECK(axi_read(counter) == 0, "threshold 0 counted a symbol");
    CHECK((axi_read(chan(JDB_INT_STATUS)) & bit) == 0, "MER_LOW status with threshold 0");

    // Strictly below the threshold, first one interrupts
    CHECK(axi_write(chan(JDB_MER_THRESHOLD), 120) == JDB_RESP_OKAY, "MER_THRESHOLD write");
    symbol(120);
    CHECK(axi_read(counter) == 0, "a symbol at the threshold counted");
    CHECK(!irq_settled(), "o_irq without a low symbol");
    symbol(119);
    CHECK(axi_read(counter) == 1, "MER_LOW counter after one low symbol");
    CHECK(axi_read(chan(JDB_INT_STATUS)) & bit, "MER_LOW status after the first low symbol");
    CHECK(irq_settled(), "o_irq after the first low symbol");

    // Further low symbols count but do not set the bit again
    CHECK(axi_write(chan(JDB_INT_STATUS), bit) == JDB_RESP_OKAY, "INT_STATUS clear");
    CHECK(!irq_settled(), "o_irq after INT_STATUS was cleared");
    symbol(50);
    symbol(0);
    symbol(200);
    CHECK(axi_read(counter) == 3, "MER_LOW counter after three low symbols of four");
    CHECK((axi_read(chan(JDB_INT_STATUS)) & bit) == 0, "MER_LOW status set again without a counter clear");
    CHECK(!irq_settled(), "o_irq set again without a counter clear");
    CHECK(axi_read(chan(JDB_MER)) == 200, "MER holds the last output symbol");

    // Clearing the counter re-arms the interrupt
    CHECK(axi_write(counter, 0) == JDB_RESP_OKAY, "MER_LOW counter clear");
    CHECK(axi_read(counter) == 0, "MER_LOW counter after its clear");
    CHECK((axi_read(chan(JDB_INT_STATUS)) & bit) == 0, "counter clear set the status bit");
    symbol(10);
    CHECK(axi_read(counter) == 1, "MER_LOW counter after the re-arm");
    CHECK(axi_read(chan(JDB_INT_STATUS)) & bit, "MER_LOW status after the re-arm");
    CHECK(irq_settled(), "o_irq after the re-arm");

    // A channel reset keeps MER, the counter and the status
    dut->i_chan_rst_n = 0;
    for (int i = 0; i < 4; i++) tick();
    dut->i_chan_rst_n = 1;
    for (int i = 0; i < 4; i++) tick();
    CHECK(axi_read(chan(JDB_MER)) == 10, "MER after a channel reset");
    CHECK(axi_read(counter) == 1, "MER_LOW counter after a channel reset");
    CHECK(axi_write(chan(JDB_INT_STATUS), bit) == JDB_RESP_OKAY, "INT_STATUS clear");
    CHECK(axi_write(chan(JDB_INT_ENABLE), 0) == JDB_RESP_OKAY, "INT_ENABLE clear");
    CHECK(axi_write(JDB_IRQ_ENABLE, 0) == JDB_RESP_OKAY, "IRQ_ENABLE clear");
    CHECK(axi_write(chan(JDB_MER_THRESHOLD), 0) == JDB_RESP_OKAY, "MER_THRESHOLD clear");
}

// A return to SEARCH while a symbol is in pass 2. The symbol was output-worthy when its pass
// started, so every subcarrier keeps the class of its own pattern index, however the channel
// leaves lock and wherever in the pass. The next symbol after the new acquisition has no
// pattern index until pilot lock reports one again.
enum class Leave { Loss, Disable, ModeChange };

static const char* leave_name(Leave way) {
    switch (way) {
        case Leave::Loss: return "loss of lock";
        case Leave::Disable: return "ENABLE = 0";
        default: return "mode-changing commit";
    }
}

// `at` is the cycle from the pass-2 start in which the leaving event is driven: the loss input,
// the start of the CTRL write, or the window start that applies the commit
static void run_search_in_pass(std::mt19937& rng, Leave way, int at) {
    const int period = 12;
    Tables t = setup_tables(rng, 12, 5, 2, period);
    std::vector<int> info;
    const int j0 = 7;
    auto j = [&](int m) { return (j0 + m - 40) % period; };
    auto done = [](int bank) {
        dut->i_sym_done = 1;
        dut->i_sym_done_bank = bank;
        tick();
    };

    for (uint16_t m = 40; m < 45; m++) {
        dut->i_next_symbol = m;
        dut->eval();
        dut->i_sym_start = 1;
        dut->i_sym_number = m;
        dut->i_sym_bank = dut->o_next_bank;
        tick();
    }

    // Lock on symbol 40, whose pass reports the pattern index
    run_p2(40, 1, Tables::n, info);
    done(1);
    dut->i_lock = 1;
    tick();
    CHECK(dut->o_state == JDB_CH_FILL, "%s: state %d after lock", leave_name(way), dut->o_state);
    dut->i_p2_symbol = 40;
    dut->i_sp_phase_valid = 1;
    dut->i_sp_phase = j0;
    tick();
    for (int i = 0; i < 100; i++) tick();
    run_p2(41, 1, Tables::n, info);
    done(1);
    check_stream(t, 41, j(41), info);

    // The shadow gets a new prefix, committed for symbol 45
    if (way == Leave::ModeChange) {
        CHECK(axi_write(chan(JDB_PREFIX), 256) == JDB_RESP_OKAY, "shadow PREFIX write");
        axi_write(chan(JDB_COMMIT), 45 | JDB_COMMIT_COMMIT);
    }

    auto leave = [&]() {
        if (way == Leave::Loss) {
            dut->i_loss = 1;
        } else if (way == Leave::Disable) {
            axi_write(chan(JDB_CTRL), 0);
        } else {
            dut->i_next_symbol = 45;
            dut->eval();
            dut->i_sym_start = 1;
            dut->i_sym_number = 45;
            dut->i_sym_bank = dut->o_next_bank;
        }
    };

    // Events due before the start cycle go in ahead of run_p2
    int search_at = -1000;
    const uint64_t lead = at < 0 ? (uint64_t)(-at) : 0;
    const uint64_t start = cycles + lead;
    if (at < 0) {
        leave();
        tick();
        for (int i = 1; i < -at; i++) tick();
    }
    dut->eval();
    if (dut->o_state == JDB_CH_SEARCH) search_at = (int)((int64_t)cycles - (int64_t)start);
    run_p2(42, 1, Tables::n, info, -1, 0, [&](int i) {
        if (i == at) leave();
        dut->eval();
        if (search_at == -1000 && dut->o_state == JDB_CH_SEARCH) search_at = (int)(cycles - start);
    });
    done(1);
    CHECK(dut->o_state == JDB_CH_SEARCH, "%s at cycle %d of the pass: no return to SEARCH", leave_name(way), at);
    const int before = failures;
    if (search_at >= 0) check_stream(t, 42, j(42), info);
    if (failures != before) {
        std::printf("  %s driven at cycle %d of the pass, SEARCH from cycle %d\n", leave_name(way), at, search_at);
    }

    // The anchor is gone for the symbols after the new acquisition
    if (way == Leave::Disable) axi_write(chan(JDB_CTRL), JDB_CTRL_ENABLE);
    dut->i_acq_found = 1;
    tick();
    CHECK(dut->o_state == JDB_CH_COARSE, "%s: state %d after the new acquisition", leave_name(way), dut->o_state);
    run_p2(43, 1, Tables::n, info);
    done(1);
    check_stream(t, 43, -1, info);
}

static void test_search_in_pass(std::mt19937& rng) {
    // Cycle of the leaving event from the pass-2 start: the set-up takes kP2Setup cycles and
    // the phase work about 37 from the start
    const int loss_at[] = {-1, 0, 1, 19, 35, 36, 37, 60, kP2Setup - 2, kP2Setup + 40, kP2Setup + 3000};
    for (int at : loss_at) run_search_in_pass(rng, Leave::Loss, at);
    const int commit_at[] = {-2, -1, 0, 30, 50, kP2Setup - 3, kP2Setup + 200};
    for (int at : commit_at) run_search_in_pass(rng, Leave::ModeChange, at);
    const int disable_at[] = {0, 15, 31, 45, 100};
    for (int at : disable_at) run_search_in_pass(rng, Leave::Disable, at);
}

// FILL wait: TRACK once a pattern period of passes has completed since the scattered-pilot
// phase and since the restart symbol, with the count starting again when the restart
// symbol moves, unless the epoch has already run a period plus 6 passes (the first-output
// limit). The model keeps the counts from the interface rules, not from the RTL.
struct FillCase {
    int restart;
    int move_after;
    int moved;
    bool with_done;
};

static void run_fill_wait(std::mt19937& rng, const FillCase& c) {
    const int period = 12;
    setup_tables(rng, 12, 5, 2, period);
    CHECK(dut->o_state == JDB_CH_COARSE, "acquisition before the fill wait");
    dut->i_restart_valid = 0;
    dut->i_restart_symbol = 0;
    int epoch_passes = 0;
    // A move can also reach channel control together with the end of a pass, whose
    // symbol always lies before the new restart symbol
    auto pass_done = [&](int m, int move_to) {
        dut->i_p2_symbol = (uint16_t)m;
        dut->i_p2_bank = 1;
        for (int i = 0; i < 5; i++) tick();
        if (move_to > 0) dut->i_restart_symbol = (uint16_t)move_to;
        tick();
        dut->i_p2_done = 1;
        tick();
        for (int i = 0; i < 4; i++) tick();
        epoch_passes++;
    };

    pass_done(100, 0);
    CHECK(dut->o_state == JDB_CH_PILOT_LOCK, "pilot lock after the first pass, state %d", dut->o_state);
    dut->i_lock = 1;
    tick();
    dut->i_sp_phase_valid = 1;
    dut->i_sp_phase = 0;
    tick();
    dut->i_restart_valid = 1;
    dut->i_restart_symbol = (uint16_t)c.restart;
    int restart = c.restart;
    int fill = 0;
    int settled = 0;
    bool track = false;
    for (int m = 101; m < 140 && !track; m++) {
        CHECK(dut->o_state == JDB_CH_FILL, "symbol %d: state %d in the fill wait", m, dut->o_state);
        const bool cut = epoch_passes >= period + 6;
        const bool move_now = c.with_done && m == c.move_after;
        pass_done(m, move_now ? c.moved : 0);
        fill++;
        if (move_now) {
            restart = c.moved;
            settled = 0;
        }
        if (m >= restart) settled++;
        track = fill >= period && (settled >= period || cut);
        const int want = track ? JDB_CH_TRACK : JDB_CH_FILL;
        CHECK(dut->o_state == want, "restart %d moved to %d: symbol %d gives state %d, model %d", c.restart,
              c.moved, m, dut->o_state, want);
        if (!c.with_done && m == c.move_after) {
            restart = c.moved;
            settled = 0;
            dut->i_restart_symbol = (uint16_t)c.moved;
            for (int i = 0; i < 3; i++) tick();
        }
    }
    CHECK(track, "restart %d moved to %d: no TRACK", c.restart, c.moved);
    dut->i_restart_valid = 0;
}

static void test_fill_wait(std::mt19937& rng) {
    // A restart symbol from before the fill, as when every alignment step keeps the store
    // and only the pulled step counts: TRACK one period after the phase
    run_fill_wait(rng, {96, 0, 0, false});
    run_fill_wait(rng, {102, 0, 0, false});
    run_fill_wait(rng, {102, 104, 105, false});
    run_fill_wait(rng, {102, 109, 110, false});
    run_fill_wait(rng, {102, 104, 106, true});
}

// A one-cycle global reset that meets a running channel: a late commit applying in the reset
// cycle and a pass-2 reader of the datapath. Everything must read as after any global reset,
// and the datapath must stay off the tables while they are swept.
static void test_short_reset(std::mt19937& rng) {
    setup_tables(rng, 12, 5, 2, 12);
    const uint64_t errors = Verilated::threadContextp()->errorCount();
    const uint32_t late = chan(JDB_COUNTER(JDB_EV_LATE_COMMIT));
    CHECK(axi_read(late) == 0, "LATE_COMMIT counter before the reset");
    dut->i_datapath_read = 1;
    for (int i = 0; i < 10; i++) tick();

    dut->i_next_symbol = 40;
    dut->eval();
    dut->i_sym_start = 1;
    dut->i_sym_number = 40;
    dut->i_sym_bank = dut->o_next_bank;
    dut->i_rst_n = 0;
    tick();
    dut->i_rst_n = 1;
    dut->i_datapath_read = 0;
    dut->eval();
    CHECK(!dut->o_sample_ready, "o_sample_ready high in the first cycle after a one-cycle reset");
    tick();
    dut->eval();
    CHECK(dut->o_sample_ready, "o_sample_ready low in the second cycle after a one-cycle reset");

    wait_expand();
    CHECK(axi_read(late) == 0, "LATE_COMMIT counter %u after a one-cycle reset", axi_read(late));
    CHECK(axi_read(chan(JDB_INT_STATUS)) == 0, "INT_STATUS 0x%x after a one-cycle reset",
          axi_read(chan(JDB_INT_STATUS)));
    CHECK(axi_read(chan(JDB_COMMIT_STATUS)) == 0, "COMMIT_STATUS 0x%x after a one-cycle reset",
          axi_read(chan(JDB_COMMIT_STATUS)));
    CHECK(axi_read(chan(JDB_STATE)) == (1u << JDB_STATE_EPOCH_SHIFT), "STATE 0x%x after a one-cycle reset",
          axi_read(chan(JDB_STATE)));
    CHECK(Verilated::threadContextp()->errorCount() == errors, "an assertion failed around the one-cycle reset");
}

int main(int argc, char** argv) {
    Verilated::commandArgs(argc, argv);
    // A failed assertion is counted as an error and checked, so the run goes on to report
    Verilated::fatalOnError(false);
    dut = new Vjdb_control_tb;
    std::mt19937 rng(12345);
    reset();
    test_reset_values();
    test_access_rules();
    test_mer_counter();
    test_expansion(rng);
    test_commits(rng);
    test_stream(rng);
    test_drops(rng);
    test_fill_wait(rng);
    test_search_in_pass(rng);
    test_short_reset(rng);
    CHECK(Verilated::threadContextp()->errorCount() == 0, "%d assertion failures in the run",
          (int)Verilated::threadContextp()->errorCount());
    dut->final();
    std::printf("%s: %d failure(s), %llu cycles\n", failures ? "FAIL" : "PASS", failures,
                (unsigned long long)cycles);
    delete dut;
    return failures ? 1 : 0;
}
