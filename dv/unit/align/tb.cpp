// ============================================================================
// tb.cpp : alignment unit testbench
// ============================================================================

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhld_align_tb_top.h"
#include "verilated.h"
#include "verilated_cov.h"

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
namespace {

constexpr int kWords = 2048;
constexpr int kSamples = 4096;
constexpr int kLags = 65;
constexpr int kCorrLen = 1024;
constexpr int kAlignLen = 3968;
constexpr int kDataWidth = 39;
constexpr uint64_t kDataMask = (uint64_t{1} << kDataWidth) - 1;
constexpr int kOutNone = 0;
constexpr int kOutAlignment = 6;
constexpr long kWatchdog = 40000;
// The specification, section 6.3, counts from the capture end e, and the
// alignment starts in clock e + 8: decision in e + 5,453, end in e + 13,628.
constexpr long kStartClock = 8;
constexpr long kDecideClock = 5453 - kStartClock;
constexpr long kDoneClock = 13628 - kStartClock;
constexpr int kPaths = 4;
constexpr int kDelayWidth = 11;
constexpr int kModeAdapt = 2;
constexpr int kModeMonitor = 1;

// sequencer state codes of the decision wait and the end wait
constexpr int kStateFinish = 19;
constexpr int kStateDecide = 21;

using i128 = __int128;

struct Iq {
    int64_t re;
    int64_t im;
};

int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

int64_t sat(int64_t value, int64_t low, int64_t high) {
    return std::min(high, std::max(low, value));
}

int bitlen(uint64_t value) {
    int length = 0;
    while (value != 0) {
        ++length;
        value >>= 1;
    }
    return length;
}

// ----------------------------------------------------------------------------
// Reference model of the alignment
// ----------------------------------------------------------------------------

// held loop delay DH and flag HELD of every path
struct Hold {
    bool held[kPaths] = {false, false, false, false};
    int delay[kPaths] = {0, 0, 0, 0};
};

enum class HoldAction { kNone, kAcquire, kKeep, kReacquire };

const char *action_name(HoldAction action) {
    switch (action) {
        case HoldAction::kAcquire: return "acquire";
        case HoldAction::kKeep: return "keep";
        case HoldAction::kReacquire: return "reacquire";
        default: return "none";
    }
}

struct Reference {
    int outcome = kOutNone;
    int peak = 0;
    int corr_limit = 0;
    int f32 = 0;
    int estimate = 0;
    int used = 0;
    HoldAction action = HoldAction::kNone;
    Hold hold;
    int whole = 0;
    int frac = 0;
    int shift = 0;
    int64_t gain_re = 0;
    int64_t gain_im = 0;
    int gain = 0;
    int nmse = 0;
    uint64_t error_energy = 0;
    uint64_t tx_energy = 0;
    std::vector<Iq> error;
};

int fd_tap(int frac, int k) {
    double taps[8];
    double total = 0.0;
    for (int j = 0; j < 8; ++j) {
        const double x = j - 3 - frac / 32.0;
        const double sinc = (x == 0.0) ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
        taps[j] = sinc * (0.54 + 0.46 * std::cos(M_PI * x / 4.0));
        total += taps[j];
    }
    return static_cast<int>(std::lround(32768.0 * taps[k] / total));
}

int log_value(uint64_t x) {
    if (x == 0) return 0;
    const int k = bitlen(x) - 1;
    const int j = (k >= 6) ? static_cast<int>((x >> (k - 6)) & 63) : static_cast<int>((x << (6 - k)) & 63);
    const int table = static_cast<int>(std::lround(256.0 * std::log2(1.0 + j / 64.0)));
    return 256 * k + table;
}

// CORDIC of the crest stage with the start vector (I, Q) and no factor 4
void cordic(int64_t in_i, int64_t in_q, int64_t gain, int64_t *u_out, int64_t *v_out,
            int64_t *x_out) {
    int64_t x = in_i;
    int64_t y = in_q;
    int64_t u = (gain * 39797 + (1 << 15)) >> 16;
    int64_t v = 0;
    bool neg = false;
    if (x < 0) {
        x = -x;
        y = -y;
        neg = true;
    }
    for (int i = 0; i < 16; ++i) {
        const int64_t xs = x >> i, ys = y >> i, us = u >> i, vs = v >> i;
        if (y >= 0) {
            x += ys;
            y -= xs;
            u -= vs;
            v += us;
        } else {
            x -= ys;
            y += xs;
            u += vs;
            v -= us;
        }
    }
    if (neg) {
        u = -u;
        v = -v;
    }
    *u_out = u;
    *v_out = v;
    *x_out = x;
}

// G = min(65535, floor(2^15 * Xm * 39797 * 2^s / (2^16 * Eya)))
int64_t latched_gain(int64_t xm, int s, uint64_t eya) {
    const i128 numerator = (static_cast<i128>(1) << 15) * xm * 39797 * (static_cast<i128>(1) << s);
    const i128 denominator = (static_cast<i128>(1) << 16) * static_cast<i128>(eya);
    // an empty aligned window gives the largest gain
    if (denominator == 0) return 65535;
    return static_cast<int64_t>(std::min<i128>(65535, numerator / denominator));
}

Reference reference(const std::vector<Iq> &u, const std::vector<Iq> &y, int corr_min, int gain_ref,
                    bool gain_latch, int path, const Hold &hold) {
    Reference ref;
    ref.hold = hold;

    // lag search
    std::vector<uint64_t> cm(kLags);
    for (int lag = 0; lag < kLags; ++lag) {
        int64_t re = 0, im = 0;
        for (int n = 0; n < kCorrLen; ++n) {
            re += u[n].re * y[n + lag].re + u[n].im * y[n + lag].im;
            im += u[n].im * y[n + lag].re - u[n].re * y[n + lag].im;
        }
        const int64_t a = floor_shift(re, 16), b = floor_shift(im, 16);
        cm[lag] = static_cast<uint64_t>(a * a + b * b);
    }
    int peak = 0;
    for (int lag = 1; lag < kLags; ++lag) {
        if (cm[lag] > cm[peak]) peak = lag;
    }
    ref.peak = peak;
    uint64_t eu = 0, ey = 0;
    for (int n = 0; n < kCorrLen; ++n) {
        eu += u[n].re * u[n].re + u[n].im * u[n].im;
        ey += y[n + 32].re * y[n + 32].re + y[n + 32].im * y[n + 32].im;
    }
    eu >>= 16;
    ey >>= 16;
    // largest ENG_CORR_MIN that passes the weak-peak check
    for (int bit = 15; bit >= 0; --bit) {
        const i128 trial = ref.corr_limit | (1 << bit);
        if ((static_cast<i128>(cm[peak]) << 32) >= trial * trial * static_cast<i128>(eu) * ey) {
            ref.corr_limit = static_cast<int>(trial);
        }
    }
    const i128 lhs = static_cast<i128>(cm[peak]) << 32;
    const i128 rhs = static_cast<i128>(corr_min) * corr_min * static_cast<i128>(eu) * ey;
    if (peak < 4 || peak > 60 || lhs < rhs) {
        ref.outcome = kOutAlignment;
        return ref;
    }

    // fractional delay
    const int64_t a = static_cast<int64_t>(cm[peak - 1]);
    const int64_t m = static_cast<int64_t>(cm[peak]);
    const int64_t b = static_cast<int64_t>(cm[peak + 1]);
    const int64_t den = 2 * (2 * m - a - b);
    int f32 = 0;
    if (den != 0) {
        const i128 q = (static_cast<i128>(64) * std::llabs(b - a) + den) / (static_cast<i128>(2) * den);
        const int64_t mag = std::min<int64_t>(static_cast<int64_t>(q), 16);
        f32 = static_cast<int>((b > a) ? mag : (b < a) ? -mag : 0);
    }
    ref.f32 = f32;
    ref.estimate = 32 * peak + f32;

    // held delay
    int dl = ref.estimate;
    if (!hold.held[path]) {
        ref.action = HoldAction::kAcquire;
        ref.hold.held[path] = true;
        ref.hold.delay[path] = ref.estimate;
    } else if (std::abs(peak - ((hold.delay[path] + 16) >> 5)) <= 1) {
        ref.action = HoldAction::kKeep;
        dl = hold.delay[path];
    } else {
        ref.action = HoldAction::kReacquire;
        ref.hold.delay[path] = ref.estimate;
    }
    ref.used = dl;
    ref.whole = dl >> 5;
    ref.frac = dl & 31;

    // filter
    std::vector<Iq> ya(kAlignLen);
    for (int n = 0; n < kAlignLen; ++n) {
        int64_t re = 0, im = 0;
        for (int k = 0; k < 8; ++k) {
            const Iq &s = y[n + ref.whole - 3 + k];
            re += fd_tap(ref.frac, k) * s.re;
            im += fd_tap(ref.frac, k) * s.im;
        }
        ya[n].re = sat(floor_shift(re + (1 << 14), 15), -32768, 32767);
        ya[n].im = sat(floor_shift(im + (1 << 14), 15), -32768, 32767);
    }

    // gain
    int64_t cg_re = 0, cg_im = 0;
    uint64_t eya = 0, eu2 = 0;
    for (int n = 0; n < kAlignLen; ++n) {
        cg_re += u[n].re * ya[n].re + u[n].im * ya[n].im;
        cg_im += u[n].im * ya[n].re - u[n].re * ya[n].im;
        eya += ya[n].re * ya[n].re + ya[n].im * ya[n].im;
        eu2 += u[n].re * u[n].re + u[n].im * u[n].im;
    }
    int s = 0;
    auto fits = [](int64_t v) { return v >= -(int64_t{1} << 17) && v < (int64_t{1} << 17); };
    while (!(fits(floor_shift(cg_re, s)) && fits(floor_shift(cg_im, s)))) ++s;
    ref.shift = s;
    const int64_t x_in = floor_shift(cg_re, s), y_in = floor_shift(cg_im, s);
    int64_t gr, gi, xm;
    int64_t gain = gain_ref;
    if (gain_latch) {
        cordic(x_in, y_in, gain_ref, &gr, &gi, &xm);
        gain = latched_gain(xm, s, eya);
    }
    cordic(x_in, y_in, gain, &gr, &gi, &xm);
    ref.gain = static_cast<int>(gain);
    ref.gain_re = gr;
    ref.gain_im = gi;

    // error and NMSE
    ref.error.resize(kAlignLen);
    uint64_t ee = 0;
    for (int n = 0; n < kAlignLen; ++n) {
        const int64_t pre = gr * ya[n].re - gi * ya[n].im;
        const int64_t pim = gr * ya[n].im + gi * ya[n].re;
        ref.error[n].re = floor_shift(pre + (1 << 14), 15) - u[n].re;
        ref.error[n].im = floor_shift(pim + (1 << 14), 15) - u[n].im;
        ee += ref.error[n].re * ref.error[n].re + ref.error[n].im * ref.error[n].im;
    }
    ref.error_energy = ee;
    ref.tx_energy = eu2;
    const int64_t difference = log_value(ee) - log_value(eu2);
    ref.nmse = static_cast<int>(sat(floor_shift(difference * 771, 8), -32768, 32767));
    return ref;
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
struct Case {
    std::string name;
    double delay;
    double gain;
    double phase;
    double distortion;
    double noise;
    bool independent;
    int corr_min;
    int gain_ref;
    bool gain_latch;
    int tones;
    bool junk;
    bool periodic;
    double level = 7000.0;
};

struct Tone {
    double freq;
    double amp;
    double phase;
};

std::complex<double> multitone(const std::vector<Tone> &tones, double t) {
    std::complex<double> sum = 0.0;
    for (const Tone &tone : tones) {
        sum += tone.amp * std::polar(1.0, 2.0 * M_PI * tone.freq * t + tone.phase);
    }
    return sum;
}

int64_t quantize(double v) { return sat(static_cast<int64_t>(std::lround(v)), -32768, 32767); }

void make_signals(const Case &c, std::mt19937_64 &rng, std::vector<Iq> *u, std::vector<Iq> *y) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    std::normal_distribution<double> normal(0.0, 1.0);
    std::vector<Tone> tones(c.tones), other(c.tones);
    for (int i = 0; i < c.tones; ++i) {
        tones[i] = {unit(rng) * 0.4 - 0.2, 0.5 + unit(rng), unit(rng) * 2.0 * M_PI};
        // tones on a 1/16 grid repeat every 16 samples, so cm ties every 16 lags
        if (c.periodic) tones[i].freq = static_cast<int>(rng() % 7) / 16.0 - 3.0 / 16.0;
        other[i] = {unit(rng) * 0.4 - 0.2, 0.5 + unit(rng), unit(rng) * 2.0 * M_PI};
    }
    double power = 0.0;
    for (const Tone &tone : tones) power += tone.amp * tone.amp;
    const double scale = c.level / std::sqrt(power);
    for (Tone &tone : tones) tone.amp *= scale;
    for (Tone &tone : other) tone.amp *= scale;

    const std::complex<double> rot = std::polar(c.gain, c.phase);
    u->resize(kSamples);
    y->resize(kSamples);
    for (int n = 0; n < kSamples; ++n) {
        const std::complex<double> x = multitone(tones, n);
        (*u)[n] = {quantize(x.real()), quantize(x.imag())};
        std::complex<double> d =
            c.independent ? multitone(other, n) : multitone(tones, n - c.delay);
        const double mag2 = std::norm(d) / (c.level * c.level);
        d = rot * d * (1.0 - c.distortion * mag2);
        d += std::complex<double>(normal(rng), normal(rng)) * c.noise;
        // beyond the lag search the ties must not repeat, so a tied lag shows
        if (c.periodic && n >= 1200) d += std::polar(2000.0, 0.77 * n);
        (*y)[n] = {quantize(d.real()), quantize(d.imag())};
    }
}

// ----------------------------------------------------------------------------
// Constant-envelope windows for the slowest path
// ----------------------------------------------------------------------------

// (g * v + 2^14) >>> 15 per component, as the error forms it
Iq rotate(int64_t gr, int64_t gi, const Iq &v) {
    return {floor_shift(gr * v.re - gi * v.im + (1 << 14), 15),
            floor_shift(gr * v.im + gi * v.re + (1 << 14), 15)};
}

// y(n) takes the four corners of level, and u(n) = (g * y(n + lag) + 2^14) >>> 15
// for n in the aligned window, so that a gain of exactly g leaves no error.
// Noise is added to y after u is formed. nudge lowers the real part of one u
// by 1 where both parts of y are positive, which leaves Ee = 1.
void make_corners(int level, int64_t gr, int64_t gi, int lag, double noise, bool nudge,
                  std::mt19937_64 &rng, std::vector<Iq> *u, std::vector<Iq> *y) {
    std::normal_distribution<double> normal(0.0, 1.0);
    auto corner = [&]() -> Iq {
        const uint64_t bits = rng();
        return {(bits & 1) ? level : -level, (bits & 2) ? level : -level};
    };
    y->resize(kSamples);
    u->resize(kSamples);
    for (Iq &v : *y) v = corner();
    for (int n = 0; n < kSamples; ++n) {
        (*u)[n] = (n < kAlignLen) ? rotate(gr, gi, (*y)[n + lag]) : corner();
        (*u)[n].re = sat((*u)[n].re, -32768, 32767);
        (*u)[n].im = sat((*u)[n].im, -32768, 32767);
    }
    if (nudge) {
        // beyond the lag search, so the peak is the same as without it
        for (int n = kCorrLen; n < kAlignLen; ++n) {
            if ((*y)[n + lag].re > 0 && (*y)[n + lag].im > 0) {
                --(*u)[n].re;
                break;
            }
        }
    }
    if (noise > 0.0) {
        for (Iq &v : *y) {
            v.re = quantize(static_cast<double>(v.re) + noise * normal(rng));
            v.im = quantize(static_cast<double>(v.im) + noise * normal(rng));
        }
    }
}

// Finds the lowest y level from min_level, and a real gain gr, for which the
// gain of the window above (latched, or from gain_ref) is exactly (gr, 0).
// With the nudge, cg = (2 * 3968 * A * B - B, B) for corners of u at A and
// of y at B, so Y = 0 and only X and Eya set the gain.
bool exact_corners(int min_level, bool gain_latch, int gain_ref, int *level, int64_t *gain_re) {
    for (int b = min_level; b < 32768; ++b) {
        for (int64_t gr = 32368; gr <= 33168; ++gr) {
            const int64_t a = rotate(gr, 0, {b, b}).re;
            if (a > 32767 || -rotate(gr, 0, {-b, -b}).re != a) continue;
            const int64_t cg_re = 2 * int64_t{kAlignLen} * a * b - b;
            const uint64_t eya = 2 * static_cast<uint64_t>(kAlignLen) * b * b;
            int s = 0;
            while ((cg_re >> s) >= (int64_t{1} << 17)) ++s;
            if ((int64_t{b} >> s) != 0) continue;
            int64_t u_out, v_out, xm;
            int64_t gain = gain_ref;
            if (gain_latch) {
                cordic(cg_re >> s, 0, 0, &u_out, &v_out, &xm);
                gain = latched_gain(xm, s, eya);
            }
            cordic(cg_re >> s, 0, gain, &u_out, &v_out, &xm);
            if (u_out == gr && v_out == 0) {
                *level = b;
                *gain_re = gr;
                return true;
            }
        }
    }
    return false;
}

uint64_t pack(const Iq &s) {
    return (static_cast<uint64_t>(s.re) & 0xFFFF) | ((static_cast<uint64_t>(s.im) & 0xFFFF) << 16);
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
  public:
    Bench(VerilatedContext *context) : dut_(new Vhld_align_tb_top(context)) {}
    ~Bench() { dut_->final(); }

    Vhld_align_tb_top *dut() { return dut_.get(); }

    // inputs settle before the edge, so the checker samples them as driven
    void tick() {
        dut_->eval();
        dut_->clk = 1;
        dut_->eval();
        dut_->clk = 0;
        dut_->eval();
        ++clock_;
    }

    // words[slot][k]
    void load(const std::vector<std::vector<uint64_t>> &words) {
        dut_->load_mode = 1;
        dut_->load_wr = 1;
        dut_->load_en = 0xF;
        for (int k = 0; k < kWords; ++k) {
            dut_->load_addr = k;
            for (int slot = 0; slot < 4; ++slot) set_wdata(slot, words[slot][k]);
            tick();
        }
        dut_->load_en = 0;
        dut_->load_wr = 0;
        dut_->load_mode = 0;
    }

    std::vector<std::vector<uint64_t>> read_back() {
        std::vector<std::vector<uint64_t>> words(4, std::vector<uint64_t>(kWords));
        dut_->load_mode = 1;
        dut_->load_wr = 0;
        // read data follows its address by two clocks
        for (int k = 0; k <= kWords; ++k) {
            dut_->load_en = (k < kWords) ? 0xF : 0;
            dut_->load_addr = (k < kWords) ? k : 0;
            tick();
            if (k >= 1) {
                for (int slot = 0; slot < 4; ++slot) words[slot][k - 1] = rdata(slot);
            }
        }
        dut_->load_en = 0;
        dut_->load_mode = 0;
        return words;
    }

    uint64_t clock() const { return clock_; }

  private:
    void set_wdata(int slot, uint64_t value) {
        for (int bit = 0; bit < kDataWidth; ++bit) {
            const int pos = slot * kDataWidth + bit;
            const uint32_t mask = 1u << (pos % 32);
            if ((value >> bit) & 1) {
                dut_->load_wdata[pos / 32] |= mask;
            } else {
                dut_->load_wdata[pos / 32] &= ~mask;
            }
        }
    }

    uint64_t rdata(int slot) const {
        uint64_t value = 0;
        for (int bit = 0; bit < kDataWidth; ++bit) {
            const int pos = slot * kDataWidth + bit;
            value |= static_cast<uint64_t>((dut_->load_rdata[pos / 32] >> (pos % 32)) & 1) << bit;
        }
        return value;
    }

    std::unique_ptr<Vhld_align_tb_top> dut_;
    uint64_t clock_ = 0;
};

struct Tally {
    long passed = 0;
    long failed = 0;
    void check(bool ok, const std::string &name, const std::string &detail) {
        if (ok) {
            ++passed;
        } else {
            ++failed;
            std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
        }
    }
};

const Case kCases[] = {
    // name, delay, gain, phase, distortion, noise, independent, corr_min, gain_ref, latch, tones,
    // junk, periodic
    {"mid_lag", 20.3, 0.8, 0.7, 0.02, 20.0, false, 0x4000, 0x8000, false, 24, false, false},
    {"short_lag_latch", 5.7, 1.1, -2.1, 0.05, 40.0, false, 0x4000, 0, true, 16, true, false},
    {"long_lag", 58.6, 0.6, 2.9, 0.01, 10.0, false, 0x4000, 0x7123, false, 32, false, false},
    {"integer_lag_latch", 33.0, 0.9, 1.2, 0.03, 30.0, false, 0x4000, 0x9000, true, 12, true, false},
    {"lowest_whole", 3.55, 0.7, -0.4, 0.02, 15.0, false, 0x4000, 0x8000, true, 20, false, false},
    {"highest_whole", 60.45, 1.2, 0.1, 0.02, 15.0, false, 0x4000, 0x8000, false, 20, true, false},
    {"half_sample", 41.5, 0.75, -1.3, 0.04, 25.0, false, 0x4000, 0xFFFF, true, 28, false, false},
    {"negative_real", 12.2, 0.9, 3.1, 0.02, 20.0, false, 0x4000, 0x8000, false, 20, false, false},
    {"edge_low", 1.6, 0.8, 0.3, 0.02, 20.0, false, 0x4000, 0x8000, false, 24, false, false},
    {"edge_high", 63.2, 0.8, 0.3, 0.02, 20.0, false, 0x4000, 0x8000, true, 24, true, false},
    {"weak_noise", 20.0, 0.8, 0.3, 0.0, 20.0, true, 0x4000, 0x8000, false, 24, false, false},
    {"weak_threshold", 25.2, 0.8, 0.3, 0.02, 6000.0, false, 0xF000, 0x8000, false, 24, false, false},
    {"zero_gain_ref", 30.1, 0.8, 0.3, 0.02, 20.0, false, 0x4000, 0, false, 24, false, false},
    {"heavy_distortion", 47.8, 1.0, -2.5, 0.3, 300.0, false, 0x1000, 0x8000, true, 40, true, false},
    {"tie_lowest", 21.0, 0.8, 0.9, 0.02, 0.0, false, 0x4000, 0x8000, false, 5, false, true},
    // near full scale, so the gain takes the most scaling shifts, and latched
    {"loud_latch", 30.4, 1.2, 0.5, 0.0, 5.0, false, 0x4000, 0, true, 24, false, false, 23000.0},
};

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char **argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    Bench bench(context.get());
    Vhld_align_tb_top *dut = bench.dut();
    std::mt19937_64 rng(0x414C4931u);
    Tally tally;

    // reset from random state
    dut->clk = 0;
    dut->rst_n = 0;
    dut->clear = 0;
    dut->start = 0;
    dut->job_abort = 0;
    dut->load_mode = 0;
    dut->load_en = 0;
    dut->load_wr = 0;
    dut->path = 0;
    dut->mode = 0;
    dut->quarantine_clear = 0;
    dut->eval();
    for (int i = 0; i < 4; ++i) bench.tick();
    dut->rst_n = 1;
    bench.tick();
    tally.check(!dut->busy && !dut->done, "align.reset", "busy or done after reset");

    // held delay state of the bench, from the rule alone
    Hold model;
    int modes[kPaths] = {0, 0, 0, 0};

    auto hold_matches = [&](std::string *detail) {
        char text[160];
        for (int p = 0; p < kPaths; ++p) {
            const bool held = (dut->held >> p) & 1;
            const int delay = static_cast<int>((dut->held_delays >> (kDelayWidth * p)) &
                                               ((1u << kDelayWidth) - 1));
            if (held != model.held[p] || delay != model.delay[p]) {
                std::snprintf(text, sizeof text, "path %d HELD %d DH %d, expected HELD %d DH %d",
                              p, held, delay, model.held[p], model.delay[p]);
                *detail = text;
                return false;
            }
        }
        return true;
    };
    auto check_hold = [&](const std::string &name) {
        std::string detail;
        const bool ok = hold_matches(&detail);
        tally.check(ok, name, detail);
        return ok;
    };
    check_hold("align.hold.reset");

    // flag clears
    // flag clears, each seen in its own clock
    auto quarantine_clear = [&](int path) {
        dut->quarantine_clear = 1u << path;
        dut->eval();
        model.held[path] = false;
        check_hold("align.hold.quarantine_clear_clock");
        bench.tick();
        dut->quarantine_clear = 0;
        bench.tick();
    };
    auto set_mode = [&](int path, int mode) {
        uint32_t bus = 0;
        if (mode != modes[path]) model.held[path] = false;
        modes[path] = mode;
        for (int p = 0; p < kPaths; ++p) bus |= static_cast<uint32_t>(modes[p]) << (2 * p);
        dut->mode = bus;
        dut->eval();
        check_hold("align.hold.mode_change_clock");
        bench.tick();
        bench.tick();
    };
    auto engine_reset = [&]() {
        dut->clear = 1;
        dut->eval();
        model = Hold();
        check_hold("align.hold.engine_reset_clock");
        bench.tick();
        dut->clear = 0;
        bench.tick();
    };

    // QUARANTINE_CLEAR of this path in the clock of the held delay decision,
    // or in the clock after it when clear_after_decision is set
    int clear_at_decision = -1;
    bool clear_after_decision = false;
    int decision_clears = 0;
    long decided_at = -1;
    int decisions = 0;

    // clocks after the start at which the sequencer enters its decision and
    // end waits, and the lengths of the data-dependent steps
    struct Timing {
        long decide_wait = -1;
        long finish_wait = -1;
        long gain_clocks = -1;
        long log_clocks = -1;
        // the flag holds from the error pass to the next gain pass
        bool late = false;
    };
    Timing timing;

    // runs one job, returns false on a time-out
    auto run_job = [&](const Case &c, long *clocks, int abort_at) {
        dut->corr_min = c.corr_min;
        dut->gain_ref = c.gain_ref;
        dut->gain_latch = c.gain_latch;
        dut->start = 1;
        bench.tick();
        dut->start = 0;
        long count = 1;
        long accesses_idle = 0;
        decision_clears = 0;
        decided_at = -1;
        decisions = 0;
        timing = Timing();
        long gain_begin = -1;
        long log_begin = -1;
        bool decided_last = false;
        while (!dut->done) {
            if (dut->decision) {
                decided_at = count;
                ++decisions;
            }
            if (dut->seq_state == kStateDecide && timing.decide_wait < 0) {
                timing.decide_wait = count;
            }
            if (dut->seq_state == kStateFinish && timing.finish_wait < 0) {
                timing.finish_wait = count;
            }
            if (dut->gain_start) gain_begin = count;
            if (dut->gain_done && gain_begin >= 0) timing.gain_clocks = count - gain_begin;
            if (dut->log_start) log_begin = count;
            if ((dut->log_error_done || dut->log_tx_done) && log_begin >= 0) {
                timing.log_clocks = count - log_begin;
            }
            const bool due = clear_after_decision ? decided_last : dut->decision;
            const bool pulse = (clear_at_decision >= 0) && due;
            decided_last = dut->decision;
            if (pulse) {
                dut->quarantine_clear = 1u << clear_at_decision;
                dut->eval();
                ++decision_clears;
            }
            if (abort_at >= 0 && count == abort_at) {
                dut->job_abort = 1;
                bench.tick();
                dut->job_abort = 0;
                // no access and no done may follow an abort
                for (int i = 0; i < 50; ++i) {
                    bench.tick();
                    if (dut->busy || dut->done || dut->access_en) ++accesses_idle;
                }
                *clocks = count;
                return accesses_idle == 0;
            }
            if (!dut->busy) ++accesses_idle;
            bench.tick();
            dut->quarantine_clear = 0;
            ++count;
            if (count > kWatchdog) return false;
        }
        timing.late = dut->write_late;
        *clocks = count;
        return accesses_idle == 0;
    };

    long shortest = kWatchdog;
    long longest = 0;
    long latest_finish = -1;
    long latest_decide = -1;
    std::string latest_case;
    int index = 0;
    bool stop = false;
    auto run_case = [&](const Case &c, const std::vector<Iq> &u, const std::vector<Iq> &y,
                        int path) {
        const Reference ref =
            reference(u, y, c.corr_min, c.gain_ref, c.gain_latch, path, model);
        dut->path = path;

        std::vector<std::vector<uint64_t>> words(4, std::vector<uint64_t>(kWords));
        for (int k = 0; k < kWords; ++k) {
            for (int lane = 0; lane < 2; ++lane) {
                const uint64_t junk_tx = c.junk ? (rng() & 0x7F) << 32 : 0;
                const uint64_t junk_obs = c.junk ? (rng() & 0x7F) << 32 : 0;
                words[lane][k] = pack(u[2 * k + lane]) | junk_tx;
                words[2 + lane][k] = pack(y[2 * k + lane]) | junk_obs;
            }
        }
        bench.load(words);

        // one aborted run ahead of every third case
        if (index % 3 == 1) {
            long clocks = 0;
            const int abort_at = 500 + static_cast<int>(rng() % 12000);
            const bool clean = run_job(c, &clocks, abort_at);
            tally.check(clean, std::string("align.") + c.name + ".abort",
                        "busy, done or access after abort at " + std::to_string(abort_at));
            // an abort in the error pass leaves part of the window overwritten
            bench.load(words);
        }

        long clocks = 0;
        const bool finished = run_job(c, &clocks, -1);
        tally.check(finished, std::string("align.") + c.name + ".finish",
                    "time-out or access while idle");
        if (!finished) {
            stop = true;
            return ref;
        }
        shortest = std::min(shortest, clocks);
        longest = std::max(longest, clocks);

        const std::string name = std::string("align.") + c.name;
        char detail[200];
        std::snprintf(detail, sizeof detail, "result %d expected %d (peak %d)", dut->result,
                      ref.outcome, ref.peak);
        tally.check(dut->result == ref.outcome, name + ".result", detail);

        // fixed end and decision clocks, whatever the data and outcome
        std::snprintf(detail, sizeof detail, "done %ld clocks after the start, expected %ld",
                      clocks, kDoneClock);
        tally.check(clocks == kDoneClock, name + ".end_clock", detail);
        const int expected_decisions = (ref.outcome == kOutNone) ? 1 : 0;
        std::snprintf(detail, sizeof detail,
                      "%d decisions, last %ld clocks after the start, expected %d at %ld",
                      decisions, decided_at, expected_decisions, kDecideClock);
        tally.check(decisions == expected_decisions &&
                        (expected_decisions == 0 || decided_at == kDecideClock),
                    name + ".decision_clock", detail);

        const auto after = bench.read_back();
        long bad_tx = 0, bad_error = 0, bad_obs = 0;
        int first_bad = -1;
        for (int k = 0; k < kWords; ++k) {
            for (int lane = 0; lane < 2; ++lane) {
                const int n = 2 * k + lane;
                if (after[lane][k] != words[lane][k]) ++bad_tx;
                uint64_t expect = words[2 + lane][k];
                if (ref.outcome == kOutNone && n < kAlignLen) {
                    expect = (static_cast<uint64_t>(ref.error[n].re) & 0x3FFFF) |
                             ((static_cast<uint64_t>(ref.error[n].im) & 0x3FFFF) << 18);
                    if (after[2 + lane][k] != expect) {
                        ++bad_error;
                        if (first_bad < 0) first_bad = n;
                    }
                } else if (after[2 + lane][k] != (expect & kDataMask)) {
                    ++bad_obs;
                }
            }
        }
        tally.check(bad_tx == 0, name + ".tx_kept", std::to_string(bad_tx) + " words changed");
        tally.check(bad_obs == 0, name + ".obs_kept", std::to_string(bad_obs) + " words changed");
        if (ref.outcome == kOutNone) {
            std::snprintf(detail, sizeof detail, "%ld of %d errors differ, first n = %d",
                          bad_error, kAlignLen, first_bad);
            tally.check(bad_error == 0, name + ".error", detail);
            std::snprintf(detail, sizeof detail, "gain_out %d expected %d", dut->gain_out,
                          ref.gain);
            tally.check(dut->gain_out == ref.gain, name + ".gain_out", detail);
            const int nmse = static_cast<int16_t>(dut->nmse);
            std::snprintf(detail, sizeof detail, "nmse %d expected %d", nmse, ref.nmse);
            tally.check(nmse == ref.nmse, name + ".nmse", detail);
        }
        model = ref.hold;
        if (clear_after_decision && clear_at_decision == path) model.held[path] = false;
        check_hold(name + ".hold");
        std::printf(
            "align: %-24s path %d peak %2d f32 %3d %-9s delay %2d+%2d/32 s %2d g (%6ld, %6ld) "
            "G %5d nmse %6.2f dB result %d, %ld clocks\n",
            c.name.c_str(), path, ref.peak, ref.f32, action_name(ref.action), ref.whole, ref.frac,
            ref.shift, static_cast<long>(ref.gain_re), static_cast<long>(ref.gain_im), ref.gain,
            ref.nmse / 256.0, ref.outcome, clocks);
        if (ref.outcome == kOutNone) {
            std::snprintf(detail, sizeof detail,
                          "decision wait %ld, end wait %ld, gain %ld clocks, log %ld clocks",
                          timing.decide_wait, timing.finish_wait, timing.gain_clocks,
                          timing.log_clocks);
            tally.check(timing.decide_wait > 0 && timing.finish_wait > 0 &&
                            timing.gain_clocks > 0 && timing.log_clocks > 0,
                        name + ".probes", detail);
            std::printf(
                "align: %-24s gain %3ld clocks, late write-back %d, log %2ld clocks, decision "
                "wait from %4ld, end wait from %5ld\n",
                c.name.c_str(), timing.gain_clocks, timing.late ? 1 : 0, timing.log_clocks,
                timing.decide_wait, timing.finish_wait);
            if (timing.finish_wait > latest_finish) {
                latest_finish = timing.finish_wait;
                latest_case = c.name;
            }
            latest_decide = std::max(latest_decide, timing.decide_wait);
        }

        tally.check(!context->gotError(), name + ".assertions", "a bound assertion fired");
        if (context->gotError()) stop = true;
        ++index;
        return ref;
    };

    // fixed cases
    for (const Case &c : kCases) {
        std::vector<Iq> u, y;
        make_signals(c, rng, &u, &y);
        run_case(c, u, y, index % kPaths);
        if (stop) break;
    }

    // held delay, directed
    // old_delay, when given, is a held delay the capture falls inside of, so an
    // acquisition shows that its flag was cleared
    auto run_delay = [&](const std::string &name, double delay, int path, HoldAction action,
                         int old_delay) {
        Case c = kCases[0];
        c.name = name;
        c.delay = delay;
        std::vector<Iq> u, y;
        make_signals(c, rng, &u, &y);
        const Reference ref = run_case(c, u, y, path);

        // the stimulus must give the step the case is named for
        char detail[160];
        std::snprintf(detail, sizeof detail, "reference gives %s, peak %d, estimate %d",
                      action_name(ref.action), ref.peak, ref.estimate);
        bool exercised = (ref.outcome == kOutNone) && (ref.action == action);
        if (action == HoldAction::kKeep) exercised = exercised && (ref.estimate != ref.used);
        if (old_delay >= 0) {
            exercised = exercised && (std::abs(ref.peak - ((old_delay + 16) >> 5)) <= 1) &&
                        (ref.estimate != old_delay);
        }
        tally.check(exercised, "align." + name + ".stimulus", detail);
        return ref;
    };
    constexpr int kNoWindow = -1;

    if (!stop) {
        const int path = 2;
        const int other = 1;
        quarantine_clear(path);
        quarantine_clear(other);
        check_hold("align.hold.start");
        // peak at a given distance from the held lag
        auto run_offset = [&](const std::string &name, double delay, HoldAction action,
                              int offset) {
            const int held_lag = (model.delay[path] + 16) >> 5;
            const Reference ref = run_delay(name, delay, path, action, kNoWindow);
            tally.check(ref.peak - held_lag == offset, "align." + name + ".offset",
                        "peak " + std::to_string(ref.peak) + " held lag " +
                            std::to_string(held_lag));
        };
        run_delay("hold_acquire", 20.3, path, HoldAction::kAcquire, kNoWindow);
        run_offset("hold_keep_above", 21.2, HoldAction::kKeep, 1);
        run_offset("hold_keep_below", 19.4, HoldAction::kKeep, -1);
        run_offset("hold_reacquire", 24.6, HoldAction::kReacquire, 5);
        run_offset("hold_keep_after", 25.7, HoldAction::kKeep, 1);
        run_offset("hold_reacquire_above", 27.1, HoldAction::kReacquire, 2);
        run_offset("hold_reacquire_below", 24.9, HoldAction::kReacquire, -2);
        run_delay("hold_other_path", 40.2, other, HoldAction::kAcquire, kNoWindow);

        // QUARANTINE_CLEAR of one path leaves the other held
        int old_delay = model.delay[path];
        quarantine_clear(path);
        check_hold("align.hold.quarantine_clear");
        run_delay("hold_after_quarantine", 25.4, path, HoldAction::kAcquire, old_delay);
        run_delay("hold_other_kept", 40.9, other, HoldAction::kKeep, kNoWindow);

        // a change of the effective mode clears, the same mode does not
        old_delay = model.delay[path];
        set_mode(path, kModeAdapt);
        check_hold("align.hold.mode_change");
        run_delay("hold_after_mode", 24.7, path, HoldAction::kAcquire, old_delay);
        set_mode(path, kModeAdapt);
        run_delay("hold_same_mode", 25.3, path, HoldAction::kKeep, kNoWindow);
        old_delay = model.delay[path];
        set_mode(path, kModeMonitor);
        run_delay("hold_after_mode_back", 25.5, path, HoldAction::kAcquire, old_delay);
        old_delay = model.delay[other];
        set_mode(other, kModeMonitor);
        check_hold("align.hold.mode_other");
        run_delay("hold_after_mode_other", 40.6, other, HoldAction::kAcquire, old_delay);

        // a clear in the clock of the decision is seen by that capture
        old_delay = model.delay[path];
        model.held[path] = false;
        clear_at_decision = path;
        run_delay("hold_clear_at_decision", 25.8, path, HoldAction::kAcquire, old_delay);
        clear_at_decision = -1;
        tally.check(decision_clears == 1, "align.hold_clear_at_decision.pulse",
                    std::to_string(decision_clears) + " clears at the decision");

        // a clear in the write clock acts after the capture's write, so DH
        // takes its value and HELD ends 0
        run_delay("hold_before_write_clear", 25.1, path, HoldAction::kKeep, kNoWindow);
        {
            Case c = kCases[0];
            c.name = "hold_clear_at_write";
            c.delay = 28.6;
            std::vector<Iq> u, y;
            make_signals(c, rng, &u, &y);
            const Hold before = model;
            clear_at_decision = path;
            clear_after_decision = true;
            const Reference ref = run_case(c, u, y, path);
            clear_at_decision = -1;
            clear_after_decision = false;
            tally.check(ref.outcome == kOutNone && ref.action == HoldAction::kReacquire &&
                            ref.hold.delay[path] != before.delay[path],
                        "align.hold_clear_at_write.stimulus",
                        std::string("reference gives ") + action_name(ref.action));
            tally.check(decision_clears == 1, "align.hold_clear_at_write.pulse",
                        std::to_string(decision_clears) + " clears in the write clock");
            check_hold("align.hold_clear_at_write.after");
            run_delay("hold_after_write_clear", 28.4, path, HoldAction::kAcquire,
                      model.delay[path]);
        }

        // engine reset clears every flag and delay
        old_delay = model.delay[other];
        engine_reset();
        check_hold("align.hold.engine_reset");
        run_delay("hold_after_reset", 41.1, other, HoldAction::kAcquire, old_delay);

        // so does rst_n
        run_delay("hold_before_rst", 24.3, path, HoldAction::kAcquire, kNoWindow);
        run_delay("hold_keep_before_rst", 24.9, path, HoldAction::kKeep, kNoWindow);
        old_delay = model.delay[path];
        dut->rst_n = 0;
        for (int i = 0; i < 4; ++i) bench.tick();
        dut->rst_n = 1;
        bench.tick();
        model = Hold();
        check_hold("align.hold.rst_n");
        run_delay("hold_after_rst", 24.6, path, HoldAction::kAcquire, old_delay);
    }

    // weak-peak limit met exactly and missed by one
    for (int trial = 0; trial < 3 && !stop; ++trial) {
        Case c = kCases[0];
        c.delay = 10.0 + 17.3 * trial;
        c.noise = 2000.0 + 3000.0 * trial;
        std::vector<Iq> u, y;
        make_signals(c, rng, &u, &y);
        const int path = static_cast<int>(rng() % kPaths);
        const int limit = reference(u, y, 0, c.gain_ref, c.gain_latch, path, model).corr_limit;
        c.corr_min = limit;
        c.name = "limit_pass_" + std::to_string(trial);
        run_case(c, u, y, path);
        c.corr_min = limit + 1;
        c.name = "limit_fail_" + std::to_string(trial);
        if (!stop) run_case(c, u, y, path);
    }

    // random cases across the lag window
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (int trial = 0; trial < 16 && !stop; ++trial) {
        Case c = kCases[0];
        c.name = "random_" + std::to_string(trial);
        c.delay = 3.55 + unit(rng) * 56.9;
        c.gain = 0.3 + unit(rng);
        c.phase = (unit(rng) - 0.5) * 2.0 * M_PI;
        c.distortion = unit(rng) * 0.1;
        c.noise = unit(rng) * 200.0;
        c.corr_min = static_cast<int>(rng() % 0x6000);
        c.gain_ref = static_cast<int>(rng() % 0x10000);
        c.gain_latch = (rng() & 1) != 0;
        c.tones = 4 + static_cast<int>(rng() % 40);
        c.junk = (rng() & 1) != 0;
        std::vector<Iq> u, y;
        make_signals(c, rng, &u, &y);
        run_case(c, u, y, static_cast<int>(rng() % kPaths));
    }

    // slowest alignment path: most gain scaling shifts, latched gain, late
    // error write-back and the longest log, each alone and all in one capture
    if (!stop) {
        const int path = 0;
        auto slow_case = [&](const std::string &name, bool gain_latch, int gain_ref) {
            Case c = kCases[0];
            c.name = name;
            c.corr_min = 0x4000;
            c.gain_latch = gain_latch;
            c.gain_ref = gain_ref;
            c.junk = false;
            return c;
        };
        auto run_slow = [&](const Case &c, const std::vector<Iq> &u, const std::vector<Iq> &y) {
            // acquisition, so the capture uses its own integer estimate
            quarantine_clear(path);
            return run_case(c, u, y, path);
        };
        char detail[200];

        // full-scale corners give |cg| above 2^42, so s = 26
        {
            const Case c = slow_case("slow_gain_shift", true, 0);
            std::vector<Iq> u, y;
            make_corners(31000, 32768, 0, 22, 200.0, false, rng, &u, &y);
            const Reference ref = run_slow(c, u, y);
            std::snprintf(detail, sizeof detail, "reference gives outcome %d, s %d", ref.outcome,
                          ref.shift);
            tally.check(ref.outcome == kOutNone && ref.shift == 26,
                        "align.slow_gain_shift.stimulus", detail);
        }

        // an odd whole delay puts the first error on the lane being read
        if (!stop) {
            const Case c = slow_case("slow_write_late", false, 0x8000);
            std::vector<Iq> u, y;
            make_corners(9000, 30000, 9000, 31, 100.0, false, rng, &u, &y);
            const Reference ref = run_slow(c, u, y);
            std::snprintf(detail, sizeof detail, "reference gives outcome %d, Li %d, late %d",
                          ref.outcome, ref.whole, timing.late ? 1 : 0);
            tally.check(ref.outcome == kOutNone && ref.whole == 31 && timing.late,
                        "align.slow_write_late.stimulus", detail);
        }

        // Ee = 1 takes 47 normalization shifts
        if (!stop) {
            const Case c = slow_case("slow_log", false, 32768);
            int level = 0;
            int64_t gr = 0;
            const bool found = exact_corners(8000, c.gain_latch, c.gain_ref, &level, &gr);
            tally.check(found, "align.slow_log.search", "no exact window from level 8000");
            std::vector<Iq> u, y;
            make_corners(level, gr, 0, 22, 0.0, true, rng, &u, &y);
            const Reference ref = run_slow(c, u, y);
            std::snprintf(detail, sizeof detail, "reference gives outcome %d, Ee %llu (level %d)",
                          ref.outcome, static_cast<unsigned long long>(ref.error_energy), level);
            tally.check(ref.outcome == kOutNone && ref.error_energy == 1,
                        "align.slow_log.stimulus", detail);
        }

        // All four in one capture. The latched gain must map every ya exactly
        // onto u at a level of 23,541 or more, where s is 26.
        if (!stop) {
            const Case c = slow_case("slow_all", true, 0);
            int level = 0;
            int64_t gr = 0;
            const bool found = exact_corners(23541, c.gain_latch, c.gain_ref, &level, &gr);
            tally.check(found, "align.slow_all.search", "no exact window from level 23541");
            std::vector<Iq> u, y;
            make_corners(level, gr, 0, 37, 0.0, true, rng, &u, &y);
            const Reference ref = run_slow(c, u, y);
            std::snprintf(detail, sizeof detail,
                          "reference gives outcome %d, s %d, Li %d, Ee %llu, late %d (level %d, "
                          "gr %ld)",
                          ref.outcome, ref.shift, ref.whole,
                          static_cast<unsigned long long>(ref.error_energy), timing.late ? 1 : 0,
                          level, static_cast<long>(gr));
            tally.check(ref.outcome == kOutNone && ref.shift == 26 && ref.whole == 37 &&
                            ref.error_energy == 1 && timing.late,
                        "align.slow_all.stimulus", detail);
        }
    }

    // clear in the middle of a job
    {
        const Case &c = kCases[0];
        long clocks = 0;
        dut->corr_min = c.corr_min;
        dut->start = 1;
        bench.tick();
        dut->start = 0;
        for (int i = 0; i < 3000; ++i) bench.tick();
        dut->clear = 1;
        bench.tick();
        dut->clear = 0;
        long stray = 0;
        for (int i = 0; i < 50; ++i) {
            bench.tick();
            if (dut->busy || dut->done || dut->access_en) ++stray;
        }
        tally.check(stray == 0, "align.clear", "activity after clear");
        (void)clocks;
        model = Hold();
        check_hold("align.clear.hold");
    }

#if VM_COVERAGE
    context->coveragep()->write();
#endif
    std::printf("align: alignment %ld to %ld clocks after the start\n", shortest, longest);
    std::printf("align: latest end wait from clock %ld (%s), %ld clocks before the end clock\n",
                latest_finish, latest_case.c_str(), kDoneClock - 1 - latest_finish);
    std::printf("align: latest decision wait from clock %ld, %ld clocks before the decision\n",
                latest_decide, kDecideClock - latest_decide);
    std::printf("align: %ld passed, %ld failed\n", tally.passed, tally.failed);
    return tally.failed == 0 ? 0 : 1;
}
