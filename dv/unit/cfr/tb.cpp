// ============================================================================
// tb.cpp : crest reduction stage unit testbench
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vhld_cfr_stage.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------

constexpr int kLatency = 45;
constexpr int kNumGen = 8;
constexpr int kBusy = 48;
constexpr int kLen = 48;
constexpr int kCentre = 24;
constexpr int64_t kKinv = 39797;
constexpr int kIterations = 16;

// Advances from the peak sample at the stage input to its allocation event.
// This is a property of the implementation, not of the specification.
constexpr int kEventDelay = 15;

// Widths chosen by the implementation, checked against the model's ranges
constexpr int64_t kXyLimit = int64_t{1} << 20;
constexpr int64_t kUvLimit = int64_t{1} << 19;
constexpr int64_t kExcessLimit = int64_t{1} << 19;

constexpr int64_t kWatchdogClocks = 2000000;

static_assert((int64_t{-5} >> 1) == -3, "arithmetic shift expected");

int64_t sat16(int64_t v) { return std::min<int64_t>(32767, std::max<int64_t>(-32768, v)); }

// ----------------------------------------------------------------------------
// Pulse bank
// ----------------------------------------------------------------------------

struct Bank {
    int32_t pi[kLen];
    int32_t pq[kLen];
    int thresh;
    bool null;
};

// ----------------------------------------------------------------------------
// CORDIC excess, section 4.1 step by step
// ----------------------------------------------------------------------------

struct Ranges {
    int64_t xy = 0;
    int64_t uv = 0;
    int64_t excess = 0;
};

void excess_of(int64_t i, int64_t q, int64_t a, int64_t *ei, int64_t *eq, int64_t *u_out,
               int64_t *v_out, Ranges *ranges) {
    int64_t x = 4 * i;
    int64_t y = 4 * q;
    int64_t u = (a * kKinv + (int64_t{1} << 13)) >> 14;
    int64_t v = 0;
    bool neg = false;
    if (x < 0) {
        x = -x;
        y = -y;
        neg = true;
    }
    for (int it = 0; it < kIterations; ++it) {
        const int64_t x0 = x, y0 = y, u0 = u, v0 = v;
        if (y0 >= 0) {
            x = x0 + (y0 >> it);
            y = y0 - (x0 >> it);
            u = u0 - (v0 >> it);
            v = v0 + (u0 >> it);
        } else {
            x = x0 - (y0 >> it);
            y = y0 + (x0 >> it);
            u = u0 + (v0 >> it);
            v = v0 - (u0 >> it);
        }
        ranges->xy = std::max<int64_t>({ranges->xy, std::llabs(x), std::llabs(y)});
        ranges->uv = std::max<int64_t>({ranges->uv, std::llabs(u), std::llabs(v)});
    }
    if (neg) {
        u = -u;
        v = -v;
    }
    *ei = 4 * i - u;
    *eq = 4 * q - v;
    *u_out = u;
    *v_out = v;
    ranges->excess = std::max<int64_t>({ranges->excess, std::llabs(*ei), std::llabs(*eq)});
}

// ----------------------------------------------------------------------------
// Reference model of the stage, section 4.1
// ----------------------------------------------------------------------------

enum Event { kNone = 0, kPulse = 1, kClip = 2 };

struct Output {
    bool real;
    int bank;
    int32_t i;
    int32_t q;
};

class CfrModel {
  public:
    CfrModel() { clear(); }

    void clear() {
        count_ = 0;
        samples_.clear();
        pulses_.clear();
        events_.clear();
        for (int g = 0; g < kNumGen; ++g) free_at_[g] = INT64_MIN;
    }

    int64_t count() const { return count_; }

    // Event raised by the advance with index count()
    Event event_due() const {
        auto it = events_.find(count_);
        return it == events_.end() ? kNone : it->second;
    }

    // One advance with the sample at the stage input
    void advance(bool real, int bank, int32_t i, int32_t q, const Bank banks[2]) {
        const int64_t n = count_;
        Sample s;
        s.real = real;
        s.bank = bank;
        s.i = real ? i : 0;
        s.q = real ? q : 0;
        s.p = int64_t{s.i} * s.i + int64_t{s.q} * s.q;
        const Bank &b = banks[bank];
        s.thresh = (real && !b.null) ? b.thresh : 0;
        samples_.push_back(s);
        events_.erase(n);

        if (n >= 1) decide(n - 1, banks);
        ++count_;

        // drop pulses that no output or bank check needs any more
        while (!pulses_.empty() && pulses_.front().n0 + kCentre + kLatency + 1 < count_) {
            pulses_.pop_front();
        }
    }

    // Output registers after the latest advance
    Output output() const {
        Output o{false, 0, 0, 0};
        const int64_t m = count_ - kLatency;
        if (m < 0) return o;
        const Sample &s = samples_[m];
        o.bank = s.bank;
        if (!s.real) return o;
        int64_t sum_i = 0, sum_q = 0;
        for (const Pulse &p : pulses_) {
            const int64_t k = m - p.n0 + kCentre;
            if (p.clip) {
                if (m == p.n0) {
                    sum_i += p.ei * 65536;
                    sum_q += p.eq * 65536;
                }
            } else if (k >= 0 && k < kLen) {
                sum_i += p.ei * p.table.pi[k] - p.eq * p.table.pq[k];
                sum_q += p.ei * p.table.pq[k] + p.eq * p.table.pi[k];
            }
        }
        const int64_t half = int64_t{1} << 17;
        o.real = true;
        o.i = static_cast<int32_t>(sat16(((int64_t{s.i} << 18) - sum_i + half) >> 18));
        o.q = static_cast<int32_t>(sat16(((int64_t{s.q} << 18) - sum_q + half) >> 18));
        return o;
    }

    // A real sample tagged b is inside the stage
    bool required(int b) const {
        for (int64_t n = std::max<int64_t>(0, count_ - kLatency); n < count_; ++n) {
            if (samples_[n].real && samples_[n].bank == b) return true;
        }
        return false;
    }

    // Bank b may still be read, counting a pulse until its last sample left
    bool allowed(int b) const {
        if (required(b)) return true;
        for (const Pulse &p : pulses_) {
            if (!p.clip && p.bank == b && count_ <= p.n0 + kCentre + kLatency) return true;
        }
        return false;
    }

    int64_t pulses() const { return num_pulses_; }
    int64_t clips() const { return num_clips_; }
    const Ranges &ranges() const { return ranges_; }

  private:
    struct Sample {
        bool real;
        int bank;
        int32_t i;
        int32_t q;
        int64_t p;
        int thresh;
    };

    struct Pulse {
        int64_t n0;
        int64_t ei;
        int64_t eq;
        int bank;
        bool clip;
        Bank table;
    };

    int64_t power(int64_t n) const { return n < 0 ? 0 : samples_[n].p; }

    void decide(int64_t n0, const Bank banks[2]) {
        const Sample &s = samples_[n0];
        const int64_t a = s.thresh;
        if (a == 0) return;
        const int64_t p = power(n0);
        if (!(p > a * a && p >= power(n0 - 1) && p > power(n0 + 1))) return;

        Pulse pulse;
        pulse.n0 = n0;
        pulse.bank = s.bank;
        pulse.table = banks[s.bank];
        int64_t u, v;
        excess_of(s.i, s.q, a, &pulse.ei, &pulse.eq, &u, &v, &ranges_);

        int gen = -1;
        for (int g = 0; g < kNumGen; ++g) {
            if (free_at_[g] <= n0) {
                gen = g;
                break;
            }
        }
        if (gen >= 0) {
            free_at_[gen] = n0 + kBusy;
            pulse.clip = false;
            events_[n0 + kEventDelay] = kPulse;
            ++num_pulses_;
        } else {
            pulse.clip = true;
            events_[n0 + kEventDelay] = kClip;
            ++num_clips_;
        }
        pulses_.push_back(pulse);
    }

    int64_t count_ = 0;
    std::vector<Sample> samples_;
    std::deque<Pulse> pulses_;
    std::map<int64_t, Event> events_;
    int64_t free_at_[kNumGen];
    int64_t num_pulses_ = 0;
    int64_t num_clips_ = 0;
    Ranges ranges_;
};

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------

enum Signal { kIsolated, kDense, kNoise, kExtreme, kPlateau };
enum Table { kRandomTable, kDeltaTable, kSincTable };

struct Phase {
    std::string name;
    uint32_t seed;
    int clocks;
    Signal signal;
    Table table;
    double adv_prob;
    double clear_prob;
    double reset_prob;
    double empty_prob;
    bool empty_garbage;
    bool bank_garbage;
    double rebuild_prob;
    double tag_switch_prob;
    int thresh_min;
    int thresh_max;
    double null_prob;
    double zero_thresh_prob;
    bool check_threshold;
    int min_pulses;
    int min_clips;
    int min_clears;
};

class Stimulus {
  public:
    Stimulus(const Phase &phase) : ph_(phase), rng_(phase.seed) {}

    double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
    int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
    uint32_t bits() { return static_cast<uint32_t>(rng_()); }

    Bank make_bank() {
        Bank b;
        b.null = uniform() < ph_.null_prob;
        b.thresh = uniform() < ph_.zero_thresh_prob ? 0 : range(ph_.thresh_min, ph_.thresh_max);
        for (int k = 0; k < kLen; ++k) {
            const int d = k - kCentre;
            switch (ph_.table) {
            case kRandomTable:
                b.pi[k] = range(-131072, 131071);
                b.pq[k] = range(-131072, 131071);
                if (uniform() < 0.05) b.pi[k] = uniform() < 0.5 ? -131072 : 131071;
                break;
            case kDeltaTable:
                b.pi[k] = d == 0 ? 65536 : 0;
                b.pq[k] = 0;
                break;
            case kSincTable: {
                const double w = d == 0 ? 1.0 : std::sin(0.45 * M_PI * d) / (0.45 * M_PI * d);
                const double win = 0.54 + 0.46 * std::cos(M_PI * d / kCentre);
                const double ph = 0.3 * d;
                b.pi[k] = static_cast<int32_t>(std::lround(65536.0 * w * win * std::cos(ph)));
                b.pq[k] = static_cast<int32_t>(std::lround(65536.0 * w * win * std::sin(ph)));
                break;
            }
            }
        }
        b.pi[kCentre] = ph_.table == kRandomTable && uniform() < 0.5 ? b.pi[kCentre] : 65536;
        if (ph_.table != kRandomTable) b.pq[kCentre] = 0;
        return b;
    }

    // Next sample value for the chosen signal shape
    void sample(int thresh_hint, int32_t *i, int32_t *q) {
        ++phase_pos_;
        switch (ph_.signal) {
        case kIsolated: {
            if (spike_wait_ <= 0) {
                spike_wait_ = uniform() < 0.3 ? range(2, 47) : range(49, 120);
                const double mag = range(std::min(32767, thresh_hint + 50), 46000);
                polar(mag, i, q);
            } else {
                --spike_wait_;
                *i = range(-1200, 1200);
                *q = range(-1200, 1200);
            }
            break;
        }
        case kDense: {
            if (phase_pos_ % 2 == 0) {
                polar(range(30000, 46341), i, q);
                if (uniform() < 0.1) {
                    *i = uniform() < 0.5 ? -32768 : 32767;
                    *q = uniform() < 0.5 ? -32768 : 32767;
                }
            } else {
                *i = range(-3000, 3000);
                *q = range(-3000, 3000);
            }
            break;
        }
        case kNoise: {
            std::normal_distribution<double> n(0.0, 9000.0);
            *i = static_cast<int32_t>(sat16(std::lround(n(rng_))));
            *q = static_cast<int32_t>(sat16(std::lround(n(rng_))));
            break;
        }
        case kExtreme: {
            static const int32_t values[] = {-32768, 32767, 0, 1, -1, 32766, -32767, 23170, -23170};
            *i = uniform() < 0.7 ? values[range(0, 8)] : range(-32768, 32767);
            *q = uniform() < 0.7 ? values[range(0, 8)] : range(-32768, 32767);
            break;
        }
        case kPlateau: {
            // equal powers in a row test the tie rule of the local maximum
            if (hold_left_ <= 0) {
                hold_left_ = range(1, 4);
                if (uniform() < 0.5) {
                    polar(range(thresh_hint, 46341), &hold_i_, &hold_q_);
                } else {
                    hold_i_ = range(-2000, 2000);
                    hold_q_ = range(-2000, 2000);
                }
            }
            --hold_left_;
            *i = hold_i_;
            *q = hold_q_;
            if (uniform() < 0.3) {
                // same power, other quadrant
                const int32_t t = *i;
                *i = (*q == -32768) ? 32767 : -*q;
                *q = t;
            }
            break;
        }
        }
    }

  private:
    void polar(double mag, int32_t *i, int32_t *q) {
        const double ang = uniform() * 2.0 * M_PI;
        *i = static_cast<int32_t>(sat16(std::lround(mag * std::cos(ang))));
        *q = static_cast<int32_t>(sat16(std::lround(mag * std::sin(ang))));
    }

    const Phase &ph_;
    std::mt19937 rng_;
    int spike_wait_ = 0;
    int64_t phase_pos_ = 0;
    int hold_left_ = 0;
    int32_t hold_i_ = 0;
    int32_t hold_q_ = 0;
};

// ----------------------------------------------------------------------------
// Port packing
// ----------------------------------------------------------------------------

template <typename Wide>
void drive_bank(Wide &w, const Bank &b) {
    for (int word = 0; word < 54; ++word) w[word] = 0;
    for (int k = 0; k < kLen; ++k) {
        const uint64_t entry = (static_cast<uint64_t>(b.pq[k] & 0x3FFFF) << 18) |
                               static_cast<uint64_t>(b.pi[k] & 0x3FFFF);
        const int pos = 36 * k;
        const unsigned __int128 shifted = static_cast<unsigned __int128>(entry) << (pos % 32);
        for (int part = 0; part < 3 && pos / 32 + part < 54; ++part) {
            w[pos / 32 + part] |= static_cast<uint32_t>(shifted >> (32 * part));
        }
    }
}

template <typename Wide>
void drive_garbage(Wide &w, Stimulus &stim) {
    for (int word = 0; word < 54; ++word) w[word] = stim.bits();
}

int32_t field16(uint32_t data, int pos) {
    return static_cast<int16_t>(static_cast<uint16_t>(data >> pos));
}

// ----------------------------------------------------------------------------
// Phase run
// ----------------------------------------------------------------------------

struct Totals {
    int64_t clocks = 0;
    int64_t advances = 0;
    int64_t outputs = 0;
    int64_t real_outputs = 0;
    int64_t pulses = 0;
    int64_t clips = 0;
    int64_t clears = 0;
    int64_t resets = 0;
    int64_t bank_checks = 0;
    int64_t threshold_checks = 0;
    int64_t mismatches = 0;
};

class Bench {
  public:
    Bench(VerilatedContext *ctx) : ctx_(ctx), top_(new Vhld_cfr_stage(ctx)) {}
    ~Bench() {
        top_->final();
        delete top_;
    }

    int64_t clocks() const { return clocks_; }

    void tick() {
        top_->clk = 1;
        top_->eval();
        ctx_->timeInc(1);
        top_->clk = 0;
        top_->eval();
        ctx_->timeInc(1);
        ++clocks_;
    }

    bool run(const Phase &ph, Totals *tot) {
        Stimulus stim(ph);
        CfrModel model;
        Bank banks[2] = {stim.make_bank(), stim.make_bank()};
        int tag = 0;
        int reset_left = 4;
        int clear_left = 0;
        int64_t model_pulses = 0, model_clips = 0;
        int64_t rtl_pulses = 0, rtl_clips = 0;
        int reported = 0;

        auto fail = [&](const char *what, int64_t got, int64_t want) {
            ++tot->mismatches;
            if (reported++ < 10) {
                std::printf("  MISMATCH %s: %s clock %lld advance %lld got %lld want %lld\n",
                            ph.name.c_str(), what, static_cast<long long>(clocks_),
                            static_cast<long long>(model.count()), static_cast<long long>(got),
                            static_cast<long long>(want));
            }
        };

        for (int c = 0; c < ph.clocks + 4; ++c) {
            if (clocks_ > kWatchdogClocks) {
                std::printf("  WATCHDOG %s\n", ph.name.c_str());
                ++tot->mismatches;
                return false;
            }

            // control
            bool rst = reset_left > 0;
            if (!rst && c > 8 && stim.uniform() < ph.reset_prob) {
                reset_left = stim.range(1, 3);
                rst = true;
                ++tot->resets;
            }
            if (!rst && clear_left == 0 && c > 8 && stim.uniform() < ph.clear_prob) {
                clear_left = stim.range(1, 3);
                ++tot->clears;
            }
            const bool clr = !rst && clear_left > 0;
            const bool adv = stim.uniform() < ph.adv_prob;

            // input sample
            if (stim.uniform() < ph.tag_switch_prob) tag ^= 1;
            const bool real = stim.uniform() >= ph.empty_prob;
            int32_t si = 0, sq = 0;
            stim.sample(banks[tag].thresh, &si, &sq);
            uint32_t data = (static_cast<uint32_t>(sq & 0xFFFF) << 16) | (si & 0xFFFF);
            if (!real) {
                data = ph.empty_garbage ? stim.bits() : 0;
                si = sq = 0;
            }

            // banks: rebuilt only when not in use, garbage while unread
            const uint32_t in_use = rst ? 3u : top_->bank_in_use;
            for (int b = 0; b < 2; ++b) {
                const bool needed = ((in_use >> b) & 1) || (real && tag == b);
                if (!needed && stim.uniform() < ph.rebuild_prob) banks[b] = stim.make_bank();
                const bool garbage = ph.bank_garbage && !needed && !rst;
                if (b == 0) {
                    if (garbage) {
                        drive_garbage(top_->pulse_bank0, stim);
                        top_->thresh_bank0 = stim.bits() & 0x7FFF;
                        top_->null_bank0 = stim.bits() & 1;
                    } else {
                        drive_bank(top_->pulse_bank0, banks[0]);
                        top_->thresh_bank0 = banks[0].thresh;
                        top_->null_bank0 = banks[0].null;
                    }
                } else {
                    if (garbage) {
                        drive_garbage(top_->pulse_bank1, stim);
                        top_->thresh_bank1 = stim.bits() & 0x7FFF;
                        top_->null_bank1 = stim.bits() & 1;
                    } else {
                        drive_bank(top_->pulse_bank1, banks[1]);
                        top_->thresh_bank1 = banks[1].thresh;
                        top_->null_bank1 = banks[1].null;
                    }
                }
            }

            top_->rst_n = rst ? 0 : 1;
            top_->clear = clr ? 1 : 0;
            top_->adv = adv ? 1 : 0;
            top_->in_real = real ? 1 : 0;
            top_->in_bank = tag;
            top_->in_data = data;
            top_->eval();

            // compare
            if (!rst) {
                const Event want = (adv && !clr) ? model.event_due() : kNone;
                if (top_->ev_pulse != (want == kPulse)) fail("ev_pulse", top_->ev_pulse, want);
                if (top_->ev_clip != (want == kClip)) fail("ev_clip", top_->ev_clip, want);
                rtl_pulses += top_->ev_pulse;
                rtl_clips += top_->ev_clip;
                model_pulses += want == kPulse;
                model_clips += want == kClip;

                const Output o = model.output();
                const uint32_t od = top_->out_data;
                ++tot->outputs;
                if (top_->out_real != o.real) fail("out_real", top_->out_real, o.real);
                if (top_->out_bank != o.bank) fail("out_bank", top_->out_bank, o.bank);
                if (field16(od, 0) != o.i) fail("out I", field16(od, 0), o.i);
                if (field16(od, 16) != o.q) fail("out Q", field16(od, 16), o.q);
                if (o.real) ++tot->real_outputs;

                if (ph.check_threshold && o.real) {
                    // isolated peaks on a delta pulse end on the threshold circle
                    const int thresh = banks[o.bank].thresh;
                    const double mag = std::hypot(double(field16(od, 0)), double(field16(od, 16)));
                    ++tot->threshold_checks;
                    if (mag > thresh + 5.0) fail("peak above threshold", std::lround(mag), thresh);
                }

                for (int b = 0; b < 2; ++b) {
                    const bool bit = (top_->bank_in_use >> b) & 1;
                    ++tot->bank_checks;
                    if (model.required(b) && !bit) fail("bank_in_use held", bit, 1);
                    if (!model.allowed(b) && bit) fail("bank_in_use released", bit, 0);
                }
            }

            // model step
            if (rst || clr) {
                model.clear();
            } else if (adv) {
                model.advance(real, tag, si, sq, banks);
                ++tot->advances;
            }

            tick();
            if (reset_left > 0) --reset_left;
            if (clear_left > 0) --clear_left;
        }

        if (rtl_pulses != model_pulses) fail("pulse count", rtl_pulses, model_pulses);
        if (rtl_clips != model_clips) fail("clip count", rtl_clips, model_clips);
        tot->pulses += rtl_pulses;
        tot->clips += rtl_clips;
        tot->clocks += ph.clocks;

        const Ranges &r = model.ranges();
        if (r.xy >= kXyLimit) fail("CORDIC X/Y range", r.xy, kXyLimit - 1);
        if (r.uv >= kUvLimit) fail("CORDIC U/V range", r.uv, kUvLimit - 1);
        if (r.excess >= kExcessLimit) fail("excess range", r.excess, kExcessLimit - 1);

        bool ok = reported == 0;
        std::printf("  %-10s %7d clocks, %7lld pulses (model %lld), %6lld clips (model %lld), "
                    "max |e| %lld: %s\n",
                    ph.name.c_str(), ph.clocks, static_cast<long long>(rtl_pulses),
                    static_cast<long long>(model_pulses), static_cast<long long>(rtl_clips),
                    static_cast<long long>(model_clips), static_cast<long long>(r.excess),
                    ok ? "ok" : "FAIL");
        if (model_pulses < ph.min_pulses || model_clips < ph.min_clips) {
            std::printf("  %s: too few pulses or clips to count as tested (need %d, %d)\n",
                        ph.name.c_str(), ph.min_pulses, ph.min_clips);
            ok = false;
        }
        return ok;
    }

  private:
    VerilatedContext *ctx_;
    Vhld_cfr_stage *top_;
    int64_t clocks_ = 0;
};

// ----------------------------------------------------------------------------
// Model self-checks against the geometry of section 4.1
// ----------------------------------------------------------------------------

// (U, V) must approximate 4*A*x/|x| and the excess must stay inside the
// implementation's widths over a sweep of full-scale and near-threshold
// samples. The arithmetic shifts of small negative values leave -1 rather
// than 0, so the error is bounded in LSB rather than relative to A.
constexpr double kCordicTolerance = 24.0;

bool cordic_sweep(int *checked) {
    Ranges r;
    double worst = 0.0;
    int count = 0;
    const int thresholds[] = {1, 2, 3, 100, 4096, 12345, 23170, 32766, 32767};
    for (int a : thresholds) {
        for (int i = -32768; i <= 32767; i += 257) {
            for (int q = -32768; q <= 32767; q += 251) {
                const double mag = std::hypot(double(i), double(q));
                if (mag * mag <= double(a) * a) continue;
                int64_t ei, eq, u, v;
                excess_of(i, q, a, &ei, &eq, &u, &v, &r);
                const double ru = 4.0 * a * i / mag, rv = 4.0 * a * q / mag;
                worst = std::max(worst, std::hypot(u - ru, v - rv));
                ++count;
            }
        }
        const int corners[][2] = {{-32768, -32768}, {-32768, 32767}, {32767, -32768},
                                  {32767, 32767},   {-32768, 0},     {0, -32768}};
        for (const auto &c : corners) {
            int64_t ei, eq, u, v;
            excess_of(c[0], c[1], a, &ei, &eq, &u, &v, &r);
            ++count;
        }
    }
    *checked = count;
    const bool ok = worst < kCordicTolerance && r.xy < kXyLimit && r.uv < kUvLimit && r.excess < kExcessLimit;
    std::printf("  CORDIC sweep: %d samples, worst |(U,V) - 4Ax/|x|| %.1f (limit %.0f), max |X,Y| "
                "%lld, max |U,V| %lld, max |e| %lld: %s\n",
                count, worst, kCordicTolerance, static_cast<long long>(r.xy), static_cast<long long>(r.uv),
                static_cast<long long>(r.excess), ok ? "ok" : "FAIL");
    return ok;
}

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------

int main(int argc, char **argv) {
    auto ctx = std::make_unique<VerilatedContext>();
    ctx->commandArgs(argc, argv);
    ctx->assertOn(true);
    // count checker failures instead of stopping at the first one
    ctx->errorLimit(100);

    int passed = 0, failed = 0;
    int sweep_count = 0;
    if (cordic_sweep(&sweep_count)) {
        ++passed;
    } else {
        ++failed;
    }

    // name, seed, clocks, signal, table, adv, clear, reset, empty, empty garbage,
    // bank garbage, rebuild, tag switch, thresh min/max, null, zero thresh,
    // threshold check, min pulses, min clips, min clears
    const std::vector<Phase> phases = {
        {"isolated", 11, 60000, kIsolated, kDeltaTable, 1.0, 0.0, 0.0, 0.0, false, false, 0.0,
         0.0, 20000, 26000, 0.0, 0.0, true, 150, 0, 0},
        {"sinc", 12, 60000, kIsolated, kSincTable, 0.8, 0.0, 0.0, 0.02, false, true, 0.0, 0.001,
         16000, 24000, 0.0, 0.0, false, 150, 0, 0},
        {"dense", 13, 60000, kDense, kRandomTable, 1.0, 0.0, 0.0, 0.0, false, false, 0.0, 0.0,
         1000, 8000, 0.0, 0.0, false, 500, 2000, 0},
        {"stalls", 14, 90000, kNoise, kRandomTable, 0.45, 0.0, 0.0, 0.1, true, true, 0.01, 0.01,
         10000, 20000, 0.0, 0.0, false, 200, 10, 0},
        {"clears", 15, 120000, kDense, kSincTable, 0.7, 0.002, 0.0005, 0.05, false, true, 0.02,
         0.02, 3000, 25000, 0.1, 0.05, false, 300, 100, 20},
        {"banks", 16, 120000, kNoise, kRandomTable, 0.9, 0.0005, 0.0, 0.05, false, true, 0.05,
         0.03, 5000, 30000, 0.25, 0.15, false, 300, 10, 5},
        {"extreme", 17, 90000, kExtreme, kRandomTable, 0.85, 0.001, 0.0, 0.05, true, true, 0.02,
         0.01, 1, 32767, 0.1, 0.05, false, 300, 100, 5},
        {"plateau", 18, 90000, kPlateau, kRandomTable, 0.75, 0.001, 0.0, 0.05, false, true, 0.01,
         0.02, 8000, 30000, 0.0, 0.0, false, 300, 0, 5},
    };

    Bench bench(ctx.get());
    Totals tot;
    for (const Phase &ph : phases) {
        const int64_t clears_before = tot.clears;
        bool ok = bench.run(ph, &tot);
        if (tot.clears - clears_before < ph.min_clears) {
            std::printf("  %s: only %lld clears\n", ph.name.c_str(),
                        static_cast<long long>(tot.clears - clears_before));
            ok = false;
        }
        if (ok) {
            ++passed;
        } else {
            ++failed;
        }
    }

    std::printf("  checked: %lld clocks, %lld advances, %lld output beats (%lld real), "
                "%lld pulses, %lld clips, %lld clears, %lld resets, %lld bank_in_use checks, "
                "%lld threshold checks, %lld mismatches\n",
                static_cast<long long>(tot.clocks), static_cast<long long>(tot.advances),
                static_cast<long long>(tot.outputs), static_cast<long long>(tot.real_outputs),
                static_cast<long long>(tot.pulses), static_cast<long long>(tot.clips),
                static_cast<long long>(tot.clears), static_cast<long long>(tot.resets),
                static_cast<long long>(tot.bank_checks),
                static_cast<long long>(tot.threshold_checks),
                static_cast<long long>(tot.mismatches));
    const uint64_t assertion_failures = ctx->errorCount();
    std::printf("  checker assertions: %llu failures\n",
                static_cast<unsigned long long>(assertion_failures));
    if (assertion_failures == 0) {
        ++passed;
    } else {
        ++failed;
    }
#if VM_COVERAGE
    ctx->coveragep()->write();
#endif
    std::printf("cfr: %d passed, %d failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
}
