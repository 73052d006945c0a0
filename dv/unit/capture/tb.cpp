// ============================================================================
// tb.cpp : engine capture testbench
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhld_eng_capture.h"
#include "verilated.h"
#include "verilated_cov.h"

#ifndef TB_NAME
#define TB_NAME "capture"
#endif

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int kPaths = 4;
constexpr int kSlots = 4;
constexpr int kBeats = 2048;
constexpr int kSegBeats = 256;
constexpr int kSegments = kBeats / kSegBeats;
constexpr int kPowerShift = 25;
// Clocks from the port clock of the deciding event to the done pulse
constexpr long kDoneLatency = 7;
constexpr uint64_t kUnwritten = uint64_t(0x7F) << 32;

constexpr int kOutNone = 0;
constexpr int kOutCaptureGap = 3;
constexpr int kOutFeedback = 4;
constexpr int kOutSaturation = 5;
constexpr int kOutNoSignal = 10;

struct Config {
    int settle = 256;
    int obs_offset = 64;
    int tx_power_min = 0x40;
    int obs_power_min = 0x100;
    int sat_limit = 8;
};

// ----------------------------------------------------------------------------
// Stimulus, one entry per clock
// ----------------------------------------------------------------------------
struct Stimulus {
    long clocks = 0;
    std::vector<uint8_t> adv[kPaths];
    std::vector<uint8_t> real[kPaths];
    std::vector<uint8_t> armed[kPaths];
    std::vector<uint64_t> data[kPaths];
    std::vector<uint32_t> index[kPaths];
    uint32_t index_base[kPaths] = {0, 0, 0, 0};
    std::vector<uint8_t> obs_valid;
    std::vector<uint64_t> obs_data;
    std::vector<uint8_t> start;
    std::vector<uint8_t> path;
    std::vector<uint8_t> abort;
    std::vector<uint8_t> clear;
};

uint64_t pack_sample(int i, int q) {
    return (uint64_t(uint16_t(int16_t(i)))) | (uint64_t(uint16_t(int16_t(q))) << 16);
}

int sample_i(uint64_t beat, int lane) { return int16_t(uint16_t(beat >> (32 * lane))); }
int sample_q(uint64_t beat, int lane) { return int16_t(uint16_t(beat >> (32 * lane + 16))); }

uint64_t random_beat(std::mt19937_64 &rng, int amp) {
    std::uniform_int_distribution<int> dist(-amp, amp);
    uint64_t lane0 = pack_sample(dist(rng), dist(rng));
    uint64_t lane1 = pack_sample(dist(rng), dist(rng));
    return lane0 | (lane1 << 32);
}

Stimulus make_stimulus(long clocks, std::mt19937_64 &rng, int tx_amp, int obs_amp) {
    Stimulus s;
    s.clocks = clocks;
    for (int p = 0; p < kPaths; ++p) {
        s.adv[p].assign(clocks, 1);
        s.real[p].assign(clocks, 1);
        s.armed[p].assign(clocks, 0);
        s.data[p].resize(clocks);
        for (long c = 0; c < clocks; ++c) s.data[p][c] = random_beat(rng, tx_amp);
        s.index_base[p] = uint32_t(rng());
    }
    s.obs_valid.assign(clocks, 1);
    s.obs_data.resize(clocks);
    for (long c = 0; c < clocks; ++c) s.obs_data[c] = random_beat(rng, obs_amp);
    s.start.assign(clocks, 0);
    s.path.assign(clocks, 0);
    s.abort.assign(clocks, 0);
    s.clear.assign(clocks, 0);
    return s;
}

// The tap index counts advances, as the path does
void finish_stimulus(Stimulus &s) {
    for (int p = 0; p < kPaths; ++p) {
        s.index[p].resize(s.clocks);
        uint32_t index = s.index_base[p];
        for (long c = 0; c < s.clocks; ++c) {
            s.index[p][c] = index;
            if (s.adv[p][c]) index++;
        }
    }
}

// ----------------------------------------------------------------------------
// Reference model of the capture
// ----------------------------------------------------------------------------
struct Expect {
    long t0 = -1;
    uint32_t capture_index = 0;
    int outcome = kOutNone;
    long event_clock = -1;
    std::vector<uint64_t> words[kSlots];
};

struct SegmentSums {
    int64_t power = 0;
    int saturated = 0;
};

void add_beat(SegmentSums &sums, uint64_t beat) {
    for (int lane = 0; lane < 2; ++lane) {
        int64_t i = sample_i(beat, lane);
        int64_t q = sample_q(beat, lane);
        sums.power += i * i + q * q;
        bool full = i == 32767 || i == -32768 || q == 32767 || q == -32768;
        if (full) sums.saturated++;
    }
}

// Events of one clock rank as capture gap, no signal, feedback loss, saturation
int rank(int outcome) {
    switch (outcome) {
        case kOutCaptureGap: return 0;
        case kOutNoSignal: return 1;
        case kOutFeedback: return 2;
        default: return 3;
    }
}

Expect model(const Stimulus &s, long start_clock, int p, const Config &cfg) {
    Expect e;
    for (int slot = 0; slot < kSlots; ++slot) e.words[slot].assign(kBeats, kUnwritten);

    // settling, then the first advance with no swap armed
    long c = start_clock + 1;
    int discarded = 0;
    while (discarded < cfg.settle) {
        if (c >= s.clocks) return e;
        if (s.obs_valid[c]) discarded++;
        c++;
    }
    while (c < s.clocks && !(s.adv[p][c] && !s.armed[p][c])) c++;
    if (c >= s.clocks) return e;
    e.t0 = c;
    e.capture_index = s.index[p][c];

    SegmentSums tx_sums, obs_sums;
    long last = e.t0 + cfg.obs_offset + kBeats - 1;
    for (long k = e.t0; k <= last; ++k) {
        if (k >= s.clocks) {
            e.t0 = -1;
            return e;
        }
        int found = kOutNone;
        auto note = [&found](int outcome) {
            if (found == kOutNone || rank(outcome) < rank(found)) found = outcome;
        };

        long tx_beat = k - e.t0;
        if (tx_beat < kBeats) {
            if (!(s.adv[p][k] && s.real[p][k])) {
                note(kOutCaptureGap);
            } else {
                uint64_t beat = s.data[p][k];
                e.words[0][tx_beat] = beat & 0xFFFFFFFFu;
                e.words[1][tx_beat] = beat >> 32;
                if (tx_beat % kSegBeats == 0) tx_sums = SegmentSums();
                add_beat(tx_sums, beat);
                if (tx_beat % kSegBeats == kSegBeats - 1 &&
                    (tx_sums.power >> kPowerShift) < cfg.tx_power_min) {
                    note(kOutNoSignal);
                }
            }
        }

        long obs_beat = k - e.t0 - cfg.obs_offset;
        if (obs_beat >= 0 && obs_beat < kBeats) {
            if (!s.obs_valid[k]) {
                note(kOutFeedback);
            } else {
                uint64_t beat = s.obs_data[k];
                e.words[2][obs_beat] = beat & 0xFFFFFFFFu;
                e.words[3][obs_beat] = beat >> 32;
                if (obs_beat % kSegBeats == 0) obs_sums = SegmentSums();
                add_beat(obs_sums, beat);
                if (obs_beat % kSegBeats == kSegBeats - 1) {
                    if ((obs_sums.power >> kPowerShift) < cfg.obs_power_min) note(kOutFeedback);
                    if (obs_sums.saturated > cfg.sat_limit) note(kOutSaturation);
                }
            }
        }

        if (found != kOutNone) {
            e.outcome = found;
            e.event_clock = k;
            return e;
        }
    }
    e.outcome = kOutNone;
    e.event_clock = last;
    return e;
}

// ----------------------------------------------------------------------------
// Design under test
// ----------------------------------------------------------------------------
struct Trace {
    std::vector<uint8_t> busy;
    std::vector<uint8_t> done;
    std::vector<uint8_t> result;
    std::vector<uint8_t> holding;
    std::vector<uint8_t> sel;
    std::vector<uint32_t> capture_index;
    long stray_writes = 0;
    long read_accesses = 0;
    std::vector<uint64_t> ram[kSlots];
};

class Bench {
  public:
    explicit Bench(VerilatedContext *context) : dut_(new Vhld_eng_capture(context)) {
        for (int slot = 0; slot < kSlots; ++slot) ram_[slot].assign(kBeats, kUnwritten);
    }

    void configure(const Config &cfg) {
        dut_->settle = cfg.settle;
        dut_->obs_offset = cfg.obs_offset;
        dut_->tx_power_min = cfg.tx_power_min;
        dut_->obs_power_min = cfg.obs_power_min;
        dut_->sat_limit = cfg.sat_limit;
    }

    void reset() {
        idle_inputs();
        dut_->rst_n = 0;
        for (int i = 0; i < 4; ++i) tick();
        dut_->rst_n = 1;
    }

    void mark_unwritten() {
        for (int slot = 0; slot < kSlots; ++slot) ram_[slot].assign(kBeats, kUnwritten);
    }

    bool busy() {
        dut_->clk = 0;
        dut_->eval();
        return dut_->busy;
    }

    Trace run(const Stimulus &s) {
        Trace t;
        t.busy.resize(s.clocks);
        t.done.resize(s.clocks);
        t.result.resize(s.clocks);
        t.holding.resize(s.clocks);
        t.sel.resize(s.clocks);
        t.capture_index.resize(s.clocks);
        for (long c = 0; c < s.clocks; ++c) {
            drive(s, c);
            dut_->clk = 0;
            dut_->eval();
            t.busy[c] = dut_->busy;
            t.done[c] = dut_->done;
            t.result[c] = dut_->result;
            t.holding[c] = dut_->holding;
            t.sel[c] = dut_->obs_path_sel;
            t.capture_index[c] = dut_->capture_index;
            sample_writes(t);
            dut_->clk = 1;
            dut_->eval();
        }
        idle_inputs();
        for (int slot = 0; slot < kSlots; ++slot) t.ram[slot] = ram_[slot];
        return t;
    }

    void final() { dut_->final(); }

  private:
    void tick() {
        dut_->clk = 0;
        dut_->eval();
        dut_->clk = 1;
        dut_->eval();
    }

    void idle_inputs() {
        dut_->clear = 0;
        dut_->start = 0;
        dut_->__SYM__abort = 0;
        dut_->path = 0;
        dut_->tap_adv = 0;
        dut_->tap_real = 0;
        dut_->swap_armed = 0;
        dut_->s_axis_obs_tvalid = 0;
        dut_->s_axis_obs_tdata = 0;
        for (int w = 0; w < 8; ++w) dut_->tap_data[w] = 0;
        for (int w = 0; w < 4; ++w) dut_->tap_index[w] = 0;
        for (int w = 0; w < 5; ++w) dut_->buf_rdata[w] = 0;
    }

    void drive(const Stimulus &s, long c) {
        uint32_t adv = 0, real = 0, armed = 0;
        for (int p = 0; p < kPaths; ++p) {
            adv |= uint32_t(s.adv[p][c]) << p;
            real |= uint32_t(s.real[p][c]) << p;
            armed |= uint32_t(s.armed[p][c]) << p;
            dut_->tap_data[2 * p] = uint32_t(s.data[p][c]);
            dut_->tap_data[2 * p + 1] = uint32_t(s.data[p][c] >> 32);
            dut_->tap_index[p] = s.index[p][c];
        }
        dut_->tap_adv = adv;
        dut_->tap_real = real;
        dut_->swap_armed = armed;
        dut_->s_axis_obs_tvalid = s.obs_valid[c];
        dut_->s_axis_obs_tdata = s.obs_data[c];
        dut_->start = s.start[c];
        dut_->path = s.path[c];
        dut_->__SYM__abort = s.abort[c];
        dut_->clear = s.clear[c];
    }

    // Writes land at the edge that ends the clock
    void sample_writes(Trace &t) {
        uint32_t en = dut_->buf_en;
        uint32_t wr = dut_->buf_wr;
        if (en != wr) t.read_accesses++;
        if (en && !dut_->busy) t.stray_writes++;
        for (int slot = 0; slot < kSlots; ++slot) {
            if (!((en >> slot) & (wr >> slot) & 1u)) continue;
            uint32_t addr = uint32_t(dut_->buf_addr >> (11 * slot)) & 0x7FFu;
            uint64_t word = 0;
            for (int bit = 0; bit < 39; ++bit) {
                int pos = 39 * slot + bit;
                uint64_t b = (dut_->buf_wdata[pos / 32] >> (pos % 32)) & 1u;
                word |= b << bit;
            }
            ram_[slot][addr] = word;
        }
    }

    std::unique_ptr<Vhld_eng_capture> dut_;
    std::vector<uint64_t> ram_[kSlots];
};

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
struct Book {
    uint64_t passed = 0;
    uint64_t failed = 0;

    void check(bool ok, const std::string &what, const std::string &detail = "") {
        if (ok) {
            passed++;
        } else {
            failed++;
            std::printf("FAIL %s%s%s\n", what.c_str(), detail.empty() ? "" : " : ",
                        detail.c_str());
        }
    }
};

std::string fmt(const char *format, long a, long b) {
    char text[160];
    std::snprintf(text, sizeof(text), format, a, b);
    return text;
}

const char *outcome_name(int outcome) {
    switch (outcome) {
        case kOutNone: return "good";
        case kOutCaptureGap: return "capture gap";
        case kOutFeedback: return "feedback loss";
        case kOutSaturation: return "saturation";
        case kOutNoSignal: return "no signal";
        default: return "other";
    }
}

// One capture started at start_clock on path p that runs to its end. The
// result of a capture drained over a boundary can still come in the clock
// after the start, so a capture started from clock 5 skips that clock.
void check_capture(Book &book, const std::string &name, const Stimulus &s, const Trace &t,
                   long start_clock, int p, const Config &cfg, const Expect &e,
                   bool print = true, long skip = 0) {
    if (e.t0 < 0) {
        book.check(false, name + ".stimulus", "capture does not fit the stimulus");
        return;
    }
    long expected_done = e.event_clock + kDoneLatency;
    if (expected_done >= s.clocks) {
        book.check(false, name + ".stimulus", "done falls after the stimulus");
        return;
    }

    std::vector<long> dones;
    for (long c = start_clock + 1 + skip; c < s.clocks; ++c) {
        if (t.done[c]) dones.push_back(c);
    }
    book.check(dones.size() == 1 && dones[0] == expected_done, name + ".done",
               fmt("%ld done pulses, expected one at clock %ld", long(dones.size()),
                   expected_done));
    long done_clock = dones.empty() ? expected_done : dones[0];

    book.check(t.result[done_clock] == e.outcome, name + ".result",
               fmt("got %ld expected %ld", t.result[done_clock], e.outcome));
    book.check(t.capture_index[done_clock] == e.capture_index, name + ".capture_index",
               fmt("got 0x%lx expected 0x%lx", t.capture_index[done_clock], e.capture_index));

    bool sel_ok = true, hold_ok = true, busy_ok = true;
    for (long c = start_clock + 1; c < s.clocks; ++c) {
        if (t.sel[c] != p) sel_ok = false;
        bool running = c < done_clock;
        if (t.busy[c] != running) busy_ok = false;
        if (t.holding[c] != (running ? (1u << p) : 0u)) hold_ok = false;
    }
    book.check(sel_ok, name + ".obs_path_sel", "not the capture path from the clock after start");
    book.check(busy_ok, name + ".busy", "busy is not high from start to done");
    book.check(hold_ok, name + ".holding", "holding is not the capture path while busy");
    book.check(t.stray_writes == 0 && t.read_accesses == 0, name + ".writes",
               fmt("%ld writes outside busy, %ld reads", t.stray_writes, t.read_accesses));

    if (e.outcome == kOutNone) {
        long mismatches = 0;
        for (int slot = 0; slot < kSlots; ++slot) {
            for (int k = 0; k < kBeats; ++k) {
                if (t.ram[slot][k] != e.words[slot][k]) {
                    if (mismatches < 4) {
                        std::printf("  %s slot %d word %d got 0x%llx expected 0x%llx\n",
                                    name.c_str(), slot, k, (unsigned long long)t.ram[slot][k],
                                    (unsigned long long)e.words[slot][k]);
                    }
                    mismatches++;
                }
            }
        }
        book.check(mismatches == 0, name + ".buffers",
                   fmt("%ld of %ld words differ", mismatches, long(kSlots * kBeats)));
    }
    if (print) {
        std::printf("  %-28s path %d, first beat clock %ld, index 0x%08x, %s at clock %ld\n",
                    name.c_str(), p, e.t0, e.capture_index, outcome_name(e.outcome),
                    e.event_clock);
    }
}

// Settle end, then the first transmit clock of a capture started at start_clock
long settle_end(const Stimulus &s, long start_clock, const Config &cfg) {
    long c = start_clock + 1;
    int discarded = 0;
    while (discarded < cfg.settle && c < s.clocks) {
        if (s.obs_valid[c]) discarded++;
        c++;
    }
    return c;
}

// ----------------------------------------------------------------------------
// Scenarios
// ----------------------------------------------------------------------------
constexpr int kTxAmp = 6000;
constexpr int kObsAmp = 9000;

struct Single {
    Stimulus s;
    long start_clock;
    int path;
};

Single single(std::mt19937_64 &rng, long clocks, int p, long start_clock) {
    Single one{make_stimulus(clocks, rng, kTxAmp, kObsAmp), start_clock, p};
    one.s.start[start_clock] = 1;
    one.s.path[start_clock] = uint8_t(p);
    return one;
}

Expect run_single(Book &book, Bench &bench, const std::string &name, Single &one,
                  const Config &cfg) {
    finish_stimulus(one.s);
    Expect e = model(one.s, one.start_clock, one.path, cfg);
    bench.configure(cfg);
    bench.mark_unwritten();
    book.check(!bench.busy(), name + ".idle", "busy before the start");
    Trace t = bench.run(one.s);
    check_capture(book, name, one.s, t, one.start_clock, one.path, cfg, e);
    return e;
}

// First transmit clock of a prepared single scenario
long first_clock(Single &one, const Config &cfg) {
    finish_stimulus(one.s);
    return model(one.s, one.start_clock, one.path, cfg).t0;
}

void test_settle(Book &book, Bench &bench, std::mt19937_64 &rng) {
    std::printf(TB_NAME ": settle counts valid observed beats only\n");
    Config cfg;
    cfg.settle = 300;
    Single one = single(rng, 4000 + 300 + 64, 1, 5);
    std::bernoulli_distribution gap(0.4);
    for (long c = 0; c < 1500; ++c) one.s.obs_valid[c] = gap(rng) ? 0 : 1;
    // valid beats before the start and in the start clock are not discarded
    for (long c = 0; c <= 5; ++c) one.s.obs_valid[c] = 1;
    long end = settle_end(one.s, one.start_clock, cfg);
    // the window must see every beat valid
    for (long c = end; c < one.s.clocks; ++c) one.s.obs_valid[c] = 1;
    std::printf("  settle of 300 valid beats ends at clock %ld after the start at %ld\n", end,
                one.start_clock);
    run_single(book, bench, "settle_gaps", one, cfg);

    Config zero;
    zero.settle = 0;
    Single none = single(rng, 2600, 3, 3);
    run_single(book, bench, "settle_zero", none, zero);
}

void test_swap_wait(Book &book, Bench &bench, std::mt19937_64 &rng) {
    std::printf(TB_NAME ": transmit start waits for an armed swap to clear\n");
    Config cfg;
    cfg.settle = 20;
    Single one = single(rng, 2700, 2, 10);
    for (long c = 0; c < 200; ++c) one.s.armed[2][c] = 1;
    // other paths' swaps have no effect
    for (long c = 0; c < 2700; ++c) one.s.armed[0][c] = 1;
    // stalls while waiting, the start is the first advance after the swap
    for (long c = 200; c < 205; ++c) one.s.adv[2][c] = 0;
    run_single(book, bench, "swap_wait", one, cfg);
    long t0 = model(one.s, one.start_clock, 2, cfg).t0;
    book.check(t0 == 205, "swap_wait.first_clock", fmt("model first beat %ld, expected %ld", t0, 205));
}

void test_good(Book &book, Bench &bench, std::mt19937_64 &rng) {
    std::printf(TB_NAME ": full captures compared word by word\n");
    const int offsets[] = {0, 64, 2048};
    int p = 0;
    for (int offset : offsets) {
        Config cfg;
        cfg.obs_offset = offset;
        Single one = single(rng, 200 + 256 + offset + kBeats + 40, p, 7);
        std::bernoulli_distribution stall(0.3);
        for (long c = 0; c < 400; ++c) one.s.adv[p][c] = stall(rng) ? 0 : 1;
        long t0 = first_clock(one, cfg);
        for (long c = t0; c < one.s.clocks; ++c) one.s.adv[p][c] = 1;
        run_single(book, bench, "good_offset_" + std::to_string(offset), one, cfg);
        p = (p + 1) % kPaths;
    }
}

void test_faults(Book &book, Bench &bench, std::mt19937_64 &rng) {
    std::printf(TB_NAME ": faults and outcomes\n");
    Config cfg;
    long clocks = 300 + 64 + kBeats + 40;

    {
        Single one = single(rng, clocks, 1, 2);
        long t0 = first_clock(one, cfg);
        one.s.adv[1][t0 + 1000] = 0;
        run_single(book, bench, "capture_gap_stall", one, cfg);
    }
    {
        Single one = single(rng, clocks, 2, 2);
        long t0 = first_clock(one, cfg);
        one.s.real[2][t0 + 1700] = 0;
        run_single(book, bench, "capture_gap_empty", one, cfg);
    }
    {
        Single one = single(rng, clocks, 0, 2);
        long t0 = first_clock(one, cfg);
        one.s.real[0][t0] = 0;
        run_single(book, bench, "capture_gap_first", one, cfg);
    }
    {
        Single one = single(rng, clocks, 3, 2);
        long t0 = first_clock(one, cfg);
        one.s.obs_valid[t0 + cfg.obs_offset + 900] = 0;
        run_single(book, bench, "obs_gap", one, cfg);
    }
    {
        Single one = single(rng, clocks, 0, 2);
        long t0 = first_clock(one, cfg);
        long from = t0 + cfg.obs_offset + 3 * kSegBeats;
        for (long c = from; c < from + kSegBeats; ++c) one.s.obs_data[c] = random_beat(rng, 1500);
        run_single(book, bench, "obs_low_power", one, cfg);
    }
    {
        Single one = single(rng, clocks, 1, 2);
        long t0 = first_clock(one, cfg);
        long from = t0 + 4 * kSegBeats;
        for (long c = from; c < from + kSegBeats; ++c) one.s.data[1][c] = random_beat(rng, 2000);
        run_single(book, bench, "no_signal", one, cfg);
    }
    {
        Single one = single(rng, clocks, 2, 2);
        one.s.data[2].assign(clocks, 0);
        run_single(book, bench, "no_signal_silent", one, cfg);
    }
    for (int count : {8, 9}) {
        Single one = single(rng, clocks, 3, 2);
        long t0 = first_clock(one, cfg);
        long from = t0 + cfg.obs_offset + 5 * kSegBeats;
        // count saturated samples spread over the segment, one component each
        for (int n = 0; n < count; ++n) {
            long c = from + 20 * n + 3;
            uint64_t beat = one.s.obs_data[c];
            int lane = n % 2;
            uint64_t value = (n % 4 < 2) ? 0x7FFFu : 0x8000u;
            int shift = 32 * lane + ((n / 2) % 2 ? 16 : 0);
            beat = (beat & ~(uint64_t(0xFFFF) << shift)) | (value << shift);
            one.s.obs_data[c] = beat;
        }
        run_single(book, bench, "saturation_" + std::to_string(count), one, cfg);
    }
    {
        // same clock: transmit and observed gaps, the capture gap ranks first
        Config zero = cfg;
        zero.obs_offset = 0;
        Single one = single(rng, clocks, 0, 2);
        long t0 = first_clock(one, zero);
        one.s.adv[0][t0 + 600] = 0;
        one.s.obs_valid[t0 + 600] = 0;
        run_single(book, bench, "tie_gaps", one, zero);
    }
    {
        // same clock: no signal and saturation at one segment end
        Config zero = cfg;
        zero.obs_offset = 0;
        zero.sat_limit = 0;
        Single one = single(rng, clocks, 1, 2);
        long t0 = first_clock(one, zero);
        long from = t0 + 2 * kSegBeats;
        for (long c = from; c < from + kSegBeats; ++c) one.s.data[1][c] = random_beat(rng, 100);
        one.s.obs_data[from + 17] |= 0x7FFFu;
        one.s.obs_data[from + 17] &= ~uint64_t(0x8000u);
        run_single(book, bench, "tie_segment", one, zero);
    }
    {
        // same clock: silent transmit and observed segments, no signal ranks first
        Config zero = cfg;
        zero.obs_offset = 0;
        Single one = single(rng, clocks, 2, 2);
        one.s.data[2].assign(clocks, 0);
        one.s.obs_data.assign(clocks, 0);
        long t0 = first_clock(one, zero);
        Expect e = run_single(book, bench, "tie_silent", one, zero);
        book.check(e.outcome == kOutNoSignal && e.event_clock == t0 + kSegBeats - 1, "tie_silent.stimulus",
                   fmt("model outcome %d at %ld", e.outcome, e.event_clock));
    }
    {
        // same clock: no signal and an observed gap
        Single one = single(rng, clocks, 3, 2);
        long t0 = first_clock(one, cfg);
        long from = t0 + 3 * kSegBeats;
        for (long c = from; c < from + kSegBeats; ++c) one.s.data[3][c] = random_beat(rng, 2000);
        one.s.obs_valid[from + kSegBeats - 1] = 0;
        Expect e = run_single(book, bench, "tie_no_signal_obs_gap", one, cfg);
        book.check(e.outcome == kOutNoSignal && e.event_clock == from + kSegBeats - 1,
                   "tie_no_signal_obs_gap.stimulus", fmt("model outcome %d at %ld", e.outcome, e.event_clock));
    }
}

void test_abort_and_clear(Book &book, Bench &bench, std::mt19937_64 &rng) {
    std::printf(TB_NAME ": abort and engine reset\n");
    Config cfg;
    {
        // abort in the window, then a new capture in the next clock
        long clocks = 3 * (300 + 64 + kBeats) + 100;
        Stimulus s = make_stimulus(clocks, rng, kTxAmp, kObsAmp);
        s.start[4] = 1;
        s.path[4] = 2;
        finish_stimulus(s);
        Expect first = model(s, 4, 2, cfg);
        long abort_clock = first.t0 + 1500;
        s.abort[abort_clock] = 1;
        long restart = abort_clock + 1;
        s.start[restart] = 1;
        s.path[restart] = 1;
        Expect second = model(s, restart, 1, cfg);
        bench.configure(cfg);
        bench.mark_unwritten();
        Trace t = bench.run(s);
        long dones = 0;
        for (long c = 0; c <= restart; ++c) dones += t.done[c];
        book.check(dones == 0, "abort.no_done", fmt("%ld done pulses before the restart at %ld", dones, restart));
        book.check(!t.busy[abort_clock + 1] && t.holding[abort_clock + 1] == 0, "abort.busy",
                   "busy or holding still high in the clock after the abort");
        std::printf("  abort at clock %ld, restart on path 1 at %ld\n", abort_clock, restart);
        check_capture(book, "abort_restart", s, t, restart, 1, cfg, second);
    }
    {
        // engine reset in the settling wait and in the window
        long clocks = 3 * (300 + 64 + kBeats) + 100;
        Stimulus s = make_stimulus(clocks, rng, kTxAmp, kObsAmp);
        s.start[4] = 1;
        s.path[4] = 3;
        s.clear[100] = 1;
        s.start[120] = 1;
        s.path[120] = 2;
        finish_stimulus(s);
        Expect first = model(s, 120, 2, cfg);
        long clear_clock = first.t0 + 700;
        s.clear[clear_clock] = 1;
        s.clear[clear_clock + 1] = 1;
        long restart = clear_clock + 5;
        s.start[restart] = 1;
        s.path[restart] = 3;
        Expect second = model(s, restart, 3, cfg);
        bench.configure(cfg);
        bench.mark_unwritten();
        Trace t = bench.run(s);
        long dones = 0;
        for (long c = 0; c <= restart; ++c) dones += t.done[c];
        book.check(dones == 0, "clear.no_done", fmt("%ld done pulses before the restart at %ld", dones, restart));
        bool quiet = true;
        for (long c : {101L, clear_clock + 1, clear_clock + 2}) {
            if (t.busy[c] || t.holding[c] != 0 || t.sel[c] != 0) quiet = false;
        }
        book.check(quiet, "clear.state", "busy, holding or obs_path_sel not cleared");
        check_capture(book, "clear_restart", s, t, restart, 3, cfg, second);
    }
}

// A capture cut by the slot boundary. The abort comes in clock 1 of the next
// slot, so the beat of clock 0 is the first one not taken. The deciding event
// of each kind is placed in each of the last eight clocks of the slot, alone
// and with a capture gap in the clock after it, and once in clock 0. The next
// capture starts in clock 5 on another path.
enum Kind { kGap, kObsGap, kObsLow, kSaturation, kNoSignal };

const char *kind_name(int kind) {
    switch (kind) {
        case kGap: return "capture_gap";
        case kObsGap: return "obs_gap";
        case kObsLow: return "obs_low_power";
        case kSaturation: return "saturation";
        default: return "no_signal";
    }
}

// Places the event of a kind so that it is decided at port clock e
void place_event(Stimulus &s, std::mt19937_64 &rng, int kind, int p, long e) {
    switch (kind) {
        case kGap: s.adv[p][e] = 0; break;
        case kObsGap: s.obs_valid[e] = 0; break;
        case kObsLow:
            for (long c = e - kSegBeats + 1; c <= e; ++c) s.obs_data[c] = random_beat(rng, 1500);
            break;
        case kSaturation:
            for (int n = 0; n < 9; ++n) {
                long c = e - 20 * n;
                s.obs_data[c] |= 0x7FFFu;
                s.obs_data[c] &= ~uint64_t(0x8000u);
            }
            break;
        default:
            for (long c = e - kSegBeats + 1; c <= e; ++c) s.data[p][c] = random_beat(rng, 2000);
            break;
    }
}

void test_boundary(Book &book, Bench &bench, std::mt19937_64 &rng) {
    std::printf(TB_NAME ": checks draining over the slot boundary\n");
    const int expected_kind[] = {kOutCaptureGap, kOutFeedback, kOutFeedback, kOutSaturation,
                                 kOutNoSignal};
    Config cfg;
    const int p = 1;
    const int next_path = 3;
    int cases = 0;
    for (int kind = kGap; kind <= kNoSignal; ++kind) {
        // offset -1 puts the event in clock 0 of the next slot
        for (int offset = -1; offset <= 7; ++offset) {
            for (int variant = 0; variant <= 2; ++variant) {
                // 1 adds a capture gap in the next clock, 2 an observed gap in the same clock
                const bool later = variant == 1;
                const bool tie = variant == 2;
                if (later && (offset < 1 || kind == kGap)) continue;
                if (tie && kind != kNoSignal) continue;
                long clocks = 8000;
                Single one = single(rng, clocks, p, 3);
                long t0 = first_clock(one, cfg);
                // segment 5 of the window in which the event ends
                long tx_end = t0 + 6 * kSegBeats - 1;
                long obs_end = t0 + cfg.obs_offset + 6 * kSegBeats - 1;
                long e = (kind == kGap || kind == kNoSignal) ? tx_end : obs_end;
                if (kind == kGap || kind == kObsGap) e -= 37;
                place_event(one.s, rng, kind, p, e);
                if (later) one.s.adv[p][e + 1] = 0;
                if (tie) one.s.obs_valid[e] = 0;
                long last = e + offset;  // last clock of the slot
                long abort_clock = last + 2;
                long next_start = last + 6;
                one.s.abort[abort_clock] = 1;
                one.s.start[next_start] = 1;
                one.s.path[next_start] = uint8_t(next_path);

                finish_stimulus(one.s);
                Expect full = model(one.s, one.start_clock, p, cfg);
                Expect next = model(one.s, next_start, next_path, cfg);
                bench.configure(cfg);
                bench.mark_unwritten();
                Trace t = bench.run(one.s);

                std::string name = std::string("boundary_") + kind_name(kind) + "_" +
                                   (offset < 0 ? std::string("clock0")
                                               : "last" + std::to_string(offset)) +
                                   (later ? "_later_gap" : "") + (tie ? "_obs_gap_tie" : "");
                // stimulus sanity: the placed event is the first of the capture
                book.check(full.event_clock == e && full.outcome == expected_kind[kind],
                           name + ".stimulus",
                           fmt("model event at %ld, placed at %ld", full.event_clock, e));

                // taken when it falls in the slot, else the drain ends with none
                bool in_slot = e <= last;
                long want_done = in_slot ? e + kDoneLatency : last + 7;
                int want = in_slot ? expected_kind[kind] : kOutNone;
                std::vector<long> dones;
                for (long c = one.start_clock + 1; c < next_start + 4; ++c) {
                    if (t.done[c]) dones.push_back(c);
                }
                book.check(dones.size() == 1 && dones[0] == want_done, name + ".done",
                           fmt("%ld done pulses, expected one at clock %ld", long(dones.size()),
                               want_done));
                if (!dones.empty()) {
                    long d = dones[0];
                    book.check(t.result[d] == want, name + ".result",
                               fmt("got %ld expected %ld", t.result[d], want));
                    book.check(t.capture_index[d] == full.capture_index, name + ".capture_index",
                               fmt("got 0x%lx expected 0x%lx", t.capture_index[d],
                                   full.capture_index));
                }
                book.check(!t.busy[abort_clock + 1], name + ".abort",
                           "busy in the clock after the abort");

                // the next capture runs as if alone
                check_capture(book, name + ".next", one.s, t, next_start, next_path, cfg, next,
                              false, 1);
                cases++;
            }
        }
    }
    std::printf("  %d boundary cases, each followed by a capture from clock 5\n", cases);
}

// Random configurations, stalls, swaps and faults against the model
void test_random(Book &book, Bench &bench, std::mt19937_64 &rng, int runs) {
    std::printf(TB_NAME ": %d random captures against the model\n", runs);
    int outcomes[16] = {0};
    for (int run = 0; run < runs; ++run) {
        Config cfg;
        std::uniform_int_distribution<int> pick(0, 9);
        int settle_pick = pick(rng);
        cfg.settle = settle_pick == 0 ? 0 : settle_pick == 1 ? 2048 : int(rng() % 400);
        int offset_pick = pick(rng);
        cfg.obs_offset = offset_pick == 0 ? 0 : offset_pick == 1 ? 2048 : int(rng() % 600);
        cfg.tx_power_min = 20 + int(rng() % 120);
        cfg.obs_power_min = 100 + int(rng() % 500);
        cfg.sat_limit = int(rng() % 6);
        int p = int(rng() % kPaths);
        long start_clock = 1 + long(rng() % 20);
        long clocks = start_clock + 3000 + cfg.settle + cfg.obs_offset + kBeats + 40;
        Single one = single(rng, clocks, p, start_clock);

        // waiting: obs gaps, stalls, empty beats and swaps before the window
        std::bernoulli_distribution obs_gap(0.25), stall(0.2), empty(0.1), arm(0.002);
        long pre = start_clock + cfg.settle + 800;
        bool armed = false;
        for (long c = 0; c < pre; ++c) {
            one.s.obs_valid[c] = obs_gap(rng) ? 0 : 1;
            for (int q = 0; q < kPaths; ++q) {
                one.s.adv[q][c] = stall(rng) ? 0 : 1;
                one.s.real[q][c] = empty(rng) ? 0 : 1;
            }
            if (arm(rng)) armed = !armed;
            one.s.armed[p][c] = armed;
        }
        long t0 = first_clock(one, cfg);
        if (t0 < 0) {
            book.check(false, "random.stimulus", "no first beat");
            continue;
        }
        for (long c = t0; c < clocks; ++c) {
            one.s.adv[p][c] = 1;
            one.s.real[p][c] = 1;
            one.s.armed[p][c] = 0;
            one.s.obs_valid[c] = 1;
        }

        // zero to two faults at random places of the windows
        int faults = int(rng() % 3);
        for (int f = 0; f < faults; ++f) {
            long at = long(rng() % kBeats);
            int segment = int(rng() % kSegments);
            switch (rng() % 6) {
                case 0: one.s.adv[p][t0 + at] = 0; break;
                case 1: one.s.real[p][t0 + at] = 0; break;
                case 2: one.s.obs_valid[t0 + cfg.obs_offset + at] = 0; break;
                case 3:
                    for (long c = 0; c < kSegBeats; ++c) {
                        one.s.data[p][t0 + kSegBeats * segment + c] =
                            random_beat(rng, 1000 + int(rng() % 3000));
                    }
                    break;
                case 4:
                    for (long c = 0; c < kSegBeats; ++c) {
                        one.s.obs_data[t0 + cfg.obs_offset + kSegBeats * segment + c] =
                            random_beat(rng, 1000 + int(rng() % 8000));
                    }
                    break;
                default:
                    for (int n = 0; n < 8; ++n) {
                        long c = t0 + cfg.obs_offset + kSegBeats * segment + long(rng() % kSegBeats);
                        one.s.obs_data[c] |= 0x7FFFu;
                        one.s.obs_data[c] &= ~uint64_t(0x8000u);
                    }
                    break;
            }
        }
        finish_stimulus(one.s);
        Expect e = model(one.s, start_clock, p, cfg);
        outcomes[e.outcome & 15]++;
        bench.configure(cfg);
        bench.mark_unwritten();
        book.check(!bench.busy(), "random.idle", "busy before the start");
        Trace t = bench.run(one.s);
        check_capture(book, "random_" + std::to_string(run), one.s, t, start_clock, p, cfg, e,
                      false);
    }
    std::printf("  outcomes: %d good, %d capture gap, %d feedback loss, %d saturation, %d no signal\n",
                outcomes[kOutNone], outcomes[kOutCaptureGap], outcomes[kOutFeedback],
                outcomes[kOutSaturation], outcomes[kOutNoSignal]);
    bool covered = outcomes[kOutNone] && outcomes[kOutCaptureGap] && outcomes[kOutFeedback] &&
                   outcomes[kOutSaturation] && outcomes[kOutNoSignal];
    book.check(covered, "random.coverage", "an outcome was never drawn");
}

}  // namespace

int main(int argc, char **argv) {
    std::unique_ptr<VerilatedContext> context(new VerilatedContext);
    context->commandArgs(argc, argv);
    std::mt19937_64 rng(0x43415054);
    Book book;
    Bench bench(context.get());

    bench.reset();
    test_settle(book, bench, rng);
    test_swap_wait(book, bench, rng);
    test_good(book, bench, rng);
    test_faults(book, bench, rng);
    test_abort_and_clear(book, bench, rng);
    test_boundary(book, bench, rng);
    test_random(book, bench, rng, 200);
    bench.final();

#if VM_COVERAGE
    context->coveragep()->write();
#endif
    std::printf(TB_NAME ": %llu passed, %llu failed\n", (unsigned long long)book.passed,
                (unsigned long long)book.failed);
    return book.failed == 0 ? 0 : 1;
}
