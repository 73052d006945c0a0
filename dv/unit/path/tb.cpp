// ============================================================================
// tb.cpp : transmit path flow control and latency testbench
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vhld_tx_path.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

// ----------------------------------------------------------------------------
// Constants of the path
// ----------------------------------------------------------------------------
constexpr int kLatency = 122;
constexpr int64_t kTapOffset = 103;
constexpr int64_t kExitOffset = 120;
constexpr int kTaps = 6;
constexpr int64_t kCoef[kTaps] = {82377, -24393, 11479, -5541, 2387, -773};

struct Sample {
    bool real;
    int16_t re;
    int16_t im;
    long accept_clock;
};

struct Beat {
    bool real;
    uint64_t data;
    long accept_clock;
};

int64_t sat16(int64_t v) {
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
}

// ----------------------------------------------------------------------------
// Cycle model of one path with null pulse banks and no valid DPD bank
// ----------------------------------------------------------------------------
class PathModel {
  public:
    void reset() {
        in_queue_.clear();
        out_queue_.clear();
        taken_.clear();
    }

    bool tx_ready() const { return in_queue_.size() < 2; }
    bool adv() const { return out_queue_.size() < 2; }
    bool dac_valid() const { return !out_queue_.empty(); }
    const Beat &dac_head() const { return out_queue_.front(); }
    bool in_empty() const { return in_queue_.empty(); }
    int64_t next_index() const { return static_cast<int64_t>(taken_.size()); }

    // Beat of sample s after the interpolator, CFR and DPD being transparent
    Beat beat(int64_t s) const {
        Beat result{false, 0, -1};
        if (s < 0 || !taken_[s].real) return result;
        int64_t lane1[2];
        for (int comp = 0; comp < 2; ++comp) {
            int64_t acc = 0;
            for (int j = 0; j < kTaps; ++j) {
                acc += kCoef[j] * (at(s - j, comp) + at(s + 1 + j, comp));
            }
            lane1[comp] = sat16((acc + (int64_t{1} << 16)) >> 17);
        }
        result.real = true;
        result.accept_clock = taken_[s].accept_clock;
        result.data = (static_cast<uint64_t>(at(s, 0)) & 0xFFFF) |
                      ((static_cast<uint64_t>(at(s, 1)) & 0xFFFF) << 16) |
                      ((static_cast<uint64_t>(lane1[0]) & 0xFFFF) << 32) |
                      ((static_cast<uint64_t>(lane1[1]) & 0xFFFF) << 48);
        return result;
    }

    // One clock outside path reset, returns the DAC beat handed over if any
    bool step(long clock, bool tx_valid, uint32_t tx_word, bool dac_ready, Beat *sent) {
        const bool advance = adv();
        const bool accept = tx_valid && tx_ready();
        const bool send = dac_ready && dac_valid();

        if (send) {
            *sent = out_queue_.front();
            out_queue_.pop_front();
        }
        if (advance) {
            const int64_t k = next_index();
            if (in_queue_.empty()) {
                taken_.push_back({false, 0, 0, -1});
            } else {
                taken_.push_back(in_queue_.front());
                in_queue_.pop_front();
            }
            const Beat leaving = beat(k - kExitOffset);
            if (leaving.real) out_queue_.push_back(leaving);
        }
        if (accept) {
            in_queue_.push_back({true, static_cast<int16_t>(tx_word & 0xFFFF),
                                 static_cast<int16_t>(tx_word >> 16), clock});
        }
        return send;
    }

  private:
    int64_t at(int64_t n, int comp) const {
        if (n < 0 || !taken_[n].real) return 0;
        return comp == 0 ? taken_[n].re : taken_[n].im;
    }

    std::deque<Sample> in_queue_;
    std::deque<Beat> out_queue_;
    std::vector<Sample> taken_;
};

// ----------------------------------------------------------------------------
// Stimulus phases
// ----------------------------------------------------------------------------
struct Phase {
    const char *name;
    int cycles;
    double tx_prob;
    double ready_prob;
    double reset_prob;
};

const Phase kPhases[] = {
    {"continuous input, DAC ready", 9000, 1.0, 1.0, 0.0},
    {"input gaps, DAC ready", 24000, 0.7, 1.0, 0.0},
    {"input gaps, DAC backpressure", 24000, 0.8, 0.6, 0.0005},
    {"full input, heavy backpressure", 18000, 1.0, 0.2, 0.0005},
    {"sparse input, DAC ready", 18000, 0.3, 1.0, 0.0},
    {"input gaps, light backpressure", 18000, 0.95, 0.9, 0.001},
    {"input gaps, DAC ready again", 15000, 0.9, 1.0, 0.0},
};

// Clocks after a backpressure phase before the latency must be exact again
constexpr long kSettle = 8;

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char **argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    auto dut = std::make_unique<Vhld_tx_path>(context.get());

    std::mt19937_64 rng(0x50415448u);
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    PathModel model;

    long passed = 0;
    long failed = 0;
    long mismatches = 0;
    long accepted = 0;
    long sent = 0;
    long underflows = 0;
    long stalls = 0;
    long path_resets = 0;
    long latency_checks = 0;
    long latency_errors = 0;
    long latency_min = 1L << 40;
    long latency_max = 0;

    auto check = [&](long clock, const char *what, uint64_t got, uint64_t expected) {
        if (got == expected) {
            ++passed;
            return;
        }
        ++failed;
        ++mismatches;
        if (mismatches <= 10) {
            std::printf("path: clock %ld %s is %llx, expected %llx\n", clock, what,
                        static_cast<unsigned long long>(got),
                        static_cast<unsigned long long>(expected));
        }
    };

    auto tick = [&]() {
        context->timeInc(1);
        dut->clk = 1;
        dut->eval();
        context->timeInc(1);
        dut->clk = 0;
        dut->eval();
    };

    // Unconfigured banks and quiet control inputs
    dut->clk = 0;
    dut->rst_n = 0;
    dut->path_reset = 0;
    dut->s_axis_tx_tvalid = 0;
    dut->s_axis_tx_tdata = 0;
    dut->m_axis_dac_tready = 0;
    dut->cfr_thresh1 = 0;
    dut->cfr_thresh2 = 0;
    dut->car_enable = 0;
    dut->car_freq = 0;
    dut->car_weight = 0;
    for (int i = 0; i < static_cast<int>(dut->car_proto.Words); ++i) dut->car_proto[i] = 0;
    dut->cfr_commit = 0;
    dut->swap_req = 0;
    dut->boundary_period = 1;
    dut->boundary_offset = 0;
    dut->boundary_restart = 0;
    dut->dpd_term_wr = 0;
    dut->dpd_term_sel = 0;
    dut->dpd_term_wdata = 0;
    dut->dpd_lut_wr = 0;
    dut->dpd_lut_term = 0;
    dut->dpd_lut_idx = 0;
    dut->dpd_lut_wdata = 0;
    dut->eval();
    for (int i = 0; i < 4; ++i) tick();

    // The reset ends on the first edge that samples rst_n high
    dut->rst_n = 1;
    tick();

    long clock = 0;
    int reset_left = 0;
    bool tx_valid = false;
    uint32_t tx_word = 0;
    for (const Phase &phase : kPhases) {
        const long phase_start = clock;
        const bool exact_phase = phase.ready_prob >= 1.0;
        for (int c = 0; c < phase.cycles; ++c, ++clock) {
            if (reset_left == 0 && unit(rng) < phase.reset_prob) {
                reset_left = 1 + static_cast<int>(rng() % 8);
                ++path_resets;
            }
            const bool in_reset = reset_left > 0;
            // The source holds a beat until it is accepted
            if (!tx_valid) {
                tx_valid = unit(rng) < phase.tx_prob;
                tx_word = static_cast<uint32_t>(rng());
            }
            const bool dac_ready = unit(rng) < phase.ready_prob;

            dut->path_reset = in_reset;
            dut->s_axis_tx_tvalid = tx_valid;
            dut->s_axis_tx_tdata = tx_word;
            dut->m_axis_dac_tready = dac_ready;
            dut->eval();

            // Ports against the model
            if (in_reset) {
                check(clock, "s_axis_tx_tready in reset", dut->s_axis_tx_tready, 0);
                check(clock, "m_axis_dac_tvalid in reset", dut->m_axis_dac_tvalid, 0);
                check(clock, "tap_adv in reset", dut->tap_adv, 0);
                check(clock, "ev_underflow in reset", dut->ev_underflow, 0);
            } else {
                const int64_t k = model.next_index();
                const Beat tap = model.beat(k - kTapOffset);
                check(clock, "s_axis_tx_tready", dut->s_axis_tx_tready, model.tx_ready());
                check(clock, "m_axis_dac_tvalid", dut->m_axis_dac_tvalid, model.dac_valid());
                if (model.dac_valid()) {
                    check(clock, "m_axis_dac_tdata", dut->m_axis_dac_tdata,
                          model.dac_head().data);
                }
                check(clock, "tap_adv", dut->tap_adv, model.adv());
                check(clock, "ev_underflow", dut->ev_underflow, model.adv() && model.in_empty());
                check(clock, "sample_index", dut->sample_index, static_cast<uint32_t>(k));
                check(clock, "tap_index", dut->tap_index, static_cast<uint32_t>(k - kTapOffset));
                check(clock, "tap_real", dut->tap_real, tap.real);
                check(clock, "tap_data", dut->tap_data, tap.data);
            }

            // No bank is configured, so no unit may report activity
            check(clock, "ev_pulse1", dut->ev_pulse1, 0);
            check(clock, "ev_clip1", dut->ev_clip1, 0);
            check(clock, "ev_pulse2", dut->ev_pulse2, 0);
            check(clock, "ev_clip2", dut->ev_clip2, 0);
            check(clock, "ev_swap_done", dut->ev_swap_done, 0);
            check(clock, "ev_cfr_switch", dut->ev_cfr_switch, 0);
            check(clock, "cfr_active", dut->cfr_active, 0);
            check(clock, "dpd_valid", dut->dpd_valid, 0);

            tick();

            // Model update and latency
            if (in_reset) {
                model.reset();
                --reset_left;
                continue;
            }
            if (model.adv() && model.in_empty()) ++underflows;
            if (!model.adv()) ++stalls;
            const bool tx_accept = tx_valid && model.tx_ready();
            if (tx_accept) ++accepted;
            Beat beat;
            const bool beat_sent = model.step(clock, tx_valid, tx_word, dac_ready, &beat);
            if (tx_accept) tx_valid = false;
            if (beat_sent) {
                ++sent;
                const long latency = clock - beat.accept_clock;
                if (latency < latency_min) latency_min = latency;
                if (latency > latency_max) latency_max = latency;
                if (exact_phase && beat.accept_clock >= phase_start + kSettle) {
                    ++latency_checks;
                    if (latency != kLatency) ++latency_errors;
                }
            }
        }
    }

    // Latency and coverage
    if (latency_errors == 0 && latency_checks > 30000) {
        ++passed;
    } else {
        ++failed;
        std::printf("FAIL path.latency: %ld of %ld beats off %d clocks\n", latency_errors,
                    latency_checks, kLatency);
    }
    struct Goal {
        const char *name;
        long value;
        long minimum;
    };
    const Goal goals[] = {
        {"DAC beats", sent, 60000},
        {"underflows", underflows, 1000},
        {"stalled clocks", stalls, 1000},
        {"path resets", path_resets, 20},
    };
    for (const Goal &goal : goals) {
        if (goal.value >= goal.minimum) {
            ++passed;
        } else {
            ++failed;
            std::printf("FAIL path.coverage %s: %ld below %ld\n", goal.name, goal.value,
                        goal.minimum);
        }
    }

    dut->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    if (mismatches > 0) std::printf("FAIL path.ports: %ld mismatches\n", mismatches);
    std::printf("path: %ld clocks, %ld accepted, %ld DAC beats, %ld underflows, %ld stalls\n",
                clock, accepted, sent, underflows, stalls);
    std::printf("path: %ld path resets, latency %ld to %ld clocks, %ld beats checked at %d\n",
                path_resets, latency_min, latency_max, latency_checks, kLatency);
    std::printf("path: %ld passed, %ld failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
}
