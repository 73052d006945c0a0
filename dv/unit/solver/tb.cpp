// ============================================================================
// tb.cpp : solver and LUT conversion unit testbench
// ============================================================================

#include <boost/multiprecision/cpp_int.hpp>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhld_eng_solver.h"
#include "verilated.h"
#include "verilated_cov.h"

#ifndef TB_NAME
#define TB_NAME "solver"
#endif

using Big = boost::multiprecision::cpp_int;
using Cplx = std::complex<long double>;

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
static const int kMaxBasis = 32;
static const int kTerms = 8;
static const int kBins = 64;
static const int kOutSolver = 7;
static const int kOutConversion = 8;
static const uint64_t kCaseClocks = 400000;

// ----------------------------------------------------------------------------
// Exact arithmetic of the specification
// ----------------------------------------------------------------------------

// v >> k, a negative k shifting left
static Big shr(const Big& v, long k) {
    if (k <= 0) return v << int(-k);
    Big divisor = Big(1) << int(k);
    Big q = v / divisor;
    if (v < 0 && q * divisor != v) q -= 1;
    return q;
}

static Big babs(const Big& v) { return v < 0 ? Big(-v) : v; }

static Big isqrt_big(const Big& v) {
    if (v <= 0) return 0;
    Big x = Big(1) << int((msb(v) / 2) + 1);
    while (true) {
        Big y = (x + v / x) / 2;
        if (y >= x) break;
        x = y;
    }
    while (x * x > v) x -= 1;
    while ((x + 1) * (x + 1) <= v) x += 1;
    return x;
}

static int64_t rpow(int bin, int power) {
    // round(32768 * ((bin + 0.5) / 64)^power) = round(odd^p * 2^15 / 2^(7p))
    Big num = Big(2 * bin + 1);
    Big odd_pow = 1;
    for (int p = 0; p < power; p++) odd_pow *= num;
    Big scaled = odd_pow << 15;
    int sh = 7 * power;
    Big rounded = shr(scaled + (sh > 0 ? (Big(1) << (sh - 1)) : Big(0)), sh);
    return rounded.convert_to<int64_t>();
}

struct BigC {
    Big re = 0;
    Big im = 0;
};

// one normal-equation entry as block floating point
struct NeEntry {
    int32_t re = 0;
    int32_t im = 0;
    int exp = 0;
    BigC exact() const {
        BigC c;
        c.re = Big(re) << exp;
        c.im = Big(im) << exp;
        return c;
    }
};

static NeEntry to_bfp(const Big& re, const Big& im) {
    NeEntry e;
    int s = 0;
    const Big lo = -(Big(1) << 31), hi = Big(1) << 31;
    while (true) {
        Big r = shr(re, s), i = shr(im, s);
        if (r >= lo && r < hi && i >= lo && i < hi) {
            e.re = r.convert_to<int32_t>();
            e.im = i.convert_to<int32_t>();
            e.exp = s;
            return e;
        }
        s++;
    }
}

struct Job {
    int mode = 0;
    int num_basis = 0;
    int basis_term[kMaxBasis] = {};
    int basis_power[kMaxBasis] = {};
    int term_sig[kTerms] = {};
    int term_env[kTerms] = {};
    int lambda = 0;
    int highest_bin = 63;
    int32_t vec_re[kMaxBasis] = {};
    int32_t vec_im[kMaxBasis] = {};
    std::vector<NeEntry> ne;  // A upper triangle row by row, then B
};

struct Expect {
    int result = 0;
    int hr = 0;
    bool solved = false;  // a vector was produced by a solve
    int32_t cn_re[kMaxBasis] = {};
    int32_t cn_im[kMaxBasis] = {};
    int32_t lut_i[kTerms][kBins] = {};
    int32_t lut_q[kTerms][kBins] = {};
    int term_word[kTerms] = {};
    bool loaded = false;
};

// largest |w| and |x| component of the last reference solve, for coverage
static Big g_peak_w = 0;
static Big g_peak_x = 0;
// the last reference solve ended on a Bt outside [-2^38, 2^38)
static bool g_bt_fault = false;

static int entry_index(int n, int r, int c) { return r * n - r * (r - 1) / 2 + (c - r); }

// ----------------------------------------------------------------------------
// Reference model of the solver and conversion, written from the
// specification with exact integers
// ----------------------------------------------------------------------------
static bool reference_solve(const Job& job, int n, int32_t* cn_re, int32_t* cn_im) {
    std::vector<long> e(n);
    std::vector<std::vector<BigC>> at(n, std::vector<BigC>(n));
    std::vector<BigC> bt(n);
    int na = n * (n + 1) / 2;
    const Big two30 = Big(1) << 30;

    // equilibration
    for (int i = 0; i < n; i++) {
        BigC a = job.ne[entry_index(n, i, i)].exact();
        if (a.re <= 0) return false;
        long ei = -64;
        while (shr(a.re, 2 * ei) >= two30) ei++;
        e[i] = ei;
    }
    long eb = 0;
    while (true) {
        bool ok = true;
        for (int i = 0; i < n && ok; i++) {
            BigC b = job.ne[na + i].exact();
            if (shr(babs(shr(b.re, e[i])), eb) >= two30) ok = false;
            if (shr(babs(shr(b.im, e[i])), eb) >= two30) ok = false;
        }
        if (ok) break;
        eb++;
    }
    for (int i = 0; i < n; i++) {
        for (int j = i; j < n; j++) {
            BigC a = job.ne[entry_index(n, i, j)].exact();
            at[i][j].re = shr(a.re, e[i] + e[j]);
            at[i][j].im = shr(a.im, e[i] + e[j]);
        }
        at[i][i].re += Big(job.lambda) << 14;
        BigC b = job.ne[na + i].exact();
        // regularization centred on the applied vector c at scale 2^16
        long k = eb + 2 - e[i];
        bt[i].re = shr(shr(b.re, e[i]), eb) + shr(Big(job.lambda) * Big(job.vec_re[i]), k);
        bt[i].im = shr(shr(b.im, e[i]), eb) + shr(Big(job.lambda) * Big(job.vec_im[i]), k);
        const Big bt_limit = Big(1) << 38;
        for (const Big& v : {bt[i].re, bt[i].im}) {
            if (v < -bt_limit || v >= bt_limit) {
                g_bt_fault = true;
                return false;
            }
        }
    }

    // Cholesky, every real product shifted as it is formed
    std::vector<std::vector<BigC>> l(n, std::vector<BigC>(n));
    std::vector<Big> inv(n);
    for (int j = 0; j < n; j++) {
        Big d = at[j][j].re;
        for (int k = 0; k < j; k++) {
            d -= shr(l[j][k].re * l[j][k].re, 30) + shr(l[j][k].im * l[j][k].im, 30);
        }
        if (d <= 0) return false;
        Big root = isqrt_big(d << 30);
        inv[j] = (Big(1) << 60) / root;
        for (int i = j + 1; i < n; i++) {
            Big sr = 0, si = 0;
            for (int k = 0; k < j; k++) {
                const BigC& a = l[i][k];
                const BigC& c = l[j][k];
                sr += shr(a.re * c.re, 30) + shr(a.im * c.im, 30);
                si += shr(a.im * c.re, 30) - shr(a.re * c.im, 30);
            }
            Big nr = at[j][i].re - sr;
            Big ni = -at[j][i].im - si;
            l[i][j].re = shr(nr * inv[j], 30);
            l[i][j].im = shr(ni * inv[j], 30);
        }
    }

    // substitution
    const Big limit = Big(1) << 38;
    std::vector<BigC> w(n), x(n);
    for (int i = 0; i < n; i++) {
        Big sr = 0, si = 0;
        for (int k = 0; k < i; k++) {
            const BigC& a = l[i][k];
            sr += shr(a.re * w[k].re, 30) - shr(a.im * w[k].im, 30);
            si += shr(a.re * w[k].im, 30) + shr(a.im * w[k].re, 30);
        }
        w[i].re = shr((bt[i].re - sr) * inv[i], 30);
        w[i].im = shr((bt[i].im - si) * inv[i], 30);
        g_peak_w = std::max(g_peak_w, std::max(babs(w[i].re), babs(w[i].im)));
        if (babs(w[i].re) >= limit || babs(w[i].im) >= limit) return false;
    }
    for (int i = n - 1; i >= 0; i--) {
        Big sr = 0, si = 0;
        for (int k = i + 1; k < n; k++) {
            const BigC& a = l[k][i];
            sr += shr(a.re * x[k].re, 30) + shr(a.im * x[k].im, 30);
            si += shr(a.re * x[k].im, 30) - shr(a.im * x[k].re, 30);
        }
        x[i].re = shr((w[i].re - sr) * inv[i], 30);
        x[i].im = shr((w[i].im - si) * inv[i], 30);
        g_peak_x = std::max(g_peak_x, std::max(babs(x[i].re), babs(x[i].im)));
        if (babs(x[i].re) >= limit || babs(x[i].im) >= limit) return false;
    }

    // new vector
    for (int i = 0; i < n; i++) {
        long r = eb - e[i] - 14;
        Big vr, vi;
        if (r >= 0) {
            vr = x[i].re << int(r);
            vi = x[i].im << int(r);
        } else {
            Big half = Big(1) << int(-r - 1);
            vr = shr(x[i].re + half, -r);
            vi = shr(x[i].im + half, -r);
        }
        const Big lo = -(Big(1) << 23), hi = Big(1) << 23;
        if (vr < lo || vr >= hi || vi < lo || vi >= hi) return false;
        cn_re[i] = vr.convert_to<int32_t>();
        cn_im[i] = vi.convert_to<int32_t>();
    }
    return true;
}

static Expect reference_job(const Job& job) {
    Expect ex;
    int n = std::min(job.num_basis, kMaxBasis);
    ex.hr = job.mode ? 63 : std::min(63, job.highest_bin + (job.highest_bin >> 2));
    g_peak_w = 0;
    g_peak_x = 0;
    g_bt_fault = false;
    int32_t cn_re[kMaxBasis] = {}, cn_im[kMaxBasis] = {};
    if (job.mode) {
        for (int j = 0; j < n; j++) {
            cn_re[j] = job.vec_re[j];
            cn_im[j] = job.vec_im[j];
        }
    } else if (n > 0) {
        if (!reference_solve(job, n, cn_re, cn_im)) {
            ex.result = kOutSolver;
            return ex;
        }
        ex.solved = true;
        for (int j = 0; j < n; j++) {
            ex.cn_re[j] = cn_re[j];
            ex.cn_im[j] = cn_im[j];
        }
    }

    // conversion
    for (int t = 0; t < kTerms; t++) {
        bool used = false;
        for (int i = 0; i < kBins; i++) {
            int64_t sr = 0, si = 0;
            for (int j = 0; j < n; j++) {
                if (job.basis_term[j] != t) continue;
                used = true;
                int64_t r = rpow(std::min(i, ex.hr), job.basis_power[j]);
                sr += int64_t(cn_re[j]) * r;
                si += int64_t(cn_im[j]) * r;
            }
            int64_t vr = (sr + 16384) >> 15;
            int64_t vi = (si + 16384) >> 15;
            bool in_range = vr >= -131072 && vr <= 131071 && vi >= -131072 && vi <= 131071;
            if (!in_range && i <= ex.hr) {
                ex.result = kOutConversion;
                return ex;
            }
            ex.lut_i[t][i] = int32_t(vr);
            ex.lut_q[t][i] = int32_t(vi);
        }
        ex.term_word[t] = (job.term_env[t] << 3) | (job.term_sig[t] << 1) | (used ? 1 : 0);
    }
    ex.loaded = true;
    ex.result = 0;
    return ex;
}

// double precision solve of (A + D) c = B on the exact entries
static bool double_solve(const Job& job, std::vector<Cplx>& c) {
    int n = std::min(job.num_basis, kMaxBasis);
    int na = n * (n + 1) / 2;
    std::vector<std::vector<Cplx>> m(n, std::vector<Cplx>(n + 1));
    for (int i = 0; i < n; i++) {
        BigC d = job.ne[entry_index(n, i, i)].exact();
        if (d.re <= 0) return false;
        long ei = -64;
        while (shr(d.re, 2 * ei) >= (Big(1) << 30)) ei++;
        for (int j = i; j < n; j++) {
            const NeEntry& en = job.ne[entry_index(n, i, j)];
            Cplx v(std::ldexp((long double)en.re, en.exp), std::ldexp((long double)en.im, en.exp));
            m[i][j] = v;
            m[j][i] = std::conj(v);
        }
        m[i][i] = Cplx(m[i][i].real() + std::ldexp((long double)job.lambda, 14 + 2 * int(ei)), 0);
        const NeEntry& b = job.ne[na + i];
        m[i][n] = Cplx(std::ldexp((long double)b.re, b.exp), std::ldexp((long double)b.im, b.exp));
    }
    for (int col = 0; col < n; col++) {
        int piv = col;
        for (int r = col + 1; r < n; r++)
            if (std::abs(m[r][col]) > std::abs(m[piv][col])) piv = r;
        std::swap(m[col], m[piv]);
        if (std::abs(m[col][col]) == 0) return false;
        for (int r = col + 1; r < n; r++) {
            Cplx f = m[r][col] / m[col][col];
            for (int k = col; k <= n; k++) m[r][k] -= f * m[col][k];
        }
    }
    c.assign(n, Cplx(0, 0));
    for (int r = n - 1; r >= 0; r--) {
        Cplx s = m[r][n];
        for (int k = r + 1; k < n; k++) s -= m[r][k] * c[k];
        c[r] = s / m[r][r];
    }
    return true;
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
struct Observed {
    bool done = false;
    int done_count = 0;
    int result = -1;
    int result_bin = -1;
    int vector_count = 0;
    bool vector_order_ok = true;
    int32_t cn_re[kMaxBasis] = {};
    int32_t cn_im[kMaxBasis] = {};
    int lut_writes = 0;
    int term_writes = 0;
    int lut_hits[kTerms][kBins] = {};
    uint64_t lut_data[kTerms][kBins] = {};
    int term_hits[kTerms] = {};
    int term_data[kTerms] = {};
    int blocked_writes = 0;
    int bad_ne_addr = 0;
    uint64_t clocks = 0;
};

static int32_t sext(uint64_t v, int bits) {
    int64_t x = int64_t(v & ((uint64_t(1) << bits) - 1));
    if (x >= (int64_t(1) << (bits - 1))) x -= int64_t(1) << bits;
    return int32_t(x);
}

struct Bench {
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vhld_eng_solver> dut;
    std::mt19937_64 rng;
    // The NE source and the write blocking draw from a generator of their
    // own, seeded for every job, so a change of the solver's clock count
    // does not move the cases that follow.
    std::mt19937_64 source_rng;
    uint64_t passed = 0;
    uint64_t failed = 0;
    uint64_t clocks = 0;
    int max_ne_delay = 4;
    double block_prob = 0.0;
    int block_left = 0;
    int ne_delay = -1;
    FILE* dump = nullptr;

    explicit Bench(int argc, char** argv)
        : context(new VerilatedContext), rng(0x534F4C56), source_rng(0x534F5243) {
        context->commandArgs(argc, argv);
        context->errorLimit(1000000);
        dut.reset(new Vhld_eng_solver(context.get()));
        const char* path = context->commandArgsPlusMatch("dump=");
        if (path && std::strlen(path) > 6) dump = std::fopen(path + 6, "w");
    }

    uint64_t rand_bits(int bits) { return rng() & ((uint64_t(1) << bits) - 1); }
    double rand_unit() { return double(rng() >> 11) * (1.0 / 9007199254740992.0); }
    int rand_range(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }
    double source_unit() { return double(source_rng() >> 11) * (1.0 / 9007199254740992.0); }
    int source_range(int lo, int hi) { return lo + int(source_rng() % uint64_t(hi - lo + 1)); }

    void check(const std::string& what, bool ok) {
        if (ok) {
            passed++;
        } else {
            failed++;
            std::printf("FAIL %s\n", what.c_str());
        }
    }

    void tick() {
        dut->clk = 0;
        dut->eval();
        dut->clk = 1;
        dut->eval();
        clocks++;
    }

    void reset() {
        dut->rst_n = 0;
        dut->clear = 0;
        dut->start = 0;
        dut->__SYM__abort = 0;
        dut->ne_ack = 0;
        dut->write_blocked = 0;
        for (int i = 0; i < 4; i++) tick();
        dut->rst_n = 1;
        tick();
    }

    void apply_job(const Job& job) {
        dut->mode = job.mode;
        dut->path = job.mode ? 2 : 1;
        dut->highest_bin = job.highest_bin;
        dut->num_basis = job.num_basis;
        dut->lambda = job.lambda;
        for (int w = 0; w < 6; w++) dut->basis[w] = 0;
        for (int j = 0; j < kMaxBasis; j++) {
            uint32_t cfg = uint32_t((job.basis_power[j] << 3) | job.basis_term[j]);
            int bit = 6 * j;
            dut->basis[bit / 32] |= cfg << (bit % 32);
            if ((bit % 32) > 26) dut->basis[bit / 32 + 1] |= cfg >> (32 - bit % 32);
        }
        uint32_t tc = 0;
        for (int t = 0; t < kTerms; t++)
            tc |= uint32_t((job.term_env[t] << 2) | job.term_sig[t]) << (4 * t);
        dut->term_cfg = tc;
        for (int w = 0; w < 48; w++) dut->vector_in[w] = 0;
        for (int j = 0; j < kMaxBasis; j++) {
            uint64_t word = (uint64_t(uint32_t(job.vec_im[j]) & 0xFFFFFF) << 24) |
                            (uint64_t(uint32_t(job.vec_re[j]) & 0xFFFFFF));
            for (int b = 0; b < 48; b++) {
                if ((word >> b) & 1) {
                    int bit = 48 * j + b;
                    dut->vector_in[bit / 32] |= 1u << (bit % 32);
                }
            }
        }
    }

    // one clock with the behavioural NE source and the load port monitor
    void clock(const Job& job, Observed& obs) {
        dut->ne_ack = 0;
        if (dut->ne_req) {
            if (ne_delay < 0) ne_delay = source_range(0, max_ne_delay);
            if (ne_delay == 0) {
                dut->ne_ack = 1;
                unsigned addr = dut->ne_addr;
                NeEntry en;
                if (addr < job.ne.size()) {
                    en = job.ne[addr];
                } else {
                    obs.bad_ne_addr++;
                }
                dut->ne_data[0] = uint32_t(en.re);
                dut->ne_data[1] = uint32_t(en.im);
                dut->ne_data[2] = uint32_t(en.exp & 0xFF);
            }
        }
        if (block_left > 0) {
            block_left--;
        } else if (source_unit() < block_prob) {
            block_left = source_range(20, 600);
        }
        dut->write_blocked = block_left > 0;
        dut->clk = 0;
        dut->eval();

        if ((dut->lut_wr || dut->term_wr) && dut->write_blocked) obs.blocked_writes++;
        if (dut->lut_wr) {
            obs.lut_writes++;
            obs.lut_hits[dut->lut_term][dut->lut_idx]++;
            obs.lut_data[dut->lut_term][dut->lut_idx] = dut->lut_wdata;
        }
        if (dut->term_wr) {
            obs.term_writes++;
            obs.term_hits[dut->term_sel]++;
            obs.term_data[dut->term_sel] = dut->term_wdata;
        }
        if (dut->vector_valid) {
            int idx = dut->vector_index;
            if (idx != obs.vector_count) obs.vector_order_ok = false;
            if (idx < kMaxBasis) {
                obs.cn_re[idx] = sext(dut->vector_data, 24);
                obs.cn_im[idx] = sext(dut->vector_data >> 24, 24);
            }
            obs.vector_count++;
        }
        if (dut->done) {
            obs.done = true;
            obs.done_count++;
            obs.result = dut->result;
            obs.result_bin = dut->result_bin;
        }
        bool acked = dut->ne_ack;
        dut->clk = 1;
        dut->eval();
        clocks++;
        obs.clocks++;
        if (acked) {
            ne_delay = -1;
        } else if (ne_delay > 0) {
            ne_delay--;
        }
    }

    Observed run_job(const Job& job) {
        Observed obs;
        source_rng.seed(rng());
        apply_job(job);
        dut->start = 1;
        clock(job, obs);
        dut->start = 0;
        while (!obs.done && obs.clocks < kCaseClocks) clock(job, obs);
        // a few idle clocks must not bring a second done or more writes
        for (int i = 0; i < 20; i++) clock(job, obs);
        return obs;
    }

    // compares a finished job with the reference, returns the relative error
    // against the double-precision solve (negative when not applicable)
    double compare(const std::string& name, const Job& job, const Observed& obs,
                   const Expect& ex, bool expect_accuracy) {
        check(name + " done once", obs.done_count == 1);
        check(name + " valid NE addresses", obs.bad_ne_addr == 0);
        check(name + " no write while blocked", obs.blocked_writes == 0);
        check(name + " result", obs.result == ex.result);
        check(name + " result_bin", obs.result_bin == ex.hr);
        if (obs.result != ex.result) {
            std::printf("  %s: result %d, expected %d\n", name.c_str(), obs.result, ex.result);
        }
        int n = std::min(job.num_basis, kMaxBasis);
        if (ex.solved && ex.result != kOutSolver) {
            bool ok = obs.vector_count == n && obs.vector_order_ok;
            for (int j = 0; j < n && ok; j++)
                ok = obs.cn_re[j] == ex.cn_re[j] && obs.cn_im[j] == ex.cn_im[j];
            check(name + " vector", ok);
            if (!ok) {
                for (int j = 0; j < n; j++)
                    if (obs.cn_re[j] != ex.cn_re[j] || obs.cn_im[j] != ex.cn_im[j])
                        std::printf("  %s: cn[%d] (%d, %d), expected (%d, %d)\n", name.c_str(),
                                    j, obs.cn_re[j], obs.cn_im[j], ex.cn_re[j], ex.cn_im[j]);
            }
        } else {
            check(name + " no vector", obs.vector_count == 0);
        }
        if (ex.loaded) {
            bool counts = obs.lut_writes == kTerms * kBins && obs.term_writes == kTerms;
            bool data = true;
            for (int t = 0; t < kTerms; t++) {
                if (obs.term_hits[t] != 1 || obs.term_data[t] != ex.term_word[t]) data = false;
                for (int i = 0; i < kBins; i++) {
                    uint64_t want = (uint64_t(uint32_t(ex.lut_q[t][i]) & 0x3FFFF) << 18) |
                                    (uint64_t(uint32_t(ex.lut_i[t][i]) & 0x3FFFF));
                    if (obs.lut_hits[t][i] != 1 || obs.lut_data[t][i] != want) data = false;
                }
            }
            check(name + " 520 load writes", counts);
            check(name + " loaded entries", data);
        } else {
            check(name + " nothing loaded", obs.lut_writes == 0 && obs.term_writes == 0);
        }

        // double precision
        double rel = -1.0;
        if (job.mode == 0 && ex.solved && ex.result != kOutSolver && n > 0) {
            std::vector<Cplx> c;
            if (double_solve(job, c)) {
                long double num = 0, den = 0;
                for (int j = 0; j < n; j++) {
                    Cplx got(std::ldexp((long double)ex.cn_re[j], -16),
                             std::ldexp((long double)ex.cn_im[j], -16));
                    num += std::norm(got - c[j]);
                    den += std::norm(c[j]);
                }
                rel = den > 0 ? double(std::sqrt(num / den)) : double(std::sqrt(num));
                if (expect_accuracy) check(name + " double precision", rel < 2e-3);
            }
        }
        if (dump && job.mode == 0 && n > 0) write_dump(name, job, ex);
        return rel;
    }

    void write_dump(const std::string& name, const Job& job, const Expect& ex) {
        int n = std::min(job.num_basis, kMaxBasis);
        std::fprintf(dump, "case %s %d %d %d\n", name.c_str(), n, job.lambda,
                     ex.result == 0 || ex.result == kOutConversion ? (ex.solved ? 1 : 0) : 0);
        for (const NeEntry& e : job.ne) std::fprintf(dump, "%d %d %d\n", e.re, e.im, e.exp);
        for (int j = 0; j < n; j++) std::fprintf(dump, "%d %d\n", ex.cn_re[j], ex.cn_im[j]);
    }
};

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
enum class Shape { Good, NearSingular, Singular, ZeroColumn, NotDefinite, HugeEntry };

static void random_config(Bench& b, Job& job, int n) {
    job.num_basis = n;
    for (int j = 0; j < kMaxBasis; j++) {
        job.basis_term[j] = b.rand_range(0, 7);
        job.basis_power[j] = b.rand_range(0, 7);
    }
    for (int t = 0; t < kTerms; t++) {
        job.term_sig[t] = b.rand_range(0, 3);
        job.term_env[t] = b.rand_range(0, 3);
    }
    job.highest_bin = b.rand_range(0, 63);
}

// normal equations of a random fit, A = Phi^H Phi and B = Phi^H z
static void build_equations(Bench& b, Job& job, Shape shape, double coef_scale, int phi_bits,
                            int extra_shift, bool diag_noise = false) {
    int n = job.num_basis;
    int rows = 2 * n + 16;
    std::vector<std::vector<std::pair<int64_t, int64_t>>> phi(
        rows, std::vector<std::pair<int64_t, int64_t>>(n));
    std::vector<double> gain(n);
    for (int j = 0; j < n; j++) gain[j] = 0.2 + 0.8 * b.rand_unit();
    int64_t amp = int64_t(1) << phi_bits;
    for (int r = 0; r < rows; r++) {
        for (int j = 0; j < n; j++) {
            phi[r][j].first = int64_t(gain[j] * double(b.rand_range(-int(amp), int(amp))));
            phi[r][j].second = int64_t(gain[j] * double(b.rand_range(-int(amp), int(amp))));
        }
    }
    if (n >= 2) {
        int a = b.rand_range(0, n - 1);
        int c = (a + 1 + b.rand_range(0, n - 2)) % n;
        for (int r = 0; r < rows; r++) {
            if (shape == Shape::Singular) phi[r][c] = phi[r][a];
            if (shape == Shape::NearSingular) {
                phi[r][c].first = phi[r][a].first + b.rand_range(-2, 2);
                phi[r][c].second = phi[r][a].second + b.rand_range(-2, 2);
            }
        }
    }
    if (shape == Shape::ZeroColumn) {
        int a = b.rand_range(0, n - 1);
        for (int r = 0; r < rows; r++) phi[r][a] = {0, 0};
    }

    std::vector<std::pair<double, double>> c(n);
    for (int j = 0; j < n; j++) {
        c[j].first = coef_scale * (2.0 * b.rand_unit() - 1.0);
        c[j].second = coef_scale * (2.0 * b.rand_unit() - 1.0);
    }
    std::vector<std::pair<int64_t, int64_t>> z(rows);
    for (int r = 0; r < rows; r++) {
        double zr = 0, zi = 0;
        for (int j = 0; j < n; j++) {
            zr += double(phi[r][j].first) * c[j].first - double(phi[r][j].second) * c[j].second;
            zi += double(phi[r][j].first) * c[j].second + double(phi[r][j].second) * c[j].first;
        }
        z[r].first = int64_t(std::llround(zr)) + b.rand_range(-64, 64);
        z[r].second = int64_t(std::llround(zi)) + b.rand_range(-64, 64);
    }

    job.ne.clear();
    int huge_row = b.rand_range(0, n - 1);
    int huge_col = b.rand_range(huge_row, n - 1);
    int huge_shift = b.rand_range(4, 40);
    for (int i = 0; i < n; i++) {
        for (int j = i; j < n; j++) {
            Big re = 0, im = 0;
            for (int r = 0; r < rows; r++) {
                // conj(phi_i) * phi_j
                const auto& p = phi[r][i];
                const auto& q = phi[r][j];
                re += Big(p.first) * q.first + Big(p.second) * q.second;
                im += Big(p.first) * q.second - Big(p.second) * q.first;
            }
            if (shape == Shape::NotDefinite && i != j && b.rand_unit() < 0.3) {
                re *= 64;
                im *= 64;
            }
            if (shape == Shape::HugeEntry && i == huge_row && j == huge_col && i != j &&
                !(huge_shift & 1)) {
                re <<= huge_shift;
                im <<= huge_shift;
            }
            // the imaginary part of a diagonal entry is not used
            if (i == j && (shape == Shape::NotDefinite || diag_noise))
                im = Big(b.rand_range(-1000, 1000)) << 60;
            job.ne.push_back(to_bfp(re << extra_shift, im << extra_shift));
        }
    }
    // an entry that equals a small one modulo 2^39 after equilibration
    if (shape == Shape::HugeEntry && huge_row != huge_col && (huge_shift & 1)) {
        auto exponent = [&](int i) {
            BigC d = job.ne[entry_index(n, i, i)].exact();
            long e = -64;
            while (d.re > 0 && shr(d.re, 2 * e) >= (Big(1) << 30)) e++;
            return e;
        };
        NeEntry& en = job.ne[entry_index(n, huge_row, huge_col)];
        long e = exponent(huge_row) + exponent(huge_col);
        BigC orig = en.exact();
        en = to_bfp(orig.re + (Big(b.rand_range(1, 3)) << int(39 + e)), orig.im);
    }

    for (int i = 0; i < n; i++) {
        Big re = 0, im = 0;
        for (int r = 0; r < rows; r++) {
            const auto& p = phi[r][i];
            re += Big(p.first) * z[r].first + Big(p.second) * z[r].second;
            im += Big(p.first) * z[r].second - Big(p.second) * z[r].first;
        }
        job.ne.push_back(to_bfp(re << extra_shift, im << extra_shift));
    }
}

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
    Bench bench(argc, argv);
    Bench& b = bench;
    std::printf(TB_NAME ": solver against the exact reference, random init, seed 0x534F4C56\n");
    b.reset();

    int case_id = 0;
    double worst_rel = 0.0;
    double sum_rel = 0.0;
    int rel_count = 0;
    int faults_solver = 0, faults_conversion = 0, loads = 0;

    auto run_case = [&](Job& job, const char* tag, bool accuracy) {
        std::string name = std::string(tag) + "_" + std::to_string(case_id++);
        Expect ex = reference_job(job);
        Observed obs = b.run_job(job);
        double rel = b.compare(name, job, obs, ex, accuracy);
        if (rel >= 0 && accuracy) {
            worst_rel = std::max(worst_rel, rel);
            sum_rel += rel;
            rel_count++;
        }
        if (ex.result == kOutSolver) faults_solver++;
        if (ex.result == kOutConversion) faults_conversion++;
        if (ex.loaded) loads++;
        return obs;
    };

    // clocks of one solve with a quick NE source and no blocking
    b.max_ne_delay = 0;
    for (int n : {8, 16, 32}) {
        Job job;
        random_config(b, job, n);
        for (int j = 0; j < n; j++) job.basis_power[j] = j % 4;
        job.highest_bin = 63;
        build_equations(b, job, Shape::Good, 0.5, 14, 0);
        Observed obs = run_case(job, "timing", true);
        std::printf(TB_NAME ": %d basis functions, %llu clocks from start to done\n", n,
                    (unsigned long long)obs.clocks - 20);
        b.check("timing_" + std::to_string(n) + " under 40000 clocks", obs.clocks < 40000);
    }

    // well-conditioned systems over every size, lambda and NE delay
    for (int round = 0; round < 64; round++) {
        b.max_ne_delay = (round % 3 == 0) ? 0 : (round % 3 == 1 ? 3 : 12);
        b.block_prob = (round % 4 == 1) ? 0.01 : 0.0;
        Job job;
        random_config(b, job, (round % 32) + 1);
        static const int lambdas[] = {0, 1, 64, 4096, 65535};
        job.lambda = lambdas[round % 5];
        for (int j = 0; j < job.num_basis; j++) job.basis_power[j] = b.rand_range(0, 3);
        int shift = (round % 8 == 5) ? b.rand_range(20, 120) : 0;
        int bits = (round % 8 == 6) ? 4 : 14;
        build_equations(b, job, Shape::Good, 0.05 + b.rand_unit(), bits, shift, round % 8 == 3);
        run_case(job, "good", job.lambda < 64);
    }

    // regularization centred on an applied vector, up to Bt beyond its range
    int centred_solved = 0, centred_bt_faults = 0;
    for (int round = 0; round < 48; round++) {
        b.max_ne_delay = round % 4;
        b.block_prob = 0.0;
        Job job;
        random_config(b, job, (round % 16) + 1);
        static const int lambdas[] = {64, 1, 4096, 65535};
        job.lambda = (round % 5 == 4) ? b.rand_range(1, 65535) : lambdas[round % 4];
        int range = (round % 3 == 2) ? (1 << 23) - 1 : (1 << b.rand_range(8, 20));
        for (int j = 0; j < kMaxBasis; j++) {
            job.vec_re[j] = b.rand_range(-range, range);
            job.vec_im[j] = b.rand_range(-range, range);
        }
        int shift = (round % 4 == 3) ? b.rand_range(40, 90) : 0;
        build_equations(b, job, Shape::Good, 0.05 + b.rand_unit(), 14, shift);
        Observed obs = run_case(job, "centred", false);
        (void)obs;
        if (g_bt_fault) centred_bt_faults++;
        else if (reference_job(job).solved) centred_solved++;
    }

    // Full-range applied vectors with the largest lambda. Strong basis rows
    // and a small fit keep eb at least two below the row exponent, so the
    // term lambda c is not shifted down and passes 2^38 in most rows.
    for (int round = 0; round < 4; round++) {
        b.max_ne_delay = round % 4;
        b.block_prob = 0.0;
        Job job;
        random_config(b, job, 4 * round + 2);
        job.lambda = 65535;
        for (int j = 0; j < kMaxBasis; j++) {
            job.vec_re[j] = b.rand_range(-(1 << 23) + 1, (1 << 23) - 1);
            job.vec_im[j] = b.rand_range(-(1 << 23) + 1, (1 << 23) - 1);
        }
        build_equations(b, job, Shape::Good, 0.001, 16, 0);
        run_case(job, "centred_edge", false);
        if (g_bt_fault) centred_bt_faults++;
        else if (reference_job(job).solved) centred_solved++;
    }
    b.check("centred solves exercised", centred_solved >= 10);
    b.check("Bt range faults exercised", centred_bt_faults >= 3);
    std::printf(TB_NAME ": centred regularization, %d solves, %d Bt range faults\n",
                centred_solved, centred_bt_faults);

    // near-singular, singular, zero column and indefinite systems
    static const Shape bad[] = {Shape::NearSingular, Shape::Singular, Shape::ZeroColumn,
                                Shape::NotDefinite, Shape::HugeEntry};
    static const char* bad_name[] = {"near_singular", "singular", "zero_column", "not_definite",
                                     "huge_entry"};
    for (int round = 0; round < 60; round++) {
        b.max_ne_delay = round % 5;
        b.block_prob = 0.0;
        Job job;
        random_config(b, job, b.rand_range(2, 32));
        job.lambda = (round % 4 == 3) ? b.rand_range(1, 65535) : 0;
        build_equations(b, job, bad[round % 5], 0.5, 14, (round % 7 == 2) ? 40 : 0);
        run_case(job, bad_name[round % 5], false);
    }

    // two basis functions with a chosen pivot, around the |w| and |x| limit
    int near_limit = 0;
    for (int round = 0; round < 160; round++) {
        b.max_ne_delay = 1;
        Job job;
        random_config(b, job, 2);
        job.lambda = 0;
        const int s = 24;
        int64_t m0 = (int64_t(1) << 29) + b.rand_range(0, 1 << 20);
        int64_t m1 = (int64_t(1) << 29) + b.rand_range(0, 1 << 20);
        long double eps = std::ldexp(1.0L, -b.rand_range(8, 29)) * (1.0L + b.rand_unit());
        long double c = std::sqrt((long double)m0 * (long double)m1) * (1.0L - eps);
        job.ne.clear();
        job.ne.push_back(to_bfp(Big(m0) << s, 0));
        job.ne.push_back(to_bfp(Big(int64_t(c)) << s, Big(b.rand_range(-3, 3)) << s));
        job.ne.push_back(to_bfp(Big(m1) << s, 0));
        for (int i = 0; i < 2; i++)
            job.ne.push_back(to_bfp(Big(b.rand_range(-(1 << 29), 1 << 29)) << (s / 2),
                                    Big(b.rand_range(-(1 << 29), 1 << 29)) << (s / 2)));
        run_case(job, "pivot_sweep", false);
        Big lo = Big(1) << 37, hi = Big(1) << 39;
        if ((g_peak_w >= lo && g_peak_w < hi) || (g_peak_x >= lo && g_peak_x < hi)) near_limit++;
    }
    std::printf(TB_NAME ": %d pivot sweep cases reached |w| or |x| in [2^37, 2^39)\n",
                near_limit);
    b.check("pivot sweep reached the |w| and |x| limit", near_limit >= 10);

    // one basis function with a large imaginary part on the diagonal, which is unused
    for (int round = 0; round < 6; round++) {
        Job job;
        random_config(b, job, 1);
        job.ne.clear();
        int s = b.rand_range(0, 40);
        job.ne.push_back(
            to_bfp(Big(b.rand_range(1, 200)) << s, Big(b.rand_range(1 << 28, 1 << 30)) << s));
        job.ne.push_back(to_bfp(Big(b.rand_range(-5000, 5000)) << s, Big(b.rand_range(-99, 99)) << s));
        run_case(job, "diag_imag", false);
    }

    // large coefficients, conversion faults or not depending on the highest bin
    for (int round = 0; round < 12; round++) {
        b.max_ne_delay = 2;
        Job job;
        random_config(b, job, b.rand_range(1, 12));
        for (int j = 0; j < job.num_basis; j++) job.basis_power[j] = b.rand_range(0, 7);
        job.highest_bin = b.rand_range(0, 63);
        build_equations(b, job, Shape::Good, 3.0 + 4.0 * b.rand_unit(), 14, 0);
        run_case(job, "large", false);
    }

    // starting vector conversion, with write_blocked held at times
    for (int round = 0; round < 24; round++) {
        b.block_prob = (round % 2) ? 0.02 : 0.0;
        Job job;
        job.mode = 1;
        random_config(b, job, b.rand_range(0, 32));
        int range = (round % 3 == 2) ? (1 << 23) - 1 : (1 << b.rand_range(8, 18));
        for (int j = 0; j < kMaxBasis; j++) {
            job.vec_re[j] = b.rand_range(-range, range);
            job.vec_im[j] = b.rand_range(-range, range);
        }
        run_case(job, "start_vector", false);
    }

    // conversion range edges, bin 63 alone out of range and the limits of 18 bits
    {
        static const int32_t edge_re[] = {131071, 131072, -131072, -131073, 132600, 133200};
        static const int edge_power[] = {0, 0, 0, 0, 1, 1};
        for (int k = 0; k < 6; k++) {
            Job job;
            job.mode = 1;
            random_config(b, job, 1);
            job.basis_power[0] = edge_power[k];
            job.vec_re[0] = edge_re[k];
            job.vec_im[0] = (k % 2) ? 5 : -7;
            run_case(job, "range_edge", false);
            // the same with the value on the imaginary side
            std::swap(job.vec_re[0], job.vec_im[0]);
            run_case(job, "range_edge_im", false);
        }
    }

    // no basis functions, and a count above 32 taken as 32
    {
        Job job;
        random_config(b, job, 0);
        run_case(job, "no_basis", false);
        random_config(b, job, 32);
        build_equations(b, job, Shape::Good, 0.5, 14, 0);
        job.num_basis = 40;
        run_case(job, "count_above_32", true);
    }

    // an abort in the middle of a solve, then a clean job
    {
        b.block_prob = 0.0;
        Job job;
        random_config(b, job, 20);
        build_equations(b, job, Shape::Good, 0.5, 14, 0);
        Observed obs;
        b.apply_job(job);
        b.dut->start = 1;
        b.clock(job, obs);
        b.dut->start = 0;
        for (int i = 0; i < 3000; i++) b.clock(job, obs);
        b.dut->__SYM__abort = 1;
        b.clock(job, obs);
        b.dut->__SYM__abort = 0;
        for (int i = 0; i < 50; i++) b.clock(job, obs);
        b.check("abort no done", obs.done_count == 0 && !b.dut->busy);
        b.check("abort nothing loaded", obs.lut_writes == 0 && obs.term_writes == 0);
        run_case(job, "after_abort", true);
    }

    // a long write_blocked spell during a load
    {
        Job job;
        job.mode = 1;
        random_config(b, job, 6);
        for (int j = 0; j < kMaxBasis; j++) {
            job.vec_re[j] = b.rand_range(-4000, 4000);
            job.vec_im[j] = b.rand_range(-4000, 4000);
        }
        b.block_prob = 0.5;
        run_case(job, "held_blocked", false);
        b.block_prob = 0.0;
    }

    int errors = b.context->errorCount();
    std::printf(TB_NAME ": %d cases, %d solver faults, %d conversion faults, %d loads\n", case_id,
                faults_solver, faults_conversion, loads);
    std::printf(TB_NAME ": relative error against the double-precision solve, worst %.3g, "
                "mean %.3g over %d cases\n",
                worst_rel, rel_count ? sum_rel / rel_count : 0.0, rel_count);
    b.check("no checker errors", errors == 0);
    b.check("solver faults exercised", faults_solver >= 10);
    b.check("conversion faults exercised", faults_conversion >= 3);
    b.check("loads exercised", loads >= 60);
    if (errors) std::printf("  %d checker errors\n", errors);

    if (b.dump) std::fclose(b.dump);
    b.dut->final();
#if VM_COVERAGE
    b.context->coveragep()->write();
#endif
    std::printf(TB_NAME ": %llu passed, %llu failed\n", (unsigned long long)b.passed,
                (unsigned long long)b.failed);
    return b.failed == 0 ? 0 : 1;
}
