// ============================================================================
// tb.cpp : pulse builder unit testbench
// ============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <iterator>
#include <memory>
#include <random>
#include <string>

#include "Vhld_pulse_builder.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

// ============================================================================
// Constants
// ============================================================================

constexpr int kTaps          = 48;
constexpr int kCentre        = 24;
constexpr int kProtoLen      = 25;
constexpr int kEntryW        = 36;
constexpr int kCoefW         = 18;
constexpr uint32_t kDelay    = 512;
constexpr double kSampleRate = 368.64;
constexpr int kCommits       = 400;
constexpr uint64_t kMaxClock = 2000000;
constexpr int kWatchdog      = 20000;
constexpr int kMaxDrain      = 200;
constexpr int kEarlyRounds   = 200;
constexpr int kEarlyRound    = 700;
constexpr int kEarlyLatest   = 320;
constexpr int kLateSwitch    = 80;
constexpr int kTwinEpisodes  = 150;
constexpr long kTwinClocks   = 3000;

// ============================================================================
// Reference of the pulse table
// ============================================================================

struct Settings {
    uint16_t thresh1 = 0;
    uint16_t thresh2 = 0;
    bool enable[2] = {false, false};
    uint16_t freq[2] = {0, 0};
    uint16_t budget[2] = {0, 0};
    int16_t proto[2][kProtoLen] = {};
};

struct Bank {
    bool null = true;
    bool thresh_known = true;
    bool taps_known = false;
    uint16_t thresh1 = 0;
    uint16_t thresh2 = 0;
    int32_t re[kTaps] = {};
    int32_t im[kTaps] = {};
};

int64_t g_cos[256];
int64_t g_sin[256];

void make_tables() {
    for (int i = 0; i < 256; ++i) {
        const double angle = 2.0 * M_PI * i / 256.0;
        g_cos[i] = std::llround(32767.0 * std::cos(angle));
        g_sin[i] = std::llround(32767.0 * std::sin(angle));
    }
}

int32_t sat18(__int128 value) {
    if (value > 131071) return 131071;
    if (value < -131072) return -131072;
    return static_cast<int32_t>(value);
}

// floor(value / 2^31), written without relying on the shift of a negative
__int128 floor_shift31(__int128 value) {
    const __int128 divisor = static_cast<__int128>(1) << 31;
    __int128 quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient -= 1;
    return quotient;
}

struct Stats {
    int saturated_weights = 0;
    int saturated_taps = 0;
};

Bank reference(const Settings& s, Stats& stats) {
    Bank bank;
    bank.thresh1 = s.thresh1;
    bank.thresh2 = s.thresh2;
    bank.thresh_known = true;

    int64_t denom = 0;
    bool any = false;
    for (int c = 0; c < 2; ++c) {
        if (!s.enable[c]) continue;
        any = true;
        denom += static_cast<int64_t>(s.budget[c]) * s.proto[c][0];
    }
    if (!any || denom <= 0) {
        bank.null = true;
        bank.taps_known = false;
        return bank;
    }

    uint64_t weight[2] = {0, 0};
    for (int c = 0; c < 2; ++c) {
        const uint64_t quotient = (static_cast<uint64_t>(s.budget[c]) << 32) /
                                  static_cast<uint64_t>(denom);
        weight[c] = std::min<uint64_t>(quotient, 0xFFFFFFFFull);
        if (s.enable[c] && quotient > 0xFFFFFFFFull) stats.saturated_weights++;
    }

    for (int k = 0; k < kTaps; ++k) {
        const int d = k - kCentre;
        __int128 re = 0;
        __int128 im = 0;
        for (int c = 0; c < 2; ++c) {
            if (!s.enable[c]) continue;
            const int64_t h = s.proto[c][std::abs(d)];
            const uint32_t phase = static_cast<uint32_t>(static_cast<int64_t>(s.freq[c]) * d) & 0xFFFFu;
            const int index = static_cast<int>(((phase + 128) >> 8) % 256);
            re += static_cast<__int128>(weight[c]) * h * g_cos[index];
            im += static_cast<__int128>(weight[c]) * h * g_sin[index];
        }
        const __int128 half = static_cast<__int128>(1) << 30;
        const __int128 re_shift = floor_shift31(re + half);
        const __int128 im_shift = floor_shift31(im + half);
        bank.re[k] = sat18(re_shift);
        bank.im[k] = sat18(im_shift);
        if (k != kCentre && (bank.re[k] != re_shift || bank.im[k] != im_shift)) stats.saturated_taps++;
    }
    bank.re[kCentre] = 65536;
    bank.im[kCentre] = 0;
    bank.null = false;
    bank.taps_known = true;
    return bank;
}

// ============================================================================
// Settings as software would write them, and random ones
// ============================================================================

class Stimulus {
  public:
    explicit Stimulus(uint64_t seed) : rng_(seed) {}

    uint32_t bits(int width) { return static_cast<uint32_t>(rng_() & ((1ull << width) - 1)); }
    int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
    bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

    // Hann-windowed sinc for a carrier of the given bandwidth, peak near full scale
    void sinc_carrier(Settings& s, int c) {
        const double bandwidth = range(40, 100);
        const int reach = 140 - static_cast<int>(bandwidth / 2);
        const double centre = range(-reach, reach);
        const double scale = range(8000, 32767);
        for (int k = 0; k < kProtoLen; ++k) {
            const double x = k * bandwidth / kSampleRate;
            const double sinc = (k == 0) ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
            const double window = 0.5 + 0.5 * std::cos(M_PI * k / kProtoLen);
            s.proto[c][k] = static_cast<int16_t>(std::lround(scale * sinc * window));
        }
        const long word = std::lround(centre / kSampleRate * 65536.0);
        s.freq[c] = static_cast<uint16_t>(static_cast<int32_t>(word));
        s.budget[c] = static_cast<uint16_t>(range(500, 8000));
    }

    void random_carrier(Settings& s, int c) {
        for (int k = 0; k < kProtoLen; ++k) {
            const int pick = range(0, 9);
            if (pick == 0) s.proto[c][k] = -32768;
            else if (pick == 1) s.proto[c][k] = 32767;
            else s.proto[c][k] = static_cast<int16_t>(bits(16));
        }
        const int pick = range(0, 5);
        // 0x80 offsets put the table index on its rounding edge
        if (pick == 0) s.freq[c] = 0;
        else if (pick == 1) s.freq[c] = 0x8000;
        else if (pick == 2) s.freq[c] = static_cast<uint16_t>(range(0, 3) * 0x4000 + 0x80);
        else s.freq[c] = static_cast<uint16_t>(bits(16));
        s.budget[c] = range(0, 4) == 0 ? 65535 : static_cast<uint16_t>(bits(16));
    }

    Settings draw(std::string& kind) {
        Settings s;
        s.thresh1 = static_cast<uint16_t>(bits(15));
        s.thresh2 = static_cast<uint16_t>(bits(15));
        const int shape = range(0, 9);
        for (int c = 0; c < 2; ++c) {
            if (shape < 5) sinc_carrier(s, c);
            else random_carrier(s, c);
            s.enable[c] = chance(0.7);
        }
        kind = shape < 5 ? "sinc" : "random";

        // weights that saturate: the denominator is pulled below a budget
        if (shape == 8 && s.enable[0]) {
            kind = "saturating";
            s.budget[0] = static_cast<uint16_t>(range(30000, 65535));
            s.proto[0][0] = static_cast<int16_t>(range(1, 3));
            if (s.enable[1]) {
                s.budget[1] = static_cast<uint16_t>(range(1, 200));
                s.proto[1][0] = static_cast<int16_t>(-range(0, 200));
            }
        }

        // non-positive denominator
        if (shape == 9) {
            kind = "non-positive";
            for (int c = 0; c < 2; ++c) s.proto[c][0] = static_cast<int16_t>(-range(0, 32768));
            if (chance(0.3)) s.budget[0] = s.budget[1] = 0;
        }
        return s;
    }

    int drain_hold() {
        const int pick = range(0, 3);
        if (pick == 0) return 0;
        if (pick == 1) return range(1, 20);
        if (pick == 2) return range(100, 160);
        return range(160, kMaxDrain);
    }

  private:
    std::mt19937_64 rng_;
};

// ============================================================================
// Port access
// ============================================================================

template <typename Wide>
void put_bits(Wide& wide, int lsb, int width, uint32_t value) {
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        const uint32_t mask = 1u << (bit % 32);
        if ((value >> i) & 1u) wide[bit / 32] |= mask;
        else wide[bit / 32] &= ~mask;
    }
}

template <typename Wide>
uint32_t get_bits(const Wide& wide, int lsb, int width) {
    uint32_t value = 0;
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        value |= ((wide[bit / 32] >> (bit % 32)) & 1u) << i;
    }
    return value;
}

int32_t signed18(uint32_t value) {
    const int32_t raw = static_cast<int32_t>(value);
    return (value & 0x20000u) ? raw - 0x40000 : raw;
}

void drive_settings(Vhld_pulse_builder& top, const Settings& s) {
    top.shadow_thresh1 = s.thresh1;
    top.shadow_thresh2 = s.thresh2;
    top.shadow_car_enable = (s.enable[0] ? 1 : 0) | (s.enable[1] ? 2 : 0);
    top.shadow_car_freq = s.freq[0] | (static_cast<uint32_t>(s.freq[1]) << 16);
    top.shadow_car_weight = s.budget[0] | (static_cast<uint32_t>(s.budget[1]) << 16);
    for (int c = 0; c < 2; ++c)
        for (int k = 0; k < kProtoLen; ++k)
            put_bits(top.shadow_car_proto, (c * kProtoLen + k) * 16, 16,
                     static_cast<uint16_t>(s.proto[c][k]));
}

uint64_t entry_bits(const Vhld_pulse_builder& top, int bank, int tap) {
    const int lsb = tap * kEntryW;
    const uint64_t low = bank ? get_bits(top.pulse_bank1, lsb, kCoefW) : get_bits(top.pulse_bank0, lsb, kCoefW);
    const uint64_t high =
        bank ? get_bits(top.pulse_bank1, lsb + kCoefW, kCoefW) : get_bits(top.pulse_bank0, lsb + kCoefW, kCoefW);
    return (high << kCoefW) | low;
}

// compare one bank output with its expected content, empty string when equal
std::string compare_bank(Vhld_pulse_builder& top, int index, const Bank& want) {
    const bool null = index ? top.null_bank1 : top.null_bank0;
    const uint32_t thresh1 = index ? top.thresh1_bank1 : top.thresh1_bank0;
    const uint32_t thresh2 = index ? top.thresh2_bank1 : top.thresh2_bank0;
    char text[256];
    if (null != want.null) {
        std::snprintf(text, sizeof text, "bank %d null %d, expected %d", index, null, want.null);
        return text;
    }
    if (want.thresh_known && (thresh1 != want.thresh1 || thresh2 != want.thresh2)) {
        std::snprintf(text, sizeof text, "bank %d thresholds %u %u, expected %u %u", index, thresh1, thresh2,
                      want.thresh1, want.thresh2);
        return text;
    }
    if (want.null || !want.taps_known) return "";
    for (int k = 0; k < kTaps; ++k) {
        const int32_t re = signed18(index ? get_bits(top.pulse_bank1, k * kEntryW, kCoefW)
                                          : get_bits(top.pulse_bank0, k * kEntryW, kCoefW));
        const int32_t im = signed18(index ? get_bits(top.pulse_bank1, k * kEntryW + kCoefW, kCoefW)
                                          : get_bits(top.pulse_bank0, k * kEntryW + kCoefW, kCoefW));
        if (re != want.re[k] || im != want.im[k]) {
            std::snprintf(text, sizeof text, "bank %d P[%d] = (%d, %d), expected (%d, %d)", index, k, re, im,
                          want.re[k], want.im[k]);
            return text;
        }
    }
    return "";
}

// ============================================================================
// Result bookkeeping
// ============================================================================

struct Check {
    const char* name;
    long passed = 0;
    long failed = 0;
};

class Results {
  public:
    void record(Check& check, bool ok, const std::string& detail, uint64_t clock) {
        if (ok) {
            check.passed++;
            return;
        }
        check.failed++;
        if (check.failed <= 5)
            std::printf("FAIL %s at clock %llu: %s\n", check.name, static_cast<unsigned long long>(clock),
                        detail.c_str());
    }
};

// ============================================================================
// Model with its own context
// ============================================================================

// Each model gets a separate context, so its initial state comes from the
// seed of that context. Assertions are off, because these runs break the
// commit rules of the path on purpose and the checker asserts those rules.
struct Model {
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vhld_pulse_builder> top;
};

Model make_model(int argc, char** argv, int seed) {
    Model model;
    model.context = std::make_unique<VerilatedContext>();
    model.context->commandArgs(argc, argv);
    model.context->randSeed(seed);
    model.context->assertOn(false);
    model.context->fatalOnError(false);

    // Initial values are drawn with the seed of the thread's context, so
    // that context is switched for the construction.
    VerilatedContext* previous = Verilated::threadContextp();
    Verilated::threadContextp(model.context.get());
    model.top = std::make_unique<Vhld_pulse_builder>(model.context.get());
    Verilated::threadContextp(previous);
    return model;
}

void tick(Model& model) {
    model.top->clk = 1;
    model.top->eval();
    model.context->timeInc(1);
    model.top->clk = 0;
    model.top->eval();
    model.context->timeInc(1);
}

void reset_model(Model& model) {
    Vhld_pulse_builder& top = *model.top;
    drive_settings(top, Settings{});
    top.clk = 0;
    top.rst_n = 0;
    top.clear = 0;
    top.adv = 0;
    top.commit = 0;
    top.bank_in_use = 0;
    top.sample_index = 0;
    for (int i = 0; i < 4; ++i) tick(model);
    top.rst_n = 1;
}

// ============================================================================
// Switch sample reached during a build
// ============================================================================

// The bench moves SAMPLE_INDEX onto the switch sample at a random clock
// after the commit, mostly before the new bank is complete. The expected
// banks follow from the reference: the build goes to the bank that was
// inactive at its start, that bank reads null until it holds the whole
// pulse, and the other bank keeps what it held.
struct EarlyCounts {
    long clocks = 0;
    int rounds = 0;
    int waiting = 0;
    int during_build = 0;
    int late = 0;
    int built = 0;
};

void early_switch_run(int argc, char** argv, uint64_t seed, Stimulus& stim, Results& results, Check& check,
                      EarlyCounts& counts) {
    Model model = make_model(argc, argv, static_cast<int>(seed % 100000) + 100001);
    Vhld_pulse_builder& top = *model.top;
    reset_model(model);

    Bank banks[2];
    bool active = false;
    uint32_t index = 0;
    uint64_t clock = 0;
    Stats stats;

    for (int round = 0; round < kEarlyRounds; ++round) {
        std::string kind;
        const Settings shadow = stim.draw(kind);
        const Bank want = reference(shadow, stats);
        const uint64_t commit_clock = clock;
        const int hold = stim.chance(0.3) ? stim.range(1, 60) : 0;
        const bool hold_bank = !active;
        const int delay = hold > 0 && stim.chance(0.5) ? stim.range(0, hold - 1) : stim.range(0, kEarlyLatest);
        const uint64_t switch_clock = clock + 1 + static_cast<uint64_t>(delay);
        uint32_t switch_index = 0;
        bool pending = false;
        bool waiting = true;
        bool building = false;
        bool target = false;
        uint64_t start_clock = 0;

        for (; clock < commit_clock + kEarlyRound; ++clock) {
            const bool commit = clock == commit_clock;
            bool adv = stim.chance(0.9);
            if (pending && clock == switch_clock) {
                index = switch_index - 1u;
                adv = true;
            }
            const bool held = hold > 0 && clock <= commit_clock + static_cast<uint64_t>(hold);
            const uint32_t in_use = (active ? 2u : 1u) | (held ? (hold_bank ? 2u : 1u) : 0u);

            drive_settings(top, shadow);
            top.clear = 0;
            top.adv = adv;
            top.commit = commit;
            top.sample_index = index;
            top.bank_in_use = in_use;
            top.eval();

            // checks before the edge
            for (int b = 0; b < 2; ++b) {
                const bool null = b ? top.null_bank1 : top.null_bank0;
                if (building && b == target) {
                    if (null) continue;
                    const std::string diff = compare_bank(top, b, want);
                    results.record(check, diff.empty(), "built " + diff, clock);
                    banks[b] = want;
                    building = false;
                    counts.built++;
                    continue;
                }
                const std::string diff = compare_bank(top, b, banks[b]);
                results.record(check, diff.empty(), diff, clock);
            }

            // events of this clock, as the builder sees them
            const bool start = waiting && clock > commit_clock && !((in_use >> (active ? 0 : 1)) & 1u);
            const bool switching =
                pending && adv && static_cast<int32_t>(index + 1u - switch_index) >= 0;
            if (switching) {
                if (waiting && !start) counts.waiting++;
                if (building && !want.null) {
                    counts.during_build++;
                    if (clock - start_clock >= static_cast<uint64_t>(kLateSwitch)) counts.late++;
                }
            }

            tick(model);

            if (commit) {
                pending = true;
                switch_index = index + kDelay;
            }
            if (start) {
                waiting = false;
                building = true;
                target = !active;
                start_clock = clock;
                banks[target].null = true;
                banks[target].taps_known = false;
                banks[target].thresh_known = false;
            }
            if (switching) {
                active = !active;
                pending = false;
            }
            index = adv ? index + 1u : index;
        }

        // a null result is written without a visible end, so it is taken here
        if (building && want.null) {
            banks[target] = want;
            building = false;
        }
        results.record(check, !building && !waiting && !pending, "build or switch not finished in the round", clock);
        counts.rounds++;
    }
    counts.clocks = static_cast<long>(clock);
    model.top->final();
}

// ============================================================================
// Two initial states under random inputs
// ============================================================================

// Both models get the same random value on every input in every clock, as
// the gate-level bench drives the builder, but start from different initial
// states. A bank that reads non-null must read the same in both, because
// every entry and threshold it shows was written since the reset. Only the
// first builds after the reset can expose an unwritten entry, so the run is
// split into short episodes, each with two new models.
struct TwinCounts {
    long clocks = 0;
    long compared = 0;
    long builds = 0;
};

void twin_episode(int argc, char** argv, uint64_t seed, int episode, Results& results, Check& check,
                  TwinCounts& counts) {
    const int base = static_cast<int>((seed * 1000 + static_cast<uint64_t>(episode)) % 100000000) * 2;
    Model first = make_model(argc, argv, base + 200000001);
    Model second = make_model(argc, argv, base + 200000002);
    Model* models[2] = {&first, &second};
    std::mt19937_64 rng((seed * 0xD1B54A32D192ED03ull) ^ (static_cast<uint64_t>(episode) * 0x9E3779B97F4A7C15ull));
    const auto chance = [&rng](uint32_t a, uint32_t b) { return (rng() % b) < a; };

    bool null_before[2] = {true, true};
    for (long clock = 0; clock < kTwinClocks; ++clock) {
        const bool rst_n = clock >= 4;
        const bool clear = chance(1, 4096);
        const bool adv = chance(7, 8);
        const bool commit = chance(1, 256);
        const uint32_t index = static_cast<uint32_t>(rng());
        const uint32_t in_use = static_cast<uint32_t>(rng() & 3u);
        const uint32_t thresh1 = static_cast<uint32_t>(rng() & 0x7FFFu);
        const uint32_t thresh2 = static_cast<uint32_t>(rng() & 0x7FFFu);
        const uint32_t enable = static_cast<uint32_t>(rng() & 3u);
        const uint32_t freq = static_cast<uint32_t>(rng());
        const uint32_t weight = static_cast<uint32_t>(rng());
        uint32_t proto[25];
        for (uint32_t& word : proto) word = static_cast<uint32_t>(rng());

        for (Model* model : models) {
            Vhld_pulse_builder& top = *model->top;
            top.rst_n = rst_n;
            top.clear = clear;
            top.adv = adv;
            top.commit = commit;
            top.sample_index = index;
            top.bank_in_use = in_use;
            top.shadow_thresh1 = thresh1;
            top.shadow_thresh2 = thresh2;
            top.shadow_car_enable = enable;
            top.shadow_car_freq = freq;
            top.shadow_car_weight = weight;
            for (int w = 0; w < 25; ++w) top.shadow_car_proto[w] = proto[w];
            top.eval();
        }

        if (rst_n) {
            const Vhld_pulse_builder& a = *first.top;
            const Vhld_pulse_builder& b = *second.top;
            bool ok = a.null_bank0 == b.null_bank0 && a.null_bank1 == b.null_bank1;
            std::string detail = ok ? "" : "null flags differ between the initial states";
            for (int bank = 0; ok && bank < 2; ++bank) {
                const bool null = bank ? a.null_bank1 : a.null_bank0;
                if (null) continue;
                counts.compared++;
                const bool same_thresh =
                    bank ? a.thresh1_bank1 == b.thresh1_bank1 && a.thresh2_bank1 == b.thresh2_bank1
                         : a.thresh1_bank0 == b.thresh1_bank0 && a.thresh2_bank0 == b.thresh2_bank0;
                if (!same_thresh) {
                    ok = false;
                    detail = "bank " + std::to_string(bank) + " non-null with thresholds that differ";
                }
                for (int tap = 0; ok && tap < kTaps; ++tap) {
                    if (entry_bits(a, bank, tap) != entry_bits(b, bank, tap)) {
                        ok = false;
                        detail = "bank " + std::to_string(bank) + " non-null with P[" + std::to_string(tap) +
                                 "] that differs";
                    }
                }
            }
            results.record(check, ok, detail, static_cast<uint64_t>(clock));
            if (!a.null_bank0 && null_before[0]) counts.builds++;
            if (!a.null_bank1 && null_before[1]) counts.builds++;
            null_before[0] = a.null_bank0;
            null_before[1] = a.null_bank1;
        }

        for (Model* model : models) tick(*model);
        counts.clocks++;
    }
    first.top->final();
    second.top->final();
}

// ============================================================================
// Reset of one clock
// ============================================================================

// A commit is made with bank 1 active and built, and rst_n is then low for
// exactly one clock at a set distance from it, from the commit clock to
// past its switch. The reset must cancel the commit and return the banks to
// their reset state without a bound assertion, and a later commit must
// switch as usual. These models run with assertions on.
constexpr int kResetDelays[] = {0, 1, 2, 100, 300, 510, 511, 512, 513};
constexpr int kSwitchLimit   = 4000;

void short_reset_run(int argc, char** argv, uint64_t seed, Stimulus& stim, Results& results, Check& check,
                     int& rounds) {
    Stats stats;
    Settings shadow;
    std::string kind;
    for (int tries = 0; tries < 100; ++tries) {
        shadow = stim.draw(kind);
        if (!reference(shadow, stats).null) break;
    }

    for (const int delay : kResetDelays) {
        Model model = make_model(argc, argv, static_cast<int>(seed % 100000) + 300001 + delay);
        model.context->assertOn(true);
        Vhld_pulse_builder& top = *model.top;
        reset_model(model);

        uint32_t index = 0;
        uint64_t clock = 0;
        const auto step = [&](bool commit, bool rst_n) {
            drive_settings(top, shadow);
            top.rst_n = rst_n;
            top.clear = 0;
            top.adv = 1;
            top.commit = commit;
            top.sample_index = index;
            top.eval();
            top.bank_in_use = top.cfr_bank ? 2u : 1u;
            tick(model);
            index = rst_n ? index + 1u : 0u;
            clock++;
        };
        const auto switch_to = [&](bool bank) {
            step(true, true);
            while (top.cfr_bank != bank && clock < kSwitchLimit) step(false, true);
            return top.cfr_bank == bank;
        };

        // bank 1 active, then a second commit cut by the reset
        bool ok = switch_to(true);
        std::string detail = ok ? "" : "first commit did not switch";
        step(true, true);
        for (int c = 0; c < delay; ++c) step(false, true);
        step(false, false);
        top.eval();
        if (ok && (top.commit_pending || top.cfr_bank || top.cfr_active || !top.null_bank0 || !top.null_bank1)) {
            ok = false;
            detail = "state after the reset is not the reset state";
        }

        for (int c = 0; c < 20; ++c) step(false, true);
        if (ok && !switch_to(true)) {
            ok = false;
            detail = "commit after the reset did not switch";
        }
        if (model.context->gotError()) {
            ok = false;
            detail = "a bound assertion fired";
        }
        results.record(check, ok, detail + " (reset " + std::to_string(delay) + " clocks after the commit)",
                       clock);
        rounds++;
        model.top->final();
    }
}

}  // namespace

// ============================================================================
// Main
// ============================================================================

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    auto top_owner = std::make_unique<Vhld_pulse_builder>(context.get());
    Vhld_pulse_builder& top = *top_owner;

    uint64_t seed = 1;
    for (int i = 1; i < argc; ++i) {
        const char* prefix = "+verilator+seed+";
        const size_t length = std::strlen(prefix);
        if (std::strncmp(argv[i], prefix, length) == 0) seed = std::strtoull(argv[i] + length, nullptr, 10);
    }
    std::printf("builder: seed %llu, %d commits\n", static_cast<unsigned long long>(seed), kCommits);

    make_tables();
    Stimulus stim(seed * 0x9E3779B97F4A7C15ull + 7);
    Results results;
    Stats stats;

    Check status_check{"status_outputs"};
    Check tag_check{"sample_bank"};
    Check active_check{"active_bank_contents"};
    Check waiting_check{"inactive_bank_held"};
    Check build_check{"built_bank_at_switch"};
    Check event_check{"switch_event"};
    Check cancel_check{"clear_cancels_commit"};
    Check assert_check{"checker_assertions"};
    Check watchdog_check{"watchdog"};

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------

    Settings shadow;
    drive_settings(top, shadow);
    top.clk = 0;
    top.rst_n = 0;
    top.clear = 0;
    top.adv = 0;
    top.commit = 0;
    top.bank_in_use = 0;
    top.sample_index = 0;
    for (int i = 0; i < 4; ++i) {
        top.clk = 0;
        top.eval();
        top.clk = 1;
        top.eval();
    }
    top.rst_n = 1;

    // ------------------------------------------------------------------------
    // Model state
    // ------------------------------------------------------------------------

    // the index starts below the wrap so early switch samples cross it
    uint32_t index = 0xFFFFFFFFu - 700;
    bool pending = false;
    bool active = false;
    bool cfr_active = false;
    bool event = false;
    uint32_t switch_index = 0;
    Bank banks[2];
    Bank building;
    bool build_started = false;
    uint64_t commit_clock = 0;
    uint64_t start_clock = 0;
    bool timing_open = false;
    int drain[2] = {0, 0};
    int clear_left = 0;
    int commit_wait = 0;
    double adv_rate = 1.0;
    int commits = 0;
    int switches = 0;
    int cancels = 0;
    int clears_idle = 0;
    int commits_in_clear = 0;
    int null_builds = 0;
    int carriers_seen[3] = {0, 0, 0};
    int held_builds = 0;
    long worst_build = 0;
    long worst_commit_to_built = 0;
    int pending_clocks = 0;
    bool just_switched = false;
    int shadow_after_switch = 0;
    int commits_after_switch = 0;
    bool pending_clear_planned = false;
    bool cancel_due = false;
    std::string kind;
    int kinds_sinc = 0;
    int kinds_random = 0;
    int kinds_saturating = 0;
    int kinds_nonpositive = 0;

    uint64_t clock = 0;
    for (; clock < kMaxClock && (switches + cancels < kCommits || cancel_due); ++clock) {
        // --------------------------------------------------------------------
        // Inputs of this clock
        // --------------------------------------------------------------------

        if (clock % 2000 == 0) {
            const int pick = stim.range(0, 3);
            adv_rate = pick == 0 ? 1.0 : pick == 1 ? 0.9 : pick == 2 ? 0.6 : 0.3;
        }

        bool clear = false;
        if (clear_left > 0) {
            clear = true;
            clear_left--;
        } else if (pending && pending_clear_planned && stim.chance(1.0 / 300)) {
            clear = true;
            clear_left = stim.range(0, 3);
            pending_clear_planned = false;
        } else if (!pending && stim.chance(1.0 / 1000)) {
            clear = true;
            clear_left = stim.range(0, 3);
            clears_idle++;
        }

        const bool adv = stim.chance(adv_rate);
        const bool target = !active;

        bool commit = false;
        if (!pending && commit_wait > 0) commit_wait--;
        if (!pending && ((commit_wait == 0 && !clear) || (clear && stim.chance(0.2)))) {
            commit = true;
            shadow = stim.draw(kind);
            if (just_switched) commits_after_switch++;
        } else if (!pending && just_switched && stim.chance(0.5)) {
            // the first clock in which the register file accepts shadow writes
            std::string unused;
            shadow = stim.draw(unused);
            shadow_after_switch++;
        } else if (!pending && stim.chance(0.05)) {
            // shadow writes between commits are never read
            std::string unused;
            shadow = stim.draw(unused);
        }

        const uint32_t in_use = (active ? 2u : 1u) | (drain[0] > 0 ? 1u : 0u) | (drain[1] > 0 ? 2u : 0u);

        drive_settings(top, shadow);
        top.clear = clear;
        top.adv = adv;
        top.commit = commit;
        top.sample_index = index;
        top.bank_in_use = in_use;
        top.clk = 0;
        top.eval();
        context->timeInc(1);

        // --------------------------------------------------------------------
        // Checks before the edge
        // --------------------------------------------------------------------

        {
            const bool ok = top.commit_pending == pending && top.switch_index == switch_index &&
                            top.cfr_bank == active && top.cfr_active == cfr_active;
            char text[200] = "";
            if (!ok)
                std::snprintf(text, sizeof text, "pending %d/%d switch_index %08x/%08x bank %d/%d active %d/%d",
                              top.commit_pending, pending, top.switch_index, switch_index, top.cfr_bank, active,
                              top.cfr_active, cfr_active);
            results.record(status_check, ok, text, clock);
        }
        {
            const bool want = active;
            results.record(tag_check, top.sample_bank == want, "sample_bank differs", clock);
        }
        if (cancel_due && !clear) {
            const bool null = target ? top.null_bank1 : top.null_bank0;
            const bool ok = !top.commit_pending && null && top.cfr_bank == active;
            results.record(cancel_check, ok, "commit not cancelled or target not null after clear", clock);
            cancel_due = false;
        }
        results.record(event_check, top.ev_switch == event, "ev_switch differs", clock);
        {
            const std::string diff = compare_bank(top, active, banks[active]);
            results.record(active_check, diff.empty(), diff, clock);
        }
        if (!pending || !build_started) {
            const std::string diff = compare_bank(top, target, banks[target]);
            results.record(waiting_check, diff.empty(), diff, clock);
        }

        // build start, as the builder sees it
        if (pending && !build_started && !clear && clock > commit_clock && !((in_use >> target) & 1u)) {
            build_started = true;
            start_clock = clock;
            if (clock > commit_clock + 1) held_builds++;
            timing_open = !building.null;
        }
        // build end: the target's null flag falls
        if (pending && timing_open && build_started && clock > start_clock + 1 &&
            !(target ? top.null_bank1 : top.null_bank0)) {
            worst_build = std::max<long>(worst_build, static_cast<long>(clock - start_clock));
            const long since_commit = static_cast<long>(clock - commit_clock);
            worst_commit_to_built = std::max(worst_commit_to_built, since_commit);
            timing_open = false;
        }

        const bool switching = pending && adv && !clear && static_cast<int32_t>(index + 1u - switch_index) >= 0;
        if (switching) {
            const std::string diff = compare_bank(top, target, building);
            const std::string detail = diff.empty() ? "build never started" : diff;
            results.record(build_check, diff.empty() && build_started, detail, clock);
        }

        if (context->gotError() && assert_check.failed == 0) {
            results.record(assert_check, false, "a bound assertion fired", clock);
        }

        if (pending) {
            pending_clocks++;
            if (pending_clocks > kWatchdog) {
                results.record(watchdog_check, false, "commit pending too long", clock);
                break;
            }
        } else {
            pending_clocks = 0;
        }

        // --------------------------------------------------------------------
        // Edge and model update
        // --------------------------------------------------------------------

        top.clk = 1;
        top.eval();
        context->timeInc(1);

        event = switching;
        just_switched = switching;
        for (int b = 0; b < 2; ++b)
            if (drain[b] > 0) drain[b]--;

        if (clear) {
            if (pending || commit) {
                banks[target].null = true;
                banks[target].taps_known = false;
                if (build_started || commit) banks[target].thresh_known = false;
                cancels++;
                cancel_due = true;
                if (commit) commits_in_clear++;
                commit_wait = stim.range(1, 50);
            }
            if (commit) {
                switch_index = index + kDelay;
                commits++;
            }
            pending = false;
            timing_open = false;
            drain[0] = drain[1] = 0;
        } else if (commit) {
            pending = true;
            switch_index = index + kDelay;
            building = reference(shadow, stats);
            build_started = false;
            commit_clock = clock;
            commits++;
            pending_clear_planned = stim.chance(0.08);
            const int enabled = (shadow.enable[0] ? 1 : 0) + (shadow.enable[1] ? 1 : 0);
            carriers_seen[enabled]++;
            if (building.null) null_builds++;
            if (kind == "sinc") kinds_sinc++;
            if (kind == "random") kinds_random++;
            if (kind == "saturating") kinds_saturating++;
            if (kind == "non-positive") kinds_nonpositive++;
        }

        if (switching) {
            banks[target] = building;
            drain[active] = stim.drain_hold();
            active = target;
            cfr_active = !building.null;
            pending = false;
            switches++;
            commit_wait = stim.chance(0.5) ? 0 : stim.range(1, 400);
        }

        index = clear ? 0 : (adv ? index + 1 : index);

        top.clk = 0;
        top.eval();
    }

    if (switches + cancels < kCommits) {
        results.record(watchdog_check, false, "run ended before all commits finished", clock);
    } else {
        results.record(watchdog_check, true, "", clock);
    }
    if (!context->gotError()) results.record(assert_check, true, "", clock);

    top.final();

    // ------------------------------------------------------------------------
    // Runs outside the commit rules of the path
    // ------------------------------------------------------------------------

    Check early_check{"early_switch_banks"};
    Check twin_check{"twin_initial_states"};
    EarlyCounts early;
    TwinCounts twin;
    Check reset_check{"one_clock_reset"};
    int reset_rounds = 0;
    early_switch_run(argc, argv, seed, stim, results, early_check, early);
    for (int episode = 0; episode < kTwinEpisodes; ++episode)
        twin_episode(argc, argv, seed, episode, results, twin_check, twin);
    short_reset_run(argc, argv, seed, stim, results, reset_check, reset_rounds);

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------

    std::printf("builder: %llu clocks, %d commits, %d switches, %d cancelled by clear (%d commits in clear), "
                "%d clears while idle\n",
                static_cast<unsigned long long>(clock), commits, switches, cancels, commits_in_clear, clears_idle);
    std::printf("builder: settings %d windowed sinc, %d random, %d saturating, %d non-positive denominator\n",
                kinds_sinc, kinds_random, kinds_saturating, kinds_nonpositive);
    std::printf("builder: carriers enabled 0/1/2: %d/%d/%d, null banks %d, saturated weights %d, saturated taps %d\n",
                carriers_seen[0], carriers_seen[1], carriers_seen[2], null_builds, stats.saturated_weights,
                stats.saturated_taps);
    std::printf("builder: %d builds waited for bank_in_use, worst build %ld clocks, worst commit to built %ld clocks\n",
                held_builds, worst_build, worst_commit_to_built);

    // monitors checked on every clock count once, events count each time
    const Check* monitors[] = {&status_check, &tag_check,      &event_check, &active_check, &waiting_check,
                               &assert_check, &watchdog_check, &early_check, &twin_check};
    const Check* events[] = {&build_check, &cancel_check, &reset_check};
    long passed = 0;
    long failed = 0;
    for (const Check* check : monitors) {
        std::printf("  %-22s %8ld clocks passed %6ld failed\n", check->name, check->passed, check->failed);
        if (check->failed > 0) {
            std::printf("FAIL %s\n", check->name);
            failed++;
        } else {
            passed++;
        }
    }
    for (const Check* check : events) {
        std::printf("  %-22s %8ld passed        %6ld failed\n", check->name, check->passed, check->failed);
        passed += check->passed;
        failed += check->failed;
    }
    std::printf("builder: %d shadow changes and %d commits in the clock after a switch\n", shadow_after_switch,
                commits_after_switch);
    if (shadow_after_switch == 0 || commits_after_switch == 0) {
        std::printf("FAIL no shadow change or commit in the clock after a switch\n");
        failed++;
    }
    if (build_check.passed == 0) {
        std::printf("FAIL no built bank was compared\n");
        failed++;
    }
    std::printf("builder: early switch %ld clocks, %d rounds, %d switches before the build start, %d during the "
                "build, %d of them %d clocks or more after the start, %d builds complete\n",
                early.clocks, early.rounds, early.waiting, early.during_build, early.late, kLateSwitch,
                early.built);
    if (early.late < 20 || early.waiting < 5) {
        std::printf("FAIL early_switch_reach too few switches late in the build or before its start\n");
        failed++;
    }
    std::printf("builder: two initial states %d episodes, %ld clocks, %ld banks became non-null, %ld bank clocks "
                "compared\n",
                kTwinEpisodes, twin.clocks, twin.builds, twin.compared);
    if (twin.builds < 50) {
        std::printf("FAIL twin_reach too few banks became non-null under random inputs\n");
        failed++;
    }
    std::printf("builder: one-clock reset %d rounds, %zu distances from the commit\n", reset_rounds,
                std::size(kResetDelays));
    if (reset_rounds != static_cast<int>(std::size(kResetDelays))) {
        std::printf("FAIL one_clock_reset_reach not every distance was run\n");
        failed++;
    }
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    std::printf("builder: %ld passed, %ld failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
}
