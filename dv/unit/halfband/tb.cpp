// ============================================================================
// tb.cpp : half-band interpolator unit testbench
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vhld_halfband.h"
#include "verilated.h"
#include "verilated_cov.h"

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
namespace {

constexpr int kLatency = 12;
constexpr int kTaps = 6;
constexpr int64_t kCoef[kTaps] = {82377, -24393, 11479, -5541, 2387, -773};

struct Sample {
    bool real;
    int16_t re;
    int16_t im;
};

int64_t sat16(int64_t v) {
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
}

// Samples taken since the last clear, zero before the first one
class HalfbandModel {
  public:
    void clear() { history_.clear(); }
    void advance(const Sample &s) { history_.push_back(s); }

    // Beat presented before the next advance
    void expected(bool *real, uint64_t *data, int *saturated) const {
        const int64_t a = static_cast<int64_t>(history_.size()) - kLatency;
        *real = false;
        *data = 0;
        *saturated = 0;
        if (a < 0 || !history_[a].real) return;
        *real = true;
        const int64_t lane0[2] = {at(a, 0), at(a, 1)};
        int64_t lane1[2];
        for (int comp = 0; comp < 2; ++comp) {
            int64_t acc = 0;
            for (int j = 0; j < kTaps; ++j) {
                acc += kCoef[j] * (at(a - j, comp) + at(a + 1 + j, comp));
            }
            const int64_t shifted = (acc + (int64_t{1} << 16)) >> 17;
            lane1[comp] = sat16(shifted);
            if (shifted > 32767) *saturated |= 1;
            if (shifted < -32768) *saturated |= 2;
        }
        *data = (static_cast<uint64_t>(lane0[0]) & 0xFFFF) |
                ((static_cast<uint64_t>(lane0[1]) & 0xFFFF) << 16) |
                ((static_cast<uint64_t>(lane1[0]) & 0xFFFF) << 32) |
                ((static_cast<uint64_t>(lane1[1]) & 0xFFFF) << 48);
    }

  private:
    int64_t at(int64_t n, int comp) const {
        if (n < 0) return 0;
        const Sample &s = history_[n];
        if (!s.real) return 0;
        return comp == 0 ? s.re : s.im;
    }

    std::vector<Sample> history_;
};

// ----------------------------------------------------------------------------
// Stimulus phases
// ----------------------------------------------------------------------------
enum DataMode { kUniform, kFullScale, kAlternating, kSmall };

struct Phase {
    const char *name;
    int cycles;
    DataMode mode;
    double adv_prob;
    double real_prob;
    double clear_prob;
};

const Phase kPhases[] = {
    {"uniform, no stall", 20000, kUniform, 1.0, 1.0, 0.0},
    {"uniform, stalls and empties", 40000, kUniform, 0.6, 0.8, 0.0005},
    {"full scale", 30000, kFullScale, 0.9, 0.9, 0.0005},
    {"alternating with phase flips", 40000, kAlternating, 0.8, 0.95, 0.0005},
    {"small values, sparse", 30000, kSmall, 0.5, 0.3, 0.002},
    {"uniform, heavy stalls", 30000, kUniform, 0.15, 0.7, 0.001},
};

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char **argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    auto dut = std::make_unique<Vhld_halfband>(context.get());

    std::mt19937_64 rng(0x48424631u);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    HalfbandModel model;

    long passed = 0;
    long failed = 0;
    long mismatches = 0;
    long real_beats = 0;
    long empty_beats = 0;
    long advances = 0;
    long clears = 0;
    long resets = 0;
    long sat_high = 0;
    long sat_low = 0;
    int alt_sign = 1;

    auto tick = [&]() {
        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
    };

    // Reset from random state
    dut->clk = 0;
    dut->rst_n = 0;
    dut->clear = 0;
    dut->adv = 0;
    dut->in_real = 0;
    dut->in_data = 0;
    dut->eval();
    for (int i = 0; i < 4; ++i) tick();
    dut->rst_n = 1;

    long cycle = 0;
    int phase_index = 0;
    for (const Phase &phase : kPhases) {
        for (int c = 0; c < phase.cycles; ++c, ++cycle) {
            // One synchronous reset in the middle of the run
            const bool do_reset = (phase_index == 3 && c == 1000);
            const bool clear = unit(rng) < phase.clear_prob;
            const bool adv = unit(rng) < phase.adv_prob;
            const bool real = unit(rng) < phase.real_prob;

            int16_t re = 0;
            int16_t im = 0;
            switch (phase.mode) {
                case kUniform:
                    re = static_cast<int16_t>(rng());
                    im = static_cast<int16_t>(rng());
                    break;
                case kFullScale:
                    re = (rng() & 1) ? 32767 : -32768;
                    im = (rng() & 1) ? 32767 : -32768;
                    break;
                case kAlternating:
                    if (unit(rng) < 0.2) alt_sign = -alt_sign;
                    alt_sign = -alt_sign;
                    re = alt_sign > 0 ? 32767 : -32768;
                    im = alt_sign > 0 ? -32768 : 32767;
                    break;
                case kSmall:
                    re = static_cast<int16_t>(static_cast<int>(rng() % 65) - 32);
                    im = static_cast<int16_t>(static_cast<int>(rng() % 65) - 32);
                    break;
            }
            uint32_t word = (static_cast<uint32_t>(static_cast<uint16_t>(im)) << 16) |
                            static_cast<uint16_t>(re);
            // Empty samples carry garbage that must be ignored
            if (!real) word = static_cast<uint32_t>(rng());

            // Outputs are registered, so check them before the edge
            bool exp_real;
            uint64_t exp_data;
            int saturated;
            model.expected(&exp_real, &exp_data, &saturated);
            const bool got_real = dut->out_real;
            const uint64_t got_data = dut->out_data;
            if (got_real == exp_real && got_data == exp_data) {
                ++passed;
                if (exp_real) {
                    ++real_beats;
                    if (saturated & 1) ++sat_high;
                    if (saturated & 2) ++sat_low;
                } else {
                    ++empty_beats;
                }
            } else {
                ++failed;
                ++mismatches;
                if (mismatches <= 10) {
                    std::printf(
                        "halfband: cycle %ld mismatch: real %d data %016llx, expected real %d "
                        "data %016llx\n",
                        cycle, got_real, static_cast<unsigned long long>(got_data), exp_real,
                        static_cast<unsigned long long>(exp_data));
                }
            }

            dut->rst_n = do_reset ? 0 : 1;
            dut->clear = clear;
            dut->adv = adv;
            dut->in_real = real;
            dut->in_data = word;
            dut->eval();
            tick();

            if (do_reset) {
                model.clear();
                ++resets;
            } else if (clear) {
                model.clear();
                ++clears;
            } else if (adv) {
                model.advance({real, re, im});
                ++advances;
            }
        }
        ++phase_index;
    }

    // Coverage the run must reach
    struct Goal {
        const char *name;
        long value;
        long minimum;
    };
    const Goal goals[] = {
        {"real beats", real_beats, 50000}, {"empty beats", empty_beats, 1000},
        {"clears", clears, 20},            {"resets", resets, 1},
        {"lane 1 above full scale", sat_high, 100},
        {"lane 1 below full scale", sat_low, 100},
    };
    for (const Goal &goal : goals) {
        if (goal.value >= goal.minimum) {
            ++passed;
        } else {
            ++failed;
            std::printf("FAIL halfband.coverage %s: %ld below %ld\n", goal.name, goal.value,
                        goal.minimum);
        }
    }

    dut->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    if (mismatches > 0) std::printf("FAIL halfband.beats: %ld mismatches\n", mismatches);
    std::printf("halfband: %ld clocks, %ld advances\n", cycle, advances);
    std::printf("halfband: beat compared in every clock, %ld real and %ld empty\n", real_beats,
                empty_beats);
    std::printf("halfband: %ld clears, %ld resets, lane 1 saturated %ld high and %ld low\n", clears,
                resets, sat_high, sat_low);
    std::printf("halfband: %ld passed, %ld failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
}
