// ============================================================================
// tb.cpp : predistortion actuator unit testbench
// ============================================================================

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vhld_dpd_actuator.h"
#include "verilated.h"
#include "verilated_cov.h"

#ifndef TB_NAME
#define TB_NAME "dpd"
#endif

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
static const int kTerms = 8;
static const int kLutDepth = 64;
static const int kLatency = 16;
static const int kDrain = 16;
static const uint64_t kWatchdogClocks = 3000000;

// ----------------------------------------------------------------------------
// Arithmetic helpers
// ----------------------------------------------------------------------------
static int64_t floor_shift(int64_t value, int shift) {
    int64_t divisor = int64_t(1) << shift;
    int64_t quotient = value / divisor;
    if ((value % divisor) != 0 && value < 0) quotient -= 1;
    return quotient;
}

static int32_t sat16(int64_t value) {
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int32_t(value);
}

static uint32_t exact_isqrt(uint32_t value) {
    uint32_t root = uint32_t(std::sqrt(double(value)));
    while (uint64_t(root) * root > value) root--;
    while (uint64_t(root + 1) * (root + 1) <= value) root++;
    return root;
}

static int32_t sign_extend(uint64_t value, int bits) {
    int64_t v = int64_t(value & ((uint64_t(1) << bits) - 1));
    if (v >= (int64_t(1) << (bits - 1))) v -= int64_t(1) << bits;
    return int32_t(v);
}

struct Sample {
    int32_t re = 0;
    int32_t im = 0;
};

static Sample lane_of(uint64_t beat, int lane) {
    Sample s;
    s.re = sign_extend(beat >> (32 * lane), 16);
    s.im = sign_extend(beat >> (32 * lane + 16), 16);
    return s;
}

static uint64_t pack_beat(const Sample& s0, const Sample& s1) {
    return (uint64_t(uint16_t(s0.re))) | (uint64_t(uint16_t(s0.im)) << 16) |
           (uint64_t(uint16_t(s1.re)) << 32) | (uint64_t(uint16_t(s1.im)) << 48);
}

static int envelope_index(const Sample& s) {
    uint32_t power = uint32_t(int64_t(s.re) * s.re + int64_t(s.im) * s.im);
    uint32_t root = exact_isqrt(power >> 18);
    return root > 63 ? 63 : int(root);
}

// ----------------------------------------------------------------------------
// Clock inputs
// ----------------------------------------------------------------------------
struct Inputs {
    bool rst_n = true;
    bool clear = false;
    bool adv = false;
    bool in_real = false;
    uint64_t in_data = 0;
    uint32_t in_index = 0;
    bool swap_req = false;
    uint32_t period = 1;
    uint32_t offset = 0;
    bool restart = false;
    bool term_wr = false;
    int term_sel = 0;
    int term_wdata = 0;
    bool lut_wr = false;
    int lut_term = 0;
    int lut_idx = 0;
    uint64_t lut_wdata = 0;
};

struct Beat {
    bool real = false;
    uint64_t data = 0;
};

// ----------------------------------------------------------------------------
// Reference model of the actuator, written from the specification
// ----------------------------------------------------------------------------
struct RefModel {
    int cfg[2][kTerms];
    int32_t lut_i[2][kTerms][kLutDepth];
    int32_t lut_q[2][kTerms][kLutDepth];
    bool lut_known[2][kTerms][kLutDepth];
    bool valid[2];
    int sel = 0;
    bool armed = false;
    uint32_t count = 0;
    int since = kDrain;
    uint32_t swap_index = 0;
    bool ev = false;
    std::deque<Beat> flight;
    Sample hist[3];  // u(n-1), u(n-2), u(n-3) for the next beat's lane 0
    uint64_t unknown_reads = 0;

    // statistics
    uint64_t lut_beats = 0;
    uint64_t bypass_beats = 0;
    uint64_t saturated = 0;
    uint64_t in_range = 0;
    uint64_t clamped_idx = 0;
    uint64_t swaps = 0;
    uint64_t dropped_writes = 0;
    uint64_t request_at_boundary = 0;

    RefModel() {
        for (int b = 0; b < 2; b++)
            for (int t = 0; t < kTerms; t++)
                for (int i = 0; i < kLutDepth; i++) lut_known[b][t][i] = false;
        reset();
    }

    void flush() {
        flight.clear();
        for (int k = 0; k < kLatency; k++) flight.push_back(Beat());
        for (int k = 0; k < 3; k++) hist[k] = Sample();
    }

    // rst_n keeps the LUT contents, which are undefined afterwards
    void reset() {
        for (int b = 0; b < 2; b++) {
            valid[b] = false;
            for (int t = 0; t < kTerms; t++) cfg[b][t] = 0;
        }
        sel = 0;
        armed = false;
        count = 0;
        since = kDrain;
        swap_index = 0;
        ev = false;
        flush();
    }

    bool blocked() const { return armed || since < kDrain; }

    uint64_t term_rdata() const {
        uint64_t value = 0;
        for (int t = 0; t < kTerms; t++) value |= uint64_t(cfg[1 - sel][t]) << (5 * t);
        return value;
    }

    Beat compute(bool real, uint64_t data, int beat_bank, bool beat_valid) {
        Sample u0 = real ? lane_of(data, 0) : Sample();
        Sample u1 = real ? lane_of(data, 1) : Sample();
        // seq[0] = u(2s-3) .. seq[4] = u(2s+1)
        Sample seq[5] = {hist[2], hist[1], hist[0], u0, u1};
        Sample out[2];
        for (int lane = 0; lane < 2; lane++) {
            int pos = 3 + lane;
            if (!beat_valid) {
                out[lane] = seq[pos];
                continue;
            }
            int64_t acc_re = 0;
            int64_t acc_im = 0;
            for (int t = 0; t < kTerms; t++) {
                int c = cfg[beat_bank][t];
                if (!(c & 1)) continue;
                int m = (c >> 1) & 3;
                int l = (c >> 3) & 3;
                Sample x = seq[pos - m];
                int idx = envelope_index(seq[pos - l]);
                if (idx == 63) clamped_idx++;
                if (!lut_known[beat_bank][t][idx]) unknown_reads++;
                int64_t li = lut_i[beat_bank][t][idx];
                int64_t lq = lut_q[beat_bank][t][idx];
                acc_re += int64_t(x.re) * li - int64_t(x.im) * lq;
                acc_im += int64_t(x.re) * lq + int64_t(x.im) * li;
            }
            int64_t re = floor_shift(acc_re + 32768, 16);
            int64_t im = floor_shift(acc_im + 32768, 16);
            if (re != sat16(re) || im != sat16(im))
                saturated++;
            else if (re != 0 || im != 0)
                in_range++;
            out[lane].re = sat16(re);
            out[lane].im = sat16(im);
        }
        hist[2] = hist[0];
        hist[1] = u0;
        hist[0] = u1;
        Beat b;
        b.real = real;
        b.data = real ? pack_beat(out[0], out[1]) : 0;
        if (real) {
            if (beat_valid)
                lut_beats++;
            else
                bypass_beats++;
        }
        return b;
    }

    // Applies one clock edge.
    void clock(const Inputs& in) {
        if (!in.rst_n) {
            reset();
            return;
        }
        bool armed_before = armed;
        bool was_blocked = blocked();
        int write_bank = 1 - sel;

        if (in.term_wr) {
            if (was_blocked)
                dropped_writes++;
            else
                cfg[write_bank][in.term_sel] = in.term_wdata & 0x1F;
        }
        if (in.lut_wr) {
            if (was_blocked) {
                dropped_writes++;
            } else {
                lut_i[write_bank][in.lut_term][in.lut_idx] = sign_extend(in.lut_wdata, 18);
                lut_q[write_bank][in.lut_term][in.lut_idx] = sign_extend(in.lut_wdata >> 18, 18);
                lut_known[write_bank][in.lut_term][in.lut_idx] = true;
            }
        }

        bool step = in.adv && !in.clear;
        bool swap = false;
        if (step) {
            uint32_t period_last = in.period == 0 ? 0 : in.period - 1;
            bool boundary = (count == in.offset);
            swap = armed_before && boundary;
            if (!armed_before && boundary && in.swap_req) request_at_boundary++;
            int beat_bank = swap ? 1 - sel : sel;
            bool beat_valid = swap ? true : valid[sel];
            if (swap) {
                sel = beat_bank;
                valid[sel] = true;
                armed = false;
                swap_index = in.in_index;
                since = 0;
                swaps++;
            } else if (since < kDrain) {
                since++;
            }
            count = (count == period_last) ? 0 : (count + 1) & 0xFFFFFF;
            flight.pop_front();
            flight.push_back(compute(in.in_real, in.in_data, beat_bank, beat_valid));
        }
        ev = swap;

        if (in.clear) {
            flush();
            count = 0;
            since = kDrain;
        }
        if (in.restart) count = 0;
        if (!armed_before) armed = in.swap_req;
    }
};

// ----------------------------------------------------------------------------
// Testbench
// ----------------------------------------------------------------------------
struct Bench {
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vhld_dpd_actuator> dut;
    RefModel model;
    std::mt19937_64 rng;
    Inputs in;

    uint64_t clocks = 0;
    uint64_t passed = 0;
    uint64_t failed = 0;
    uint64_t printed = 0;
    bool checking = false;
    bool watchdog = false;
    uint32_t next_index = 0;

    // stimulus knobs
    double stall_prob = 0.2;
    double empty_prob = 0.1;
    int amplitude_mode = 2;

    // coverage
    uint64_t clears = 0;
    uint64_t clears_armed = 0;
    uint64_t clears_draining = 0;
    uint64_t restarts_armed = 0;
    uint64_t blocked_write_clocks = 0;
    uint64_t writes_in_clear = 0;
    uint64_t loads_in_clear[3] = {0, 0, 0};
    uint64_t swaps_after_clear = 0;
    uint64_t late_swaps_after_clear = 0;

    explicit Bench(int argc, char** argv) : context(new VerilatedContext), rng(0x48444644) {
        context->commandArgs(argc, argv);
        // count checker failures instead of stopping at the first one
        context->errorLimit(1000000);
        dut.reset(new Vhld_dpd_actuator(context.get()));
    }

    uint64_t rand_bits(int bits) { return rng() & ((uint64_t(1) << bits) - 1); }
    double rand_unit() { return double(rng() >> 11) * (1.0 / 9007199254740992.0); }
    int rand_range(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }

    int32_t rand_component() {
        switch (amplitude_mode) {
            case 0:
                return rand_range(-2000, 2000);
            case 1:
                return rand_range(-16000, 16000);
            case 3: {
                static const int32_t corners[] = {-32768, 32767, -32767, 23170, -23170, 0};
                return rng() % 3 ? corners[rng() % 6] : rand_range(-32768, 32767);
            }
            default:
                return rand_range(-32768, 32767);
        }
    }

    void fail(const char* what, uint64_t got, uint64_t expected) {
        failed++;
        if (printed < 20) {
            printed++;
            std::printf("FAIL clock %llu: %s got 0x%llx expected 0x%llx\n",
                        (unsigned long long)clocks, what, (unsigned long long)got,
                        (unsigned long long)expected);
        }
    }

    void compare_outputs() {
        const Beat& expect = model.flight.front();
        bool ok = true;
        auto check = [&](const char* what, uint64_t got, uint64_t expected) {
            if (got != expected) {
                fail(what, got, expected);
                ok = false;
            }
        };
        check("out_real", dut->out_real, expect.real);
        check("out_data", dut->out_data, expect.data);
        check("bank", dut->bank, uint64_t(model.sel));
        check("bank_valid", dut->bank_valid, model.valid[model.sel]);
        check("swap_armed", dut->swap_armed, model.armed);
        check("write_blocked", dut->write_blocked, model.blocked());
        check("swap_index", dut->swap_index, model.swap_index);
        check("ev_swap_done", dut->ev_swap_done, model.ev);
        check("term_rdata", dut->term_rdata, model.term_rdata());
        if (ok) passed++;
    }

    // One clock with the inputs in `in`; the pulses are cleared afterwards.
    void tick() {
        if (!in.adv || !in.rst_n) {
            in.in_real = rng() & 1;
            in.in_data = rng();
        }
        dut->clk = 0;
        dut->rst_n = in.rst_n;
        dut->clear = in.clear;
        dut->adv = in.adv;
        dut->in_real = in.in_real;
        dut->in_data = in.in_data;
        dut->in_index = in.in_index;
        dut->swap_req = in.swap_req;
        dut->boundary_period = in.period;
        dut->boundary_offset = in.offset;
        dut->boundary_restart = in.restart;
        dut->term_wr = in.term_wr;
        dut->term_sel = in.term_sel;
        dut->term_wdata = in.term_wdata;
        dut->lut_wr = in.lut_wr;
        dut->lut_term = in.lut_term;
        dut->lut_idx = in.lut_idx;
        dut->lut_wdata = in.lut_wdata;
        dut->eval();
        if (checking) compare_outputs();
        dut->clk = 1;
        dut->eval();
        model.clock(in);
        if (!in.rst_n) checking = true;
        clocks++;
        if (clocks > kWatchdogClocks) watchdog = true;

        in.swap_req = false;
        in.restart = false;
        in.term_wr = false;
        in.lut_wr = false;
    }

    // Drives the beat and advance of the next clock.
    void prepare_beat() {
        in.adv = rand_unit() >= stall_prob;
        if (in.adv && in.rst_n && !in.clear) {
            in.in_real = rand_unit() >= empty_prob;
            Sample s0, s1;
            s0.re = rand_component();
            s0.im = rand_component();
            s1.re = rand_component();
            s1.im = rand_component();
            in.in_data = pack_beat(s0, s1);
            in.in_index = next_index++;
        } else {
            in.in_index = uint32_t(rng());
        }
    }

    void run(int count) {
        for (int k = 0; k < count && !watchdog; k++) {
            prepare_beat();
            tick();
        }
    }

    // Waits until inactive bank writes are accepted.
    void wait_unblocked() {
        while (model.blocked() && !watchdog) {
            prepare_beat();
            tick();
        }
    }

    uint64_t rand_entry(int mode, int term) {
        int32_t i, q;
        if (mode == 0) {
            // near identity on term 0, small elsewhere
            if (term == 0) {
                i = 65536 + rand_range(-6000, 6000);
                q = rand_range(-6000, 6000);
            } else {
                i = rand_range(-1500, 1500);
                q = rand_range(-1500, 1500);
            }
        } else if (mode == 1) {
            i = rand_range(-131072, 131071);
            q = rand_range(-131072, 131071);
        } else {
            static const int32_t corners[] = {-131072, 131071, 0, 65536, -65536};
            i = corners[rng() % 5];
            q = corners[rng() % 5];
        }
        return (uint64_t(uint32_t(q) & 0x3FFFF) << 18) | (uint64_t(uint32_t(i) & 0x3FFFF));
    }

    // Programs the inactive bank: every term configuration and the LUTs.
    // A bank whose tables were never completely written gets a full load.
    void program_bank(int lut_mode, bool full) {
        wait_unblocked();
        int bank = 1 - model.sel;
        for (int t = 0; t < kTerms; t++) {
            in.term_wr = true;
            in.term_sel = t;
            int en = (t == 0 || rand_unit() < 0.6) ? 1 : 0;
            in.term_wdata = en | (rand_range(0, 3) << 1) | (rand_range(0, 3) << 3);
            prepare_beat();
            tick();
            if (rng() % 4 == 0) run(rand_range(1, 3));
        }
        for (int t = 0; t < kTerms; t++) {
            for (int i = 0; i < kLutDepth; i++) {
                bool known = model.lut_known[bank][t][i];
                if (!full && known && rng() % 3 != 0) continue;
                in.lut_wr = true;
                in.lut_term = t;
                in.lut_idx = i;
                in.lut_wdata = rand_entry(lut_mode, t);
                prepare_beat();
                tick();
                if (rng() % 8 == 0) run(rand_range(1, 4));
            }
        }
    }

    // Loads the whole inactive bank with a clear held over all of the load
    // (kind 0), from a write inside it on (kind 1) or up to a write inside
    // it (kind 2), then arms the swap. A swap armed in the clear must take
    // the first boundary beat after it, the advance with count = offset.
    void load_across_clear(int kind) {
        uint32_t period = uint32_t(rand_range(1, 40));
        uint32_t offset = uint32_t(rand_range(0, int(period) - 1));
        set_rule(period, offset);
        wait_unblocked();
        const int writes = kTerms + kTerms * kLutDepth;
        const int inside = rand_range(1, writes - 1);
        const int clear_from = kind == 1 ? inside : 0;
        const int clear_to = kind == 2 ? inside : writes;
        for (int w = 0; w < writes && !watchdog; w++) {
            bool hold = w >= clear_from && w < clear_to;
            if (in.clear && !hold) next_index = uint32_t(rng());
            in.clear = hold;
            if (w < kTerms) {
                in.term_wr = true;
                in.term_sel = w;
                in.term_wdata = (w == 0 || rand_unit() < 0.6 ? 1 : 0) | (rand_range(0, 3) << 1) |
                                (rand_range(0, 3) << 3);
            } else {
                in.lut_wr = true;
                in.lut_term = (w - kTerms) / kLutDepth;
                in.lut_idx = (w - kTerms) % kLutDepth;
                in.lut_wdata = rand_entry(0, in.lut_term);
            }
            if (in.clear) writes_in_clear++;
            prepare_beat();
            tick();
            if (rng() % 16 == 0) run(rand_range(1, 3));
        }
        loads_in_clear[kind]++;

        uint64_t swaps_before = model.swaps;
        bool armed_in_clear = in.clear;
        in.swap_req = true;
        prepare_beat();
        tick();
        if (in.clear) {
            run(rand_range(0, 20));
            in.clear = false;
            next_index = uint32_t(rng());
        }
        uint32_t advances = 0;
        while (model.swaps == swaps_before && !watchdog) {
            prepare_beat();
            if (in.adv) advances++;
            tick();
        }
        if (armed_in_clear) {
            swaps_after_clear++;
            if (advances != offset + 1) {
                late_swaps_after_clear++;
                fail("advances from the clear to the swap", advances, offset + 1);
            }
        }
    }

    // The register file pulses the restart in the clock of the write and
    // shows the new value from the next clock on.
    void set_rule(uint32_t period, uint32_t offset) {
        in.restart = true;
        prepare_beat();
        tick();
        in.period = period;
        in.offset = offset;
    }

    void pulse_clear(int length) {
        clears++;
        if (model.armed) clears_armed++;
        if (model.since < kDrain) clears_draining++;
        for (int k = 0; k < length; k++) {
            in.clear = true;
            prepare_beat();
            tick();
        }
        in.clear = false;
        next_index = uint32_t(rng());
    }

    // Arms a swap and runs until it is taken. Rules without a boundary are
    // replaced after a while, as software would do.
    void swap_round(uint32_t period, uint32_t offset, bool inject_clear, bool at_boundary) {
        set_rule(period, offset);
        run(rand_range(0, 40));
        uint64_t swaps_before = model.swaps;
        if (at_boundary) {
            // request in the clock of a boundary beat, which must not be taken
            for (int k = 0; k < 4 * int(period + 2) && !watchdog; k++) {
                if (model.count == offset) break;
                prepare_beat();
                tick();
            }
            prepare_beat();
            in.adv = true;
            in.in_index = next_index++;
        }
        in.swap_req = true;
        if (!at_boundary) prepare_beat();
        tick();
        if (rng() % 8 == 0) blocked_writes();
        uint32_t span = period == 0 ? 1 : period;
        int patience = offset >= span ? 300 : 20000;
        bool cleared = false;
        int waited = 0;
        while (model.swaps == swaps_before && !watchdog) {
            if (inject_clear && !cleared && rng() % 5 == 0) {
                pulse_clear(rand_range(1, 5));
                cleared = true;
                continue;
            }
            if (waited == patience) {
                restarts_armed++;
                uint32_t p = uint32_t(rand_range(1, 20));
                set_rule(p, uint32_t(rand_range(0, int(p) - 1)));
            }
            prepare_beat();
            tick();
            waited++;
        }
        if (inject_clear && rng() % 2 == 0) {
            run(rand_range(0, 12));
            pulse_clear(rand_range(1, 3));
        }
    }

    // Writes while blocked are legal here and must be dropped.
    void blocked_writes() {
        for (int n = 0; n < 3 && !watchdog; n++) {
            if (!model.blocked()) break;
            if (n % 2 == 0) {
                in.term_wr = true;
                in.term_sel = rand_range(0, 7);
                in.term_wdata = int(rand_bits(5));
            } else {
                in.lut_wr = true;
                in.lut_term = rand_range(0, 7);
                in.lut_idx = rand_range(0, 63);
                in.lut_wdata = rand_bits(36);
            }
            blocked_write_clocks++;
            prepare_beat();
            tick();
        }
    }
};

int main(int argc, char** argv) {
    Bench bench(argc, argv);
    Bench& b = bench;
    std::printf(TB_NAME ": actuator against the reference model, random init, seed 0x48444644\n");

    // reset with random traffic
    b.in.rst_n = false;
    b.run(6);
    b.in.rst_n = true;

    // bypass before the first swap, bank 1 loaded meanwhile
    b.stall_prob = 0.3;
    b.run(500);
    b.program_bank(0, true);
    b.run(2000);

    // swaps at various rules
    static const uint32_t periods[] = {1, 0, 2, 3, 5, 7, 16, 33, 100, 250};
    int swap_rounds = 48;
    for (int round = 0; round < swap_rounds && !b.watchdog; round++) {
        b.stall_prob = (round % 3 == 0) ? 0.0 : (round % 3 == 1 ? 0.3 : 0.7);
        b.empty_prob = (round % 4 == 3) ? 0.5 : 0.1;
        b.amplitude_mode = round % 4;
        uint32_t period = periods[round % 10];
        if (round >= 30) period = uint32_t(b.rand_range(1, 400));
        uint32_t span = period == 0 ? 1 : period;
        uint32_t offset = uint32_t(b.rand_range(0, int(span) - 1));
        if (round % 11 == 5) offset = span + uint32_t(b.rand_range(0, 3));  // no boundary
        bool inject_clear = (round % 5 == 2);
        bool at_boundary = (round % 6 == 1);
        b.swap_round(period, offset, inject_clear, at_boundary);
        if (round % 7 == 3) b.blocked_writes();
        b.run(b.rand_range(0, 60));
        // inactive bank now holds the previous set
        int lut_mode = (round % 5 == 4) ? 2 : (round % 3 == 2 ? 1 : 0);
        bool full = !b.model.lut_known[1 - b.model.sel][0][0] || (round % 4 == 0);
        b.program_bank(lut_mode, full);
        b.run(b.rand_range(200, 1500));
        if (round % 9 == 4) b.pulse_clear(b.rand_range(1, 4));
    }

    // inactive bank loads across a clear, as the engine load of a path in reset
    b.stall_prob = 0.2;
    for (int k = 0; k < 9 && !b.watchdog; k++) {
        b.load_across_clear(k % 3);
        b.run(b.rand_range(100, 400));
    }

    // a long run without stalls
    b.stall_prob = 0.0;
    b.amplitude_mode = 2;
    b.run(20000);

    int errors = b.context->errorCount();
    std::printf(TB_NAME ": %llu clocks, %llu swaps, %llu LUT beats, %llu bypass beats\n",
                (unsigned long long)b.clocks, (unsigned long long)b.model.swaps,
                (unsigned long long)b.model.lut_beats, (unsigned long long)b.model.bypass_beats);
    std::printf(TB_NAME ": %llu saturated and %llu unsaturated LUT samples, %llu clamped indices, "
                "%llu requests at a boundary\n",
                (unsigned long long)b.model.saturated, (unsigned long long)b.model.in_range,
                (unsigned long long)b.model.clamped_idx,
                (unsigned long long)b.model.request_at_boundary);
    std::printf(TB_NAME ": %llu clears (%llu armed, %llu draining), %llu rule changes while armed\n",
                (unsigned long long)b.clears, (unsigned long long)b.clears_armed,
                (unsigned long long)b.clears_draining, (unsigned long long)b.restarts_armed);
    std::printf(TB_NAME ": loads in a clear %llu whole, %llu from inside, %llu up to inside, %llu writes in a "
                "clear, %llu swaps armed in a clear\n",
                (unsigned long long)b.loads_in_clear[0], (unsigned long long)b.loads_in_clear[1],
                (unsigned long long)b.loads_in_clear[2], (unsigned long long)b.writes_in_clear,
                (unsigned long long)b.swaps_after_clear);
    std::printf(TB_NAME ": %llu blocked write clocks, %llu dropped by the model, %d checker errors\n",
                (unsigned long long)b.blocked_write_clocks,
                (unsigned long long)b.model.dropped_writes, errors);

    // closing checks
    auto closing = [&](const char* what, bool ok) {
        if (ok) {
            b.passed++;
        } else {
            b.failed++;
            std::printf("FAIL %s\n", what);
        }
    };
    closing("watchdog not reached", !b.watchdog);
    closing("no LUT entry read before it was written", b.model.unknown_reads == 0);
    closing("no checker errors", errors == 0);
    closing("blocked writes were exercised", b.blocked_write_clocks > 0);
    closing("swaps were exercised", b.model.swaps >= uint64_t(swap_rounds));
    closing("bypass beats were checked", b.model.bypass_beats > 1000);
    closing("saturation was exercised", b.model.saturated > 100);
    closing("unsaturated LUT samples were checked", b.model.in_range > 20000);
    closing("index clamp was exercised", b.model.clamped_idx > 100);
    closing("a request at a boundary beat was exercised", b.model.request_at_boundary > 0);
    closing("a clear with an armed swap was exercised", b.clears_armed > 0);
    closing("a clear during the drain was exercised", b.clears_draining > 0);
    closing("a load inside a clear was exercised", b.loads_in_clear[0] > 0);
    closing("a clear starting during a load was exercised", b.loads_in_clear[1] > 0);
    closing("a clear ending during a load was exercised", b.loads_in_clear[2] > 0);
    closing("swaps armed in a clear took the first boundary after it",
            b.swaps_after_clear > 0 && b.late_swaps_after_clear == 0);

    b.dut->final();
#if VM_COVERAGE
    b.context->coveragep()->write();
#endif
    std::printf(TB_NAME ": %llu passed, %llu failed\n", (unsigned long long)b.passed,
                (unsigned long long)b.failed);
    return b.failed == 0 ? 0 : 1;
}
