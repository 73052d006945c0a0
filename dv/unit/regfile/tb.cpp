// ============================================================================
// tb.cpp : register file unit testbench
// ============================================================================

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhld_regfile.h"
#include "Vhld_regfile___024root.h"
#include "Vhld_regfile_hld_path_regs.h"
#include "verilated.h"
#include "verilated_cov.h"

// ----------------------------------------------------------------------------
// Register map, Headland-DFE Interface Specification sections 5.3 to 5.5
// ----------------------------------------------------------------------------
namespace {

constexpr int kPaths = 4;
constexpr int kCarriers = 2;
constexpr int kProtoLen = 25;
constexpr int kTerms = 8;
constexpr int kCounters = 5;
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlverr = 2;
constexpr uint64_t kWatchdog = 2000;

uint32_t path_base(int p) { return 0x1000u * (p + 1); }

enum Kind {
    K_UNMAPPED,
    K_ID,
    K_VERSION,
    K_CTRL,
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_IRQ_RAW,
    K_PATH_CTRL,
    K_PATH_STATUS,
    K_SWAP_REQ,
    K_BOUNDARY_PERIOD,
    K_BOUNDARY_OFFSET,
    K_SAMPLE_INDEX,
    K_SWAP_INDEX,
    K_SWITCH_INDEX,
    K_COUNT,
    K_THRESH1,
    K_THRESH2,
    K_COMMIT,
    K_CAR_CTRL,
    K_CAR_FREQ,
    K_CAR_WEIGHT,
    K_CAR_PROTO,
    K_TERM_CFG,
    K_LUT_STAGE,
    K_LUT
};

struct Decoded {
    Kind kind = K_UNMAPPED;
    int path = 0;
    int index = 0;  // counter, carrier, term
    int sub = 0;    // prototype tap, LUT entry
};

Decoded decode(uint32_t address) {
    Decoded d;
    uint32_t a = address & 0xFFFCu;
    if (a < 0x100u) {
        switch (a) {
            case 0x00: d.kind = K_ID; break;
            case 0x04: d.kind = K_VERSION; break;
            case 0x08: d.kind = K_CTRL; break;
            case 0x10: d.kind = K_IRQ_STATUS; break;
            case 0x14: d.kind = K_IRQ_ENABLE; break;
            case 0x18: d.kind = K_IRQ_RAW; break;
            default: break;
        }
        return d;
    }
    if (a < 0x1000u || a >= 0x5000u) return d;
    d.path = static_cast<int>(a / 0x1000u) - 1;
    uint32_t o = a % 0x1000u;
    switch (o) {
        case 0x000: d.kind = K_PATH_CTRL; return d;
        case 0x004: d.kind = K_PATH_STATUS; return d;
        case 0x008: d.kind = K_SWAP_REQ; return d;
        case 0x00C: d.kind = K_BOUNDARY_PERIOD; return d;
        case 0x010: d.kind = K_BOUNDARY_OFFSET; return d;
        case 0x014: d.kind = K_SAMPLE_INDEX; return d;
        case 0x018: d.kind = K_SWAP_INDEX; return d;
        case 0x01C: d.kind = K_SWITCH_INDEX; return d;
        case 0x040: d.kind = K_THRESH1; return d;
        case 0x044: d.kind = K_THRESH2; return d;
        case 0x048: d.kind = K_COMMIT; return d;
        case 0x240: d.kind = K_LUT_STAGE; return d;
        default: break;
    }
    if (o >= 0x020 && o <= 0x030) {
        d.kind = K_COUNT;
        d.index = static_cast<int>((o - 0x020) / 4);
        return d;
    }
    for (int c = 0; c < kCarriers; ++c) {
        if (o == 0x050u + 16u * c) { d.kind = K_CAR_CTRL; d.index = c; return d; }
        if (o == 0x054u + 16u * c) { d.kind = K_CAR_FREQ; d.index = c; return d; }
        if (o == 0x058u + 16u * c) { d.kind = K_CAR_WEIGHT; d.index = c; return d; }
        for (int k = 0; k < kProtoLen; ++k) {
            if (o == 0x100u + 128u * c + 4u * k) {
                d.kind = K_CAR_PROTO;
                d.index = c;
                d.sub = k;
                return d;
            }
        }
    }
    for (int t = 0; t < kTerms; ++t) {
        if (o == 0x200u + 4u * t) { d.kind = K_TERM_CFG; d.index = t; return d; }
    }
    if (o >= 0x800u) {
        d.kind = K_LUT;
        d.index = static_cast<int>((o - 0x800u) / 256u);
        d.sub = static_cast<int>(((o - 0x800u) % 256u) / 4u);
        return d;
    }
    return d;
}

uint32_t sext16(uint32_t v) { return (v & 0x8000u) ? (v | 0xFFFF0000u) : (v & 0xFFFFu); }

// ----------------------------------------------------------------------------
// Path stand-in: status that follows the commands a clock or two later
// ----------------------------------------------------------------------------
struct PathStub {
    int latency = 1;
    bool commit_int = false;
    bool commit_hist[2] = {};
    int commit_left = 0;
    bool armed_int = false;
    bool armed_hist[2] = {};
    int armed_left = 0;
    int drain_left = 0;
    bool blocked_hist[2] = {};
    bool cfr_bank = false;
    bool cfr_active = false;
    bool dpd_bank = false;
    bool dpd_valid = false;
    uint32_t sample_index = 0;
    uint32_t swap_index = 0;
    uint32_t switch_index = 0;
    uint32_t term_cfg[kTerms] = {};
    int commit_min = 1;
    int commit_max = 40;
    int armed_min = 1;
    int armed_max = 8;
    int drain_min = 0;
    int drain_max = 19;

    bool blocked_int() const { return armed_int || drain_left > 0; }
    // Status reported latency clocks after the command clock
    bool commit_vis() const { return latency == 1 ? commit_int : commit_hist[latency - 2]; }
    bool armed_vis() const { return latency == 1 ? armed_int : armed_hist[latency - 2]; }
    bool blocked_vis() const { return latency == 1 ? blocked_int() : blocked_hist[latency - 2]; }

    // Specification view: pending from the accepted write until the path's
    // own report ends
    bool commit_busy() const { return commit_int || commit_vis(); }
    bool swap_busy() const { return armed_int || armed_vis(); }
    bool write_blocked() const { return swap_busy() || blocked_int() || blocked_vis(); }

    void reset() {
        int keep_latency = latency;
        int keep_min = commit_min;
        int keep_max = commit_max;
        int keep_armed_min = armed_min;
        int keep_armed_max = armed_max;
        int keep_drain = drain_max;
        int keep_drain_min = drain_min;
        *this = PathStub();
        latency = keep_latency;
        commit_min = keep_min;
        commit_max = keep_max;
        armed_min = keep_armed_min;
        armed_max = keep_armed_max;
        drain_max = keep_drain;
        drain_min = keep_drain_min;
    }
};

// ----------------------------------------------------------------------------
// Reference model of the register file
// ----------------------------------------------------------------------------
struct PathRegs {
    uint32_t path_ctrl = 0;
    uint32_t boundary_period = 1;
    uint32_t boundary_offset = 0;
    uint32_t thresh1 = 0;
    uint32_t thresh2 = 0;
    uint32_t car_enable[kCarriers] = {};
    uint32_t car_freq[kCarriers] = {};
    uint32_t car_weight[kCarriers] = {};
    uint32_t car_proto[kCarriers][kProtoLen] = {};
    uint32_t lut_stage = 0;
    uint32_t count[kCounters] = {};
};

struct Pulses {
    bool cfr_commit = false;
    bool swap_req = false;
    bool boundary_restart = false;
    bool term_wr = false;
    int term_sel = 0;
    uint32_t term_wdata = 0;
    bool lut_wr = false;
    int lut_term = 0;
    int lut_idx = 0;
    uint64_t lut_wdata = 0;
    bool count_clear[kCounters] = {};
};

struct Model {
    // AXI state
    bool aw_held = false;
    bool w_held = false;
    uint32_t aw_addr = 0;
    uint32_t w_data = 0;
    bool bvalid = false;
    uint32_t bresp = 0;
    bool ar_held = false;
    bool sample = false;
    uint32_t ar_addr = 0;
    bool rvalid = false;
    uint32_t rdata = 0;
    uint32_t rresp = 0;

    // registers
    uint32_t ctrl = 0;
    uint32_t irq_enable = 0;
    uint32_t irq_raw = 0;
    PathRegs path[kPaths];

    void reset() { *this = Model(); }

    uint32_t status_word(int p, const PathStub& s) const {
        const PathRegs& r = path[p];
        return (r.path_ctrl & 1u) | (s.dpd_bank ? 2u : 0u) | (s.dpd_valid ? 4u : 0u) |
               (s.swap_busy() ? 8u : 0u) | (s.write_blocked() ? 16u : 0u) |
               (s.cfr_bank ? 32u : 0u) | (s.cfr_active ? 64u : 0u) |
               (s.commit_busy() ? 128u : 0u);
    }

    void read(uint32_t address, const PathStub* stub, uint32_t& data, uint32_t& resp) const {
        Decoded d = decode(address);
        data = 0;
        resp = kOkay;
        const PathRegs& r = path[d.path];
        const PathStub& s = stub[d.path];
        switch (d.kind) {
            case K_UNMAPPED: resp = kSlverr; break;
            case K_ID: data = 0x484C4446u; break;
            case K_VERSION: data = 0x00010000u; break;
            case K_CTRL: data = ctrl; break;
            case K_IRQ_STATUS: data = irq_raw & irq_enable; break;
            case K_IRQ_ENABLE: data = irq_enable; break;
            case K_IRQ_RAW: data = irq_raw; break;
            case K_PATH_CTRL: data = r.path_ctrl; break;
            case K_PATH_STATUS: data = status_word(d.path, s); break;
            case K_SWAP_REQ: data = 0; break;
            case K_BOUNDARY_PERIOD: data = r.boundary_period; break;
            case K_BOUNDARY_OFFSET: data = r.boundary_offset; break;
            case K_SAMPLE_INDEX: data = s.sample_index; break;
            case K_SWAP_INDEX: data = s.swap_index; break;
            case K_SWITCH_INDEX: data = s.switch_index; break;
            case K_COUNT: data = r.count[d.index]; break;
            case K_THRESH1: data = r.thresh1; break;
            case K_THRESH2: data = r.thresh2; break;
            case K_COMMIT: data = 0; break;
            case K_CAR_CTRL: data = r.car_enable[d.index]; break;
            case K_CAR_FREQ: data = sext16(r.car_freq[d.index]); break;
            case K_CAR_WEIGHT: data = r.car_weight[d.index]; break;
            case K_CAR_PROTO: data = sext16(r.car_proto[d.index][d.sub]); break;
            case K_TERM_CFG: data = s.term_cfg[d.index] & 0x1Fu; break;
            case K_LUT_STAGE: data = r.lut_stage; break;
            case K_LUT: resp = kSlverr; break;
        }
    }

    // Applies one performed write, returns the response
    uint32_t write(uint32_t address, uint32_t data, const PathStub* stub, Pulses* pulses) {
        Decoded d = decode(address);
        PathRegs& r = path[d.path];
        const PathStub& s = stub[d.path];
        Pulses& out = pulses[d.path];
        bool one = (data & 1u) != 0;
        switch (d.kind) {
            case K_UNMAPPED:
            case K_ID:
            case K_VERSION:
            case K_IRQ_RAW:
            case K_PATH_STATUS:
            case K_SAMPLE_INDEX:
            case K_SWAP_INDEX:
            case K_SWITCH_INDEX: return kSlverr;
            case K_CTRL: ctrl = data & 1u; return kOkay;
            case K_IRQ_STATUS: irq_clear_mask = data; return kOkay;
            case K_IRQ_ENABLE: irq_enable = data & 0x0FFFFFFFu; return kOkay;
            case K_PATH_CTRL: r.path_ctrl = data & 1u; return kOkay;
            case K_SWAP_REQ:
                if (one && s.swap_busy()) return kSlverr;
                out.swap_req = one;
                return kOkay;
            case K_BOUNDARY_PERIOD:
                r.boundary_period = data & 0xFFFFFFu;
                out.boundary_restart = true;
                return kOkay;
            case K_BOUNDARY_OFFSET:
                r.boundary_offset = data & 0xFFFFFFu;
                out.boundary_restart = true;
                return kOkay;
            case K_COUNT: out.count_clear[d.index] = true; return kOkay;
            case K_COMMIT:
                if (one && s.commit_busy()) return kSlverr;
                out.cfr_commit = one;
                return kOkay;
            case K_THRESH1:
            case K_THRESH2:
            case K_CAR_CTRL:
            case K_CAR_FREQ:
            case K_CAR_WEIGHT:
            case K_CAR_PROTO:
                if (s.commit_busy()) return kSlverr;
                if (d.kind == K_THRESH1) r.thresh1 = data & 0x7FFFu;
                if (d.kind == K_THRESH2) r.thresh2 = data & 0x7FFFu;
                if (d.kind == K_CAR_CTRL) r.car_enable[d.index] = data & 1u;
                if (d.kind == K_CAR_FREQ) r.car_freq[d.index] = data & 0xFFFFu;
                if (d.kind == K_CAR_WEIGHT) r.car_weight[d.index] = data & 0xFFFFu;
                if (d.kind == K_CAR_PROTO) r.car_proto[d.index][d.sub] = data & 0xFFFFu;
                return kOkay;
            case K_TERM_CFG:
                if (s.write_blocked()) return kSlverr;
                out.term_wr = true;
                out.term_sel = d.index;
                out.term_wdata = data & 0x1Fu;
                return kOkay;
            case K_LUT_STAGE: r.lut_stage = data & 0x3FFFFu; return kOkay;
            case K_LUT:
                if (s.write_blocked()) return kSlverr;
                out.lut_wr = true;
                out.lut_term = d.index;
                out.lut_idx = d.sub;
                out.lut_wdata = (static_cast<uint64_t>(data & 0x3FFFFu) << 18) | r.lut_stage;
                return kOkay;
        }
        return kSlverr;
    }

    uint32_t irq_clear_mask = 0;
};

// ----------------------------------------------------------------------------
// Master
// ----------------------------------------------------------------------------
struct Op {
    int id = 0;
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
};

struct Result {
    bool done = false;
    bool aborted = false;
    uint32_t data = 0;
    uint32_t resp = 0;
    uint64_t perform_cycle = 0;
};

struct Channel {
    std::deque<Op> queue;
    bool active = false;
    Op op;
    int addr_delay = 0;
    int data_delay = 0;
    bool addr_done = false;
    bool data_done = false;
    std::deque<int> waiting;  // ids waiting for a response
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
   public:
    explicit Bench(VerilatedContext* context) : dut(new Vhld_regfile(context)), rng(1) {
        // The specification's paths report within two clocks, path 2 takes three
        static const int kLatency[kPaths] = {1, 2, 3, 2};
        for (int p = 0; p < kPaths; ++p) stub[p].latency = kLatency[p];
    }

    std::unique_ptr<Vhld_regfile> dut;
    std::mt19937 rng;
    uint64_t cycle = 0;
    int passed = 0;
    int failed = 0;
    int mismatches = 0;
    uint64_t compared_cycles = 0;
    int printed = 0;

    bool rst_n = false;
    // rst_n of the previous clock: the synchronous reset shows at the ports one clock later
    bool run = false;
    bool started = false;
    Model model;
    PathStub stub[kPaths];
    Channel wr;
    Channel rd;
    std::vector<Result> results;
    int next_id = 0;

    // timing knobs
    int max_delay = 3;
    int bready_pct = 70;
    int rready_pct = 70;
    int event_pct = 0;
    int status_pct = 0;
    bool advance_index = false;

    // events raised in the clock of the next performed write
    uint32_t perform_events[kPaths] = {};
    bool perform_events_armed = false;

    // port values seen in the last clock
    bool last_awready = false;
    bool last_wready = false;
    bool last_arready = false;

    // one-clock event injection, bit k of path p per the port order
    uint32_t forced_events[kPaths] = {};
    std::function<void()> on_write_perform;
    std::function<void()> on_read_sample;

    // counts of pulse types seen, to show the random phase reached them
    int seen_commit = 0;
    int seen_swap = 0;
    int seen_restart = 0;
    int seen_term = 0;
    int seen_lut = 0;
    int seen_slverr_b = 0;
    int seen_slverr_r = 0;

    void check(bool ok, const std::string& what) {
        if (ok) {
            ++passed;
        } else {
            ++failed;
            std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle),
                        what.c_str());
        }
    }

    void mismatch(const char* name, uint64_t got, uint64_t exp, int p = -1) {
        ++mismatches;
        if (printed < 30) {
            ++printed;
            std::printf("MISMATCH cycle %llu path %d %s: got 0x%llx expected 0x%llx\n",
                        static_cast<unsigned long long>(cycle), p, name,
                        static_cast<unsigned long long>(got), static_cast<unsigned long long>(exp));
        }
    }

    static uint32_t rand_bits(std::mt19937& g) { return static_cast<uint32_t>(g()); }
    bool chance(int pct) { return static_cast<int>(rng() % 100) < pct; }

    // --- input drive --------------------------------------------------------
    void drive_master() {
        for (Channel* ch : {&wr, &rd}) {
            if (!ch->active && !ch->queue.empty() && rst_n) {
                ch->op = ch->queue.front();
                ch->queue.pop_front();
                ch->active = true;
                ch->addr_done = false;
                ch->data_done = !ch->op.write;
                ch->addr_delay = static_cast<int>(rng() % (max_delay + 1));
                ch->data_delay = static_cast<int>(rng() % (max_delay + 1));
            }
        }
        bool awvalid = wr.active && !wr.addr_done && wr.addr_delay == 0;
        bool wvalid = wr.active && !wr.data_done && wr.data_delay == 0;
        bool arvalid = rd.active && !rd.addr_done && rd.addr_delay == 0;
        dut->s_axil_awvalid = awvalid;
        dut->s_axil_awaddr = awvalid ? wr.op.addr : rand_bits(rng) & 0xFFFFu;
        dut->s_axil_awprot = rand_bits(rng) & 7u;
        dut->s_axil_wvalid = wvalid;
        dut->s_axil_wdata = wvalid ? wr.op.data : rand_bits(rng);
        dut->s_axil_wstrb = rand_bits(rng) & 15u;
        dut->s_axil_arvalid = arvalid;
        dut->s_axil_araddr = arvalid ? rd.op.addr : rand_bits(rng) & 0xFFFFu;
        dut->s_axil_arprot = rand_bits(rng) & 7u;
        dut->s_axil_bready = chance(bready_pct);
        dut->s_axil_rready = chance(rready_pct);
    }

    uint32_t events_this_cycle[kPaths] = {};

    // Engine stand-in: by default it maps nothing, so the engine ranges
    // answer SLVERR at once as before the engine existed
    std::function<void()> engine_hook;

    void drive_engine() {
        dut->eng_reg_wr_error = 1;
        dut->eng_reg_rd_valid = 1;
        dut->eng_reg_rd_error = 1;
        dut->eng_reg_rd_data = 0;
        dut->engine_owns = 0;
        dut->mode_req = 0;
        dut->mode = 0;
        dut->ev_job_fault = 0;
        dut->ev_quarantine = 0;
        dut->ev_deadline_miss = 0;
        if (engine_hook) engine_hook();
    }

    void drive_paths() {
        uint32_t ev[7] = {};
        for (int p = 0; p < kPaths; ++p) {
            PathStub& s = stub[p];
            uint32_t e = 0;
            if (rst_n) {
                for (int k = 0; k < 7; ++k) {
                    if (chance(event_pct)) e |= 1u << k;
                }
                e |= forced_events[p];
            }
            events_this_cycle[p] = e;
            for (int k = 0; k < 7; ++k) {
                if (e & (1u << k)) ev[k] |= 1u << p;
            }
        }
        dut->ev_underflow = ev[0];
        dut->ev_pulse1 = ev[1];
        dut->ev_clip1 = ev[2];
        dut->ev_pulse2 = ev[3];
        dut->ev_clip2 = ev[4];
        dut->ev_swap_done = ev[5];
        dut->ev_cfr_switch = ev[6];

        uint32_t commit = 0, cfr_bank = 0, cfr_active = 0, dpd_bank = 0, dpd_valid = 0;
        uint32_t armed = 0, blocked = 0;
        for (int p = 0; p < kPaths; ++p) {
            const PathStub& s = stub[p];
            commit |= (s.commit_vis() ? 1u : 0u) << p;
            cfr_bank |= (s.cfr_bank ? 1u : 0u) << p;
            cfr_active |= (s.cfr_active ? 1u : 0u) << p;
            dpd_bank |= (s.dpd_bank ? 1u : 0u) << p;
            dpd_valid |= (s.dpd_valid ? 1u : 0u) << p;
            armed |= (s.armed_vis() ? 1u : 0u) << p;
            blocked |= (s.blocked_vis() ? 1u : 0u) << p;
            dut->sample_index[p] = s.sample_index;
            dut->swap_index[p] = s.swap_index;
            dut->switch_index[p] = s.switch_index;
        }
        drive_engine();

        dut->commit_pending = commit;
        dut->cfr_bank = cfr_bank;
        dut->cfr_active = cfr_active;
        dut->dpd_bank = dpd_bank;
        dut->dpd_valid = dpd_valid;
        dut->swap_armed = armed;
        dut->dpd_write_blocked = blocked;

        // DPD_TERM_CFG read data, 5 bits per term, 40 bits per path
        for (int w = 0; w < 5; ++w) dut->dpd_term_rdata[w] = 0;
        for (int p = 0; p < kPaths; ++p) {
            for (int t = 0; t < kTerms; ++t) {
                int bit = p * 40 + t * 5;
                for (int b = 0; b < 5; ++b) {
                    if (stub[p].term_cfg[t] & (1u << b)) {
                        dut->dpd_term_rdata[(bit + b) / 32] |= 1u << ((bit + b) % 32);
                    }
                }
            }
        }
    }

    // --- bit helpers for wide outputs ---------------------------------------
    template <typename W>
    static uint32_t field(const W& words, int lsb, int width) {
        uint64_t v = 0;
        for (int b = 0; b < width; ++b) {
            int bit = lsb + b;
            if ((words[bit / 32] >> (bit % 32)) & 1u) v |= 1ull << b;
        }
        return static_cast<uint32_t>(v);
    }
    template <typename W>
    static uint64_t field64(const W& words, int lsb, int width) {
        uint64_t v = 0;
        for (int b = 0; b < width; ++b) {
            int bit = lsb + b;
            if ((words[bit / 32] >> (bit % 32)) & 1u) v |= 1ull << b;
        }
        return v;
    }
    static uint32_t bitof(uint64_t v, int b) { return static_cast<uint32_t>((v >> b) & 1u); }

    // --- one clock ----------------------------------------------------------
    void step() {
        dut->rst_n = rst_n;
        if (perform_events_armed && rst_n && model.aw_held && model.w_held && !model.bvalid) {
            for (int p = 0; p < kPaths; ++p) forced_events[p] |= perform_events[p];
            perform_events_armed = false;
        }
        drive_master();
        drive_paths();
        dut->clk = 0;
        dut->eval();
        last_awready = dut->s_axil_awready;
        last_wready = dut->s_axil_wready;
        last_arready = dut->s_axil_arready;

        Pulses pulses[kPaths];
        bool write_now = rst_n && model.aw_held && model.w_held && !model.bvalid;
        bool sample_now = rst_n && model.sample;

        // Model reads and writes of this clock, read first so it sees old values
        uint32_t sampled_data = 0, sampled_resp = 0;
        if (sample_now) {
            model.read(model.ar_addr, stub, sampled_data, sampled_resp);
            if (on_read_sample) on_read_sample();
        }
        uint32_t write_resp = 0;
        Model before = model;
        model.irq_clear_mask = 0;
        if (write_now) {
            write_resp = model.write(model.aw_addr, model.w_data, stub, pulses);
            if (write_resp != kOkay) {
                // A refused write changes nothing
                Model keep = before;
                keep.irq_clear_mask = 0;
                model = keep;
                for (auto& pl : pulses) pl = Pulses();
            }
        }

        compare(before, pulses);

        // Handshakes from the model's expected readies
        bool aw_hs = rst_n && run && dut->s_axil_awvalid && !before.aw_held;
        bool w_hs = rst_n && run && dut->s_axil_wvalid && !before.w_held;
        bool b_hs = rst_n && before.bvalid && dut->s_axil_bready;
        bool ar_hs = rst_n && run && dut->s_axil_arvalid && !before.ar_held;
        bool r_hs = rst_n && before.rvalid && dut->s_axil_rready;

        // Master bookkeeping
        if (rst_n) {
            for (Channel* ch : {&wr, &rd}) {
                if (ch->active) {
                    if (!ch->addr_done && ch->addr_delay > 0) --ch->addr_delay;
                    if (!ch->data_done && ch->data_delay > 0) --ch->data_delay;
                }
            }
            if (aw_hs) wr.addr_done = true;
            if (w_hs) wr.data_done = true;
            if (wr.active && wr.addr_done && wr.data_done) {
                wr.waiting.push_back(wr.op.id);
                wr.active = false;
            }
            if (ar_hs) {
                rd.addr_done = true;
                rd.waiting.push_back(rd.op.id);
                rd.active = false;
            }
            if (write_now && !wr.waiting.empty()) {
                results[wr.waiting.front()].perform_cycle = cycle;
                if (on_write_perform) on_write_perform();
            }
            if (b_hs && !wr.waiting.empty()) {
                Result& r = results[wr.waiting.front()];
                r.done = true;
                r.resp = dut->s_axil_bresp;
                if (r.resp == kSlverr) ++seen_slverr_b;
                wr.waiting.pop_front();
            }
            if (r_hs && !rd.waiting.empty()) {
                Result& r = results[rd.waiting.front()];
                r.done = true;
                r.resp = dut->s_axil_rresp;
                r.data = dut->s_axil_rdata;
                if (r.resp == kSlverr) ++seen_slverr_r;
                rd.waiting.pop_front();
            }
        }

        // Model state update
        update_model(before, aw_hs, w_hs, b_hs, ar_hs, r_hs, write_now, write_resp, sample_now,
                     sampled_data, sampled_resp, pulses);
        update_stubs(pulses, before);

        dut->clk = 1;
        dut->eval();
        ++cycle;
        run = rst_n;
        started = true;
    }

    void compare(const Model& m, const Pulses* pulses) {
        ++compared_cycles;
        if (!started) return;
        if (!run) {
            if (dut->s_axil_awready || dut->s_axil_wready || dut->s_axil_arready ||
                dut->s_axil_bvalid || dut->s_axil_rvalid || dut->irq) {
                mismatch("ready/valid/irq during rst_n", 1, 0);
            }
            return;
        }
        auto cmp = [&](const char* name, uint64_t got, uint64_t exp, int p = -1) {
            if (got != exp) mismatch(name, got, exp, p);
        };
        cmp("awready", dut->s_axil_awready, !m.aw_held);
        cmp("wready", dut->s_axil_wready, !m.w_held);
        cmp("arready", dut->s_axil_arready, !m.ar_held);
        cmp("bvalid", dut->s_axil_bvalid, m.bvalid);
        cmp("rvalid", dut->s_axil_rvalid, m.rvalid);
        if (m.bvalid) cmp("bresp", dut->s_axil_bresp, m.bresp);
        if (m.rvalid) {
            cmp("rresp", dut->s_axil_rresp, m.rresp);
            cmp("rdata", dut->s_axil_rdata, m.rdata);
        }
        cmp("irq", dut->irq, (m.irq_raw & m.irq_enable) != 0);
        cmp("engine_reset", dut->engine_reset, m.ctrl & 1u);
        for (int p = 0; p < kPaths; ++p) {
            const PathRegs& r = m.path[p];
            const Pulses& pl = pulses[p];
            cmp("path_reset", bitof(dut->path_reset, p), r.path_ctrl, p);
            cmp("cfr_thresh1", (dut->cfr_thresh1 >> (15 * p)) & 0x7FFFu, r.thresh1, p);
            cmp("cfr_thresh2", (dut->cfr_thresh2 >> (15 * p)) & 0x7FFFu, r.thresh2, p);
            for (int c = 0; c < kCarriers; ++c) {
                int slot = p * kCarriers + c;
                cmp("car_enable", bitof(dut->car_enable, slot), r.car_enable[c], p);
                cmp("car_freq", field(dut->car_freq, 16 * slot, 16), r.car_freq[c], p);
                cmp("car_weight", field(dut->car_weight, 16 * slot, 16), r.car_weight[c], p);
                for (int k = 0; k < kProtoLen; ++k) {
                    int lsb = ((p * kCarriers + c) * kProtoLen + k) * 16;
                    cmp("car_proto", field(dut->car_proto, lsb, 16), r.car_proto[c][k], p);
                }
            }
            cmp("boundary_period", field(dut->boundary_period, 24 * p, 24), r.boundary_period, p);
            cmp("boundary_offset", field(dut->boundary_offset, 24 * p, 24), r.boundary_offset, p);
            cmp("cfr_commit", bitof(dut->cfr_commit, p), pl.cfr_commit, p);
            cmp("swap_req", bitof(dut->swap_req, p), pl.swap_req, p);
            cmp("boundary_restart", bitof(dut->boundary_restart, p), pl.boundary_restart, p);
            cmp("dpd_term_wr", bitof(dut->dpd_term_wr, p), pl.term_wr, p);
            cmp("dpd_lut_wr", bitof(dut->dpd_lut_wr, p), pl.lut_wr, p);
            if (pl.term_wr) {
                cmp("dpd_term_sel", (dut->dpd_term_sel >> (3 * p)) & 7u, pl.term_sel, p);
                cmp("dpd_term_wdata", (dut->dpd_term_wdata >> (5 * p)) & 31u, pl.term_wdata, p);
            }
            if (pl.lut_wr) {
                cmp("dpd_lut_term", (dut->dpd_lut_term >> (3 * p)) & 7u, pl.lut_term, p);
                cmp("dpd_lut_idx", (dut->dpd_lut_idx >> (6 * p)) & 63u, pl.lut_idx, p);
                cmp("dpd_lut_wdata", field64(dut->dpd_lut_wdata, 36 * p, 36), pl.lut_wdata, p);
            }
            if (pl.cfr_commit) ++seen_commit;
            if (pl.swap_req) ++seen_swap;
            if (pl.boundary_restart) ++seen_restart;
            if (pl.term_wr) ++seen_term;
            if (pl.lut_wr) ++seen_lut;
        }
    }

    void update_model(const Model& before, bool aw_hs, bool w_hs, bool b_hs, bool ar_hs,
                      bool r_hs, bool write_now, uint32_t write_resp, bool sample_now,
                      uint32_t sampled_data, uint32_t sampled_resp, const Pulses* pulses) {
        if (!rst_n) {
            model.reset();
            return;
        }
        Model& m = model;
        // AXI channels
        if (aw_hs) {
            m.aw_held = true;
            m.aw_addr = dut->s_axil_awaddr;
        }
        if (w_hs) {
            m.w_held = true;
            m.w_data = dut->s_axil_wdata;
        }
        if (write_now) {
            m.bvalid = true;
            m.bresp = write_resp;
        }
        if (b_hs) {
            m.bvalid = false;
            m.aw_held = false;
            m.w_held = false;
        }
        m.sample = false;
        if (ar_hs) {
            m.ar_held = true;
            m.sample = true;
            m.ar_addr = dut->s_axil_araddr;
        }
        if (sample_now) {
            m.rvalid = true;
            m.rdata = sampled_data;
            m.rresp = sampled_resp;
        }
        if (r_hs) {
            m.rvalid = false;
            m.ar_held = false;
        }

        // Interrupt flags, a clear meeting an event keeps the flag
        uint32_t raw = before.irq_raw & ~(write_now ? m.irq_clear_mask : 0u) & 0xFFFFu;
        for (int p = 0; p < kPaths; ++p) {
            uint32_t e = events_this_cycle[p];
            if (e & (1u << 5)) raw |= 1u << (0 + p);
            if (e & (1u << 6)) raw |= 1u << (4 + p);
            if (e & ((1u << 2) | (1u << 4))) raw |= 1u << (8 + p);
            if (e & (1u << 0)) raw |= 1u << (12 + p);
        }
        m.irq_raw = raw;
        m.irq_clear_mask = 0;

        // Counters: path reset wins, a clearing write keeps its clock's event
        static const int kEventOfCounter[kCounters] = {0, 1, 2, 3, 4};
        for (int p = 0; p < kPaths; ++p) {
            for (int k = 0; k < kCounters; ++k) {
                bool ev = (events_this_cycle[p] >> kEventOfCounter[k]) & 1u;
                uint32_t& c = m.path[p].count[k];
                if (before.path[p].path_ctrl & 1u) {
                    c = 0;
                } else if (pulses[p].count_clear[k]) {
                    c = ev ? 1u : 0u;
                } else if (ev && c != 0xFFFFFFFFu) {
                    ++c;
                }
            }
        }
    }

    void update_stubs(const Pulses* pulses, const Model& before) {
        for (int p = 0; p < kPaths; ++p) {
            PathStub& s = stub[p];
            if (!rst_n) {
                s.reset();
                continue;
            }
            bool in_reset = (before.path[p].path_ctrl & 1u) != 0;
            s.commit_hist[1] = s.commit_hist[0];
            s.commit_hist[0] = s.commit_int;
            s.armed_hist[1] = s.armed_hist[0];
            s.armed_hist[0] = s.armed_int;
            s.blocked_hist[1] = s.blocked_hist[0];
            s.blocked_hist[0] = s.blocked_int();

            // commit: dropped by a path held in reset, cancelled by a path reset
            if (pulses[p].cfr_commit && !in_reset) {
                s.commit_int = true;
                s.commit_left = s.commit_min +
                                static_cast<int>(rng() % (s.commit_max - s.commit_min + 1));
                s.switch_index = rand_bits(rng);
            } else if (in_reset) {
                s.commit_int = false;
            } else if (s.commit_int && --s.commit_left <= 0) {
                s.commit_int = false;
                s.cfr_bank = !s.cfr_bank;
                s.cfr_active = chance(50);
            }

            // swap: armed, then the drain blocks bank writes
            if (pulses[p].swap_req) {
                s.armed_int = true;
                s.armed_left =
                    s.armed_min + static_cast<int>(rng() % (s.armed_max - s.armed_min + 1));
            } else if (s.armed_int && --s.armed_left <= 0) {
                s.armed_int = false;
                s.drain_left =
                    s.drain_min + static_cast<int>(rng() % (s.drain_max - s.drain_min + 1));
                s.dpd_bank = !s.dpd_bank;
                s.dpd_valid = true;
                s.swap_index = rand_bits(rng);
            } else if (s.drain_left > 0) {
                --s.drain_left;
            }

            if (pulses[p].term_wr) s.term_cfg[pulses[p].term_sel] = pulses[p].term_wdata;
            if (chance(status_pct)) s.sample_index = rand_bits(rng);
            if (chance(status_pct)) s.cfr_active = !s.cfr_active;
            if (chance(status_pct)) s.dpd_valid = !s.dpd_valid;
            if (chance(status_pct)) s.cfr_bank = !s.cfr_bank;
            if (chance(status_pct)) s.dpd_bank = !s.dpd_bank;
            if (advance_index && !in_reset && chance(50)) ++s.sample_index;
        }
        for (auto& f : forced_events) f = 0;
    }

    // --- blocking accesses --------------------------------------------------
    int enqueue(bool write, uint32_t addr, uint32_t data) {
        Op op;
        op.id = next_id++;
        op.write = write;
        op.addr = addr;
        op.data = data;
        results.push_back(Result());
        (write ? wr : rd).queue.push_back(op);
        return op.id;
    }

    bool wait_for(int id) {
        uint64_t start = cycle;
        while (!results[id].done) {
            if (cycle - start > kWatchdog) {
                check(false, "watchdog: access did not complete");
                return false;
            }
            step();
        }
        return true;
    }

    uint32_t write(uint32_t addr, uint32_t data) {
        int id = enqueue(true, addr, data);
        wait_for(id);
        return results[id].resp;
    }

    uint32_t read(uint32_t addr, uint32_t* resp = nullptr) {
        int id = enqueue(false, addr, 0);
        wait_for(id);
        if (resp) *resp = results[id].resp;
        return results[id].data;
    }

    // Backdoor load of one counter register and of the model
    void preload(int p, int k, uint32_t value) {
        Vhld_regfile___024root* root = dut->rootp;
        Vhld_regfile_hld_path_regs* regs[kPaths] = {
            root->__PVT__hld_regfile__DOT__g_path__BRA__0__KET____DOT__u_path_regs,
            root->__PVT__hld_regfile__DOT__g_path__BRA__1__KET____DOT__u_path_regs,
            root->__PVT__hld_regfile__DOT__g_path__BRA__2__KET____DOT__u_path_regs,
            root->__PVT__hld_regfile__DOT__g_path__BRA__3__KET____DOT__u_path_regs};
        Vhld_regfile_hld_path_regs* r = regs[p];
        IData* count[kCounters] = {&r->__PVT__g_count__BRA__0__KET____DOT__u_counter__DOT__count_reg,
                                   &r->__PVT__g_count__BRA__1__KET____DOT__u_counter__DOT__count_reg,
                                   &r->__PVT__g_count__BRA__2__KET____DOT__u_counter__DOT__count_reg,
                                   &r->__PVT__g_count__BRA__3__KET____DOT__u_counter__DOT__count_reg,
                                   &r->__PVT__g_count__BRA__4__KET____DOT__u_counter__DOT__count_reg};
        *count[k] = value;
#if VM_COVERAGE
        // A coverage build keeps count_next as a variable of its own, evaluated
        // only when its inputs change, so the preload goes there as well.
        IData* next[kCounters] = {&r->__PVT__g_count__BRA__0__KET____DOT__u_counter__DOT__count_next,
                                  &r->__PVT__g_count__BRA__1__KET____DOT__u_counter__DOT__count_next,
                                  &r->__PVT__g_count__BRA__2__KET____DOT__u_counter__DOT__count_next,
                                  &r->__PVT__g_count__BRA__3__KET____DOT__u_counter__DOT__count_next,
                                  &r->__PVT__g_count__BRA__4__KET____DOT__u_counter__DOT__count_next};
        *next[k] = value;
#endif
        model.path[p].count[k] = value;
    }

    void idle(int n) {
        for (int i = 0; i < n; ++i) step();
    }

    void drain() {
        uint64_t start = cycle;
        while (!wr.queue.empty() || !rd.queue.empty() || wr.active || rd.active ||
               !wr.waiting.empty() || !rd.waiting.empty()) {
            if (cycle - start > 100 * kWatchdog) {
                check(false, "watchdog: traffic did not drain");
                return;
            }
            step();
        }
    }

    void reset(int n) {
        rst_n = false;
        for (Channel* ch : {&wr, &rd}) {
            for (int id : ch->waiting) results[id].aborted = results[id].done = true;
            if (ch->active) results[ch->op.id].aborted = results[ch->op.id].done = true;
            for (const Op& op : ch->queue) results[op.id].aborted = results[op.id].done = true;
            ch->waiting.clear();
            ch->queue.clear();
            ch->active = false;
        }
        idle(n);
        rst_n = true;
    }
};

}  // namespace

// ----------------------------------------------------------------------------
// Reset values and field masks, Interface Specification sections 5.4 and 5.5
// ----------------------------------------------------------------------------
namespace {

enum Access { RW, RO, RC, W1C, WO, WW };

struct RegSpec {
    const char* name;
    uint32_t offset;
    Access access;
    uint32_t reset;
    uint32_t mask;  // writable field bits
    bool is_signed16;
};

const RegSpec kGlobalRegs[] = {
    {"ID", 0x0000, RO, 0x484C4446u, 0, false},
    {"VERSION", 0x0004, RO, 0x00010000u, 0, false},
    {"CTRL", 0x0008, RW, 0, 0x1u, false},
    {"IRQ_STATUS", 0x0010, W1C, 0, 0, false},
    {"IRQ_ENABLE", 0x0014, RW, 0, 0x0FFFFFFFu, false},
    {"IRQ_RAW", 0x0018, RO, 0, 0, false},
};

std::vector<RegSpec> path_regs() {
    std::vector<RegSpec> v = {
        {"PATH_CTRL", 0x000, RW, 0, 0x1u, false},
        {"PATH_STATUS", 0x004, RO, 0, 0, false},
        {"SWAP_REQ", 0x008, WO, 0, 0, false},
        {"BOUNDARY_PERIOD", 0x00C, RW, 1, 0xFFFFFFu, false},
        {"BOUNDARY_OFFSET", 0x010, RW, 0, 0xFFFFFFu, false},
        {"SAMPLE_INDEX", 0x014, RO, 0, 0, false},
        {"SWAP_INDEX", 0x018, RO, 0, 0, false},
        {"SWITCH_INDEX", 0x01C, RO, 0, 0, false},
        {"UNDERFLOW_COUNT", 0x020, RC, 0, 0, false},
        {"CFR1_PULSE_COUNT", 0x024, RC, 0, 0, false},
        {"CFR1_CLIP_COUNT", 0x028, RC, 0, 0, false},
        {"CFR2_PULSE_COUNT", 0x02C, RC, 0, 0, false},
        {"CFR2_CLIP_COUNT", 0x030, RC, 0, 0, false},
        {"CFR_THRESH1", 0x040, RW, 0, 0x7FFFu, false},
        {"CFR_THRESH2", 0x044, RW, 0, 0x7FFFu, false},
        {"CFR_COMMIT", 0x048, WO, 0, 0, false},
        {"DPD_LUT_STAGE", 0x240, RW, 0, 0x3FFFFu, false},
    };
    static const char* car_names[3] = {"CAR_CTRL", "CAR_FREQ", "CAR_WEIGHT"};
    for (uint32_t c = 0; c < 2; ++c) {
        v.push_back({car_names[0], 0x050 + 16 * c, RW, 0, 0x1u, false});
        v.push_back({car_names[1], 0x054 + 16 * c, RW, 0, 0xFFFFu, true});
        v.push_back({car_names[2], 0x058 + 16 * c, RW, 0, 0xFFFFu, false});
        for (uint32_t k = 0; k < 25; ++k) {
            v.push_back({"CAR_PROTO", 0x100 + 128 * c + 4 * k, RW, 0, 0xFFFFu, true});
        }
    }
    for (uint32_t t = 0; t < 8; ++t) v.push_back({"DPD_TERM_CFG", 0x200 + 4 * t, RW, 0, 0x1Fu, false});
    return v;
}

uint32_t expect_rw(const RegSpec& r, uint32_t data) {
    uint32_t v = data & r.mask;
    if (r.is_signed16 && (v & 0x8000u)) v |= 0xFFFF0000u;
    return v;
}

char buffer[256];
const char* fmt(const char* f, ...) __attribute__((format(printf, 1, 2)));
const char* fmt(const char* f, ...) {
    va_list ap;
    va_start(ap, f);
    std::vsnprintf(buffer, sizeof(buffer), f, ap);
    va_end(ap);
    return buffer;
}

}  // namespace

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
namespace {

// Readable registers of one path, values that depend on nothing but this block
std::vector<uint32_t> snapshot(Bench& b, int p) {
    std::vector<uint32_t> v;
    for (const RegSpec& r : kGlobalRegs) v.push_back(b.read(r.offset));
    for (const RegSpec& r : path_regs()) {
        if (r.access == WO || r.offset == 0x004 || r.offset == 0x014 || r.offset == 0x018 ||
            r.offset == 0x01C) {
            continue;
        }
        v.push_back(b.read(path_base(p) + r.offset));
    }
    return v;
}

void test_reset_entry(Bench& b) {
    std::printf("-- reset and first clock\n");
    b.max_delay = 0;
    b.bready_pct = 100;
    b.rready_pct = 100;
    b.rst_n = false;
    b.idle(4);
    b.check(!b.last_awready && !b.last_wready && !b.last_arready,
            "readies low while rst_n is low");

    // Accesses are waiting when rst_n rises, so they meet the first clock
    int w = b.enqueue(true, 0x0014, 0x00000F0Fu);
    int r = b.enqueue(false, 0x0000, 0);
    b.rst_n = true;
    b.step();
    uint64_t first = b.cycle;
    b.step();
    b.check(b.last_awready && b.last_wready && b.last_arready,
            "awready, wready and arready are 1 in the first clock after reset ends");
    b.wait_for(w);
    b.wait_for(r);
    b.check(b.results[w].perform_cycle == first + 1,
            fmt("write accepted in the first clock is performed one clock later (%llu)",
                static_cast<unsigned long long>(b.results[w].perform_cycle - first)));
    b.check(b.results[r].resp == kOkay && b.results[r].data == 0x484C4446u,
            "read accepted in the first clock returns ID");
    b.check(b.read(0x0014) == 0x00000F0Fu, "write accepted in the first clock took effect");
    b.write(0x0014, 0);
}

// The AXI4-Lite port is behind rst_n only, so CTRL.ENGINE_RESET leaves
// every ready and every access of the register file as it was
void test_engine_reset(Bench& b) {
    std::printf("-- engine reset\n");
    b.max_delay = 0;
    b.bready_pct = 100;
    b.rready_pct = 100;
    b.check(b.write(0x0008, 1) == kOkay && b.dut->engine_reset == 1, "CTRL.ENGINE_RESET set");
    b.step();
    b.check(b.last_awready && b.last_wready && b.last_arready,
            "readies stay 1 while the engine reset is held");
    b.check(b.write(0x0014, 0x00000123u) == kOkay && b.read(0x0014) == 0x00000123u,
            "register access during the engine reset");
    b.check(b.read(0x0008) == 1, "CTRL reads back the engine reset");

    // Release, then a read and a write waiting for the first free clock
    int release = b.enqueue(true, 0x0008, 0);
    b.wait_for(release);
    b.check(b.dut->engine_reset == 0, "engine reset released");
    b.step();
    b.check(b.last_awready && b.last_wready && b.last_arready,
            "readies are 1 in the first clock after the release write");
    b.check(b.read(0x0014) == 0x00000123u, "register kept through the engine reset");
    b.write(0x0014, 0);
}

void test_reset_values(Bench& b) {
    std::printf("-- reset values\n");
    b.reset(3);
    int count = 0;
    for (const RegSpec& r : kGlobalRegs) {
        uint32_t resp = 0;
        uint32_t v = b.read(r.offset, &resp);
        b.check(resp == kOkay && v == r.reset, fmt("%s resets to 0x%08x, read 0x%08x", r.name,
                                                   r.reset, v));
        ++count;
    }
    for (int p = 0; p < kPaths; ++p) {
        for (const RegSpec& r : path_regs()) {
            uint32_t resp = 0;
            uint32_t v = b.read(path_base(p) + r.offset, &resp);
            b.check(resp == kOkay && v == r.reset,
                    fmt("path %d %s +0x%03x resets to 0x%x, read 0x%x resp %u", p, r.name,
                        r.offset, r.reset, v, resp));
            ++count;
        }
    }
    std::printf("   %d registers read after rst_n\n", count);
}

void test_read_write(Bench& b) {
    std::printf("-- RW registers, write and read back\n");
    int count = 0;
    const uint32_t patterns[3] = {0xFFFFFFFFu, 0x00000000u, 0};
    for (const RegSpec& r : kGlobalRegs) {
        if (r.access != RW) continue;
        for (int n = 0; n < 3; ++n) {
            uint32_t data = n == 2 ? Bench::rand_bits(b.rng) : patterns[n];
            b.check(b.write(r.offset, data) == kOkay, fmt("%s write OKAY", r.name));
            uint32_t v = b.read(r.offset);
            b.check(v == expect_rw(r, data), fmt("%s reads 0x%08x after writing 0x%08x", r.name,
                                                 v, data));
            ++count;
        }
        b.write(r.offset, 0);
    }
    for (int p = 0; p < kPaths; ++p) {
        for (const RegSpec& r : path_regs()) {
            if (r.access != RW) continue;
            if (r.offset == 0x000) continue;  // PATH_CTRL, covered with the path reset
            for (int n = 0; n < 3; ++n) {
                uint32_t data = n == 2 ? Bench::rand_bits(b.rng) : patterns[n];
                uint32_t addr = path_base(p) + r.offset;
                b.check(b.write(addr, data) == kOkay, fmt("path %d %s write OKAY", p, r.name));
                uint32_t v = b.read(addr);
                b.check(v == expect_rw(r, data),
                        fmt("path %d %s +0x%03x reads 0x%08x after writing 0x%08x", p, r.name,
                            r.offset, v, data));
                ++count;
            }
        }
    }
    std::printf("   %d write and read-back pairs\n", count);

    // Signed fields read back sign-extended
    b.write(path_base(2) + 0x054, 0x00008001u);
    b.check(b.read(path_base(2) + 0x054) == 0xFFFF8001u, "CAR_FREQ reads sign-extended");
    b.write(path_base(2) + 0x100 + 128 + 4 * 24, 0x7FFF8000u);
    b.check(b.read(path_base(2) + 0x100 + 128 + 4 * 24) == 0xFFFF8000u,
            "CAR_PROTO[1][24] reads sign-extended");
    b.write(path_base(2) + 0x058, 0xFFFF8000u);
    b.check(b.read(path_base(2) + 0x058) == 0x00008000u, "CAR_WEIGHT reads unsigned");
}

void test_access_types(Bench& b) {
    std::printf("-- RO, WO and WW access types\n");
    b.reset(2);
    for (int p = 0; p < kPaths; ++p) {
        std::vector<uint32_t> before = snapshot(b, p);
        for (const RegSpec& r : kGlobalRegs) {
            if (r.access != RO) continue;
            b.check(b.write(r.offset, 0xFFFFFFFFu) == kSlverr, fmt("write to %s is SLVERR",
                                                                   r.name));
        }
        for (const RegSpec& r : path_regs()) {
            uint32_t addr = path_base(p) + r.offset;
            if (r.access == RO) {
                b.check(b.write(addr, 0xFFFFFFFFu) == kSlverr,
                        fmt("path %d write to %s is SLVERR", p, r.name));
            }
            if (r.access == WO) {
                uint32_t resp = 9;
                uint32_t v = b.read(addr, &resp);
                b.check(resp == kOkay && v == 0, fmt("path %d read of %s is 0 OKAY", p, r.name));
            }
        }
        b.check(snapshot(b, p) == before, fmt("path %d: refused RO writes changed nothing", p));
        for (int t = 0; t < kTerms; ++t) {
            for (int i : {0, 1, 37, 63}) {
                uint32_t resp = 0;
                uint32_t v = b.read(path_base(p) + 0x800 + 256 * t + 4 * i, &resp);
                b.check(resp == kSlverr && v == 0,
                        fmt("path %d read of DPD_LUT[%d][%d] is SLVERR", p, t, i));
            }
        }
    }
    // Low address bits are ignored
    b.check(b.read(0x0003) == 0x484C4446u, "ID read at byte address 3");
    b.check(b.write(path_base(1) + 0x041, 0x1234) == kOkay, "CFR_THRESH1 written at +0x41");
    b.check(b.read(path_base(1) + 0x040) == 0x1234, "CFR_THRESH1 holds the +0x41 write");
}

void test_unmapped(Bench& b) {
    std::printf("-- unmapped addresses\n");
    std::vector<uint32_t> addrs = {0x000C, 0x001C, 0x0020, 0x0080, 0x00FC, 0x0100, 0x0104,
                                   0x0138, 0x0180, 0x0200, 0x0228, 0x0400, 0x0800, 0x0FFC,
                                   0x5000, 0x5FFC, 0x6000, 0x7FFC, 0x8000, 0x8010, 0xA400,
                                   0xBFFC, 0xC000, 0xE000, 0xFFFC};
    for (int p = 0; p < kPaths; ++p) {
        for (uint32_t o : {0x034u, 0x038u, 0x03Cu, 0x04Cu, 0x05Cu, 0x06Cu, 0x070u, 0x0FCu,
                           0x164u, 0x17Cu, 0x1E4u, 0x1FCu, 0x220u, 0x23Cu, 0x244u, 0x400u,
                           0x7FCu}) {
            addrs.push_back(path_base(p) + o);
        }
    }
    for (int p = 0; p < kPaths; ++p) {
        std::vector<uint32_t> before = snapshot(b, p);
        for (uint32_t a : addrs) {
            if (p == 0) {
                uint32_t resp = 0;
                uint32_t v = b.read(a, &resp);
                b.check(resp == kSlverr && v == 0, fmt("read of 0x%04x is SLVERR", a));
            }
            if (p == 0 || (a >= path_base(p) && a < path_base(p) + 0x1000)) {
                b.check(b.write(a, 0xFFFFFFFFu) == kSlverr, fmt("write of 0x%04x is SLVERR", a));
            }
        }
        b.check(snapshot(b, p) == before, fmt("path %d: unmapped writes changed nothing", p));
    }
}

void test_counters(Bench& b) {
    std::printf("-- event counters\n");
    b.reset(2);
    static const char* names[kCounters] = {"UNDERFLOW_COUNT", "CFR1_PULSE_COUNT",
                                           "CFR1_CLIP_COUNT", "CFR2_PULSE_COUNT",
                                           "CFR2_CLIP_COUNT"};
    for (int p = 0; p < kPaths; ++p) {
        for (int k = 0; k < kCounters; ++k) {
            uint32_t addr = path_base(p) + 0x020 + 4 * k;
            for (int n = 0; n < 3; ++n) {
                b.forced_events[p] = 1u << k;
                b.step();
                b.idle(1);
            }
            b.check(b.read(addr) == 3, fmt("path %d %s counts three events", p, names[k]));
            // other counters of this and other paths untouched
            b.check(b.read(path_base((p + 1) % kPaths) + 0x020 + 4 * k) == 0,
                    fmt("path %d %s unaffected by path %d", (p + 1) % kPaths, names[k], p));
            b.check(b.write(addr, 0x12345678u) == kOkay, fmt("path %d %s write OKAY", p, names[k]));
            b.check(b.read(addr) == 0, fmt("path %d %s cleared by a write", p, names[k]));

            // clear meeting an event
            b.forced_events[p] = 0;
            b.perform_events[p] = 1u << k;
            b.perform_events_armed = true;
            b.write(addr, 0);
            b.check(!b.perform_events_armed, "event placed in the clearing clock");
            b.check(b.read(addr) == 1,
                    fmt("path %d %s reads 1 after a clear that met an event", p, names[k]));
            b.perform_events[p] = 0;
            b.write(addr, 0);
        }
    }

    // Saturation, the counter register preloaded through the model hierarchy
    std::printf("   saturation uses a preload of the counter register\n");
    for (int p = 0; p < kPaths; ++p) {
        for (int k = 0; k < kCounters; ++k) {
            uint32_t addr = path_base(p) + 0x020 + 4 * k;
            b.preload(p, k, 0xFFFFFFFEu);
            b.idle(1);
            b.check(b.read(addr) == 0xFFFFFFFEu, fmt("path %d %s preload", p, names[k]));
            b.forced_events[p] = 1u << k;
            b.step();
            b.forced_events[p] = 1u << k;
            b.step();
            b.forced_events[p] = 1u << k;
            b.step();
            b.idle(1);
            b.check(b.read(addr) == 0xFFFFFFFFu, fmt("path %d %s saturates", p, names[k]));
            b.perform_events[p] = 1u << k;
            b.perform_events_armed = true;
            b.write(addr, 0);
            b.check(b.read(addr) == 1, fmt("path %d %s saturated, clear with event reads 1", p,
                                           names[k]));
            b.perform_events[p] = 0;
            b.preload(p, k, 0xFFFFFFFFu);
            b.write(addr, 0);
            b.check(b.read(addr) == 0, fmt("path %d %s saturated, clear reads 0", p, names[k]));
        }
    }
}

void test_path_reset(Bench& b) {
    std::printf("-- path reset\n");
    b.reset(2);
    for (int p = 0; p < kPaths; ++p) {
        for (int n = 0; n < 4; ++n) {
            b.forced_events[p] = 0x1Fu;
            b.step();
        }
        b.write(path_base(p) + 0x040, 0x321);
        b.write(path_base(p) + 0x00C, 77);
        b.check(b.write(path_base(p) + 0x000, 1) == kOkay, fmt("path %d PATH_CTRL.RESET set", p));
        b.check(((b.dut->path_reset >> p) & 1u) == 1, fmt("path %d path_reset output high", p));
        b.check((b.read(path_base(p) + 0x004) & 1u) == 1,
                fmt("path %d PATH_STATUS.RESET_ACTIVE", p));
        for (int k = 0; k < kCounters; ++k) {
            b.check(b.read(path_base(p) + 0x020 + 4 * k) == 0,
                    fmt("path %d counter %d cleared by the path reset", p, k));
        }
        b.forced_events[p] = 0x1Fu;
        b.step();
        b.idle(1);
        b.check(b.read(path_base(p) + 0x020) == 0,
                fmt("path %d counter holds 0 while the path is in reset", p));
        b.check(b.read(path_base(p) + 0x040) == 0x321 && b.read(path_base(p) + 0x00C) == 77,
                fmt("path %d configuration kept through the path reset", p));
        b.write(path_base(p) + 0x000, 0);
        b.check(((b.dut->path_reset >> p) & 1u) == 0, fmt("path %d path_reset released", p));
        b.forced_events[p] = 0x1u;
        b.step();
        b.idle(1);
        b.check(b.read(path_base(p) + 0x020) == 1, fmt("path %d counts again after reset", p));
    }
}

void test_commit_refusals(Bench& b) {
    std::printf("-- carrier commit refusals\n");
    b.reset(2);
    b.max_delay = 0;
    b.bready_pct = 100;
    b.rready_pct = 100;
    for (int p = 0; p < kPaths; ++p) {
        PathStub& s = b.stub[p];
        s.commit_min = 60;
        s.commit_max = 60;
        uint32_t base = path_base(p);
        b.write(base + 0x040, 0x100);
        b.write(base + 0x054, 0x2222);
        std::vector<uint32_t> before = snapshot(b, p);

        int id = b.enqueue(true, base + 0x048, 1);
        int second = b.enqueue(true, base + 0x048, 1);
        int shadow = b.enqueue(true, base + 0x040, 0x7FFF);
        b.wait_for(id);
        b.wait_for(second);
        b.wait_for(shadow);
        b.check(b.results[id].resp == kOkay, fmt("path %d first commit OKAY", p));
        b.check(b.results[second].resp == kSlverr,
                fmt("path %d (status latency %d) back-to-back commit SLVERR, %llu clocks after",
                    p, s.latency,
                    static_cast<unsigned long long>(b.results[second].perform_cycle -
                                                    b.results[id].perform_cycle)));
        b.check(b.results[shadow].resp == kSlverr, fmt("path %d threshold write SLVERR", p));

        // PATH_STATUS sampled in the clock after the commit was performed
        while (b.stub[p].commit_busy()) b.step();
        int commit = b.enqueue(true, base + 0x048, 1);
        b.step();
        int status = b.enqueue(false, base + 0x004, 0);
        b.wait_for(commit);
        b.wait_for(status);
        b.check(b.results[commit].resp == kOkay, fmt("path %d commit OKAY", p));
        b.check((b.results[status].data & 0x80u) != 0,
                fmt("path %d COMMIT_PENDING reads 1 in the clock after the commit", p));
        uint32_t st = b.read(base + 0x004);
        b.check((st & 0x80u) != 0, fmt("path %d PATH_STATUS.COMMIT_PENDING set", p));
        const uint32_t shadow_offsets[] = {0x040, 0x044, 0x050, 0x054, 0x058, 0x060,
                                           0x064, 0x068, 0x100, 0x160, 0x180, 0x1E0};
        for (uint32_t o : shadow_offsets) {
            b.check(b.write(base + o, 0x5A5A) == kSlverr,
                    fmt("path %d shadow +0x%03x write while pending is SLVERR", p, o));
        }
        b.check(b.write(base + 0x048, 1) == kSlverr, fmt("path %d commit while pending", p));
        b.check(b.write(base + 0x048, 0) == kOkay, fmt("path %d CFR_COMMIT of 0 is OKAY", p));
        b.check(b.write(base + 0x00C, 5) == kOkay && b.write(base + 0x240, 9) == kOkay,
                fmt("path %d non-shadow writes accepted while pending", p));
        b.write(base + 0x00C, 1);
        b.write(base + 0x240, 0);
        b.check(snapshot(b, p) == before, fmt("path %d: refused shadow writes changed nothing", p));

        while (b.stub[p].commit_busy()) b.step();
        b.check(b.write(base + 0x040, 0x7FFF) == kOkay,
                fmt("path %d shadow write after the switch is OKAY", p));
        b.check(b.write(base + 0x048, 1) == kOkay, fmt("path %d next commit OKAY", p));
        while (b.stub[p].commit_busy()) b.step();
        s.commit_min = 1;
        s.commit_max = 40;
    }
}

void test_swap_refusals(Bench& b) {
    std::printf("-- swap and inactive bank refusals\n");
    b.reset(2);
    b.max_delay = 0;
    b.bready_pct = 100;
    b.rready_pct = 100;
    for (int p = 0; p < kPaths; ++p) {
        uint32_t base = path_base(p);
        PathStub& s = b.stub[p];
        s.armed_min = 30;
        s.armed_max = 30;
        s.drain_min = 16;
        s.drain_max = 16;
        b.check(b.write(base + 0x200 + 4 * 3, 0x15) == kOkay, fmt("path %d term write OKAY", p));
        b.check(b.read(base + 0x200 + 4 * 3) == 0x15, fmt("path %d term reads back", p));
        b.write(base + 0x240, 0x2ABCDu);
        b.check(b.write(base + 0x800 + 256 * 5 + 4 * 17, 0x31234u) == kOkay,
                fmt("path %d LUT write OKAY", p));

        int swap = b.enqueue(true, base + 0x008, 1);
        b.step();
        int swap_status = b.enqueue(false, base + 0x004, 0);
        int term = b.enqueue(true, base + 0x200 + 4 * 3, 0x0A);
        int lut = b.enqueue(true, base + 0x800, 0x1);
        int again = b.enqueue(true, base + 0x008, 1);
        b.wait_for(swap);
        b.wait_for(term);
        b.wait_for(lut);
        b.wait_for(again);
        b.check(b.results[swap].resp == kOkay, fmt("path %d SWAP_REQ OKAY", p));
        b.wait_for(swap_status);
        b.check((b.results[swap_status].data & 0x18u) == 0x18u,
                fmt("path %d SWAP_ARMED and DPD_WRITE_BLOCKED read 1 after SWAP_REQ", p));
        b.check(b.results[term].resp == kSlverr,
                fmt("path %d (status latency %d) term write right after SWAP_REQ is SLVERR", p,
                    b.stub[p].latency));
        b.check(b.results[lut].resp == kSlverr, fmt("path %d LUT write while armed SLVERR", p));
        b.check(b.results[again].resp == kSlverr, fmt("path %d SWAP_REQ while armed is SLVERR", p));
        b.check((b.read(base + 0x004) & 0x18u) == 0x18u,
                fmt("path %d PATH_STATUS shows SWAP_ARMED and DPD_WRITE_BLOCKED", p));
        while (b.stub[p].swap_busy()) b.step();
        b.check(b.write(base + 0x800, 0x1) == kSlverr,
                fmt("path %d LUT write during the drain is SLVERR", p));
        b.check((b.read(base + 0x004) & 0x18u) == 0x10u,
                fmt("path %d PATH_STATUS shows the drain only", p));
        b.check(b.read(base + 0x200 + 4 * 3) == 0x15, fmt("path %d refused term write lost", p));
        while (b.stub[p].write_blocked()) b.step();
        b.check(b.write(base + 0x008, 0) == kOkay, fmt("path %d SWAP_REQ of 0 is OKAY", p));
        b.check(b.write(base + 0x200 + 4 * 3, 0x0A) == kOkay,
                fmt("path %d term write after the drain is OKAY", p));
        b.check(b.read(base + 0x200 + 4 * 3) == 0x0A, fmt("path %d term reads new value", p));

        // BOUNDARY writes are never refused
        b.write(base + 0x008, 1);
        b.check(b.write(base + 0x010, 3) == kOkay, fmt("path %d BOUNDARY_OFFSET while armed", p));
        while (b.stub[p].write_blocked()) b.step();
        b.write(base + 0x010, 0);
        s.armed_min = 1;
        s.armed_max = 8;
        s.drain_min = 0;
        s.drain_max = 19;
    }
}

void test_irq(Bench& b) {
    std::printf("-- interrupt\n");
    b.reset(2);
    struct Source {
        const char* name;
        int event;  // bit in the stub event word
        int bit;    // IRQ bit of path 0
    };
    const Source sources[] = {{"SWAP_DONE", 5, 0}, {"CFR_SWITCH", 6, 4}, {"CFR_CLIP stage 1", 2, 8},
                              {"CFR_CLIP stage 2", 4, 8}, {"UNDERFLOW", 0, 12}};
    for (int enabled = 0; enabled < 2; ++enabled) {
        b.write(0x0014, enabled ? 0x0FFFFFFFu : 0);
        for (int p = 0; p < kPaths; ++p) {
            for (const Source& s : sources) {
                uint32_t bit = 1u << (s.bit + p);
                b.forced_events[p] = 1u << s.event;
                b.step();
                b.idle(2);
                b.check(b.read(0x0018) == bit,
                        fmt("%s path %d sets IRQ_RAW bit %d alone", s.name, p, s.bit + p));
                b.check(b.read(0x0010) == (enabled ? bit : 0u),
                        fmt("%s path %d IRQ_STATUS with enable %d", s.name, p, enabled));
                b.check(b.dut->irq == enabled, fmt("%s path %d irq = %d", s.name, p, enabled));
                b.check(b.write(0x0010, bit) == kOkay, "IRQ_STATUS W1C OKAY");
                b.check(b.read(0x0018) == 0, fmt("%s path %d flag cleared by W1C", s.name, p));
                b.check(b.dut->irq == 0, "irq low after the clear");
            }
            // pulse events raise no interrupt
            b.forced_events[p] = (1u << 1) | (1u << 3);
            b.step();
            b.idle(2);
            b.check(b.read(0x0018) == 0, fmt("path %d allocation events raise no flag", p));
        }
    }

    // Every source together, enable selects
    for (int p = 0; p < kPaths; ++p) b.forced_events[p] = 0x7Fu;
    b.step();
    b.idle(2);
    b.check(b.read(0x0018) == 0xFFFFu, "all sources set IRQ_RAW[15:0]");
    b.write(0x0014, 0x00000F00u);
    b.check(b.read(0x0010) == 0x0F00u && b.dut->irq == 1, "IRQ_STATUS masks by IRQ_ENABLE");
    b.check(b.write(0x0010, 0x0000F0FFu) == kOkay, "W1C of disabled flags");
    b.check(b.read(0x0018) == 0x0F00u, "W1C clears flags whether enabled or not");
    b.write(0x0014, 0x000000F0u);
    b.check(b.dut->irq == 0, "irq low when no enabled flag is set");
    b.check(b.write(0x0018, 0) == kSlverr, "IRQ_RAW write SLVERR");

    // Clear meeting a new event of the same flag and of another one
    b.write(0x0010, 0xFFFFFFFFu);
    b.write(0x0014, 0x0FFFFFFFu);
    b.forced_events[1] = 1u << 6;
    b.step();
    b.idle(1);
    b.perform_events[1] = 1u << 6;
    b.perform_events[3] = 1u << 0;
    b.perform_events_armed = true;
    b.write(0x0010, 1u << 5);
    b.check(!b.perform_events_armed, "event placed in the W1C clock");
    b.check(b.read(0x0018) == ((1u << 5) | (1u << 15)),
            "flag cleared in the clock of its new event stays set");
    b.check(b.dut->irq == 1, "irq stays high");
    b.perform_events[1] = b.perform_events[3] = 0;
    b.write(0x0010, 0xFFFFFFFFu);
    b.check(b.read(0x0018) == 0 && b.dut->irq == 0, "all flags cleared");
    b.write(0x0014, 0);
}

void test_read_during_write(Bench& b) {
    std::printf("-- read sampled in the clock of a write\n");
    b.reset(2);
    b.max_delay = 0;
    b.bready_pct = 100;
    b.rready_pct = 100;
    b.write(path_base(3) + 0x044, 0x1111);
    int w = b.enqueue(true, path_base(3) + 0x044, 0x2222);
    int r = b.enqueue(false, path_base(3) + 0x044, 0);
    b.wait_for(w);
    b.wait_for(r);
    b.check(b.results[r].data == 0x1111, "read sampled with the write returns the old value");
    b.check(b.read(path_base(3) + 0x044) == 0x2222, "later read returns the new value");
}

void test_random(Bench& b, int ops, int resets) {
    std::printf("-- random traffic, %d accesses, %d resets in mid-transaction\n", ops, resets);
    b.reset(2);
    b.event_pct = 4;
    b.status_pct = 2;
    b.advance_index = true;
    std::vector<uint32_t> hot;
    for (int p = 0; p < kPaths; ++p) {
        for (uint32_t o : {0x000u, 0x004u, 0x008u, 0x00Cu, 0x010u, 0x014u, 0x020u, 0x024u, 0x028u,
                           0x02Cu, 0x030u, 0x040u, 0x044u, 0x048u, 0x048u, 0x048u, 0x050u,
                           0x054u, 0x058u, 0x064u, 0x100u, 0x1E0u, 0x200u, 0x21Cu, 0x240u,
                           0x800u, 0xFFCu, 0x008u, 0x008u}) {
            hot.push_back(path_base(p) + o);
        }
    }
    for (uint32_t o : {0x00u, 0x04u, 0x08u, 0x10u, 0x10u, 0x14u, 0x18u}) hot.push_back(o);

    int reset_every = ops / (resets + 1);
    size_t first_id = b.results.size();
    for (int n = 0; n < ops; ++n) {
        b.max_delay = static_cast<int>(b.rng() % 4);
        b.bready_pct = 30 + static_cast<int>(b.rng() % 71);
        b.rready_pct = 30 + static_cast<int>(b.rng() % 71);
        uint32_t addr = b.chance(85) ? hot[b.rng() % hot.size()] : (b.rng() & 0xFFFFu);
        if (b.chance(10)) addr |= b.rng() & 3u;
        uint32_t data = Bench::rand_bits(b.rng);
        if (b.chance(30)) data &= 1u;
        if ((addr & 0xFFFu) == 0 && addr >= 0x1000) data &= b.chance(90) ? 0u : 1u;
        b.enqueue(b.chance(55), addr, data);
        while (b.wr.queue.size() + b.rd.queue.size() > 4) b.step();
        if (b.chance(20)) {
            int waited = static_cast<int>(b.rng() % 12);
            b.idle(waited);
        }
        if (n % reset_every == reset_every - 1) {
            b.idle(static_cast<int>(b.rng() % 6));
            b.reset(1 + static_cast<int>(b.rng() % 3));
        }
    }
    b.drain();
    int completed = 0;
    int aborted = 0;
    for (size_t n = first_id; n < b.results.size(); ++n) {
        const Result& r = b.results[n];
        if (r.aborted) {
            ++aborted;
        } else if (r.done) {
            ++completed;
        }
    }
    std::printf("   %d accesses completed and %d dropped by rst_n over %llu clocks\n", completed,
                aborted, static_cast<unsigned long long>(b.cycle));
    std::printf("   pulses seen: %d commits, %d swaps, %d restarts, %d term, %d LUT writes\n",
                b.seen_commit, b.seen_swap, b.seen_restart, b.seen_term, b.seen_lut);
    std::printf("   SLVERR responses: %d writes, %d reads\n", b.seen_slverr_b, b.seen_slverr_r);
    b.check(b.seen_commit > 20 && b.seen_swap > 20 && b.seen_restart > 20 && b.seen_term > 20 &&
                b.seen_lut > 20,
            "random traffic reached every command pulse");
    b.check(b.seen_slverr_b > 20 && b.seen_slverr_r > 20, "random traffic reached SLVERR");
    b.event_pct = 0;
    b.status_pct = 0;
    b.advance_index = false;
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    Bench b(context.get());

    test_reset_entry(b);
    test_reset_values(b);
    test_engine_reset(b);
    test_read_write(b);
    test_access_types(b);
    test_unmapped(b);
    test_counters(b);
    test_path_reset(b);
    test_commit_refusals(b);
    test_swap_refusals(b);
    test_irq(b);
    test_read_during_write(b);
    test_random(b, 30000, 12);

    b.check(b.mismatches == 0, fmt("cycle comparison against the model, %llu clocks, %d "
                                   "mismatches",
                                   static_cast<unsigned long long>(b.compared_cycles),
                                   b.mismatches));
    b.dut->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    std::printf("regfile: %d passed, %d failed\n", b.passed, b.failed);
    return b.failed == 0 ? 0 : 1;
}
