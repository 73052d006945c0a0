// ============================================================================
// tb.cpp : correlation accumulator unit testbench
// ============================================================================

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhld_corr_tb_top.h"
#include "verilated.h"
#include "verilated_cov.h"

#ifndef TB_NAME
#define TB_NAME "corr"
#endif

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
static const int kWindow = 3968;
static const int kFirst = 3;
static const int kWords = 2048;
static const int kMaxBasis = 32;
static const int kTerms = 8;
static const int kMaxEntries = 560;
static const int kBufDataW = 39;
static const uint64_t kJobTimeout = 400000;
static const uint64_t kSlotBudget = 150000;
static const char* kNumpyScript = "dv/unit/corr/np_check.py";

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
static int g_passed = 0;
static int g_failed = 0;

static void check(bool ok, const std::string& name) {
    if (ok) {
        g_passed++;
    } else {
        g_failed++;
        std::printf("FAIL %s\n", name.c_str());
    }
}

// ----------------------------------------------------------------------------
// Arithmetic helpers
// ----------------------------------------------------------------------------
static int64_t floor_shift(int64_t value, int shift) {
    return value >= 0 ? (value >> shift) : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

static int64_t clamp(int64_t value, int64_t low, int64_t high) {
    return value < low ? low : (value > high ? high : value);
}

static uint32_t exact_isqrt(uint64_t value) {
    uint64_t root = uint64_t(std::sqrt(double(value)));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return uint32_t(root);
}

// R[i][p] = round(32768 * ((2i + 1) / 128)^p) in exact integers
static int64_t rpow(int bin, int power) {
    __int128 num = 32768;
    __int128 den = 1;
    for (int k = 0; k < power; k++) {
        num *= (2 * bin + 1);
        den *= 128;
    }
    return int64_t((2 * num + den) / (2 * den));
}

// ----------------------------------------------------------------------------
// Job description and reference model of section 6.4
// ----------------------------------------------------------------------------
struct Job {
    std::string name;
    int num_basis = 0;
    int term[kMaxBasis] = {};
    int power[kMaxBasis] = {};
    int sig_delay[kTerms] = {};
    int env_delay[kTerms] = {};
    int mu = 0x8000;
    int64_t c_re[kMaxBasis] = {};
    int64_t c_im[kMaxBasis] = {};
    int applied_bin = 63;
    std::vector<int32_t> u_re, u_im, e_re, e_im;
};

struct Entry {
    int64_t re = 0;
    int64_t im = 0;
    int exp = 0;
    int64_t mant_re = 0;
    int64_t mant_im = 0;
};

static Entry block_float(int64_t re, int64_t im) {
    Entry entry;
    entry.re = re;
    entry.im = im;
    int shift = 0;
    while (true) {
        int64_t r = floor_shift(re, shift);
        int64_t i = floor_shift(im, shift);
        if (r >= -(int64_t(1) << 31) && r < (int64_t(1) << 31) && i >= -(int64_t(1) << 31) &&
            i < (int64_t(1) << 31)) {
            entry.exp = shift;
            entry.mant_re = r;
            entry.mant_im = i;
            return entry;
        }
        shift++;
    }
}

struct Reference {
    int hr = 0;
    int entries = 0;
    std::vector<Entry> ne;
    // phi[j][n - kFirst], z[n - kFirst]
    std::vector<std::vector<int64_t>> phi_re, phi_im;
    std::vector<int64_t> z_re, z_im;
};

static Reference reference(const Job& job) {
    Reference ref;
    const int count = job.num_basis;
    const int length = kWindow - kFirst;
    std::vector<int> idx(kWindow);
    for (int n = 0; n < kWindow; n++) {
        uint64_t power = uint64_t(int64_t(job.u_re[n]) * job.u_re[n] +
                                  int64_t(job.u_im[n]) * job.u_im[n]);
        uint32_t root = exact_isqrt(power >> 18);
        idx[n] = root > 63 ? 63 : int(root);
        if (idx[n] > ref.hr) ref.hr = idx[n];
    }

    ref.phi_re.assign(count, std::vector<int64_t>(length));
    ref.phi_im.assign(count, std::vector<int64_t>(length));
    ref.z_re.assign(length, 0);
    ref.z_im.assign(length, 0);
    for (int n = kFirst; n < kWindow; n++) {
        int64_t xa_re = 0;
        int64_t xa_im = 0;
        for (int j = 0; j < count; j++) {
            int m = job.sig_delay[job.term[j]];
            int l = job.env_delay[job.term[j]];
            int64_t r = rpow(idx[n - l], job.power[j]);
            int bin_f = idx[n - l] < job.applied_bin ? idx[n - l] : job.applied_bin;
            int64_t rf = rpow(bin_f, job.power[j]);
            ref.phi_re[j][n - kFirst] = floor_shift(job.u_re[n - m] * r + (1 << 14), 15);
            ref.phi_im[j][n - kFirst] = floor_shift(job.u_im[n - m] * r + (1 << 14), 15);
            int64_t f_re = floor_shift(job.u_re[n - m] * rf + (1 << 14), 15);
            int64_t f_im = floor_shift(job.u_im[n - m] * rf + (1 << 14), 15);
            xa_re += job.c_re[j] * f_re - job.c_im[j] * f_im;
            xa_im += job.c_re[j] * f_im + job.c_im[j] * f_re;
        }
        xa_re = floor_shift(xa_re + (1 << 15), 16);
        xa_im = floor_shift(xa_im + (1 << 15), 16);
        int64_t step_re = floor_shift(int64_t(job.mu) * job.e_re[n] + (1 << 14), 15);
        int64_t step_im = floor_shift(int64_t(job.mu) * job.e_im[n] + (1 << 14), 15);
        ref.z_re[n - kFirst] = clamp(xa_re - step_re, -262144, 262143);
        ref.z_im[n - kFirst] = clamp(xa_im - step_im, -262144, 262143);
    }

    // A row by row, then B
    for (int i = 0; i < count; i++) {
        for (int j = i; j < count; j++) {
            int64_t re = 0;
            int64_t im = 0;
            for (int k = 0; k < length; k++) {
                re += ref.phi_re[i][k] * ref.phi_re[j][k] + ref.phi_im[i][k] * ref.phi_im[j][k];
                im += ref.phi_re[i][k] * ref.phi_im[j][k] - ref.phi_im[i][k] * ref.phi_re[j][k];
            }
            ref.ne.push_back(block_float(re, im));
        }
    }
    for (int i = 0; i < count; i++) {
        int64_t re = 0;
        int64_t im = 0;
        for (int k = 0; k < length; k++) {
            re += ref.phi_re[i][k] * ref.z_re[k] + ref.phi_im[i][k] * ref.z_im[k];
            im += ref.phi_re[i][k] * ref.z_im[k] - ref.phi_im[i][k] * ref.z_re[k];
        }
        ref.ne.push_back(block_float(re, im));
    }
    ref.entries = int(ref.ne.size());
    return ref;
}

// ----------------------------------------------------------------------------
// Wide signal access
// ----------------------------------------------------------------------------
template <typename W>
static void set_bits(W& wide, int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; b++) {
        int pos = lsb + b;
        uint32_t mask = 1u << (pos % 32);
        if ((value >> b) & 1) {
            wide[pos / 32] |= mask;
        } else {
            wide[pos / 32] &= ~mask;
        }
    }
}

template <typename W>
static uint64_t get_bits(const W& wide, int lsb, int width) {
    uint64_t value = 0;
    for (int b = 0; b < width; b++) {
        int pos = lsb + b;
        if ((wide[pos / 32] >> (pos % 32)) & 1) value |= uint64_t(1) << b;
    }
    return value;
}

static int64_t sign_extend(uint64_t value, int bits) {
    int64_t v = int64_t(value & ((uint64_t(1) << bits) - 1));
    if (v >= (int64_t(1) << (bits - 1))) v -= int64_t(1) << bits;
    return v;
}

static uint64_t mask_bits(int64_t value, int bits) {
    return uint64_t(value) & ((uint64_t(1) << bits) - 1);
}

// ----------------------------------------------------------------------------
// Normal equation read port master
// ----------------------------------------------------------------------------
struct NeValue {
    bool known = false;
    Entry entry;
};

struct PortMaster {
    char name = 'a';
    bool req = false;
    int addr = 0;
    std::deque<int> queue;
    double rate = 0.0;
    uint64_t requests = 0;
    uint64_t acks = 0;
    uint64_t mismatches = 0;
    uint64_t stray_acks = 0;
    uint64_t checked = 0;
};

static bool entry_matches(uint64_t lo, uint64_t hi, const Entry& entry) {
    uint64_t re = lo & 0xFFFFFFFFull;
    uint64_t im = lo >> 32;
    uint64_t exp = hi & 0xFF;
    return re == mask_bits(entry.mant_re, 32) && im == mask_bits(entry.mant_im, 32) &&
           exp == uint64_t(entry.exp);
}

// ----------------------------------------------------------------------------
// Testbench
// ----------------------------------------------------------------------------
struct Bench {
    std::unique_ptr<VerilatedContext> context;
    std::unique_ptr<Vhld_corr_tb_top> top;
    std::mt19937_64 rng{0x5eed0c0a};
    uint64_t cycle = 0;
    PortMaster port_a;
    PortMaster port_b;
    NeValue ne_old[kMaxEntries];
    const Reference* current = nullptr;
    bool job_running = false;
    int current_entries = 0;

    Bench(int argc, char** argv) {
        context.reset(new VerilatedContext);
        context->commandArgs(argc, argv);
        top.reset(new Vhld_corr_tb_top{context.get()});
        port_a.name = 'a';
        port_b.name = 'b';
    }

    void tick() {
        top->clk = 0;
        top->eval();
        context->timeInc(1);
        top->clk = 1;
        top->eval();
        context->timeInc(1);
        cycle++;
    }

    // One clock of the read port masters: observe the ack of this clock, drive
    // the request of this clock, then decide the request of the next clock.
    void port_clock(PortMaster& port, bool ack, uint64_t lo, uint64_t hi) {
        if (ack && !port.req) port.stray_acks++;
        if (ack && port.req) {
            port.acks++;
            bool ok = false;
            const NeValue& old = ne_old[port.addr];
            bool is_new = current && port.addr < current_entries;
            if (job_running) {
                // an entry being rewritten may show the old or the new value
                bool any = !old.known;
                ok = any || (old.known && entry_matches(lo, hi, old.entry)) ||
                     (is_new && entry_matches(lo, hi, current->ne[port.addr]));
            } else if (is_new) {
                ok = entry_matches(lo, hi, current->ne[port.addr]);
                port.checked++;
            } else {
                ok = !old.known || entry_matches(lo, hi, old.entry);
                if (old.known) port.checked++;
            }
            if (!ok) port.mismatches++;
            port.req = false;
            return;
        }
        if (!port.req) {
            if (!port.queue.empty()) {
                if (std::uniform_real_distribution<double>(0, 1)(rng) < 0.7) {
                    port.addr = port.queue.front();
                    port.queue.pop_front();
                    port.req = true;
                    port.requests++;
                }
            } else if (port.rate > 0 &&
                       std::uniform_real_distribution<double>(0, 1)(rng) < port.rate) {
                port.addr = int(rng() % kMaxEntries);
                port.req = true;
                port.requests++;
            }
        }
    }

    void clock() {
        bool ack_a = top->ne_a_ack;
        bool ack_b = top->ne_b_ack;
        uint64_t a_lo = get_bits(top->ne_a_data, 0, 64);
        uint64_t a_hi = get_bits(top->ne_a_data, 64, 8);
        uint64_t b_lo = get_bits(top->ne_b_data, 0, 64);
        uint64_t b_hi = get_bits(top->ne_b_data, 64, 8);
        top->ne_a_req = port_a.req;
        top->ne_a_addr = port_a.addr;
        top->ne_b_req = port_b.req;
        top->ne_b_addr = port_b.addr;
        tick();
        port_clock(port_a, ack_a, a_lo, a_hi);
        port_clock(port_b, ack_b, b_lo, b_hi);
        top->ne_a_req = port_a.req;
        top->ne_a_addr = port_a.addr;
        top->ne_b_req = port_b.req;
        top->ne_b_addr = port_b.addr;
    }

    void reset() {
        top->rst_n = 0;
        top->clear = 0;
        top->start = 0;
        top->job_abort = 0;
        top->tb_mode = 0;
        top->tb_en = 0;
        top->tb_wr = 0;
        top->ne_a_req = 0;
        top->ne_b_req = 0;
        for (int k = 0; k < 5; k++) tick();
        top->rst_n = 1;
        tick();
    }

    // ------------------------------------------------------------------------
    // Capture buffer access
    // ------------------------------------------------------------------------
    void load_buffers(const Job& job) {
        top->tb_mode = 1;
        top->tb_en = 0xF;
        top->tb_wr = 0xF;
        for (int k = 0; k < kWords; k++) {
            top->tb_addr = k;
            for (int lane = 0; lane < 2; lane++) {
                int n = 2 * k + lane;
                uint64_t tx = rng() & ((uint64_t(1) << kBufDataW) - 1);
                uint64_t obs = rng() & ((uint64_t(1) << kBufDataW) - 1);
                if (n < kWindow) {
                    tx = mask_bits(job.u_re[n], 16) | (mask_bits(job.u_im[n], 16) << 16);
                    obs = mask_bits(job.e_re[n], 18) | (mask_bits(job.e_im[n], 18) << 18);
                }
                set_bits(top->tb_wdata, kBufDataW * lane, kBufDataW, tx);
                set_bits(top->tb_wdata, kBufDataW * (2 + lane), kBufDataW, obs);
            }
            tick();
        }
        top->tb_en = 0;
        top->tb_wr = 0;
        top->tb_mode = 0;
        tick();
    }

    // word[s][k] of every slot
    std::vector<std::vector<uint64_t>> read_buffers() {
        std::vector<std::vector<uint64_t>> words(4, std::vector<uint64_t>(kWords));
        top->tb_mode = 1;
        top->tb_wr = 0;
        // read data of the access at edge k shows after edge k + 1
        for (int k = 0; k <= kWords; k++) {
            top->tb_en = k < kWords ? 0xF : 0;
            top->tb_addr = k < kWords ? k : 0;
            tick();
            if (k >= 1) {
                for (int s = 0; s < 4; s++) {
                    words[s][k - 1] = get_bits(top->tb_rdata, kBufDataW * s, kBufDataW);
                }
            }
        }
        top->tb_en = 0;
        top->tb_mode = 0;
        tick();
        return words;
    }

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    void configure(const Job& job) {
        top->num_basis = job.num_basis;
        for (int j = 0; j < kMaxBasis; j++) {
            int value = (job.power[j] << 3) | job.term[j];
            set_bits(top->basis, 6 * j, 6, uint64_t(value));
            set_bits(top->applied_vec, 48 * j, 24, mask_bits(job.c_re[j], 24));
            set_bits(top->applied_vec, 48 * j + 24, 24, mask_bits(job.c_im[j], 24));
        }
        uint32_t terms = 0;
        for (int t = 0; t < kTerms; t++) {
            terms |= uint32_t(job.sig_delay[t] | (job.env_delay[t] << 2)) << (4 * t);
        }
        top->term_cfg = terms;
        top->mu = job.mu;
        top->applied_bin = job.applied_bin;
    }
};

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
static void random_basis(Job& job, std::mt19937_64& rng, int count) {
    job.num_basis = count;
    for (int j = 0; j < kMaxBasis; j++) {
        job.term[j] = int(rng() % kTerms);
        job.power[j] = int(rng() % 8);
        // repeated basis functions and repeated terms
        if (j > 0 && rng() % 5 == 0) {
            int copy = int(rng() % j);
            job.term[j] = job.term[copy];
            if (rng() % 2) job.power[j] = job.power[copy];
        }
    }
    for (int t = 0; t < kTerms; t++) {
        job.sig_delay[t] = int(rng() % 4);
        job.env_delay[t] = int(rng() % 4);
    }
}

static void realistic_window(Job& job, std::mt19937_64& rng, double rms) {
    const int taps = 63;
    const double cutoff = 0.18;
    std::vector<double> h(taps);
    for (int k = 0; k < taps; k++) {
        double x = k - (taps - 1) / 2.0;
        double sinc = x == 0 ? 2 * cutoff : std::sin(2 * M_PI * cutoff * x) / (M_PI * x);
        h[k] = sinc * (0.54 - 0.46 * std::cos(2 * M_PI * k / (taps - 1)));
    }
    std::normal_distribution<double> gauss(0.0, 1.0);
    std::vector<double> white_re(kWindow + taps), white_im(kWindow + taps);
    for (size_t k = 0; k < white_re.size(); k++) {
        white_re[k] = gauss(rng);
        white_im[k] = gauss(rng);
    }
    std::vector<double> re(kWindow), im(kWindow);
    double power = 0;
    for (int n = 0; n < kWindow; n++) {
        for (int k = 0; k < taps; k++) {
            re[n] += h[k] * white_re[n + k];
            im[n] += h[k] * white_im[n + k];
        }
        power += re[n] * re[n] + im[n] * im[n];
    }
    double scale = rms / std::sqrt(power / kWindow);
    job.u_re.resize(kWindow);
    job.u_im.resize(kWindow);
    job.e_re.resize(kWindow);
    job.e_im.resize(kWindow);
    for (int n = 0; n < kWindow; n++) {
        job.u_re[n] = int32_t(clamp(std::llround(re[n] * scale), -32768, 32767));
        job.u_im[n] = int32_t(clamp(std::llround(im[n] * scale), -32768, 32767));
        // residual of a mildly compressive amplifier and receiver noise
        double mag = std::sqrt(re[n] * re[n] + im[n] * im[n]) * scale / 32768.0;
        job.e_re[n] = int32_t(clamp(std::llround(-0.05 * mag * mag * re[n] * scale +
                                                 300 * gauss(rng)),
                                    -131072, 131071));
        job.e_im[n] = int32_t(clamp(std::llround(-0.05 * mag * mag * im[n] * scale +
                                                 300 * gauss(rng)),
                                    -131072, 131071));
    }
}

static void random_window(Job& job, std::mt19937_64& rng) {
    job.u_re.resize(kWindow);
    job.u_im.resize(kWindow);
    job.e_re.resize(kWindow);
    job.e_im.resize(kWindow);
    for (int n = 0; n < kWindow; n++) {
        int choice = int(rng() % 20);
        if (choice == 0) {
            job.u_re[n] = -32768;
            job.u_im[n] = -32768;
            job.e_re[n] = -131072;
            job.e_im[n] = 131071;
        } else if (choice == 1) {
            job.u_re[n] = 32767;
            job.u_im[n] = -32768;
            job.e_re[n] = 131071;
            job.e_im[n] = -131072;
        } else {
            job.u_re[n] = int32_t(sign_extend(rng(), 16));
            job.u_im[n] = int32_t(sign_extend(rng(), 16));
            job.e_re[n] = int32_t(sign_extend(rng(), 18));
            job.e_im[n] = int32_t(sign_extend(rng(), 18));
        }
    }
}

static void realistic_vector(Job& job, std::mt19937_64& rng) {
    for (int j = 0; j < kMaxBasis; j++) {
        job.c_re[j] = sign_extend(rng(), 12);
        job.c_im[j] = sign_extend(rng(), 12);
    }
    job.c_re[0] = 65536 + sign_extend(rng(), 10);
}

static void random_vector(Job& job, std::mt19937_64& rng) {
    for (int j = 0; j < kMaxBasis; j++) {
        job.c_re[j] = sign_extend(rng(), 24);
        job.c_im[j] = sign_extend(rng(), 24);
    }
    job.c_re[1] = -(int64_t(1) << 23);
    job.c_im[1] = (int64_t(1) << 23) - 1;
}

// ----------------------------------------------------------------------------
// NumPy comparison
// ----------------------------------------------------------------------------
static std::string g_work_dir = ".";

static bool numpy_entries(const Reference& ref, int count, std::vector<std::pair<int64_t, int64_t>>& out) {
    std::string in_path = g_work_dir + "/np_in.bin";
    std::string out_path = g_work_dir + "/np_out.txt";
    const int length = kWindow - kFirst;
    FILE* file = std::fopen(in_path.c_str(), "wb");
    if (!file) return false;
    std::vector<int32_t> data;
    data.push_back(count);
    data.push_back(length);
    for (int j = 0; j < count; j++) {
        for (int k = 0; k < length; k++) {
            data.push_back(int32_t(ref.phi_re[j][k]));
            data.push_back(int32_t(ref.phi_im[j][k]));
        }
    }
    for (int k = 0; k < length; k++) {
        data.push_back(int32_t(ref.z_re[k]));
        data.push_back(int32_t(ref.z_im[k]));
    }
    std::fwrite(data.data(), sizeof(int32_t), data.size(), file);
    std::fclose(file);
    std::remove(out_path.c_str());
    std::string command = "python3 " + std::string(kNumpyScript) + " " + in_path + " " + out_path;
    if (std::system(command.c_str()) != 0) return false;
    file = std::fopen(out_path.c_str(), "r");
    if (!file) return false;
    long long re = 0;
    long long im = 0;
    while (std::fscanf(file, "%lld %lld", &re, &im) == 2) out.push_back({re, im});
    std::fclose(file);
    return int(out.size()) == count * (count + 3) / 2;
}

// ----------------------------------------------------------------------------
// One job
// ----------------------------------------------------------------------------
struct JobOptions {
    uint64_t abort_after = 0;
    double port_rate = 0.02;
};

static uint64_t run_job(Bench& tb, const Job& job, const JobOptions& options) {
    const std::string& name = job.name;
    Reference ref = reference(job);
    tb.load_buffers(job);
    tb.configure(job);

    tb.current = &ref;
    tb.current_entries = ref.entries;
    tb.job_running = true;
    tb.port_a.rate = options.port_rate;
    tb.port_b.rate = options.port_rate;
    uint64_t a_mismatch = tb.port_a.mismatches;
    uint64_t b_mismatch = tb.port_b.mismatches;

    tb.top->start = 1;
    tb.clock();
    tb.top->start = 0;
    uint64_t clocks = 1;
    bool done = false;
    bool busy_ok = tb.top->busy;
    bool idle_ok = true;
    while (clocks < kJobTimeout) {
        if (options.abort_after && clocks == options.abort_after) {
            tb.top->job_abort = 1;
            tb.clock();
            tb.top->job_abort = 0;
            clocks++;
            bool stopped = !tb.top->busy && tb.top->dut_buf_en == 0;
            for (int k = 0; k < 50 && stopped; k++) {
                tb.clock();
                stopped = !tb.top->busy && tb.top->dut_buf_en == 0 && !tb.top->done;
            }
            check(stopped, name + "_abort_stops");
            break;
        }
        if (tb.top->done) {
            done = true;
            break;
        }
        if (!tb.top->busy) busy_ok = false;
        tb.clock();
        clocks++;
    }
    tb.port_a.rate = 0;
    tb.port_b.rate = 0;
    while (tb.port_a.req || tb.port_b.req) tb.clock();
    tb.job_running = false;
    check(tb.port_a.mismatches == a_mismatch && tb.port_b.mismatches == b_mismatch,
          name + "_reads_during_job");

    if (options.abort_after) {
        for (int k = 0; k < kMaxEntries; k++) tb.ne_old[k].known = false;
        tb.current = nullptr;
        tb.current_entries = 0;
        return clocks;
    }

    check(done, name + "_done");
    check(busy_ok, name + "_busy");
    for (int k = 0; k < 4; k++) {
        tb.clock();
        if (tb.top->busy || tb.top->done || tb.top->dut_buf_en) idle_ok = false;
    }
    check(idle_ok, name + "_idle_after_done");
    check(tb.top->highest_bin == ref.hr, name + "_highest_bin");
    std::printf("%s: %d basis, %d entries, %llu clocks, Hr %d\n", name.c_str(), job.num_basis,
                ref.entries, (unsigned long long)clocks, ref.hr);
    if (job.num_basis == kMaxBasis) check(clocks <= kSlotBudget, name + "_slot_budget");

    // every entry through both ports, plus entries past the end
    for (int k = 0; k < kMaxEntries; k++) {
        bool want = k < ref.entries || (rand() % 8 == 0);
        if (!want) continue;
        if (k % 2) {
            tb.port_a.queue.push_back(k);
        } else {
            tb.port_b.queue.push_back(k);
        }
    }
    for (int k = 0; k < ref.entries; k += 7) tb.port_a.queue.push_back(k);
    uint64_t checked = tb.port_a.checked + tb.port_b.checked;
    a_mismatch = tb.port_a.mismatches;
    b_mismatch = tb.port_b.mismatches;
    uint64_t guard = 0;
    while ((!tb.port_a.queue.empty() || !tb.port_b.queue.empty() || tb.port_a.req ||
            tb.port_b.req) &&
           guard < 100000) {
        tb.clock();
        guard++;
    }
    check(guard < 100000, name + "_read_ports_finish");
    check(tb.port_a.mismatches == a_mismatch && tb.port_b.mismatches == b_mismatch &&
              tb.port_a.checked + tb.port_b.checked - checked >= uint64_t(ref.entries),
          name + "_ne_entries");

    // target written over e(n), transmit words untouched
    std::vector<std::vector<uint64_t>> words = tb.read_buffers();
    bool buffers_ok = true;
    for (int n = 0; n < kWindow; n++) {
        int lane = n & 1;
        int k = n >> 1;
        uint64_t tx = mask_bits(job.u_re[n], 16) | (mask_bits(job.u_im[n], 16) << 16);
        if ((words[lane][k] & 0xFFFFFFFFull) != tx) buffers_ok = false;
        uint64_t obs = words[2 + lane][k];
        if (n >= kFirst && job.num_basis > 0) {
            uint64_t z = mask_bits(ref.z_re[n - kFirst], 19) |
                         (mask_bits(ref.z_im[n - kFirst], 19) << 19);
            if (obs != z) {
                if (buffers_ok) {
                    std::printf("  %s: n %d z %llx, expected %llx\n", name.c_str(), n,
                                (unsigned long long)obs, (unsigned long long)z);
                }
                buffers_ok = false;
            }
        } else {
            uint64_t e = mask_bits(job.e_re[n], 18) | (mask_bits(job.e_im[n], 18) << 18);
            if ((obs & ((uint64_t(1) << 36) - 1)) != e) buffers_ok = false;
        }
    }
    check(buffers_ok, name + "_target_words");

    // A and B against NumPy, RTL mantissas and exponents from the exact values
    if (job.num_basis > 0) {
        std::vector<std::pair<int64_t, int64_t>> exact;
        bool ran = numpy_entries(ref, job.num_basis, exact);
        check(ran, name + "_numpy_ran");
        bool model_ok = ran;
        for (int k = 0; ran && k < ref.entries; k++) {
            if (exact[k].first != ref.ne[k].re || exact[k].second != ref.ne[k].im) model_ok = false;
        }
        check(model_ok, name + "_model_vs_numpy");

        // read the RTL entries once more and compare with the NumPy values
        bool rtl_ok = ran;
        for (int k = 0; ran && k < ref.entries; k++) {
            tb.top->ne_a_req = 1;
            tb.top->ne_a_addr = k;
            int wait = 0;
            while (!tb.top->ne_a_ack && wait < 100) {
                tb.tick();
                wait++;
            }
            Entry expect = block_float(exact[k].first, exact[k].second);
            uint64_t lo = get_bits(tb.top->ne_a_data, 0, 64);
            uint64_t hi = get_bits(tb.top->ne_a_data, 64, 8);
            if (wait >= 100 || !entry_matches(lo, hi, expect)) {
                if (rtl_ok) {
                    std::printf("  %s: entry %d is %llx %llx, expected %llx %llx exp %d\n",
                                name.c_str(), k, (unsigned long long)hi, (unsigned long long)lo,
                                (unsigned long long)mask_bits(expect.mant_im, 32),
                                (unsigned long long)mask_bits(expect.mant_re, 32), expect.exp);
                }
                rtl_ok = false;
            }
            tb.tick();
            tb.top->ne_a_req = 0;
            tb.tick();
        }
        check(rtl_ok, name + "_rtl_vs_numpy");
    }

    for (int k = 0; k < ref.entries; k++) {
        tb.ne_old[k].known = true;
        tb.ne_old[k].entry = ref.ne[k];
    }
    tb.current = nullptr;
    tb.current_entries = 0;
    return clocks;
}

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
    Bench tb(argc, argv);
    std::string self = argv[0];
    size_t slash = self.find_last_of('/');
    if (slash != std::string::npos) g_work_dir = self.substr(0, slash);
    std::srand(7);
    tb.reset();

    std::mt19937_64 rng(0xc0441);
    std::vector<uint64_t> clocks_at(kMaxBasis + 1, 0);
    JobOptions normal;

    // realistic window, full basis
    {
        Job job;
        job.name = "real32";
        random_basis(job, rng, 32);
        realistic_window(job, rng, 7000.0);
        realistic_vector(job, rng);
        job.mu = 0x8000;
        job.applied_bin = 40;
        clocks_at[32] = run_job(tb, job, normal);
    }

    // full-range random window, large vector, saturated target
    {
        Job job;
        job.name = "rand32";
        random_basis(job, rng, 32);
        random_window(job, rng);
        random_vector(job, rng);
        job.mu = 0xFFFF;
        job.applied_bin = 63;
        run_job(tb, job, normal);
    }

    // smaller bases, odd counts, term delays and bins at random
    const int counts[] = {16, 8, 5, 1, 2, 31};
    for (int count : counts) {
        Job job;
        job.name = "real" + std::to_string(count);
        random_basis(job, rng, count);
        realistic_window(job, rng, 4000.0 + double(rng() % 6000));
        if (count % 2) {
            random_vector(job, rng);
        } else {
            realistic_vector(job, rng);
        }
        job.mu = int(rng() & 0xFFFF);
        job.applied_bin = int(rng() % 64);
        uint64_t clocks = run_job(tb, job, normal);
        clocks_at[count] = clocks;
    }

    // no basis function, highest bin only
    {
        Job job;
        job.name = "none";
        random_basis(job, rng, 0);
        random_window(job, rng);
        run_job(tb, job, normal);
    }

    // abort in the middle of a job, then a clean job
    {
        Job job;
        job.name = "abort";
        random_basis(job, rng, 32);
        realistic_window(job, rng, 7000.0);
        realistic_vector(job, rng);
        JobOptions options;
        options.abort_after = 60000 + rng() % 1000;
        run_job(tb, job, options);

        Job after;
        after.name = "after_abort";
        random_basis(after, rng, 12);
        realistic_window(after, rng, 6000.0);
        realistic_vector(after, rng);
        after.mu = 0;
        after.applied_bin = 0;
        run_job(tb, after, normal);
    }

    // engine reset held: the window port reads the kept entries, the solver
    // port request is dropped
    {
        const int entries = 12 * 13 / 2 + 12;
        tb.top->clear = 1;
        tb.tick();
        bool window_ok = true;
        for (int k : {0, 1, entries / 2, entries - 1}) {
            tb.top->ne_b_req = 1;
            tb.top->ne_b_addr = k;
            int wait = 0;
            while (!tb.top->ne_b_ack && wait < 20) {
                tb.tick();
                wait++;
            }
            uint64_t lo = get_bits(tb.top->ne_b_data, 0, 64);
            uint64_t hi = get_bits(tb.top->ne_b_data, 64, 8);
            if (wait >= 20 || !tb.ne_old[k].known || !entry_matches(lo, hi, tb.ne_old[k].entry)) {
                window_ok = false;
            }
            tb.tick();
            tb.top->ne_b_req = 0;
            tb.tick();
        }
        check(window_ok, "clear_window_port_answers");

        tb.top->ne_a_req = 1;
        tb.top->ne_a_addr = 0;
        bool solver_ack = false;
        for (int c = 0; c < 16; c++) {
            tb.tick();
            solver_ack = solver_ack || tb.top->ne_a_ack;
        }
        tb.top->ne_a_req = 0;
        check(!solver_ack, "clear_solver_port_dropped");
        tb.top->clear = 0;
        for (int c = 0; c < 4; c++) tb.tick();
    }

    check(tb.port_a.stray_acks == 0 && tb.port_b.stray_acks == 0, "ports_no_stray_ack");
    check(tb.port_a.requests > 0 && tb.port_b.requests > 0, "ports_exercised");
    std::printf("clocks at 8, 16, 32 basis: %llu %llu %llu\n", (unsigned long long)clocks_at[8],
                (unsigned long long)clocks_at[16], (unsigned long long)clocks_at[32]);

    tb.top->final();
#if VM_COVERAGE
    tb.context->coveragep()->write();
#endif
    std::printf("%s: %d passed, %d failed\n", TB_NAME, g_passed, g_failed);
    return g_failed ? 1 : 0;
}
