// ============================================================================
// tb.cpp : engine scheduler and engine register unit testbench
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhld_sched_tb_top.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

constexpr int kPaths = 4;
constexpr int kBasis = 32;
constexpr int kSlotLen = 1500;
constexpr int kSlotMin = 64;
constexpr int kSlots = 420;
constexpr int kDropRuns = 8;
constexpr int kDropSlots = 50;
// A conversion forms and then loads 512 table entries
constexpr int kConvertMin = 1024;
// The solver ends a conversion whose first entry is out of range in clock
// start + basis count + 8
constexpr int kConvertFault = 8;

// A basis count of 0 converts nothing and cannot fault, so one is taken
int conversion_fault_clocks(int num_basis) { return std::max(num_basis, 1) + kConvertFault; }

enum Outcome {
    O_NONE = 0, O_COMMITTED = 1, O_ROLLED = 2, O_GAP = 3, O_FEEDBACK = 4, O_SAT = 5,
    O_ALIGN = 6, O_SOLVER = 7, O_CONVERSION = 8, O_OVERRUN = 9, O_NOSIG = 10, O_DROPPED = 11
};
enum Mode { M_OFF = 0, M_MONITOR = 1, M_ADAPT = 2 };
enum Kind { J_MONITOR, J_ADAPT, J_CONVERT };
enum State { S_IDLE, S_PENDING, S_FRONT, S_READY, S_SOLVE, S_SOLVED, S_ENDED, S_SWAP };
enum ArmKind { A_SET, A_START, A_BACK };

using Vec = std::array<uint32_t, 2 * kBasis>;  // 24-bit words, re then im per basis

// ----------------------------------------------------------------------------
// Stub behaviour of one job, chosen when the job is dispatched
// ----------------------------------------------------------------------------
struct Script {
    int path = 0;
    Kind kind = J_MONITOR;
    int cap_delay = 0, align_delay = 0, acc_delay = 0, sol_delay = 0;
    int cap_result = 0, align_result = 0, sol_result = 0;
    // result drained after the boundary abort, reported in clock late_clock
    int late_result = 0, late_clock = 6;
    int16_t nmse = 0;
    int acc_bin = 0, sol_bin = 0, acc_bin_expect = 63;
    uint16_t gain = 0;
    Vec solved{};
    Vec expect_acc{};
    bool expect_latch = false;
    uint16_t expect_gain_ref = 0;
    int swap_delay = 0;
};

// ----------------------------------------------------------------------------
// Reference model of sections 6.1 and 6.6 to 6.8 at slot resolution
// ----------------------------------------------------------------------------
struct PathModel {
    int mode = M_OFF, mode_req = M_OFF;
    int period = 4, deadline = 4, phase = 0;
    State state = S_IDLE;
    Kind kind = J_MONITOR;
    int left = 0;
    long released_at = -1;
    bool released = false;
    bool armed = false, arm_pending = false;
    ArmKind arm_kind = A_SET;
    long swap_clock = -1;
    bool has_good = false, good_bank = false, good_slot = false, good_valid = false;
    int good_bin = 63, cand_bin = 63;
    int16_t ref = 0;
    int outcome = O_NONE, consec = 0;
    bool quar = false;
    bool cut = false;  // capture still checking at the end of the dispatch slot
    int min_slack = 127;
    uint32_t faults = 0, misses = 0, completes = 0;
    bool bank = false;
    uint16_t gain_ref = 0x8000;
    Vec start{}, slot[2]{};
    Script script;
};

struct Model {
    PathModel p[kPaths];
    int fault_limit = 3;
    int num_basis = 0;  // ENG_NUM_BASIS, at its reset value in the schedules
    int margin = 0x300;
    int16_t ceiling = static_cast<int16_t>(0xF600);
    int front = -1;  // path of the job in its dispatch slot
    int back = -1;   // path of the job in its solve slot
    std::vector<int> arms;
    std::vector<int> late_arms;  // swaps back armed in clock 7
    int dispatched = -1;
    int held_back = 0;
    bool late_dispatch = false;
    std::vector<int> release_drops, slack_drops;

    // An engine reset abandons work in flight from its first clock (section
    // 3.1), so a job event in that clock or later moves nothing. The
    // directed cases give the clocks, and the schedules place no reset
    // among their jobs.
    long reset_first = -1;
    bool before_reset(long clock) const { return reset_first < 0 || clock < reset_first; }
    Vec window{};  // solve window, kept by the directed cases only

    bool cand_applied(const PathModel& m) const { return m.has_good && m.bank != m.good_bank; }

    // set moves of sections 5.7 and 6.6
    void copy_start(PathModel& m) { m.slot[!m.good_slot] = m.start; }
    void take_start(PathModel& m) { m.good_slot = !m.good_slot; m.good_valid = true; }
    void promote(PathModel& m) {
        m.good_slot = !m.good_slot;
        m.good_bank = m.bank;
        m.good_bin = m.cand_bin;
    }

    // starting-vector load end and candidate judgment in a known clock
    void end_load(int i, long clock) {
        if (!before_reset(clock)) return;
        window = p[i].start;
        take_start(p[i]);
    }
    void judge_good(int i, long clock) {
        if (before_reset(clock)) promote(p[i]);
    }

    // Only ADAPT swaps back, software owns the bank in the other modes
    void fault(PathModel& m, int code, bool rollback) {
        m.outcome = code;
        ++m.faults;
        m.consec = std::min(255, m.consec + 1);
        bool back = cand_applied(m) && m.mode == M_ADAPT;
        if (rollback && back) { m.arm_pending = true; m.arm_kind = A_BACK; }
        if (fault_limit != 0 && m.consec >= fault_limit && !m.quar) {
            m.quar = true;
            if (back) { m.arm_pending = true; m.arm_kind = A_BACK; }
        }
    }
    void clean(PathModel& m, int code) { m.outcome = code; m.consec = 0; }
    void complete(PathModel& m) { ++m.completes; if (m.left < 0) ++m.misses; }

    static bool due(const PathModel& m, long t) {
        if (t < m.phase) return false;
        long d = t - m.phase;
        return m.period == 0 ? d == 0 : d % m.period == 0;
    }

    // Boundary of slot t, steps 1 to 4
    void boundary(long t) {
        arms.clear();
        late_arms.clear();
        release_drops.clear();
        slack_drops.clear();
        dispatched = -1;
        for (int i = 0; i < kPaths; ++i) {
            PathModel& m = p[i];
            m.released = false;
            State before = m.state;
            switch (m.state) {
                case S_FRONT:
                case S_SOLVE:
                    if (m.cut) break;
                    fault(m, O_OVERRUN, false);
                    if (m.arm_pending) m.state = S_ENDED;
                    else { m.state = S_IDLE; complete(m); }
                    break;
                case S_READY: m.state = S_SOLVE; break;
                case S_SOLVED:
                    m.state = S_SWAP; m.armed = true;
                    m.arm_kind = m.kind == J_CONVERT ? A_START : A_SET;
                    arms.push_back(i);
                    break;
                case S_ENDED:
                    if (m.arm_pending) {
                        m.state = S_SWAP; m.armed = true; m.arm_pending = false;
                        arms.push_back(i);
                    } else { m.state = S_IDLE; complete(m); }
                    break;
                default: break;
            }
            if (before != S_IDLE) m.left = std::max(-256, m.left - 1);
        }
        back = -1;
        if (front >= 0 && p[front].state == S_SOLVE) back = front;
        front = -1;
        // step 1 continued, modes
        for (int i = 0; i < kPaths; ++i) {
            PathModel& m = p[i];
            int want = m.mode_req == 3 ? M_OFF : m.mode_req;
            bool free = (m.state == S_IDLE || m.state == S_PENDING) && !m.armed && !m.arm_pending;
            if (free && want != m.mode) {
                m.mode = want;
                if (want == M_ADAPT) m.has_good = false;
                if (want == M_OFF) m.state = S_IDLE;
            }
        }
        // step 2, releases see the jobs as step 1 left them, swaps of this
        // slot are applied after the boundary
        for (int i = 0; i < kPaths; ++i) {
            PathModel& m = p[i];
            if (!due(m, t) || m.mode == M_OFF || m.quar) continue;
            m.released = true;
            if (m.state == S_IDLE) { m.state = S_PENDING; m.left = m.deadline; m.released_at = t; }
            else { m.outcome = O_DROPPED; ++m.misses; release_drops.push_back(i); }
        }
        // step 3, slack
        for (int i = 0; i < kPaths; ++i) {
            PathModel& m = p[i];
            if (m.state != S_PENDING) continue;
            int slack = m.left - 2;
            m.min_slack = std::min(m.min_slack, std::max(-128, std::min(127, slack)));
            if (slack < 0) {
                m.state = S_IDLE;
                m.outcome = O_DROPPED;
                ++m.misses;
                slack_drops.push_back(i);
            }
        }
        // step 4, jobs released now first, older pending jobs only in a slot
        // without a release, earliest deadline and lowest path on a tie
        bool any_release = false;
        for (int i = 0; i < kPaths; ++i) any_release = any_release || p[i].released;
        held_back = 0;
        int best = -1;
        for (int i = 0; i < kPaths; ++i) {
            const PathModel& m = p[i];
            if (m.state != S_PENDING) continue;
            if (any_release && !(m.released && m.released_at == t)) { ++held_back; continue; }
            if (best < 0 || m.left < p[best].left) best = i;
        }
        late_dispatch = best >= 0 && p[best].released_at != t;
        if (best >= 0) {
            PathModel& m = p[best];
            m.kind = m.mode != M_ADAPT ? J_MONITOR : (m.has_good ? J_ADAPT : J_CONVERT);
            m.state = m.kind == J_CONVERT ? S_READY : S_FRONT;
            front = best;
            dispatched = best;
        }
        // clock 7, jobs cut in capture end with their drained result
        for (int i = 0; i < kPaths; ++i)
            if (p[i].cut) end_cut(i);
    }

    void end_cut(int i) {
        PathModel& m = p[i];
        m.cut = false;
        int code = m.script.late_result;
        bool capture_fault = code == O_GAP || code == O_FEEDBACK || code == O_SAT;
        if (code == O_NOSIG) clean(m, O_NOSIG);
        else fault(m, code == O_NONE ? O_OVERRUN : code, capture_fault);
        if (capture_fault && m.arm_pending) {
            m.state = S_SWAP; m.armed = true; m.arm_pending = false;
            late_arms.push_back(i);
        } else if (m.arm_pending) {
            m.state = S_ENDED;
        } else {
            m.state = S_IDLE;
            complete(m);
        }
    }

    // Swap of path i took effect
    void swap_done(int i) {
        PathModel& m = p[i];
        m.bank = !m.bank;
        if (!m.armed) return;
        m.armed = false;
        if (m.arm_kind == A_START) {
            m.has_good = true; m.good_bank = m.bank; m.good_bin = m.cand_bin;
        }
        if (m.state == S_SWAP) { m.state = S_IDLE; complete(m); }
    }

    // Work of the dispatch slot, overrun leaves the job in S_FRONT
    void run_front(int budget) {
        if (front < 0) return;
        PathModel& m = p[front];
        Script& s = m.script;
        if (m.kind == J_CONVERT) {
            copy_start(m);
            return;
        }
        int used = 5 + s.cap_delay;
        if (used > budget) { m.cut = true; return; }
        if (s.cap_result != 0) {
            m.state = S_ENDED;
            if (s.cap_result == O_NOSIG) clean(m, O_NOSIG);
            else fault(m, s.cap_result, true);
            return;
        }
        used += 1 + s.align_delay;
        if (used > budget) return;
        if (s.align_result != 0) { m.state = S_ENDED; fault(m, s.align_result, true); return; }
        if (s.expect_latch) m.gain_ref = s.gain;
        if (m.kind == J_MONITOR) { m.state = S_ENDED; clean(m, O_COMMITTED); return; }
        bool cand = cand_applied(m);
        bool diverged = (s.nmse - m.ref > margin) || (s.nmse > ceiling);
        if (cand && diverged) { m.state = S_ENDED; fault(m, O_ROLLED, true); return; }
        m.ref = s.nmse;
        if (cand) promote(m);
        used += 2 + s.acc_delay;
        if (used > budget) return;
        m.state = S_READY;
    }

    void run_back(int budget) {
        if (back < 0) return;
        PathModel& m = p[back];
        Script& s = m.script;
        int convert = s.sol_result == O_CONVERSION ? conversion_fault_clocks(num_basis)
                                                   : std::max(s.sol_delay, kConvertMin);
        int used = 1 + (m.kind == J_CONVERT ? convert + 150 : s.sol_delay);
        if (used > budget) return;
        m.cand_bin = s.sol_bin;
        if (m.kind != J_CONVERT) m.slot[!m.good_slot] = s.solved;
        if (s.sol_result == 0) {
            m.state = S_SOLVED;
            clean(m, O_COMMITTED);
            // a starting vector is the last good vector from the end of its load
            if (m.kind == J_CONVERT) take_start(m);
        } else {
            m.state = S_ENDED;
            fault(m, s.sol_result, false);
        }
    }
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
struct Unit {
    bool busy = false;
    int left = 0;
};

class Bench {
   public:
    explicit Bench(VerilatedContext* context) : dut(new Vhld_sched_tb_top(context)), rng(7) {}

    std::unique_ptr<Vhld_sched_tb_top> dut;
    std::mt19937 rng;
    std::mt19937 bus_rng{11};
    long cycle = 0;
    int passed = 0;
    int failed = 0;
    int printed = 0;
    Model model;

    Unit cap, align, acc, sol;
    bool sol_convert = false;
    int sol_vector_next = 0;
    VlWide<48> sol_vec_seen{};
    Script* front_script = nullptr;
    Script* back_script = nullptr;
    long swap_at[kPaths] = {-1, -1, -1, -1};
    long arm_clock[kPaths] = {-1, -1, -1, -1};
    bool bank[kPaths] = {};
    std::vector<std::pair<int, int>> seen_arms;  // path, slot clock
    int seen_cap_path = -1;
    int seen_convert_path = -1;
    long slot_start = 0;
    long clear_at[kPaths] = {-1, -1, -1, -1};
    uint32_t sw_armed = 0;  // software swaps armed on the paths
    uint32_t sw_held = 0;   // software requests held by a capture
    int fault_events[kPaths] = {};
    int quarantine_events[kPaths] = {};
    int miss_events[kPaths] = {};
    long cap_done_at = -1;
    long sol_done_at = -1;
    long sol_start_at = -1;
    std::vector<std::pair<int, long>> cap_log;  // path, clock
    long drain_at = -1;      // done of a capture aborted at the boundary
    int drain_result = 0;
    long index_at = -1;      // first beat of the capture, CAPTURE_INDEX taken
    uint32_t index_next = 0;
    long fault_at[kPaths] = {-1, -1, -1, -1};

    void check(bool ok, const std::string& what) {
        if (ok) { ++passed; return; }
        ++failed;
        if (printed++ < 40) std::printf("FAIL %s (cycle %ld)\n", what.c_str(), cycle);
    }

    static uint32_t vec_word(const VlWide<48>& v, int k) {
        uint32_t out = 0;
        for (int b = 0; b < 24; ++b) {
            int bit = 24 * k + b;
            if ((v[bit / 32] >> (bit % 32)) & 1u) out |= 1u << b;
        }
        return out;
    }
    static bool vec_equal(const VlWide<48>& v, const Vec& e) {
        for (int k = 0; k < 2 * kBasis; ++k)
            if (vec_word(v, k) != (e[k] & 0xFFFFFFu)) return false;
        return true;
    }

    // --- one clock with the stub units ------------------------------------
    void drive_units() {
        dut->cap_done = 0; dut->align_done = 0; dut->acc_done = 0; dut->sol_done = 0;
        dut->sol_vector_valid = 0;
        dut->ev_swap_done = 0;
        auto finish = [](Unit& u) {
            if (!u.busy) return false;
            if (--u.left > 0) return false;
            u.busy = false;
            return true;
        };
        // A capture cut by the abort of clock 1 reports once, in clocks 1 to 6
        if (dut->cap_abort && cap.busy) {
            drain_at = cycle - 1 + front_script->late_clock;
            drain_result = front_script->late_result;
        }
        dut->cap_busy = cap.busy; dut->align_busy = align.busy;
        dut->acc_busy = acc.busy; dut->sol_busy = sol.busy;
        if (finish(cap)) { dut->cap_done = 1; dut->cap_result = front_script->cap_result; }
        if (drain_at == cycle) { dut->cap_done = 1; dut->cap_result = drain_result; }
        if (index_at == cycle) dut->cap_index = index_next;
        if (finish(align)) {
            dut->align_done = 1;
            dut->align_result = front_script->align_result;
            dut->align_nmse = static_cast<uint16_t>(front_script->nmse);
            dut->align_gain_out = front_script->gain;
        }
        if (finish(acc)) { dut->acc_done = 1; dut->acc_highest_bin = front_script->acc_bin; }
        if (sol.busy && !sol_convert && sol.left <= kBasis + 1 && sol_vector_next < kBasis) {
            int j = sol_vector_next++;
            dut->sol_vector_valid = 1;
            dut->sol_vector_index = j;
            uint64_t d = (static_cast<uint64_t>(back_script->solved[2 * j + 1] & 0xFFFFFF) << 24) |
                         (back_script->solved[2 * j] & 0xFFFFFF);
            dut->sol_vector_data = d;
        }
        if (finish(sol)) {
            sol_done_at = cycle;
            dut->sol_done = 1;
            dut->sol_result = back_script->sol_result;
            dut->sol_result_bin = back_script->sol_bin;
        }
        for (int i = 0; i < kPaths; ++i) {
            if (swap_at[i] == cycle) {
                bank[i] = !bank[i];
                dut->ev_swap_done |= 1u << i;
                swap_at[i] = -1;
            }
        }
        // armed from the clock after the arm up to the swap beat, one clock
        // ahead of ev_swap_done
        uint32_t b = 0, armed = 0;
        for (int i = 0; i < kPaths; ++i) {
            b |= (bank[i] ? 1u : 0u) << i;
            if (swap_at[i] >= 0 && cycle > arm_clock[i] && cycle < swap_at[i]) armed |= 1u << i;
        }
        dut->dpd_bank = b;
        dut->swap_armed = armed | sw_armed;
        dut->swap_held = sw_held;
    }

    void observe() {
        if (!dut->rst_n || dut->clear) return;
        for (int i = 0; i < kPaths; ++i) {
            if ((dut->quarantine_clear >> i) & 1u) clear_at[i] = cycle;
            if ((dut->ev_fault >> i) & 1u) { ++fault_events[i]; fault_at[i] = cycle; }
            if ((dut->ev_quarantine >> i) & 1u) ++quarantine_events[i];
            if ((dut->ev_miss >> i) & 1u) ++miss_events[i];
        }
        if (dut->cap_done) cap_done_at = cycle;
        if (dut->cap_start) {
            cap_log.push_back({static_cast<int>(dut->cap_path), cycle});
            check(!cap.busy, "cap_start while busy");
            seen_cap_path = dut->cap_path;
            front_script = &model.p[dut->cap_path].script;
            cap.busy = true; cap.left = front_script->cap_delay;
            // the capture index changes with the first beat, clock 8 at the earliest
            index_at = cycle + 3;
            index_next = 0x10000u * static_cast<uint32_t>(dut->cap_path + 1) +
                         static_cast<uint32_t>(cycle & 0xFFFF);
        }
        if (dut->cap_abort) cap.busy = false;
        if (dut->align_start) {
            align.busy = true; align.left = front_script->align_delay;
            check(dut->align_gain_latch == front_script->expect_latch, "align_gain_latch");
            check(dut->align_gain_ref == front_script->expect_gain_ref, "align_gain_ref");
        }
        if (dut->align_abort) align.busy = false;
        if (dut->acc_start) {
            acc.busy = true; acc.left = front_script->acc_delay;
            check(vec_equal(dut->acc_vec, front_script->expect_acc), "acc_vec is the applied set");
            check(dut->acc_bin == front_script->acc_bin_expect, "acc_bin");
        }
        if (dut->acc_abort) acc.busy = false;
        if (dut->sol_start) {
            sol_start_at = cycle;
            back_script = &model.p[dut->sol_path].script;
            sol.busy = true; sol.left = back_script->sol_delay; sol_vector_next = 0;
            sol_convert = dut->sol_mode;
            if (dut->sol_mode) {
                sol.left = back_script->sol_result == O_CONVERSION
                               ? conversion_fault_clocks(dut->back_num_basis)
                               : std::max(sol.left, kConvertMin);
                seen_convert_path = dut->sol_path;
                check(vec_equal(dut->sol_vec, model.p[dut->sol_path].start), "sol_vec is the start");
                check(dut->sol_bin == 63, "sol_bin of a conversion");
            } else {
                check(dut->sol_bin == back_script->acc_bin, "sol_bin is the reached bin");
                check(vec_equal(dut->sol_vec, back_script->expect_acc),
                      "sol_vec of a solve is the last good set of its path");
            }
            sol_vec_seen = dut->sol_vec;
        } else if (sol.busy && !dut->sol_abort) {
            // an overrun solve is abandoned at the boundary that brings the next job
            bool same = true;
            for (int w = 0; w < 48; ++w) same = same && dut->sol_vec[w] == sol_vec_seen[w];
            check(same, "sol_vec holds through the solve");
        }
        if (dut->sol_abort) sol.busy = false;
        for (int i = 0; i < kPaths; ++i) {
            if ((dut->arm_req >> i) & 1u) {
                seen_arms.push_back({i, static_cast<int>(cycle - slot_start)});
                Script& s = model.p[i].script;
                swap_at[i] = cycle + s.swap_delay;
                arm_clock[i] = cycle;
            }
        }
    }

    void tick() {
        drive_units();
        edge();
    }

    void edge() {
        dut->clk = 0;
        dut->eval();
        observe();
        dut->clk = 1;
        dut->eval();
        dut->reg_wr = 0;
        dut->reg_rd = 0;
        ++cycle;
    }

    // --- register bus -------------------------------------------------------
    bool reg_write(uint32_t addr, uint32_t data) {
        dut->reg_wr = 1; dut->reg_wr_addr = addr; dut->reg_wr_data = data;
        dut->clk = 0;
        dut->eval();
        bool error = dut->reg_wr_error;
        tick();
        return !error;
    }
    // Register read in the current clock, no clock is spent
    bool reg_peek(uint32_t addr, uint32_t& data) {
        dut->reg_rd = 1; dut->reg_rd_addr = addr;
        dut->clk = 0;
        dut->eval();
        bool ok = dut->reg_rd_valid && !dut->reg_rd_error;
        data = dut->reg_rd_data;
        check(dut->reg_rd_valid, "register answers in its clock");
        dut->reg_rd = 0;
        dut->eval();
        return ok;
    }
    bool reg_read(uint32_t addr, uint32_t& data, int& clocks) {
        dut->reg_rd = 1; dut->reg_rd_addr = addr;
        for (clocks = 0; clocks < 70; ++clocks) {
            dut->clk = 0;
            dut->eval();
            if (dut->reg_rd_valid) {
                data = dut->reg_rd_data;
                bool ok = !dut->reg_rd_error;
                tick();
                return ok;
            }
            tick();
        }
        check(false, "window read answered");
        return false;
    }

    void reset() {
        dut->rst_n = 0; dut->clear = 0;
        for (int i = 0; i < 4; ++i) tick();
        dut->rst_n = 1;
    }

    // ------------------------------------------------------------------------
    // Engine registers, reset values and access types
    // ------------------------------------------------------------------------
    struct Reg { uint32_t addr; uint32_t reset; char type; uint32_t mask; bool sign; };

    void test_registers() {
        reset();
        std::vector<Reg> regs = {
            {0x100, 180000, 'W', 0xFFFFF, false}, {0x104, 256, 'W', 0xFFF, false},
            {0x108, 64, 'W', 0xFFF, false},       {0x10C, 0, 'W', 0x3F, false},
            {0x110, 0x8000, 'W', 0xFFFF, false},  {0x114, 0, 'W', 0xFFFF, false},
            {0x118, 4, 'W', 0xFF, false},         {0x11C, 0x300, 'W', 0xFFFF, false},
            {0x120, 0xF600, 'W', 0xFFFF, true},   {0x124, 0x100, 'W', 0xFFFF, false},
            {0x128, 8, 'W', 0x3FF, false},        {0x12C, 0x4000, 'W', 0xFFFF, false},
            {0x130, 0x40, 'W', 0xFFFF, false},    {0x134, 0, 'R', 0, false},
        };
        for (int j = 0; j < kBasis; ++j) regs.push_back({0x180u + 4u * j, 0, 'W', 0x3F, false});
        for (int t = 0; t < 8; ++t) regs.push_back({0x140u + 4u * t, 0, 'W', 0x1E, false});
        for (int i = 0; i < kPaths; ++i) {
            uint32_t b = 0x200u + 0x40u * i;
            regs.push_back({b + 0x00, 0, 'W', 0x3, false});
            regs.push_back({b + 0x04, 4, 'W', 0xFF, false});
            regs.push_back({b + 0x08, 4, 'W', 0xFF, false});
            regs.push_back({b + 0x0C, static_cast<uint32_t>(i), 'W', 0xFF, false});
            regs.push_back({b + 0x10, 0, 'R', 0, false});
            regs.push_back({b + 0x14, 0, 'C', 0, false});
            regs.push_back({b + 0x18, 0, 'C', 0, false});
            regs.push_back({b + 0x1C, 0x7F, 'R', 0, false});
            regs.push_back({b + 0x20, 0, 'R', 0, false});
            regs.push_back({b + 0x24, 0, 'R', 0, false});
            regs.push_back({b + 0x28, 0, 'O', 0, false});
            regs.push_back({b + 0x2C, 0x8000, 'W', 0xFFFF, false});
            regs.push_back({b + 0x30, 0, 'C', 0, false});
            regs.push_back({b + 0x34, 0, 'R', 0, false});
        }
        char name[64];
        for (const Reg& r : regs) {
            uint32_t v = 0;
            std::snprintf(name, sizeof name, "reset value of 0x%04x", r.addr);
            bool ok = reg_peek(r.addr, v);
            uint32_t e = r.reset;
            if (r.sign && (e & 0x8000u)) e |= 0xFFFF0000u;
            check(ok && v == e, name);
        }
        // Slot index counts while the registers are checked, so it is read apart
        for (const Reg& r : regs) {
            uint32_t v = 0;
            bool accepted = reg_write(r.addr, 0xFFFFFFFFu);
            std::snprintf(name, sizeof name, "access type of 0x%04x", r.addr);
            if (r.type == 'W') {
                uint32_t e = r.mask;
                if (r.sign && (e & 0x8000u)) e |= 0xFFFF0000u;
                check(accepted && reg_peek(r.addr, v) && v == e, name);
                reg_write(r.addr, r.reset);
            } else if (r.type == 'R') {
                check(!accepted, name);
            } else if (r.type == 'C') {
                check(accepted && reg_peek(r.addr, v) && v == 0, name);
            } else {
                check(accepted && reg_peek(r.addr, v) && v == 0, name);
            }
        }
        uint32_t v = 0;
        check(!reg_write(0x138, 1), "ENG_SLOT_INDEX is read only");
        check(reg_peek(0x138, v) && v == 0, "slot index runs only after the slot length");
        for (uint32_t a : {0x13Cu, 0x160u, 0x17Cu, 0x238u, 0x23Cu, 0x800u, 0xA300u, 0xA30Cu,
                           0xA500u, 0xAC00u, 0xC000u, 0x800Cu}) {
            std::snprintf(name, sizeof name, "unmapped 0x%04x", a);
            int clocks = 0;
            check(!reg_read(a, v, clocks), name);
        }
        // coefficient store window
        int clocks = 0;
        check(reg_read(0x0400, v, clocks) && v == 0, "unwritten start word reads 0");
        check(reg_write(0x0404 + 0x100 * 2 + 8 * 5, 0x00FFF000u), "start vector write");
        check(reg_write(0x0400, 5), "store write right behind another");
        for (int c = 0; c < 3; ++c) tick();
        check(reg_read(0x0404 + 0x100 * 2 + 8 * 5, v, clocks) && v == 0xFFFFF000u,
              "start vector read back sign-extended");
        check(clocks >= 1 && clocks <= 64, "window read latency");
        check(!reg_write(0xA400, 1), "solve window is read only");
        check(!reg_write(0xA800, 1), "good window is read only");
        check(!reg_write(0x8000, 1), "normal equation window is read only");
        check(reg_read(0xA800 + 0x100, v, clocks) && v == 0, "good window before any set");
        // normal equation window through the ne port
        dut->reg_rd = 1; dut->reg_rd_addr = 0x8000 + 16 * 559 + 8;
        int wait = 0;
        bool got = false;
        dut->ne_ack = 0;
        for (; wait < 70 && !got; ++wait) {
            dut->clk = 0;
            dut->eval();
            if (dut->reg_rd_valid) {
                got = true;
                check(!dut->reg_rd_error && dut->reg_rd_data == 0xA5, "NE exponent word");
            }
            dut->ne_ack = dut->ne_req && wait == 9;
            if (dut->ne_req) check(dut->ne_addr == 559, "NE entry address");
            dut->ne_data[0] = 1; dut->ne_data[1] = 2; dut->ne_data[2] = 0xA5;
            tick();
        }
        dut->ne_ack = 0;
        check(got, "NE window read answered");
        // an NE read that is never answered gets SLVERR within 64 clocks
        dut->reg_rd = 1; dut->reg_rd_addr = 0x8010;
        got = false;
        for (wait = 0; wait < 70 && !got; ++wait) {
            dut->clk = 0;
            dut->eval();
            if (dut->reg_rd_valid) { got = true; check(dut->reg_rd_error, "late NE read SLVERR"); }
            tick();
        }
        check(got && wait <= 64, "late NE read answered within 64 clocks");
        for (int k = 0; k < 3; ++k) {
            dut->ne_ack = dut->ne_req;
            tick();
        }
        dut->ne_ack = 0;
    }

    // ------------------------------------------------------------------------
    // Coefficient store writes at the register file pace
    // ------------------------------------------------------------------------
    static uint32_t sign_extend24(uint32_t w) {
        w &= 0xFFFFFFu;
        return (w & 0x800000u) ? (w | 0xFF000000u) : w;
    }

    // One store write every `spacing` clocks, three being the fastest the
    // register file performs writes, with store reads started in between.
    void store_burst(int path, int first_spacing, int last_spacing, bool with_reads,
                     std::array<uint32_t, 2 * kBasis>& written) {
        const uint32_t base = 0x0400u + 0x100u * static_cast<uint32_t>(path);
        const uint32_t read_addr = 0x0400u + 0x100u * static_cast<uint32_t>((path + 1) % kPaths);
        int refused = 0, read_errors = 0, reads = 0, late = 0;
        bool read_open = false;
        int read_age = 0;
        int next_write = 0;
        int word = 0;
        for (int t = 0; word < 2 * kBasis || read_open; ++t) {
            dut->clk = 0;
            dut->eval();
            if (read_open && dut->reg_rd_valid) {
                if (dut->reg_rd_error) ++read_errors;
                read_open = false;
            }
            bool write_now = word < 2 * kBasis && t == next_write;
            if (write_now) {
                uint32_t data = bus_rng();
                dut->reg_wr = 1;
                dut->reg_wr_addr = base + 8u * static_cast<uint32_t>(word / 2) +
                                   4u * static_cast<uint32_t>(word % 2);
                dut->reg_wr_data = data;
            }
            if (with_reads && !read_open && word < 2 * kBasis && bus_pick(0, 2) == 0) {
                dut->reg_rd = 1;
                dut->reg_rd_addr = read_addr + 4u * static_cast<uint32_t>(bus_pick(0, 63));
                read_open = true;
                read_age = 0;
                ++reads;
            }
            dut->eval();
            if (write_now) {
                if (dut->reg_wr_error) ++refused;
                written[word] = dut->reg_wr_data;
                ++word;
                next_write = t + bus_pick(first_spacing, last_spacing);
            }
            tick();
            if (read_open && ++read_age > 64) {
                ++late;
                read_open = false;
            }
        }
        char name[96];
        std::snprintf(name, sizeof name, "path %d: %d of 64 store writes refused", path, refused);
        check(refused == 0, name);
        if (with_reads) {
            std::snprintf(name, sizeof name, "path %d: %d store reads, %d SLVERR, %d late", path,
                          reads, read_errors, late);
            check(reads > 4 && read_errors == 0 && late == 0, name);
        }
        for (int k = 0; k < 2 * kBasis; ++k) {
            uint32_t v = 0;
            int clocks = 0;
            bool ok = reg_read(base + 4u * static_cast<uint32_t>(k), v, clocks);
            std::snprintf(name, sizeof name, "path %d store word %d read back", path, k);
            check(ok && v == sign_extend24(written[k]), name);
        }
    }

    void test_store_writes() {
        reset();
        std::array<uint32_t, 2 * kBasis> written{};
        store_burst(0, 3, 3, false, written);
        store_burst(1, 3, 3, true, written);
        store_burst(2, 3, 6, true, written);
        store_burst(3, 3, 4, true, written);
    }

    // ------------------------------------------------------------------------
    // Mode changes against swaps of the old owner, directed
    // ------------------------------------------------------------------------
    // A change waits while a swap is armed in clock 0 or 1 of the slot or a
    // software request is held in clock 1. A store write of the path in clock
    // 1 is judged by the mode after the change, one in clock 0 by the old one.
    struct OwnerCase {
        const char* what;
        int from, to;
        bool armed[3];  // software swap armed in clocks 0, 1 and 2
        bool held;      // request held by a capture in clock 1
        int write_clock;
    };

    void test_mode_owners() {
        constexpr int kLen = 64;
        constexpr int kPath = 2;
        const uint32_t mode_addr = 0x200u + 0x40u * kPath;
        const uint32_t store_addr = 0x0400u + 0x100u * kPath;
        const uint32_t bit = 1u << kPath;

        reset();
        model = Model();
        cap = align = acc = sol = Unit();
        for (int i = 0; i < kPaths; ++i) {
            swap_at[i] = -1;
            reg_write(0x200u + 0x40u * i + 0x0C, 255);  // no release in this test
        }
        reg_write(0x100, kLen);
        dut->clear = 1;
        tick();
        dut->clear = 0;
        const long start = cycle;

        // clock of the slot that the next tick runs
        auto clock_of = [&]() { return static_cast<int>((cycle - start) % kLen); };
        auto run_to = [&](int clock) {
            do tick();
            while (clock_of() != clock);
        };
        auto mode_now = [&]() { return static_cast<int>((dut->mode >> (2 * kPath)) & 3u); };

        const std::vector<OwnerCase> cases = {
            {"OFF to ADAPT, swap beat in clock 0", M_OFF, M_ADAPT, {true, false, false}, false, 1},
            {"OFF to ADAPT, request reaching the path in clock 0", M_OFF, M_ADAPT, {false, true, true}, false, 1},
            {"OFF to ADAPT, request held in clock 1", M_OFF, M_ADAPT, {false, false, true}, true, 1},
            {"MONITOR to ADAPT, request reaching the path in clock 1", M_MONITOR, M_ADAPT, {false, false, true}, false,
             1},
            {"MONITOR to ADAPT, store write in clock 0", M_MONITOR, M_ADAPT, {false, false, false}, false, 0},
            {"ADAPT to MONITOR, store write in clock 1", M_ADAPT, M_MONITOR, {false, false, false}, false, 1},
            {"ADAPT to OFF, swap armed in clock 1", M_ADAPT, M_OFF, {false, true, true}, false, 1},
            {"OFF to ADAPT, store write in clock 2", M_OFF, M_ADAPT, {false, false, false}, false, 2},
            {"ADAPT to MONITOR, request held in clock 1", M_ADAPT, M_MONITOR, {false, false, false}, true, 1},
            {"MONITOR to OFF, store write in clock 1", M_MONITOR, M_OFF, {false, false, false}, false, 1},
        };

        char name[160];
        for (const OwnerCase& c : cases) {
            // old mode first, at a boundary with nothing armed
            if (mode_now() != c.from) {
                run_to(10);
                reg_write(mode_addr, static_cast<uint32_t>(c.from));
                run_to(3);
            }
            std::snprintf(name, sizeof name, "%s: old mode in effect", c.what);
            check(mode_now() == c.from, name);

            run_to(10);
            reg_write(mode_addr, static_cast<uint32_t>(c.to));
            run_to(0);

            const bool blocked = c.armed[0] || c.armed[1] || c.held;
            const int after = blocked ? c.from : c.to;
            for (int clock = 0; clock <= 2; ++clock) {
                sw_armed = c.armed[clock] ? bit : 0u;
                sw_held = (clock == 1 && c.held) ? bit : 0u;
                dut->swap_armed = sw_armed;
                dut->swap_held = sw_held;
                if (clock == 1) {
                    dut->clk = 0;
                    dut->eval();
                    std::snprintf(name, sizeof name, "%s: owner announced in clock 1", c.what);
                    check(((dut->engine_owns_next & bit) != 0) == (after == M_ADAPT), name);
                }
                if (clock == c.write_clock) {
                    const bool accepted = reg_write(store_addr + 4u * static_cast<uint32_t>(clock), 0x1234u);
                    const int judge = clock == 0 ? c.from : after;
                    std::snprintf(name, sizeof name, "%s: store write in clock %d %s", c.what, clock,
                                  judge == M_ADAPT ? "refused" : "accepted");
                    check(accepted == (judge != M_ADAPT), name);
                } else {
                    tick();
                }
            }
            sw_armed = 0;
            sw_held = 0;
            std::snprintf(name, sizeof name, "%s: mode after the boundary", c.what);
            check(mode_now() == after, name);

            // with nothing armed the change is taken at the next boundary
            if (blocked) {
                run_to(3);
                std::snprintf(name, sizeof name, "%s: mode one boundary later", c.what);
                check(mode_now() == c.to, name);
            }
        }
    }

    // ------------------------------------------------------------------------
    // Normal equation window, each word of an entry
    // ------------------------------------------------------------------------
    void test_ne_window() {
        reset();
        for (int k : {0, 1, 2, 37, 300, 558, 559}) {
            const uint32_t re = bus_rng(), im = bus_rng(), exponent = (bus_rng() & 0x1Fu) | 0x20u;
            for (int part = 0; part < 3; ++part) {
                dut->reg_rd = 1;
                dut->reg_rd_addr = 0x8000u + 16u * static_cast<uint32_t>(k) + 4u * part;
                const int delay = bus_pick(1, 12);
                int requested = 0;
                bool got = false, ok = false, addr_ok = true;
                uint32_t v = 0;
                for (int wait = 0; wait < 70 && !got; ++wait) {
                    dut->clk = 0;
                    dut->eval();
                    if (dut->reg_rd_valid) {
                        got = true;
                        ok = !dut->reg_rd_error;
                        v = dut->reg_rd_data;
                    }
                    if (dut->ne_req) {
                        addr_ok = addr_ok && dut->ne_addr == static_cast<uint32_t>(k);
                        ++requested;
                    }
                    const bool ack = dut->ne_req && requested == delay;
                    dut->ne_ack = ack;
                    // data is only valid with the ack
                    dut->ne_data[0] = ack ? re : ~re;
                    dut->ne_data[1] = ack ? im : ~im;
                    dut->ne_data[2] = ack ? exponent : 0xC3u;
                    tick();
                }
                dut->ne_ack = 0;
                const uint32_t expect = part == 0 ? re : part == 1 ? im : exponent;
                char name[96];
                std::snprintf(name, sizeof name, "NE entry %d word %d", k, part);
                check(got && ok && addr_ok && v == expect, name);
            }
        }
    }

    // ------------------------------------------------------------------------
    // QUARANTINE_CLEAR around a capture fault of the same path
    // ------------------------------------------------------------------------
    // Path 0 runs MONITOR jobs with ENG_FAULT_LIMIT 1, so the capture fault of
    // the slot 0 job quarantines it. The clear reaches the scheduler one clock
    // before, in or one clock after the clock of that fault.
    void test_clear_meets_fault() {
        constexpr int kCapDelay = 200;
        constexpr uint32_t kBase = 0x200u;
        for (int offset = -1; offset <= 1; ++offset) {
            reset();
            model = Model();
            cap = align = acc = sol = Unit();
            for (int i = 0; i < kPaths; ++i) {
                swap_at[i] = -1;
                clear_at[i] = -1;
                fault_events[i] = 0;
                quarantine_events[i] = 0;
            }
            cap_done_at = -1;
            cap_log.clear();

            Script& s = model.p[0].script;
            s.cap_delay = kCapDelay;
            s.cap_result = O_GAP;
            reg_write(0x118, 1);
            reg_write(kBase + 0x00, M_MONITOR);
            reg_write(0x100, kSlotLen);
            dut->clear = 1;
            tick();
            dut->clear = 0;
            const long start = cycle;

            // slot 0 job of path 0
            while (cap_log.empty() && cycle < start + kSlotLen) tick();
            char name[128];
            std::snprintf(name, sizeof name, "clear %+d: slot 0 capture of path 0", offset);
            check(cap_log.size() == 1 && cap_log[0].first == 0, name);
            if (cap_log.empty()) continue;
            const long fault_at = cap_log[0].second + kCapDelay;

            // The register file passes the clear on one clock after the write
            while (cycle < fault_at + offset - 1) tick();
            check(reg_write(kBase + 0x28, 1), "QUARANTINE_CLEAR write");

            // up to the capture of slot 4, the next release of path 0
            const long slot4 = start + 4L * kSlotLen;
            while (cycle < slot4 + 10) tick();
            std::snprintf(name, sizeof name, "clear %+d: fault in clock %ld, clear in %ld", offset,
                          cap_done_at, clear_at[0]);
            check(cap_done_at == fault_at && clear_at[0] == fault_at + offset, name);

            uint32_t status = 0, faults = 0, misses = 0, completes = 0;
            reg_peek(kBase + 0x10, status);
            reg_peek(kBase + 0x14, faults);
            reg_peek(kBase + 0x18, misses);
            reg_peek(kBase + 0x30, completes);
            const bool quarantined = (status >> 4) & 1u;
            const uint32_t consecutive = (status >> 8) & 0xFFu;
            const bool slot4_job = cap_log.size() == 2 && cap_log[1].first == 0 &&
                                   cap_log[1].second >= slot4;
            auto expect = [&](const char* what, bool ok) {
                std::snprintf(name, sizeof name, "clear %+d: %s", offset, what);
                check(ok, name);
            };

            // decided by sections 6.1 and 6.6 whatever the clock of the clear
            expect("outcome capture gap", (status & 0xFu) == O_GAP);
            expect("FAULT_COUNT 1", faults == 1 && fault_events[0] == 1);
            expect("COMPLETE_COUNT 1, no miss", completes == 1 && misses == 0);
            if (offset < 0) {
                expect("quarantined by the fault", quarantined && quarantine_events[0] == 1);
                expect("consecutive faults 1", consecutive == 1);
                expect("no job in quarantine", cap_log.size() == 1);
            } else {
                // in the clock of the fault the clear acts after the fault
                expect("quarantine raised, then cleared", !quarantined && quarantine_events[0] == 1);
                expect("consecutive faults cleared", consecutive == 0);
                expect("jobs again from slot 4", slot4_job);
            }
        }
        reset();
        cap = align = acc = sol = Unit();
    }

    // ------------------------------------------------------------------------
    // Configuration taken by a job and slot length, directed
    // ------------------------------------------------------------------------
    void start_directed() {
        reset();
        model = Model();
        cap = align = acc = sol = Unit();
        for (int i = 0; i < kPaths; ++i) {
            swap_at[i] = -1;
            clear_at[i] = -1;
            fault_events[i] = 0;
            quarantine_events[i] = 0;
        }
        cap_done_at = -1;
        sol_done_at = -1;
        cap_log.clear();
    }

    uint32_t slot_now() {
        dut->clk = 0;
        dut->eval();
        return dut->slot_index;
    }

    // An ENG_SLOT_LEN write performed up to the last clock of slot 0 sets the
    // length of slot 1, one in clock 0 of slot 1 that of slot 2.
    void test_slot_length() {
        constexpr int kOld = 100;
        constexpr int kNew = 83;
        struct LenCase {
            const char* what;
            int offset;
        };
        const std::vector<LenCase> cases = {
            {"clock before the last", -2}, {"last clock", -1}, {"clock 0 of the next slot", 0}};
        for (const LenCase& c : cases) {
            start_directed();
            for (int i = 0; i < kPaths; ++i) reg_write(0x200u + 0x40u * i + 0x0C, 255);
            reg_write(0x100, kOld);
            dut->clear = 1;
            tick();
            dut->clear = 0;
            const long start = cycle;

            uint32_t last = 0;
            std::vector<long> begins;
            while (begins.size() < 3 && cycle < start + 4L * kOld) {
                const uint32_t now = slot_now();
                if (now != last) begins.push_back(cycle);
                last = now;
                if (cycle == start + kOld + c.offset) {
                    check(reg_write(0x100, kNew), "ENG_SLOT_LEN write accepted");
                } else {
                    tick();
                }
            }
            char name[128];
            const long first = c.offset < 0 ? kNew : kOld;
            std::snprintf(name, sizeof name, "ENG_SLOT_LEN write in the %s: slots 0 to 2 of %d, %ld, %d",
                          c.what, kOld, first, kNew);
            check(begins.size() == 3 && begins[0] == start + kOld && begins[1] - begins[0] == first &&
                      begins[2] - begins[1] == kNew,
                  name);
        }
        reset();
    }

    // ------------------------------------------------------------------------
    // Slots of the smallest length, directed
    // ------------------------------------------------------------------------
    struct LenWrite {
        long clock;  // from the first clock after the clear
        uint32_t value;
    };

    // Slot starts by the rule alone: each slot takes the value written before
    // its clock 0, and a value below kSlotMin gives kSlotMin clocks.
    static std::vector<long> expected_begins(uint32_t initial, const std::vector<LenWrite>& writes,
                                             size_t count) {
        std::vector<long> begins;
        long begin = 0;
        while (begins.size() < count) {
            uint32_t taken = initial;
            for (const LenWrite& w : writes)
                if (w.clock < begin) taken = w.value;
            begin += std::max<long>(taken, kSlotMin);
            begins.push_back(begin);
        }
        return begins;
    }

    std::vector<long> run_slot_writes(uint32_t initial, const std::vector<LenWrite>& writes, size_t count,
                                      long limit) {
        start_directed();
        for (int i = 0; i < kPaths; ++i) reg_write(0x200u + 0x40u * i + 0x0C, 255);
        reg_write(0x100, initial);
        dut->clear = 1;
        tick();
        dut->clear = 0;
        const long start = cycle;

        uint32_t last = 0;
        std::vector<long> begins;
        while (begins.size() < count && cycle < start + limit) {
            const uint32_t now = slot_now();
            if (now != last) begins.push_back(cycle - start);
            last = now;
            // one write per clock, as reg_write spends the clock
            const auto due = std::find_if(writes.begin(), writes.end(),
                                          [&](const LenWrite& w) { return w.clock == cycle - start; });
            if (due != writes.end()) check(reg_write(0x100, due->value), "ENG_SLOT_LEN write accepted");
            else tick();
        }
        return begins;
    }

    static std::string list_text(const std::vector<long>& list) {
        std::string text;
        for (long v : list) text += (text.empty() ? "" : " ") + std::to_string(v);
        return text;
    }

    void test_short_slots() {
        constexpr int kOld = 100;
        constexpr size_t kCount = 5;
        char name[256];

        // one value written in clock 10 of slot 0 sets slots 1 on
        for (uint32_t value : {0u, 1u, 63u, 64u, 65u}) {
            const std::vector<LenWrite> writes = {{10, value}};
            const std::vector<long> want = expected_begins(kOld, writes, kCount);
            const std::vector<long> seen = run_slot_writes(kOld, writes, kCount, 2L * want.back());
            uint32_t read = 0;
            reg_peek(0x100, read);
            std::snprintf(name, sizeof name, "ENG_SLOT_LEN %u: slots begin in clocks %s, expected %s", value,
                          list_text(seen).c_str(), list_text(want).c_str());
            check(seen == want, name);
            std::snprintf(name, sizeof name, "ENG_SLOT_LEN %u reads back %u", value, read);
            check(read == value, name);
        }

        // Writes in the last clock and in clock 0 of short slots. Each one
        // changes the length between the minimum and a longer slot, so that a
        // write taken one slot early or late moves the boundaries.
        const std::vector<LenWrite> writes = {{63, 90}, {64, 1}, {217, 65}, {218, 0}, {346, 80}, {347, 63}};
        const std::vector<long> want = expected_begins(0, writes, 7);
        const std::vector<long> seen = run_slot_writes(0, writes, 7, 2L * want.back());
        uint32_t read = 0;
        reg_peek(0x100, read);
        std::snprintf(name, sizeof name, "ENG_SLOT_LEN from 0, written at slot edges: slots begin in clocks %s, "
                      "expected %s", list_text(seen).c_str(), list_text(want).c_str());
        check(seen == want, name);
        check(read == 63, "ENG_SLOT_LEN reads back the 63 written last");
        reset();
    }

    // A MONITOR job of path 0, released in every slot of the smallest length,
    // starts its capture in clock 5 of slot 0 and is cut by the boundary. The
    // release of slot 1 is dropped, the job ends in clock 7 of slot 1 with the
    // drained result or as an overrun, and the release of slot 2 captures.
    void test_short_slot_capture() {
        const uint32_t base = 0x200u;
        const long s1 = kSlotMin, s2 = 2L * kSlotMin;
        char name[192];
        for (int drained : {static_cast<int>(O_NONE), static_cast<int>(O_GAP)}) {
            start_directed();
            Script& s = model.p[0].script;
            s.cap_delay = 10 * kSlotLen;
            s.late_result = drained;
            s.late_clock = 6;
            s.expect_gain_ref = 0x8000;
            reg_write(base, M_MONITOR);
            reg_write(base + 0x04, 1);
            reg_write(0x100, kSlotMin);
            dut->clear = 1;
            tick();
            dut->clear = 0;
            const long start = cycle;
            fault_at[0] = -1;

            uint32_t status7 = 0, status = 0, faults = 0, misses = 0, completes = 0;
            while (cycle < start + s2 + 6) {
                if (cycle == start + s1 + 7) reg_peek(base + 0x10, status7);
                tick();
            }
            reg_peek(base + 0x10, status);
            reg_peek(base + 0x14, faults);
            reg_peek(base + 0x18, misses);
            reg_peek(base + 0x30, completes);

            // releases of slots 1 and 2
            const std::string tag = std::to_string(kSlotMin) + "-clock slots, drained result " + std::to_string(drained);
            std::vector<long> starts;
            for (const auto& c : cap_log) starts.push_back(c.second - start);
            std::snprintf(name, sizeof name, "short_slot_release: %s: captures start in clocks %s, expected 5 and %ld",
                          tag.c_str(), list_text(starts).c_str(), s2 + 5);
            check(cap_log.size() == 2 && cap_log[0].first == 0 && cap_log[0].second == start + 5 &&
                      cap_log[1].first == 0 && cap_log[1].second == start + s2 + 5,
                  name);
            std::snprintf(name, sizeof name,
                          "short_slot_release: %s: JOB_STATUS 0x%x in clock 7 of slot 1, the drop expected",
                          tag.c_str(), status7);
            check((status7 & 0xFu) == O_DROPPED, name);
            std::snprintf(name, sizeof name, "short_slot_release: %s: MISS_COUNT %u, 1 expected", tag.c_str(),
                          misses);
            check(misses == 1, name);

            // end of the cut job in clock 7 of slot 1, its event in the clock after
            const int want = drained == O_NONE ? O_OVERRUN : drained;
            std::snprintf(name, sizeof name, "%s: JOB_STATUS 0x%x in slot 2, 0x%x expected", tag.c_str(), status,
                          0x100u | static_cast<uint32_t>(want));
            check(status == (0x100u | static_cast<uint32_t>(want)), name);
            std::snprintf(name, sizeof name, "%s: FAULT_COUNT %u and COMPLETE_COUNT %u, 1 each expected",
                          tag.c_str(), faults, completes);
            check(faults == 1 && completes == 1, name);
            std::snprintf(name, sizeof name, "%s: fault event in clock %ld, clock 8 of slot 1 expected", tag.c_str(),
                          fault_at[0] < 0 ? -1 : fault_at[0] - start - s1);
            check(fault_at[0] == start + s1 + 8, name);
        }
        reset();
        cap = align = acc = sol = Unit();
    }

    // ENG_SLOT_LEN below the minimum, down to the lengths that once lost
    // every release, gives slots of kSlotMin clocks. A MONITOR job of path 0
    // with period 1 then captures in clock 5 of every slot and completes in
    // step 1 of the next.
    void test_short_length_release() {
        const uint32_t base = 0x200u;
        constexpr long kRunSlots = 12;
        char name[224];
        for (uint32_t value : {0u, 8u, 34u, 63u}) {
            start_directed();
            Script& s = model.p[0].script;
            s.cap_delay = 20;
            s.align_delay = 10;
            s.expect_gain_ref = 0x8000;
            reg_write(base, M_MONITOR);
            reg_write(base + 0x04, 1);
            reg_write(0x100, value);
            dut->clear = 1;
            tick();
            dut->clear = 0;
            const long start = cycle;

            uint32_t last = 0;
            std::vector<long> begins;
            while (cycle < start + (kRunSlots - 1) * kSlotMin + 6) {
                const uint32_t now = slot_now();
                if (now != last) begins.push_back(cycle - start);
                last = now;
                tick();
            }
            uint32_t status = 0, misses = 0, completes = 0, read = 0;
            reg_peek(base + 0x10, status);
            reg_peek(base + 0x18, misses);
            reg_peek(base + 0x30, completes);
            reg_peek(0x100, read);

            std::vector<long> want_begins, want_starts, starts;
            for (long t = 1; t < kRunSlots; ++t) want_begins.push_back(t * kSlotMin);
            for (long t = 0; t < kRunSlots; ++t) want_starts.push_back(t * kSlotMin + 5);
            for (const auto& c : cap_log)
                if (c.first == 0) starts.push_back(c.second - start);

            const std::string tag = "ENG_SLOT_LEN " + std::to_string(value);
            std::snprintf(name, sizeof name, "%s: slots begin in clocks %s, expected %s", tag.c_str(),
                          list_text(begins).c_str(), list_text(want_begins).c_str());
            check(begins == want_begins, name);
            std::snprintf(name, sizeof name, "%s: captures start in clocks %s, expected %s", tag.c_str(),
                          list_text(starts).c_str(), list_text(want_starts).c_str());
            check(starts == want_starts && cap_log.size() == starts.size(), name);
            std::snprintf(name, sizeof name,
                          "%s: JOB_STATUS 0x%x, MISS_COUNT %u, COMPLETE_COUNT %u, committed, 0 and %ld expected",
                          tag.c_str(), status, misses, completes, kRunSlots - 1);
            check((status & 0xFu) == O_COMMITTED && misses == 0 && completes == static_cast<uint32_t>(kRunSlots - 1),
                  name);
            std::snprintf(name, sizeof name, "%s reads back %u", tag.c_str(), read);
            check(read == value, name);
        }
        reset();
        cap = align = acc = sol = Unit();
    }

    // A MONITOR capture fault quarantines path 0 only when ENG_FAULT_LIMIT 1
    // was written by clock 4 of its dispatch slot.
    void test_fault_limit_take() {
        for (int write_clock = 4; write_clock <= 5; ++write_clock) {
            start_directed();
            Script& s = model.p[0].script;
            s.cap_delay = 200;
            s.cap_result = O_GAP;
            s.expect_gain_ref = 0x8000;
            reg_write(0x200, M_MONITOR);
            reg_write(0x100, kSlotLen);
            dut->clear = 1;
            tick();
            dut->clear = 0;
            const long start = cycle;

            while (cycle < start + write_clock) tick();
            check(reg_write(0x118, 1), "ENG_FAULT_LIMIT write accepted");
            while (cycle < start + kSlotLen + 10) tick();

            uint32_t status = 0, limit = 0;
            reg_peek(0x210, status);
            reg_peek(0x118, limit);
            const bool quarantined = (status >> 4) & 1u;
            char name[128];
            std::snprintf(name, sizeof name,
                          "ENG_FAULT_LIMIT written in clock %d: capture fault %s the path", write_clock,
                          write_clock <= 4 ? "quarantines" : "does not quarantine");
            check(cap_log.size() == 1 && cap_log[0].second == start + 5 && (status & 0xFu) == O_GAP &&
                      fault_events[0] == 1 && ((status >> 8) & 0xFFu) == 1 && limit == 1 &&
                      quarantined == (write_clock <= 4),
                  name);
        }
        reset();
        cap = align = acc = sol = Unit();
    }

    // ------------------------------------------------------------------------
    // Last good window of a path that leaves ADAPT and enters it again
    // ------------------------------------------------------------------------
    Vec random_vector() {
        Vec v{};
        for (auto& w : v) w = bus_rng() & 0xFFFFFFu;
        return v;
    }

    // at the register file pace of one write in three clocks
    void write_start(int path, const Vec& v) {
        for (int k = 0; k < 2 * kBasis; ++k) {
            check(reg_write(0x0400u + 0x100u * path + 4u * k, v[k]), "starting vector write");
            tick();
            tick();
        }
    }

    bool window_is(int path, const Vec& v, std::initializer_list<int> words) {
        bool same = true;
        int clocks = 0;
        for (int k : words) {
            uint32_t got = 0;
            reg_read(0xA800u + 0x100u * path + 4u * k, got, clocks);
            const uint32_t w = v[k] & 0xFFFFFFu;
            same = same && got == ((w & 0x800000u) ? (w | 0xFF000000u) : w);
        }
        return same;
    }

    void test_start_window() {
        constexpr int kPath = 0;
        const uint32_t base = 0x200u + 0x40u * kPath;
        const Vec zero{};
        const Vec first = random_vector();
        const Vec second = random_vector();
        start_directed();
        Script& s = model.p[kPath].script;
        s.cap_delay = 100;
        s.align_delay = 60;
        s.sol_delay = 300;
        s.swap_delay = 400;
        s.nmse = -0x2000;
        s.expect_gain_ref = 0x8000;
        write_start(kPath, first);
        model.p[kPath].start = first;
        reg_write(base, M_ADAPT);
        reg_write(0x100, kSlotLen);
        dut->clear = 1;
        tick();
        dut->clear = 0;
        const long start = cycle;
        auto run_to = [&](int slot, int clock) {
            while (cycle < start + static_cast<long>(slot) * kSlotLen + clock) tick();
        };
        auto run_past_load = [&](int slot) {
            sol_done_at = -1;
            while (sol_done_at < 0 && cycle < start + (slot + 1L) * kSlotLen) tick();
            tick();
        };
        uint32_t status = 0;

        // slot 0 dispatches the conversion, slot 1 converts and loads
        run_to(1, 10);
        check(window_is(kPath, zero, {0, 1, 63}), "last good window 0 before the first load");
        run_past_load(1);
        reg_peek(base + 0x10, status);
        check((status & 0xFu) == O_COMMITTED, "load ended committed");
        check(window_is(kPath, first, {0, 1, 2, 62, 63}),
              "starting vector is the last good vector from the end of its load, before its swap");
        check(swap_at[kPath] < 0, "the swap of the load is not yet armed");

        // leave ADAPT once the swap has taken effect, MONITOR jobs from slot 4
        run_to(2, 10);
        reg_write(base, M_MONITOR);
        run_to(4, 10);
        write_start(kPath, second);
        model.p[kPath].start = second;
        run_to(5, 100);
        reg_peek(base + 0x10, status);
        check((dut->mode & 3u) == M_MONITOR && (status & 0xFu) == O_COMMITTED, "MONITOR job ran");
        check(window_is(kPath, first, {0, 1, 2, 62, 63}),
              "window keeps the last good vector through MONITOR and store writes");

        // back to ADAPT, the slot 8 conversion ends with a fault
        reg_write(base, M_ADAPT);
        s.sol_result = O_CONVERSION;
        run_to(9, 10);
        check(window_is(kPath, first, {0, 63}), "window unchanged before the load of slot 9");
        run_past_load(9);
        reg_peek(base + 0x10, status);
        check((status & 0xFu) == O_CONVERSION, "slot 9 load ended with a conversion fault");
        check(window_is(kPath, first, {0, 1, 2, 62, 63}), "a faulted load leaves the window");

        // the slot 12 conversion loads the new starting vector
        s.sol_result = 0;
        run_to(13, 10);
        check(window_is(kPath, first, {0, 63}), "window unchanged before the load of slot 13");
        run_past_load(13);
        check(window_is(kPath, second, {0, 1, 2, 62, 63}),
              "new starting vector is the last good vector from the end of its load");
        reset();
        cap = align = acc = sol = Unit();
    }

    // ------------------------------------------------------------------------
    // Starting vectors of two paths dispatched in consecutive short slots
    // ------------------------------------------------------------------------
    bool words_are(uint32_t base, const Vec& v, const std::vector<int>& words) {
        bool same = true;
        int clocks = 0;
        for (int k : words) {
            uint32_t got = 0;
            reg_read(base + 4u * k, got, clocks);
            const uint32_t w = v[k] & 0xFFFFFFu;
            same = same && got == ((w & 0x800000u) ? (w | 0xFF000000u) : w);
        }
        return same;
    }

    uint32_t last_solve_path() {
        uint32_t status = 0;
        reg_peek(0x134, status);
        return (status >> 6) & 3u;
    }

    // Path 1 (period 3, phase 1) and path 2 (period 3, phase 2) enter ADAPT
    // together, so their starting-vector jobs are dispatched in slots 1 and 2
    // of 64 clocks. Each vector must reach its own path, and the solve window
    // and ENG_STATUS[7:6] move only with each conversion.
    void test_start_back_to_back() {
        constexpr int kFirst = 1, kSecond = 2;
        constexpr long kLong = 3000;
        const Vec zero{};
        std::vector<int> all(2 * kBasis);
        for (int k = 0; k < 2 * kBasis; ++k) all[k] = k;
        const std::vector<int> ends = {0, 1, 62, 63};
        auto good_base = [](int path) { return 0xA800u + 0x100u * path; };
        enum Variant { LONG_SOLVE, SHORT_SOLVE, RESET_BEFORE };
        const char* names[] = {"solve slot of 3000 clocks", "solve slot of 64 clocks",
                               "engine reset before the second conversion"};

        for (int variant : {LONG_SOLVE, SHORT_SOLVE, RESET_BEFORE}) {
            const std::string tag = std::string("back-to-back starting vectors, ") + names[variant] + ": ";
            start_directed();
            Vec first = random_vector(), second = random_vector();
            first[0] = 50000;
            for (int path : {kFirst, kSecond}) {
                const uint32_t base = 0x200u + 0x40u * path;
                Script& s = model.p[path].script;
                s.cap_delay = 100; s.align_delay = 60; s.acc_delay = 60; s.sol_delay = 600;
                s.sol_bin = 63; s.swap_delay = 10; s.nmse = -0x2000; s.expect_gain_ref = 0x8000;
                const Vec& v = path == kFirst ? first : second;
                write_start(path, v);
                model.p[path].start = v;
                s.expect_acc = v;
                reg_write(base + 0x04, 3);
                reg_write(base + 0x0C, path);
                reg_write(base, M_ADAPT);
            }
            reg_write(0x100, kSlotMin);
            dut->clear = 1;
            tick();
            dut->clear = 0;

            // slot lengths as taken in clock 0, the long ones from slot 2 or 3
            const long start = cycle;
            const int long_from = variant == SHORT_SOLVE ? 3 : 2;
            auto slot_begin = [&](int slot) {
                long at = start;
                for (int t = 0; t < slot; ++t) at += t < long_from ? kSlotMin : kLong;
                return at;
            };
            auto run_to = [&](int slot, long clock) {
                while (cycle < slot_begin(slot) + clock) tick();
            };
            auto run_past_load = [&](int slot) {
                sol_done_at = -1;
                while (sol_done_at < 0 && cycle < slot_begin(slot + 1)) tick();
                tick();
            };
            uint32_t status = 0;

            run_to(long_from - 1, 10);
            reg_write(0x100, kLong);

            if (variant == SHORT_SOLVE) {
                // the first job overruns in its solve slot, the second loads
                run_past_load(3);
                reg_peek(0x200 + 0x40 * kFirst + 0x10, status);
                check((status & 0xFu) == O_OVERRUN, tag + "first job ends as an overrun");
                reg_peek(0x200 + 0x40 * kSecond + 0x10, status);
                check((status & 0xFu) == O_COMMITTED, tag + "second load ended committed");
                check(words_are(good_base(kFirst), zero, ends), tag + "first path keeps an empty window");
                check(words_are(good_base(kSecond), second, all), tag + "second path holds its own vector");
                check(words_are(0xA400, second, all), tag + "solve window holds the second vector");
                check(last_solve_path() == kSecond, tag + "ENG_STATUS names the second path");

                // slot 4 dispatches the first path again, slot 5 loads it
                run_past_load(5);
                reg_peek(0x200 + 0x40 * kFirst + 0x10, status);
                check((status & 0xFu) == O_COMMITTED, tag + "first path loads in slot 5");
                check(words_are(good_base(kFirst), first, all), tag + "first path holds its own vector");
                check(words_are(good_base(kSecond), second, ends), tag + "second path keeps its vector");
                reset();
                cap = align = acc = sol = Unit();
                continue;
            }

            // the first conversion, the solve window still empty until it ends
            run_to(2, 320);
            check(sol.busy && words_are(0xA400, zero, ends) && last_solve_path() == 0,
                  tag + "solve window unchanged during the first conversion");
            run_past_load(2);
            reg_peek(0x200 + 0x40 * kFirst + 0x10, status);
            check((status & 0xFu) == O_COMMITTED, tag + "first load ended committed");
            check(words_are(good_base(kFirst), first, all), tag + "first path holds its own vector");
            check(words_are(0xA400, first, ends) && last_solve_path() == kFirst,
                  tag + "solve window moves with the first conversion");

            // the second job copies its vector before converting it
            run_to(3, 100);
            if (variant == RESET_BEFORE) {
                dut->clear = 1;
                tick();
                dut->clear = 0;
                check(words_are(0xA400, first, all), tag + "solve window keeps the first vector");
                check(words_are(good_base(kFirst), first, all), tag + "first path keeps its vector");
                check(words_are(good_base(kSecond), zero, all), tag + "second path has no vector yet");
                reset();
                cap = align = acc = sol = Unit();
                continue;
            }
            run_to(3, 320);
            check(sol.busy && words_are(0xA400, first, ends) && last_solve_path() == kFirst,
                  tag + "solve window keeps the first vector during the second conversion");
            run_past_load(3);
            reg_peek(0x200 + 0x40 * kSecond + 0x10, status);
            check((status & 0xFu) == O_COMMITTED, tag + "second load ended committed");
            check(words_are(good_base(kSecond), second, all), tag + "second path holds its own vector");
            check(words_are(good_base(kFirst), first, all), tag + "first path keeps its own vector");
            check(words_are(0xA400, second, all) && last_solve_path() == kSecond,
                  tag + "solve window moves with the second conversion");
            reset();
            cap = align = acc = sol = Unit();
        }
    }

    // A path's own candidate is in the solve window and in the set slot that
    // its next starting-vector load fills, after an engine reset. The window
    // must keep the candidate until the conversion, and through a reset
    // before it.
    void test_start_over_window() {
        constexpr int kPath = 0;
        const uint32_t base = 0x200u + 0x40u * kPath;
        std::vector<int> all(2 * kBasis);
        for (int k = 0; k < 2 * kBasis; ++k) all[k] = k;
        const std::vector<int> ends = {0, 1, 62, 63};

        for (bool cut : {false, true}) {
            const std::string tag = std::string("starting vector over the solve window") +
                                    (cut ? ", engine reset in the copy: " : ": ");
            start_directed();
            const Vec start_vec = random_vector(), candidate = random_vector();
            Script& s = model.p[kPath].script;
            s.cap_delay = 100; s.align_delay = 60; s.acc_delay = 60; s.sol_delay = 300;
            s.sol_bin = 63; s.swap_delay = 10; s.nmse = -0x2000; s.expect_gain_ref = 0x8000;
            s.solved = candidate;
            s.expect_acc = start_vec;
            write_start(kPath, start_vec);
            model.p[kPath].start = start_vec;
            reg_write(base, M_ADAPT);
            reg_write(0x100, kSlotLen);
            long start = 0;
            auto restart = [&]() {
                dut->clear = 1;
                tick();
                dut->clear = 0;
                start = cycle;
            };
            auto run_to = [&](int slot, long clock) {
                while (cycle < start + slot * kSlotLen + clock) tick();
            };
            auto run_past_solve = [&](int slot) {
                sol_done_at = -1;
                while (sol_done_at < 0 && cycle < start + (slot + 1L) * kSlotLen) tick();
                tick();
            };

            // slot 1 loads the starting vector, slot 4 captures, slot 5 solves
            restart();
            run_past_solve(1);
            run_past_solve(5);
            run_to(5, sol_done_at - start - 5 * kSlotLen + 100);
            check(words_are(0xA400, candidate, all), tag + "solve window holds the candidate");

            // after the reset the load of slot 1 fills the candidate's slot
            restart();
            run_to(1, cut ? 240 : 320);
            if (cut) {
                restart();
                check(words_are(0xA400, candidate, all), tag + "solve window keeps the candidate");
                check(words_are(0xA800u + 0x100u * kPath, start_vec, all),
                      tag + "last good window keeps the starting vector");
            } else {
                check(sol.busy && words_are(0xA400, candidate, ends),
                      tag + "solve window keeps the candidate during the conversion");
                run_past_solve(1);
                uint32_t status = 0;
                reg_peek(base + 0x10, status);
                check((status & 0xFu) == O_COMMITTED, tag + "load ended committed");
                check(words_are(0xA400, start_vec, all), tag + "solve window moves with the conversion");
            }
            reset();
            cap = align = acc = sol = Unit();
        }
    }

    // ------------------------------------------------------------------------
    // Starting vectors whose conversion faults, directed
    // ------------------------------------------------------------------------
    Vec nonzero_vector() {
        Vec v = random_vector();
        for (auto& w : v) w = w == 0 ? 1 : w;
        return v;
    }

    long run_to_slot(uint32_t slot) {
        while (slot_now() != slot) tick();
        return cycle;
    }

    struct WindowRead {
        int word;
        long issued, answered;
        uint32_t value;
    };

    // Solve window words below `words`, last word first and round again,
    // until `until` or until `passes` passes follow the conversion end
    std::vector<WindowRead> read_solve_window(int words, long until, int passes) {
        std::vector<WindowRead> reads;
        int k = words - 1;
        int after = 0;
        while (cycle < until && after < passes * words) {
            WindowRead r{k, cycle, 0, 0};
            int clocks = 0;
            reg_read(0xA400u + 4u * static_cast<uint32_t>(k), r.value, clocks);
            r.answered = cycle - 1;
            if (sol_done_at >= 0 && r.issued > sol_done_at) ++after;
            reads.push_back(r);
            k = k == 0 ? words - 1 : k - 1;
        }
        return reads;
    }

    // A read answered before the conversion end returns the old word, one
    // issued after it the new word, and one across it either of them.
    void check_window_reads(const std::string& tag, const std::vector<WindowRead>& reads, long end,
                            const Vec& old_vec, const Vec& new_vec, int words) {
        int before = 0, after = 0, wrong = 0;
        char line[160];
        for (const WindowRead& r : reads) {
            const uint32_t old_word = sign_extend24(old_vec[r.word]);
            const uint32_t new_word = sign_extend24(new_vec[r.word]);
            bool ok = r.value == old_word || r.value == new_word;
            if (end < 0 || r.answered < end) {
                ok = r.value == old_word;
                ++before;
            } else if (r.issued > end) {
                ok = r.value == new_word;
                ++after;
            }
            if (!ok && wrong++ < 4) {
                std::snprintf(line, sizeof line,
                              "   word %d read from clock %ld to %ld: 0x%08x, old 0x%08x, new 0x%08x, end %ld\n",
                              r.word, r.issued, r.answered, r.value, old_word, new_word, end);
                std::printf("%s", line);
            }
        }
        std::snprintf(line, sizeof line, "%d of %d window reads wrong, %d before the end, %d after",
                      wrong, static_cast<int>(reads.size()), before, after);
        check(wrong == 0, tag + line);
        check(before > 0 && (end < 0 || after >= words), tag + "window read over the copy and after the end");
    }

    // The starting vector of path q lands beside the set slot that the solve
    // window shows, or in it after the solve of a candidate and an engine
    // reset. Its conversion faults, so the window must move to it whole at
    // the fault, and show the old vector up to it. A solve slot shorter than
    // the copy ends the job as an overrun with the window unchanged. The
    // quiet cases read nothing during the copy, for the clocks of the
    // conversion.
    struct FaultCase {
        const char* what;
        bool keep;
        int num_basis;
        uint32_t solve_len;
        bool watch;
    };

    static constexpr uint32_t kFaultSlotLen = 3000;

    void test_start_fault() {
        const uint32_t len = kFaultSlotLen;
        const std::vector<FaultCase> cases = {
            {"beside the window, 32 basis functions", false, 32, len, true},
            {"beside the window, 2 basis functions", false, 2, len, true},
            {"into the window's slot, 32 basis functions", true, 32, len, true},
            {"into the window's slot, 2 basis functions", true, 2, len, true},
            {"beside the window, quiet", false, 32, len, false},
            {"into the window's slot, quiet", true, 32, len, false},
            {"beside the window, solve slot of 100 clocks", false, 32, 100, true},
            {"into the window's slot, solve slot of 200 clocks", true, 32, 200, true},
        };
        for (const FaultCase& c : cases) start_fault(c);
    }

    void start_fault(const FaultCase& c) {
        const std::string tag = std::string("faulting starting vector ") + c.what + ": ";
        const int words = 2 * c.num_basis;
        const int path_q = c.keep ? 0 : 1;
        const int path_p = 0;
        const Vec zero{};
        std::vector<int> all(words);
        for (int k = 0; k < words; ++k) all[k] = k;

        start_directed();
        reg_write(0x10C, static_cast<uint32_t>(c.num_basis));
        Vec start_vec = nonzero_vector();
        start_vec[0] = 0x7FFFFF;
        const Vec old_vec = nonzero_vector();
        const std::vector<int> paths = c.keep ? std::vector<int>{path_q} : std::vector<int>{path_p, path_q};
        for (int path : paths) {
            Script& s = model.p[path].script;
            s.cap_delay = 100; s.align_delay = 60; s.acc_delay = 60; s.sol_delay = 300;
            s.sol_bin = 63; s.swap_delay = 10; s.nmse = -0x2000; s.expect_gain_ref = 0x8000;
            const Vec& v = path == path_q ? start_vec : old_vec;
            s.solved = old_vec;
            s.expect_acc = v;
            s.sol_result = path == path_q && !c.keep ? O_CONVERSION : 0;
            write_start(path, v);
            model.p[path].start = v;
            reg_write(0x200u + 0x40u * path, M_ADAPT);
        }
        reg_write(0x100, kFaultSlotLen);
        dut->clear = 1;
        tick();
        dut->clear = 0;

        auto wait_done = [&](uint32_t slot) {
            sol_done_at = -1;
            while (sol_done_at < 0 && slot_now() == slot) tick();
            for (int i = 0; i < 100; ++i) tick();
        };

        // the old vector in the window: path p's starting vector, or the
        // candidate of path q after its slot 5 solve and an engine reset
        uint32_t solve_slot = 2;
        if (c.keep) {
            run_to_slot(1);
            wait_done(1);
            run_to_slot(5);
            wait_done(5);
        } else {
            run_to_slot(1);
            wait_done(1);
        }
        check(words_are(0xA400, old_vec, all), tag + "solve window holds the old vector");
        check(last_solve_path() == static_cast<uint32_t>(path_p), tag + "ENG_STATUS names the old vector's path");
        if (c.solve_len != kFaultSlotLen) reg_write(0x100, c.solve_len);
        if (c.keep) {
            model.p[path_q].script.sol_result = O_CONVERSION;
            dut->clear = 1;
            tick();
            dut->clear = 0;
            solve_slot = 1;
        }

        const long begin = run_to_slot(solve_slot);
        sol_start_at = -1;
        sol_done_at = -1;
        std::vector<WindowRead> reads;
        if (c.watch) reads = read_solve_window(words, begin + c.solve_len - 8, 2);
        run_to_slot(solve_slot + 1);
        for (int i = 0; i < 10; ++i) tick();

        uint32_t status = 0;
        reg_peek(0x200u + 0x40u * path_q + 0x10, status);
        const bool short_slot = c.solve_len != kFaultSlotLen;
        const long end = sol_done_at >= begin ? sol_done_at : -1;
        if (short_slot) {
            check(sol_start_at < 0, tag + "no conversion before the copy has ended");
            check((status & 0xFu) == O_OVERRUN, tag + "job ends as an overrun");
            check(words_are(0xA400, old_vec, all), tag + "solve window keeps the old vector");
        } else {
            std::printf("   %s: conversion from clock %ld to %ld of the solve slot\n", c.what,
                        sol_start_at - begin, end - begin);
            check(end > 0, tag + "conversion ends in the solve slot");
            check((status & 0xFu) == O_CONVERSION, tag + "job ends with a conversion fault");
            check(words_are(0xA400, start_vec, all), tag + "solve window holds the starting vector");
        }
        if (c.watch) check_window_reads(tag, reads, end, old_vec, start_vec, words);
        check(last_solve_path() == static_cast<uint32_t>(end > 0 ? path_q : path_p),
              tag + "ENG_STATUS names the path of the window");
        check(words_are(0xA800u + 0x100u * path_q, c.keep ? start_vec : zero, all),
              tag + "last good vector unchanged");
        reset();
        cap = align = acc = sol = Unit();
    }

    // ------------------------------------------------------------------------
    // Save of a solve that ends at the slot end, next solve from clock 1
    // ------------------------------------------------------------------------
    // Path 0 solves in slot 5 and its solve ends close to the end of the slot,
    // so its save runs on into slot 6, where the solve of path 1 starts in
    // clock 1. The solve window and the set slot must hold the vector of path
    // 0 (section 5.7), which the load of its next job in slot 8 reads back.
    void test_save_across_boundary() {
        struct SaveCase {
            const char* what;
            int before_end;  // clocks from the solve end to the start of slot 6
            bool traffic;    // store writes of path 3 around the boundary
        };
        const std::vector<SaveCase> cases = {{"solve ending in the last clock", 1, false},
                                             {"solve ending 40 clocks before the end", 40, false},
                                             {"solve ending in the last clock, store writes", 1, true}};
        std::vector<int> all(2 * kBasis);
        for (int k = 0; k < 2 * kBasis; ++k) all[k] = k;

        for (const SaveCase& c : cases) {
            const std::string tag = std::string("save across the boundary, ") + c.what + ": ";
            start_directed();
            Vec solved[2];
            for (int path : {0, 1}) {
                const uint32_t base = 0x200u + 0x40u * path;
                Script& s = model.p[path].script;
                s.cap_delay = 100; s.align_delay = 60; s.acc_delay = 60; s.sol_delay = 300;
                s.sol_bin = 63; s.swap_delay = 10; s.nmse = -0x2000; s.expect_gain_ref = 0x8000;
                const Vec start_vec = random_vector();
                solved[path] = random_vector();
                s.solved = solved[path];
                s.expect_acc = start_vec;
                write_start(path, start_vec);
                model.p[path].start = start_vec;
                reg_write(base, M_ADAPT);
            }
            reg_write(0x10C, kBasis);
            reg_write(0x100, kSlotLen);
            dut->clear = 1;
            tick();
            dut->clear = 0;
            const long start = cycle;
            auto run_to = [&](int slot, long clock) {
                while (cycle < start + slot * kSlotLen + clock) tick();
            };

            // slots 0 to 2 load the starting vectors, slot 4 captures path 0
            run_to(5, 0);
            model.p[0].script.sol_delay = kSlotLen - 1 - c.before_end;
            model.p[1].script.sol_delay = 1000;
            run_to(5, 10);
            check(sol_start_at == start + 5 * kSlotLen + 1, tag + "path 0 solves from clock 1 of slot 5");
            model.p[0].script.sol_delay = 300;
            model.p[0].script.expect_acc = solved[0];

            // path 3 is OFF, so its starting vector takes writes at the register file pace
            run_to(5, kSlotLen - 6);
            if (c.traffic) {
                int k = 0;
                while (cycle < start + 6 * kSlotLen + 200) {
                    check(reg_write(0x0700u + 4u * (k++ % (2 * kBasis)), static_cast<uint32_t>(k)),
                          tag + "store write of path 3 accepted");
                    tick();
                    tick();
                }
            }
            run_to(6, 10);
            check(sol_done_at == start + 6 * kSlotLen - c.before_end, tag + "path 0 solve ends as planned");
            check(sol_start_at == start + 6 * kSlotLen + 1, tag + "path 1 solves from clock 1 of slot 6");

            // the save has ended and the solve of path 1 has written nothing yet
            run_to(6, 300);
            check(sol.busy && words_are(0xA400, solved[0], all) && last_solve_path() == 0,
                  tag + "solve window holds the vector of path 0");
            sol_done_at = -1;
            while (sol_done_at < 0 && cycle < start + 7 * kSlotLen) tick();
            run_to(6, sol_done_at - start - 6 * kSlotLen + 200);
            check(words_are(0xA400, solved[1], all) && last_solve_path() == 1,
                  tag + "solve window moves to the vector of path 1");

            // the next job of path 0 loads the saved set and solves with it
            run_to(9, 10);
            const long slot8 = start + 8 * kSlotLen;
            check(std::any_of(cap_log.begin(), cap_log.end(),
                              [&](const std::pair<int, long>& e) {
                                  return e.first == 0 && e.second >= slot8 && e.second < slot8 + kSlotLen;
                              }),
                  tag + "path 0 captures again in slot 8");
            check(sol_start_at == start + 9 * kSlotLen + 1, tag + "path 0 solves again in slot 9");
            reset();
            cap = align = acc = sol = Unit();
        }
    }

    // ------------------------------------------------------------------------
    // Save of a solved vector through an engine reset
    // ------------------------------------------------------------------------
    // Path 0 solves in slot 5, or in slot 13 after its slot 5 candidate was
    // rolled back, and an engine reset begins `after` clocks after the solve
    // end. A solve that ended before the reset is stored whole and the solve
    // window moves to it, while one that ends in the first clock of the reset
    // is abandoned. The slot 5 save writes beside the slot that the window
    // shows, the slot 13 save into it. Traffic slows the save as the
    // register file does at its fastest, with solve window reads and writes
    // of the starting vector of path 3, which stays OFF. In four cases a
    // short solve ends while the store loads the applied set of path 1, so
    // the reset finds the save still waiting for the port. In the last two
    // the slots after the reset are of the smallest length, so the copy of
    // the next starting vector is requested while the save still runs.
    struct ResetSaveCase {
        int after;  // clocks from the solve end to the first clock of the reset
        bool onto;
        bool traffic;
        int hold;  // clocks of the reset
        bool behind_load;
        bool short_slots;
    };

    void test_save_through_reset() {
        for (int after : {0, 1, 5, 40, 100, 130})
            for (bool onto : {false, true})
                for (bool traffic : {false, true})
                    for (int hold : {2, 200}) save_through_reset({after, onto, traffic, hold, false, false});
        for (int after : {1, 10})
            for (bool traffic : {false, true})
                for (int hold : {2, 200}) save_through_reset({after, false, traffic, hold, true, false});
        for (int after : {1, 5}) save_through_reset({after, false, true, 2, false, true});
    }

    void save_through_reset(const ResetSaveCase& c) {
        constexpr int kPath = 0, kLoad = 1, kOther = 3;
        const int solve = c.behind_load ? 40 : 300;
        const uint32_t base = 0x200u + 0x40u * kPath;
        const uint32_t other = 0x0400u + 0x100u * kOther;
        char line[200];
        std::snprintf(line, sizeof line, "reset %d clocks after the solve end, %s, %s, %d clocks long%s: ", c.after,
                      c.behind_load ? "behind a load" : c.onto ? "into the window's slot" : "beside the window",
                      c.traffic ? "traffic" : "quiet", c.hold, c.short_slots ? ", slots of 64 clocks after it" : "");
        const std::string tag = std::string("save through an engine reset ") + line;
        std::vector<int> all(2 * kBasis);
        for (int k = 0; k < 2 * kBasis; ++k) all[k] = k;

        const int failed_before = failed;
        start_directed();
        const Vec start_vec = random_vector(), first = random_vector(), second = random_vector();
        Script& s = model.p[kPath].script;
        s.cap_delay = 100; s.align_delay = 60; s.acc_delay = 60; s.sol_delay = solve;
        s.sol_bin = 63; s.swap_delay = 10; s.nmse = -0x2000; s.expect_gain_ref = 0x8000;
        s.solved = first;
        s.expect_acc = start_vec;
        write_start(kPath, start_vec);
        model.p[kPath].start = start_vec;
        const Vec load_vec = random_vector();
        if (c.behind_load) {
            Script& l = model.p[kLoad].script;
            l = s;
            l.sol_delay = 300;
            l.expect_acc = load_vec;
            write_start(kLoad, load_vec);
            model.p[kLoad].start = load_vec;
            reg_write(0x200u + 0x40u * kLoad, M_ADAPT);
        }
        reg_write(0x10C, kBasis);
        reg_write(base, M_ADAPT);
        reg_write(0x100, kSlotLen);
        dut->clear = 1;
        tick();
        dut->clear = 0;
        long start = cycle;
        auto run_to = [&](int slot, long clock) {
            while (cycle < start + slot * kSlotLen + clock) tick();
        };

        // slot 1 loads the starting vector, slot 5 solves the candidate
        run_to(2, 10);
        check(words_are(0xA400, start_vec, all), tag + "solve window holds the starting vector");
        Vec old_vec = start_vec, new_vec = first;
        int target = 5;
        if (c.behind_load) {
            // path 1 converts in slot 2 and loads in slot 5 for its next job
            run_to(3, 10);
            check(words_are(0xA400, load_vec, all), tag + "solve window holds the starting vector of path 1");
            old_vec = load_vec;
        }
        if (c.onto) {
            run_to(6, 10);
            check(words_are(0xA400, first, all), tag + "solve window holds the candidate");
            s.nmse = 0;
            run_to(9, 10);
            uint32_t status = 0;
            reg_peek(base + 0x10, status);
            check((status & 0xFu) == O_ROLLED, tag + "candidate rolled back in slot 8");
            s.nmse = -0x2000;
            s.solved = second;
            old_vec = first;
            new_vec = second;
            target = 13;
        }

        run_to(target, 0);
        sol_start_at = -1;
        sol_done_at = -1;
        while (sol_start_at < 0 && cycle < start + (target + 1L) * kSlotLen) tick();
        check(sol_start_at == start + target * kSlotLen + 1, tag + "solve starts in clock 1");
        const long end = sol_start_at + solve;
        const long reset_first = end + c.after, reset_last = reset_first + c.hold - 1;
        const long traffic_last = reset_last + (c.short_slots ? 120 : 40);
        if (c.short_slots) reg_write(0x100, kSlotMin);
        while (cycle < end) tick();

        // solve end, reset and traffic
        std::vector<WindowRead> reads;
        std::vector<int> read_phase;  // 0 before the save, 1 during it, 2 after it
        std::array<uint32_t, 2 * kBasis> written{};
        std::array<bool, 2 * kBasis> touched{};
        int refused = 0, late = 0, next_word = 0, read_word = 2 * kBasis - 1;
        bool read_open = false, onto_seen = false, saving_at_reset = false;
        long save_first = -1, save_last = -1;
        WindowRead open{};
        int open_phase = 0;
        while (cycle <= traffic_last || read_open) {
            dut->clear = cycle >= reset_first && cycle <= reset_last;
            dut->clk = 0;
            dut->eval();
            const bool saving = dut->store_saving;
            if (saving) {
                if (save_first < 0) save_first = cycle;
                save_last = cycle;
            }
            if (cycle == reset_first) {
                saving_at_reset = saving;
                if (c.behind_load)
                    check(dut->store_task == 1 && saving, tag + "save waits behind the load at the reset");
                // The front units are cleared with the engine. A solve
                // ending in this clock still reports its end.
                cap = align = acc = Unit();
            }
            if (cycle == end + 1) onto_seen = dut->save_onto_window;
            const int phase = save_first < 0 ? 0 : saving ? 1 : 2;
            if (read_open && dut->reg_rd_valid) {
                open.answered = cycle;
                open.value = dut->reg_rd_data;
                check(!dut->reg_rd_error, tag + "window read answered without error");
                reads.push_back(open);
                read_phase.push_back(open_phase);
                read_open = false;
            } else if (read_open && cycle - open.issued > 64) {
                ++late;
                read_open = false;
            }
            const bool busy = c.traffic && cycle <= traffic_last;
            const bool write_now = busy && (cycle - end) % 3 == 0;
            if (write_now) {
                dut->reg_wr = 1;
                dut->reg_wr_addr = other + 4u * static_cast<uint32_t>(next_word);
                dut->reg_wr_data = bus_rng();
            }
            if (busy && !read_open) {
                dut->reg_rd = 1;
                dut->reg_rd_addr = 0xA400u + 4u * static_cast<uint32_t>(read_word);
                open = WindowRead{read_word, cycle, 0, 0};
                open_phase = phase;
                read_open = true;
                read_word = read_word == 0 ? 2 * kBasis - 1 : read_word - 1;
            }
            dut->eval();
            if (write_now) {
                if (dut->reg_wr_error) ++refused;
                written[next_word] = dut->reg_wr_data;
                touched[next_word] = true;
                next_word = (next_word + 1) % (2 * kBasis);
            }
            tick();
        }
        dut->clear = 0;
        long copy_first = -1;
        while (cycle < reset_last + 400) {
            dut->clk = 0;
            dut->eval();
            if (dut->store_task == 2 && copy_first < 0) copy_first = cycle;
            if (!dut->store_saving && (!c.short_slots || copy_first >= 0)) break;
            if (dut->store_saving) save_last = cycle;
            tick();
        }
        if (c.short_slots) {
            // the copy of slot 1 after the reset waits for the save
            const long copy_request = reset_last + 1 + kSlotMin;
            check(save_last >= copy_request && copy_first > save_last,
                  tag + "copy requested during the save starts after it");
        }

        // the case reaches its aim
        check(onto_seen == c.onto, tag + (c.onto ? "save into the slot of the window" : "save beside the window"));
        if (c.after >= 1 && c.after <= 40) check(saving_at_reset, tag + "save requested or running at the reset");
        if (c.after == 0) check(save_first < 0, tag + "no save of a solve ending in the first clock of the reset");
        check(!dut->store_saving, tag + "save ended");

        // words read during the save are of either vector, after it of the new one
        const Vec& kept = c.after > 0 ? new_vec : old_vec;
        int wrong = 0;
        for (size_t i = 0; i < reads.size(); ++i) {
            const WindowRead& r = reads[i];
            const uint32_t old_word = sign_extend24(old_vec[r.word]), new_word = sign_extend24(new_vec[r.word]);
            bool ok = read_phase[i] == 0   ? r.value == old_word
                      : read_phase[i] == 1 ? r.value == old_word || r.value == new_word
                                           : r.value == sign_extend24(kept[r.word]);
            if (!ok && wrong++ < 4)
                std::printf("   word %d read from clock %ld to %ld of the solve end: 0x%08x, old 0x%08x, new 0x%08x\n",
                            r.word, r.issued - end, r.answered - end, r.value, old_word, new_word);
        }
        std::snprintf(line, sizeof line, "%d of %d window reads wrong, %d late", wrong,
                      static_cast<int>(reads.size()), late);
        check(wrong == 0 && late == 0, tag + line);
        const bool read_in_reset = std::any_of(reads.begin(), reads.end(), [&](const WindowRead& r) {
            return r.issued >= reset_first && r.answered <= reset_last;
        });
        if (c.traffic)
            check(reads.size() >= 3 && refused == 0 && (c.hold < 100 || read_in_reset),
                  tag + "window reads answered in the reset and no store write refused");

        check(words_are(0xA400, kept, all),
              tag + (c.after > 0 ? "solve window holds the new vector whole" : "solve window keeps the old vector whole"));
        check(words_are(0xA800u + 0x100u * kPath, start_vec, all), tag + "last good window unchanged");
        if (c.traffic) {
            bool same = true;
            int clocks = 0;
            for (int k = 0; k < 2 * kBasis; ++k) {
                if (!touched[k]) continue;
                uint32_t v = 0;
                reg_read(other + 4u * static_cast<uint32_t>(k), v, clocks);
                same = same && v == sign_extend24(written[k]);
            }
            check(same, tag + "starting vector of path 3 holds the words written during the reset");
        }

        // the next starting vector of path 0 is converted in slot 1 after the
        // reset, or its copies overrun in slots of 64 clocks
        start = reset_last + 1;
        if (c.short_slots) {
            while (cycle < start + 40L * kSlotMin) tick();
            check(words_are(0xA400, new_vec, all), tag + "overrun copies keep the solve window");
        } else {
            run_to(2, 10);
            check(words_are(0xA400, start_vec, all), tag + "solve window moves with the conversion after the reset");
        }
        if (save_first < 0)
            std::snprintf(line, sizeof line, "no save");
        else
            std::snprintf(line, sizeof line, "save requested or running from clock %ld to %ld of the solve end, %s",
                          save_first - end, save_last - end, saving_at_reset ? "running at the reset" : "ended before the reset");
        std::printf("   %s%s, %d window reads, %d checks failed\n", tag.c_str(), line, static_cast<int>(reads.size()),
                    failed - failed_before);
        reset();
        cap = align = acc = sol = Unit();
    }

    // ------------------------------------------------------------------------
    // Schedules against the model
    // ------------------------------------------------------------------------
    int pick(int lo, int hi) { return lo + static_cast<int>(rng() % (hi - lo + 1)); }
    int bus_pick(int lo, int hi) { return lo + static_cast<int>(bus_rng() % (hi - lo + 1)); }

    struct Plan {
        int period[kPaths];
        int deadline[kPaths];
        int phase[kPaths];
        int mode[kPaths];
        int latch_path;  // GAIN_REF 0, latched at its first ADAPT capture
    };

    struct Coverage {
        int dispatch = 0, convert = 0, overrun = 0, rollback = 0, promote = 0, drop = 0;
        int late = 0, quar = 0, held = 0, late_dispatch = 0, swap_clock0 = 0, swap_release = 0;
        int cut = 0, late_arm = 0;
        int release_drop = 0, slack_drop = 0, slack_drop_pair = 0, slack_drop_idle = 0;
        int slack_drop_on_release = 0;
    };
    Coverage cov;

    // Directed jobs run clean, apart from one capture fault
    bool directed = false;
    int fault_path = -1;
    int adapt_share = 70;  // percent of MODE writes that ask for ADAPT

    // JOB_PERIOD and JOB_PHASE writes of the directed cases, made in a given
    // clock of a given slot
    struct RuleWrite {
        long slot;
        int clock;
        int path;
        uint32_t offset;  // 0x04 JOB_PERIOD, 0x0C JOB_PHASE
        int value;
    };
    std::vector<RuleWrite> rule_writes;

    // The release test takes the rule in clock 3, so a write up to clock 2 of
    // slot t counts from the boundary of slot t + 1, a later one from t + 2
    static constexpr int kRuleTake = 3;
    static long rule_taken(const RuleWrite& w) { return w.slot + (w.clock < kRuleTake ? 1 : 2); }

    void make_script(int i) {
        PathModel& m = model.p[i];
        Script s;
        s.path = i;
        s.kind = m.kind;
        if (directed) {
            s.cap_delay = 100; s.align_delay = 60; s.acc_delay = 60; s.sol_delay = 100;
            s.cap_result = i == fault_path ? O_GAP : 0;
            fault_path = i == fault_path ? -1 : fault_path;
            s.nmse = static_cast<int16_t>(-0x2000);
            s.acc_bin = 40; s.sol_bin = 40;
            s.swap_delay = 400;
        } else {
            bool over = pick(0, 99) < 4;
            s.cap_delay = over && pick(0, 2) == 0 ? kSlotLen + 300 : pick(60, 300);
            if (s.cap_delay > kSlotLen) {
                int d = pick(0, 9);
                s.late_result = d < 4 ? O_NONE : d < 6 ? O_GAP : d < 7 ? O_FEEDBACK : d < 8 ? O_SAT : O_NOSIG;
                s.late_clock = pick(1, 6);
            }
            s.align_delay = over && pick(0, 1) == 0 ? kSlotLen + 300 : pick(40, 150);
            s.acc_delay = over ? kSlotLen + 300 : pick(40, 150);
            s.sol_delay = pick(0, 99) < 4 ? kSlotLen + 300 : pick(60, 400);
            int r = pick(0, 99);
            s.cap_result = r < 80 ? 0 : r < 85 ? O_GAP : r < 89 ? O_FEEDBACK : r < 92 ? O_SAT : O_NOSIG;
            s.align_result = pick(0, 99) < 90 ? 0 : O_ALIGN;
            r = pick(0, 99);
            s.sol_result = r < 88 ? 0 : r < 94 ? O_SOLVER : O_CONVERSION;
            s.nmse = static_cast<int16_t>(-0x2000 + pick(0, 0x1000));
            if (pick(0, 99) < 10) s.nmse = static_cast<int16_t>(-0x0800);
            s.acc_bin = pick(20, 63);
            s.sol_bin = pick(20, 63);
        }
        s.gain = static_cast<uint16_t>(0x1000 + i);
        for (auto& w : s.solved) w = rng() & 0xFFFFFFu;
        // the applied set at dispatch stays applied through the capture
        bool cand = model.cand_applied(m);
        s.expect_acc = m.slot[cand ? !m.good_slot : m.good_slot];
        s.acc_bin_expect = cand ? m.cand_bin : m.good_bin;
        s.expect_latch = m.kind == J_ADAPT && m.gain_ref == 0;
        s.expect_gain_ref = m.gain_ref;
        if (!directed) {
            int slots = pick(0, 99) < 12 ? pick(1, 3) : 0;
            s.swap_delay = swap_delay(slots);
        }
        m.script = s;
    }

    // Clocks from the arm to ev_swap_done, which follows the swap beat by one
    // clock. Some land on the release step: an event in clock 0 of a slot is a
    // beat of the slot before, one in clocks 1 to 3 a beat of this slot.
    int swap_delay(int slots) {
        int offset = pick(20, kSlotLen - 40);
        if (pick(0, 99) < 15) offset = slots == 0 ? pick(2, 3) : pick(0, 3);
        return slots * kSlotLen + offset;
    }

    void count_edge(long clock) {
        long in_slot = (clock - slot_start) % kSlotLen;
        if (in_slot >= 1 && in_slot <= 3) ++cov.swap_release;
    }

    std::string label = "schedule";  // names the run in failure lines

    void compare_slot(long t) {
        char name[128];
        for (int i = 0; i < kPaths; ++i) {
            const PathModel& m = model.p[i];
            uint32_t b = 0x200u + 0x40u * i, v = 0;
            auto cmp = [&](const char* what, uint32_t got, uint32_t exp) {
                std::snprintf(name, sizeof name, "%s slot %ld path %d %s got %u expected %u",
                              label.c_str(), t, i, what, got, exp);
                check(got == exp, name);
            };
            reg_peek(b + 0x10, v);
            cmp("JOB_STATUS", v, (m.consec << 8) | (m.quar ? 16u : 0u) | m.outcome);
            reg_peek(b + 0x14, v);
            cmp("FAULT_COUNT", v, m.faults);
            reg_peek(b + 0x18, v);
            cmp("MISS_COUNT", v, m.misses);
            cmp("DEADLINE_MISS events", static_cast<uint32_t>(miss_events[i]), m.misses);
            reg_peek(b + 0x30, v);
            cmp("COMPLETE_COUNT", v, m.completes);
            reg_peek(b + 0x1C, v);
            cmp("MIN_SLACK", v, static_cast<uint32_t>(m.min_slack));
            cmp("MODE", (dut->mode >> (2 * i)) & 3u, m.mode);
            cmp("engine_owns", (dut->engine_owns >> i) & 1u, m.mode == M_ADAPT);
            reg_peek(b + 0x2C, v);
            cmp("GAIN_REF", v, m.gain_ref);
        }
        reg_peek(0x138, v_slot);
        std::snprintf(name, sizeof name, "%s slot %ld ENG_SLOT_INDEX", label.c_str(), t);
        check(v_slot == static_cast<uint32_t>(t), name);
    }
    uint32_t v_slot = 0;

    // Reset, starting vectors in OFF, then modes and schedules. The engine
    // reset starts slot 0 with the new slot length.
    void start_plan(const Plan& plan) {
        reset();
        model = Model();
        cap = align = acc = sol = Unit();
        for (int i = 0; i < kPaths; ++i) {
            swap_at[i] = -1;
            arm_clock[i] = -1;
            bank[i] = false;
            clear_at[i] = -1;
            fault_events[i] = 0;
            quarantine_events[i] = 0;
            miss_events[i] = 0;
        }
        cap_log.clear();
        for (int i = 0; i < kPaths; ++i) {
            for (int k = 0; k < 2 * kBasis; ++k) {
                uint32_t w = rng() & 0xFFFFFFu;
                model.p[i].start[k] = w;
                check(reg_write(0x0400u + 0x100u * i + 4u * k, w | 0xAB000000u),
                      "start vector write in OFF");
                for (int c = 0; c < 3; ++c) tick();
            }
        }
        for (int i = 0; i < kPaths; ++i) {
            uint32_t b = 0x200u + 0x40u * i;
            PathModel& m = model.p[i];
            m.period = plan.period[i]; m.deadline = plan.deadline[i]; m.phase = plan.phase[i];
            m.mode_req = plan.mode[i];
            m.gain_ref = i == plan.latch_path ? 0 : 0x8000;
            reg_write(b + 0x04, plan.period[i]);
            reg_write(b + 0x08, plan.deadline[i]);
            reg_write(b + 0x0C, plan.phase[i]);
            reg_write(b + 0x2C, m.gain_ref);
            reg_write(b + 0x00, plan.mode[i]);
        }
        reg_write(0x118, model.fault_limit);
        reg_write(0x100, kSlotLen);
        dut->clear = 1;
        tick();
        dut->clear = 0;
    }

    // One slot of the model and the design, compared in its last clock
    void run_slot(long t, bool writes) {
        slot_start = cycle;
        // A swap event in clock 0 is a beat of the slot before, so its job
        // completes ahead of this boundary
        for (int i = 0; i < kPaths; ++i) {
            PathModel& m = model.p[i];
            if (m.swap_clock == slot_start) {
                if (m.state == S_SWAP && m.left < 0) ++cov.late;
                ++cov.swap_clock0;
                m.swap_clock = -1;
                model.swap_done(i);
            }
        }
        for (const RuleWrite& w : rule_writes) {
            if (rule_taken(w) != t) continue;
            PathModel& m = model.p[w.path];
            (w.offset == 0x04 ? m.period : m.phase) = w.value;
        }
        model.boundary(t);
        if (model.dispatched >= 0) {
            make_script(model.dispatched);
            ++cov.dispatch;
            if (model.p[model.dispatched].kind == J_CONVERT) ++cov.convert;
        }
        for (int i : model.arms) {
            if (model.p[i].arm_kind == A_BACK) {
                model.p[i].script.swap_delay =
                    directed ? 400 : swap_delay(pick(0, 99) < 12 ? 1 : 0);
            }
        }
        for (int i : model.late_arms) {
            model.p[i].script.swap_delay = directed ? 400 : swap_delay(pick(0, 99) < 12 ? 1 : 0);
            ++cov.late_arm;
        }
        if (model.held_back > 0) ++cov.held;
        if (model.late_dispatch) ++cov.late_dispatch;
        bool any_release = false;
        for (int i = 0; i < kPaths; ++i) any_release = any_release || model.p[i].released;
        cov.release_drop += static_cast<int>(model.release_drops.size());
        cov.slack_drop += static_cast<int>(model.slack_drops.size());
        if (model.slack_drops.size() >= 2) ++cov.slack_drop_pair;
        if (!model.slack_drops.empty() && !any_release) ++cov.slack_drop_idle;
        for (int i : model.slack_drops) {
            if (std::find(model.release_drops.begin(), model.release_drops.end(), i) !=
                model.release_drops.end())
                ++cov.slack_drop_on_release;
        }
        seen_arms.clear();
        seen_cap_path = -1;
        seen_convert_path = -1;
        // Software writes come after every job event of the slot, as the model
        // applies them in that order
        int write_at = writes ? pick(kSlotLen - 100, kSlotLen - 60) : -1;
        for (int c = 0; c < kSlotLen - 1; ++c) {
            const auto rule = std::find_if(rule_writes.begin(), rule_writes.end(),
                                           [&](const RuleWrite& w) { return w.slot == t && w.clock == c; });
            if (rule != rule_writes.end()) {
                check(reg_write(0x200u + 0x40u * rule->path + rule->offset, static_cast<uint32_t>(rule->value)),
                      "JOB_PERIOD or JOB_PHASE write");
                continue;
            }
            if (c == write_at && pick(0, 99) < 12) {
                int i = pick(0, kPaths - 1);
                int r = pick(0, 99);
                uint32_t b = 0x200u + 0x40u * i;
                if (r < 70) {
                    int want = pick(0, 99) < adapt_share ? M_ADAPT : pick(0, 3);
                    model.p[i].mode_req = want;
                    check(reg_write(b, want), "MODE write");
                } else if (model.p[i].state == S_IDLE) {
                    // A clear meeting a result of the same slot would need the
                    // result's clock, which the slot-level model does not keep.
                    check(reg_write(b + 0x28, 1), "QUARANTINE_CLEAR write");
                    if (model.p[i].quar) ++cov.quar;
                    model.p[i].quar = false;
                    model.p[i].consec = 0;
                } else {
                    tick();
                }
                continue;
            }
            tick();
        }
        // in-slot results in time order: swaps, then the two jobs
        const long slot_end = slot_start + kSlotLen;
        for (int i = 0; i < kPaths; ++i) {
            PathModel& m = model.p[i];
            if (m.swap_clock >= 0 && m.swap_clock < slot_end) {
                if (m.state == S_SWAP && m.left < 0) ++cov.late;
                count_edge(m.swap_clock);
                m.swap_clock = -1;
                model.swap_done(i);
            }
        }
        for (int i : model.arms) {
            PathModel& m = model.p[i];
            m.swap_clock = slot_start + m.script.swap_delay;
            if (m.swap_clock < slot_end) {
                count_edge(m.swap_clock);
                m.swap_clock = -1;
                model.swap_done(i);
            }
        }
        for (int i : model.late_arms) {
            PathModel& m = model.p[i];
            m.swap_clock = slot_start + 7 + m.script.swap_delay;
            if (m.swap_clock < slot_end) {
                count_edge(m.swap_clock);
                m.swap_clock = -1;
                model.swap_done(i);
            }
        }
        int f = model.front;
        bool cand_before = f >= 0 && model.cand_applied(model.p[f]);
        model.run_front(kSlotLen - 20);
        if (f >= 0 && model.p[f].outcome == O_ROLLED && model.p[f].state == S_ENDED) ++cov.rollback;
        if (f >= 0 && model.p[f].cut) ++cov.cut;
        if (f >= 0 && cand_before && !model.cand_applied(model.p[f])) ++cov.promote;
        model.run_back(kSlotLen - 20);

        // observed schedule
        char name[128];
        std::vector<int> arms;
        for (auto& a : seen_arms) {
            bool late = std::find(model.late_arms.begin(), model.late_arms.end(), a.first) !=
                        model.late_arms.end();
            check(a.second == (late ? 7 : 0), "arm_req in clock 0, or clock 7 after a cut capture");
            arms.push_back(a.first);
        }
        std::vector<int> want_arms = model.arms;
        want_arms.insert(want_arms.end(), model.late_arms.begin(), model.late_arms.end());
        std::sort(arms.begin(), arms.end());
        std::sort(want_arms.begin(), want_arms.end());
        std::snprintf(name, sizeof name, "%s slot %ld arms", label.c_str(), t);
        check(arms == want_arms, name);
        int want_cap = (model.dispatched >= 0 && model.p[model.dispatched].kind != J_CONVERT)
                           ? model.dispatched : -1;
        std::snprintf(name, sizeof name, "%s slot %ld capture path %d expected %d",
                      label.c_str(), t, seen_cap_path, want_cap);
        check(seen_cap_path == want_cap, name);
        compare_slot(t);
        for (int i = 0; i < kPaths; ++i) {
            if (model.p[i].outcome == O_OVERRUN) ++cov.overrun;
            if (model.p[i].outcome == O_DROPPED) ++cov.drop;
        }
    }

    // The engine reset stops the schedule and keeps the store
    void check_good_windows() {
        dut->clear = 1;
        tick();
        int clocks = 0;
        for (int i = 0; i < kPaths; ++i) {
            const PathModel& m = model.p[i];
            bool same = true;
            for (int k = 0; k < 2 * kBasis; ++k) {
                uint32_t v = 0;
                reg_read(0xA800u + 0x100u * i + 4u * k, v, clocks);
                uint32_t w = m.good_valid ? m.slot[m.good_slot][k] : 0;
                uint32_t e = (w & 0x800000u) ? (w | 0xFF000000u) : w;
                same = same && v == e;
            }
            char name[64];
            std::snprintf(name, sizeof name, "path %d last good vector window", i);
            check(same, name);
        }
        dut->clear = 0;
    }

    void print_drops() {
        std::printf("   coverage: %d release drops, %d slack drops, %d boundaries with two slack "
                    "drops, %d slack drops in a slot without release, %d slack drops next to a "
                    "release drop of the same path\n",
                    cov.release_drop, cov.slack_drop, cov.slack_drop_pair, cov.slack_drop_idle,
                    cov.slack_drop_on_release);
    }

    // ------------------------------------------------------------------------
    // Random schedule, few slack drops
    // ------------------------------------------------------------------------
    // Paths 0 and 2 release together in slots 8k and 8k+4, and slot 8k+7 has
    // no release, so older pending jobs are served there.
    void test_schedule() {
        const Plan plan = {{4, 4, 2, 8}, {10, 4, 3, 6}, {0, 1, 0, 3},
                           {M_ADAPT, M_MONITOR, M_ADAPT, M_ADAPT}, 3};
        directed = false;
        label = "schedule";
        start_plan(plan);
        cov = Coverage();
        for (long t = 0; t < kSlots; ++t) {
            run_slot(t, true);
            tick();
        }
        check_good_windows();
        std::printf("   coverage: %d dispatches, %d conversions, %d overruns, %d rollbacks, "
                    "%d promotions, %d drops, %d late swaps, %d quarantine clears\n",
                    cov.dispatch, cov.convert, cov.overrun, cov.rollback, cov.promote, cov.drop,
                    cov.late, cov.quar);
        std::printf("   coverage: %d slots holding back an older job, %d older jobs dispatched, "
                    "%d swaps in clock 0, %d swaps in clocks 1 to 3\n",
                    cov.held, cov.late_dispatch, cov.swap_clock0, cov.swap_release);
        std::printf("   coverage: %d captures cut by the boundary, %d swaps back armed in clock 7\n",
                    cov.cut, cov.late_arm);
        print_drops();
        check(cov.convert > 2 && cov.overrun > 0 && cov.rollback > 0 && cov.promote > 0 &&
                  cov.drop > 0 && cov.held > 0 && cov.late_dispatch > 0 && cov.swap_clock0 > 0 &&
                  cov.swap_release > 0 && cov.cut > 0,
              "schedule reached the interesting cases");
    }

    // ------------------------------------------------------------------------
    // Capture results across the slot boundary, directed
    // ------------------------------------------------------------------------
    // The slot 8 job of path 0 ends its capture with a check decided in clock
    // e = L - k of the slot, k = 0 to 7, reported in e + 7. From k = 5 down the
    // report comes after step 1, so the job ends in clock 7 of slot 9. Path 1
    // captures in slot 9 while that result drains. The variants are ADAPT
    // with a candidate applied and MONITOR, both with a release of path 0 at
    // slot 9, and MONITOR with a change to OFF written in slot 8.
    enum Variant { V_ADAPT, V_MONITOR, V_MODE };

    void test_late_capture() {
        const int kinds[] = {O_GAP, O_FEEDBACK, O_SAT, O_NOSIG};
        const char* variant_names[] = {"ADAPT", "MONITOR", "MONITOR to OFF"};
        const uint32_t base = 0x200u;
        const long last = kSlotLen - 1;
        directed = true;
        char name[160];
        int cases = 0;
        for (int variant = V_ADAPT; variant <= V_MODE; ++variant) {
            for (int kind : kinds) {
                for (int k = 0; k <= 7; ++k) {
                    const Plan plan = {{4, 4, 4, 4}, {4, 3, 4, 4}, {0, 9, 2, 3},
                                       {variant == V_ADAPT ? M_ADAPT : M_MONITOR, M_MONITOR,
                                        M_OFF, M_OFF},
                                       -1};
                    std::snprintf(name, sizeof name, "late capture %s, outcome %d, clock L-%d",
                                  variant_names[variant], kind, k);
                    label = name;
                    start_plan(plan);
                    for (long t = 0; t < 8; ++t) {
                        run_slot(t, false);
                        if (t < 7) tick();
                    }
                    auto expect = [&](const char* what, bool ok) {
                        std::snprintf(name, sizeof name, "%s: %s", label.c_str(), what);
                        check(ok, name);
                    };
                    expect("candidate applied before slot 8",
                           variant != V_ADAPT || model.cand_applied(model.p[0]));
                    // in clock L of slot 7, so the release test of slot 9 takes it
                    if (variant == V_MODE) tick();
                    else reg_write(base + 0x04, 1);

                    uint32_t faults0 = 0, misses0 = 0, completes0 = 0, status0 = 0;
                    reg_peek(base + 0x14, faults0);
                    reg_peek(base + 0x18, misses0);
                    reg_peek(base + 0x30, completes0);
                    reg_peek(base + 0x10, status0);

                    // slot 8 job of path 0, slot 9 job of path 1
                    Script late;
                    late.path = 0;
                    late.cap_delay = k == 7 ? last - 5 : k == 6 ? last - 4 : kSlotLen + 300;
                    late.cap_result = k >= 6 ? kind : 0;
                    late.late_result = kind;
                    late.late_clock = 6 - k;
                    late.swap_delay = 400;
                    model.p[0].script = late;
                    Script next;
                    next.path = 1;
                    next.cap_delay = 100;
                    next.align_delay = 60;
                    next.expect_gain_ref = 0x8000;
                    model.p[1].script = next;

                    const bool is_fault = kind != O_NOSIG;
                    const bool swap_back = variant == V_ADAPT && is_fault;
                    const bool cut = k <= 5;
                    const bool dropped = variant != V_MODE && (cut || swap_back);
                    const long s8 = cycle, s9 = s8 + kSlotLen;
                    fault_at[0] = -1;
                    cap_log.clear();
                    seen_arms.clear();
                    slot_start = s8;
                    while (cycle < s9) {
                        if (variant == V_MODE && cycle == s8 + 50) reg_write(base, M_OFF);
                        else tick();
                    }
                    expect("slot 8 capture of path 0", cap_log.size() == 1 && cap_log[0].first == 0);
                    const uint32_t want_index =
                        0x10000u + static_cast<uint32_t>(cap_log.empty() ? 0 : cap_log[0].second & 0xFFFF);
                    expect("nothing armed in slot 8", seen_arms.empty());

                    // slot 9 up to clock 12
                    slot_start = s9;
                    uint32_t status2 = 0, mode2 = 0, faults4 = 0, completes4 = 0, status4 = 0;
                    uint32_t faults12 = 0, completes12 = 0, status12 = 0;
                    while (cycle < s9 + 13) {
                        const long clock = cycle - s9;
                        if (clock == 2) {
                            reg_peek(base + 0x10, status2);
                            mode2 = (dut->mode >> 0) & 3u;
                        }
                        if (clock == 4) {
                            reg_peek(base + 0x14, faults4);
                            reg_peek(base + 0x30, completes4);
                            reg_peek(base + 0x10, status4);
                        }
                        if (clock == 12) {
                            reg_peek(base + 0x14, faults12);
                            reg_peek(base + 0x30, completes12);
                            reg_peek(base + 0x10, status12);
                        }
                        tick();
                    }
                    const long want_fault = !is_fault ? -1 : k == 7 ? s9 : k == 6 ? s9 + 1 : s9 + 8;
                    std::snprintf(name, sizeof name, "%s: fault event in clock %ld of slot 9, expected %ld",
                                  label.c_str(), fault_at[0] < 0 ? -1 : fault_at[0] - s9,
                                  want_fault < 0 ? -1 : want_fault - s9);
                    check(fault_at[0] == want_fault, name);
                    if (cut) {
                        expect("no fault and no completion by clock 4", faults4 == faults0 && completes4 == completes0);
                        expect("outcome in clock 4 is the drop or the last one",
                               (status4 & 0xFu) == (dropped ? static_cast<uint32_t>(O_DROPPED) : (status0 & 0xFu)));
                    } else {
                        expect("outcome by step 1", (status2 & 0xFu) == static_cast<uint32_t>(kind));
                        expect("fault counted by step 1", faults4 == faults0 + (is_fault ? 1u : 0u));
                        expect("completed in step 1 unless swapping back",
                               completes4 == completes0 + (swap_back ? 0u : 1u));
                    }
                    expect("outcome in clock 12", (status12 & 0xFu) == static_cast<uint32_t>(dropped && !cut ? O_DROPPED : kind));
                    expect("FAULT_COUNT in clock 12", faults12 == faults0 + (is_fault ? 1u : 0u));
                    expect("COMPLETE_COUNT in clock 12", completes12 == completes0 + (swap_back ? 0u : 1u));
                    if (variant == V_MODE) {
                        std::snprintf(name, sizeof name, "%s: mode in clock 2 of slot 9 is %u", label.c_str(), mode2);
                        check(mode2 == static_cast<uint32_t>(cut ? M_MONITOR : M_OFF), name);
                    }

                    // arming clock of the swap back
                    int arms0 = 0, arm_clock0 = -1;
                    for (auto& a : seen_arms) {
                        if (a.first == 0) { ++arms0; arm_clock0 = a.second; }
                    }
                    std::snprintf(name, sizeof name, "%s: %d swaps armed on path 0, in clock %d", label.c_str(),
                                  arms0, arm_clock0);
                    check(swap_back ? (arms0 == 1 && arm_clock0 == (cut ? 7 : 0)) : arms0 == 0, name);

                    // rest of slot 9
                    while (cycle < s9 + last) tick();
                    uint32_t faults = 0, misses = 0, completes = 0, status = 0, index = 0, status1 = 0;
                    reg_peek(base + 0x14, faults);
                    reg_peek(base + 0x18, misses);
                    reg_peek(base + 0x30, completes);
                    reg_peek(base + 0x10, status);
                    reg_peek(base + 0x24, index);
                    reg_peek(base + 0x40 + 0x10, status1);
                    const uint32_t consec0 = (status0 >> 8) & 0xFFu;
                    expect("release of slot 9 dropped with one miss, or kept",
                           misses == misses0 + (dropped ? 1u : 0u));
                    expect("JOB_STATUS at the end of slot 9",
                           status == (((is_fault ? consec0 + 1 : 0u) << 8) |
                                      static_cast<uint32_t>(dropped && !cut ? O_DROPPED : kind)));
                    expect("FAULT_COUNT at the end of slot 9", faults == faults0 + (is_fault ? 1u : 0u));
                    expect("COMPLETE_COUNT at the end of slot 9", completes == completes0 + 1);
                    std::snprintf(name, sizeof name, "%s: CAPTURE_INDEX 0x%x expected 0x%x", label.c_str(), index,
                                  want_index);
                    check(index == want_index, name);
                    expect("slot 9 capture of path 1 from clock 5",
                           cap_log.size() == 2 && cap_log[1].first == 1 && cap_log[1].second == s9 + 5);
                    expect("slot 9 job of path 1 committed", (status1 & 0xFu) == static_cast<uint32_t>(O_COMMITTED));
                    if (variant == V_MODE) {
                        tick();
                        while (cycle < s9 + kSlotLen + 2) tick();
                        expect("mode OFF in clock 2 of slot 10", (dut->mode & 3u) == static_cast<uint32_t>(M_OFF));
                    }
                    ++cases;
                }
            }
        }
        std::printf("   %d cases\n", cases);
        directed = false;
        label = "schedule";
    }

    // ------------------------------------------------------------------------
    // Random schedules with short deadlines
    // ------------------------------------------------------------------------
    // Each run draws its own periods, phases and deadlines, with slack of 0
    // to 4 slots at a release and a few deadlines below two slots, so jobs
    // that lose the earliest deadline are mostly dropped for their slack.
    void test_drop_schedule() {
        Coverage total;
        directed = false;
        adapt_share = 40;
        for (int run = 0; run < kDropRuns; ++run) {
            Plan plan{};
            for (int i = 0; i < kPaths; ++i) {
                plan.period[i] = pick(1, 6);
                plan.phase[i] = pick(0, 5);
                plan.deadline[i] = pick(0, 99) < 10 ? pick(0, 1) : pick(2, 6);
                int r = pick(0, 99);
                plan.mode[i] = r < 55 ? M_MONITOR : r < 90 ? M_ADAPT : M_OFF;
            }
            plan.latch_path = -1;
            label = "short deadlines " + std::to_string(run);
            start_plan(plan);
            cov = Coverage();
            for (long t = 0; t < kDropSlots; ++t) {
                run_slot(t, true);
                tick();
            }
            check_good_windows();
            total.dispatch += cov.dispatch;
            total.convert += cov.convert;
            total.late_dispatch += cov.late_dispatch;
            total.release_drop += cov.release_drop;
            total.slack_drop += cov.slack_drop;
            total.slack_drop_pair += cov.slack_drop_pair;
            total.slack_drop_idle += cov.slack_drop_idle;
            total.slack_drop_on_release += cov.slack_drop_on_release;
        }
        adapt_share = 70;
        cov = total;
        std::printf("   coverage: %d dispatches, %d conversions, %d older jobs dispatched\n",
                    cov.dispatch, cov.convert, cov.late_dispatch);
        print_drops();
        check(cov.slack_drop > 0, "slack drops reached");
        check(cov.slack_drop_pair > 0, "two slack drops at one boundary reached");
        check(cov.slack_drop_idle > 0, "slack drop in a slot without release reached");
        check(cov.slack_drop_on_release > 0, "slack drop next to a release drop reached");
        check(cov.late_dispatch > 0 && cov.convert > 0, "older jobs and conversions dispatched");
    }

    // ------------------------------------------------------------------------
    // Slack drops, directed
    // ------------------------------------------------------------------------
    // Expected values worked out by hand from the boundary steps, checked on
    // the model and on the design. MONITOR jobs end in their dispatch slot and
    // complete in step 1 of the next boundary.
    struct SlackRow {
        int slot, path, outcome, consec, min_slack, misses, completes;
    };
    struct SlackCase {
        const char* name;
        Plan plan;
        int fault_path;  // capture gap on its first job
        std::vector<int> captures;
        std::vector<SlackRow> rows;
    };

    void check_row(const SlackRow& row) {
        const PathModel& m = model.p[row.path];
        const uint32_t b = 0x200u + 0x40u * row.path;
        uint32_t status = 0, slack = 0, misses = 0, completes = 0;
        reg_peek(b + 0x10, status);
        reg_peek(b + 0x1C, slack);
        reg_peek(b + 0x18, misses);
        reg_peek(b + 0x30, completes);
        const uint32_t want_status = (static_cast<uint32_t>(row.consec) << 8) | row.outcome;
        char name[128];
        auto expect = [&](const char* what, long model_value, long design_value, long want) {
            std::snprintf(name, sizeof name, "%s slot %d path %d %s model %ld design %ld "
                          "expected %ld", label.c_str(), row.slot, row.path, what, model_value,
                          design_value, want);
            check(model_value == want && design_value == want, name);
        };
        expect("JOB_STATUS",
               static_cast<long>((m.consec << 8) | (m.quar ? 16u : 0u) | m.outcome), status,
               want_status);
        expect("MIN_SLACK", m.min_slack, static_cast<int32_t>(slack), row.min_slack);
        expect("MISS_COUNT", m.misses, misses, row.misses);
        expect("DEADLINE_MISS events", m.misses, miss_events[row.path], row.misses);
        expect("COMPLETE_COUNT", m.completes, completes, row.completes);
    }

    void test_slack_cases() {
        const int mon = M_MONITOR, off = M_OFF;
        const std::vector<SlackCase> cases = {
            // Path 0 loses to path 1 and is dropped in slot 2, which has no
            // release and so stays idle. Its release of slot 4 is pending again.
            {"edf loser",
             {{4, 4, 2, 4}, {3, 2, 4, 4}, {0, 0, 1, 3}, {mon, mon, mon, off}, -1},
             -1,
             {1, 2, -1, 2, 1, 2, -1, 2},
             {{0, 0, O_NONE, 0, 1, 0, 0},     {1, 0, O_NONE, 0, 0, 0, 0},
              {2, 0, O_DROPPED, 0, -1, 1, 0}, {4, 0, O_DROPPED, 0, -1, 1, 0},
              {5, 0, O_DROPPED, 0, -1, 1, 0}, {6, 0, O_DROPPED, 0, -1, 2, 0},
              {0, 1, O_COMMITTED, 0, 0, 0, 0}, {1, 1, O_COMMITTED, 0, 0, 0, 1},
              {1, 2, O_COMMITTED, 0, 2, 0, 0}, {2, 2, O_COMMITTED, 0, 2, 0, 1}}},
            // Paths 1 and 2 lose a tie to path 0 and are dropped together,
            // in slot 1 next to a release of path 3, in slot 5 with none.
            {"two paths",
             {{4, 4, 4, 8}, {2, 2, 2, 3}, {0, 0, 0, 1}, {mon, mon, mon, mon}, -1},
             -1,
             {0, 3, -1, -1, 0, -1},
             {{0, 1, O_NONE, 0, 0, 0, 0},     {0, 2, O_NONE, 0, 0, 0, 0},
              {1, 1, O_DROPPED, 0, -1, 1, 0}, {1, 2, O_DROPPED, 0, -1, 1, 0},
              {4, 1, O_DROPPED, 0, -1, 1, 0}, {4, 2, O_DROPPED, 0, -1, 1, 0},
              {5, 1, O_DROPPED, 0, -1, 2, 0}, {5, 2, O_DROPPED, 0, -1, 2, 0},
              {1, 3, O_COMMITTED, 0, 1, 0, 0}, {1, 0, O_COMMITTED, 0, 0, 0, 1}}},
            // Path 1 releases every slot. In slot 1 its new release is dropped
            // in step 2, its pending job in step 3, and slot 2 runs a fresh job.
            {"own release",
             {{4, 1, 4, 4}, {2, 2, 4, 4}, {0, 0, 2, 3}, {mon, mon, off, off}, -1},
             -1,
             {0, -1, 1, 1, 0, -1, 1},
             {{0, 1, O_NONE, 0, 0, 0, 0},      {1, 1, O_DROPPED, 0, -1, 2, 0},
              {2, 1, O_COMMITTED, 0, -1, 2, 0}, {3, 1, O_COMMITTED, 0, -1, 2, 1},
              {4, 1, O_COMMITTED, 0, -1, 2, 2}, {5, 1, O_DROPPED, 0, -1, 4, 2},
              {6, 1, O_COMMITTED, 0, -1, 4, 2}, {5, 0, O_COMMITTED, 0, 0, 0, 2}}},
            // Deadlines of 1 and 0 slots drop every release at once. Those
            // releases still close their slots to the pending job of path 3.
            {"short deadline",
             {{2, 2, 4, 4}, {1, 0, 3, 4}, {0, 1, 0, 0}, {mon, mon, mon, mon}, -1},
             -1,
             {2, -1, -1, -1, 2, -1},
             {{0, 0, O_DROPPED, 0, -1, 1, 0}, {0, 1, O_NONE, 0, 127, 0, 0},
              {1, 1, O_DROPPED, 0, -2, 1, 0}, {2, 0, O_DROPPED, 0, -1, 2, 0},
              {3, 1, O_DROPPED, 0, -2, 2, 0}, {4, 0, O_DROPPED, 0, -1, 3, 0},
              {5, 1, O_DROPPED, 0, -2, 3, 0}, {0, 3, O_NONE, 0, 2, 0, 0},
              {1, 3, O_NONE, 0, 1, 0, 0},     {2, 3, O_NONE, 0, 0, 0, 0},
              {3, 3, O_DROPPED, 0, -1, 1, 0}, {5, 3, O_DROPPED, 0, -1, 1, 0},
              {0, 2, O_COMMITTED, 0, 1, 0, 0}, {1, 2, O_COMMITTED, 0, 1, 0, 1}}},
            // A drop leaves the consecutive-fault count of the capture gap
            // before it, and the committed job after it clears the count.
            {"fault count",
             {{4, 2, 4, 4}, {2, 2, 4, 4}, {2, 0, 2, 3}, {mon, mon, off, off}, -1},
             1,
             {1, -1, 0, -1, 1},
             {{0, 1, O_GAP, 1, 0, 0, 0},      {1, 1, O_GAP, 1, 0, 0, 1},
              {2, 1, O_GAP, 1, 0, 0, 1},      {3, 1, O_DROPPED, 1, -1, 1, 1},
              {4, 1, O_COMMITTED, 0, -1, 1, 1}}},
        };

        directed = true;
        for (const SlackCase& c : cases) {
            label = c.name;
            start_plan(c.plan);
            fault_path = c.fault_path;
            const long slots = static_cast<long>(c.captures.size());
            for (long t = 0; t < slots; ++t) {
                run_slot(t, false);
                char name[96];
                std::snprintf(name, sizeof name, "%s slot %ld capture path %d expected %d", c.name,
                              t, seen_cap_path, c.captures[t]);
                check(seen_cap_path == c.captures[t], name);
                for (const SlackRow& row : c.rows)
                    if (row.slot == t) check_row(row);
                tick();
            }
        }
        directed = false;
        fault_path = -1;
    }

    // ------------------------------------------------------------------------
    // Engine reset in the clock of a set change
    // ------------------------------------------------------------------------
    // Clocks up to the first in which `event` holds for the stub outputs, then
    // `offset` more, and the engine reset from there, held on return. The
    // stub units are cleared with the engine after its first clock.
    template <typename Event>
    long reset_after(Event event, int offset, long limit) {
        long at = -1;
        while (cycle < limit) {
            drive_units();
            if (at < 0 && event()) at = cycle;
            dut->clear = at >= 0 && cycle >= at + offset;
            const bool first = dut->clear;
            edge();
            if (first) break;
        }
        cap = align = acc = sol = Unit();
        drain_at = -1;
        index_at = -1;
        return at;
    }

    // Whole windows of path 0 against the model, read in the reset
    void check_windows_in_reset(const std::string& tag) {
        const PathModel& m = model.p[0];
        const Vec zero{};
        std::vector<int> all(2 * kBasis);
        for (int k = 0; k < 2 * kBasis; ++k) all[k] = k;
        check(dut->clear, tag + "windows read in the engine reset");
        check(words_are(0xA800u, m.good_valid ? m.slot[m.good_slot] : zero, all),
              tag + "last good window as the model gives");
        check(words_are(0xA400u, model.window, all), tag + "solve window as the model gives");
    }

    // The load end of a starting vector and the judgment of an applied
    // candidate meet the first clock of an engine reset (offset 0), which
    // abandons them, or the clock before it (offset 1). The first load after
    // rst_n tests the valid flag, a load after an earlier one and the
    // judgment the slot pointer.
    enum SetChange { C_FIRST_LOAD, C_NEXT_LOAD, C_JUDGMENT };

    void test_reset_at_set_change() {
        const char* names[] = {"first load", "load after a load", "judgment of a candidate"};
        for (int change : {C_FIRST_LOAD, C_NEXT_LOAD, C_JUDGMENT}) {
            for (int offset : {0, 1}) {
                const std::string tag = std::string("engine reset ") + (offset == 0 ? "in" : "one clock after") +
                                        " the " + names[change] + ": ";
                reset_at_set_change(change, offset, tag);
            }
        }
    }

    void reset_at_set_change(int change, int offset, const std::string& tag) {
        constexpr int kPath = 0;
        const uint32_t base = 0x200u + 0x40u * kPath;
        start_directed();
        PathModel& m = model.p[kPath];
        Script& s = m.script;
        const Vec first = random_vector(), second = random_vector();
        s.cap_delay = 100; s.align_delay = 60; s.acc_delay = 60; s.sol_delay = 300;
        s.sol_bin = 63; s.swap_delay = 10; s.nmse = -0x2000; s.expect_gain_ref = 0x8000;
        s.solved = second;
        s.expect_acc = first;
        write_start(kPath, first);
        m.start = first;
        reg_write(base, M_ADAPT);
        reg_write(0x100, kSlotLen);
        dut->clear = 1;
        tick();
        dut->clear = 0;
        long start = cycle;
        auto run_to = [&](int slot, long clock) {
            while (cycle < start + slot * kSlotLen + clock) tick();
        };
        auto load_done = [&]() { return dut->sol_done != 0; };

        // slot 1 copies and loads the starting vector
        model.copy_start(m);
        if (change != C_FIRST_LOAD) {
            sol_done_at = -1;
            run_to(2, 100);
            model.end_load(kPath, sol_done_at);
            check(sol_done_at >= 0 && words_are(0xA800u, first, {0, 63}), tag + "first vector loaded");
        }

        long at = -1;
        if (change == C_FIRST_LOAD) {
            run_to(1, 0);
            at = reset_after(load_done, offset, start + 2L * kSlotLen);
            model.reset_first = at + offset;
            model.end_load(kPath, at);
        } else if (change == C_NEXT_LOAD) {
            // second vector written in a reset, loaded in slot 1 after it
            dut->clear = 1;
            for (int c = 0; c < 4; ++c) tick();
            write_start(kPath, second);
            m.start = second;
            s.expect_acc = second;
            tick();
            dut->clear = 0;
            start = cycle;
            model.copy_start(m);
            run_to(1, 0);
            at = reset_after(load_done, offset, start + 2L * kSlotLen);
            model.reset_first = at + offset;
            model.end_load(kPath, at);
        } else {
            // slot 4 takes the reference, slot 5 solves the candidate that
            // slot 6 applies, slot 8 judges it good
            run_to(6, 10);
            m.slot[!m.good_slot] = second;
            model.window = second;
            check(words_are(0xA400u, second, {0, 63}), tag + "candidate solved");
            s.expect_acc = second;
            run_to(8, 0);
            at = reset_after([&]() { return dut->align_done != 0; }, offset, start + 9L * kSlotLen);
            model.reset_first = at + offset;
            model.judge_good(kPath, at);
        }
        check(at >= 0, tag + "event reached before the reset");
        std::printf("   %sevent in clock %ld of its slot, reset from clock %ld\n", tag.c_str(),
                    at < 0 ? -1 : (at - start) % kSlotLen, at < 0 ? -1 : (model.reset_first - start) % kSlotLen);
        for (int c = 0; c < 4; ++c) tick();
        check_windows_in_reset(tag);
        dut->clear = 0;
        reset();
        cap = align = acc = sol = Unit();
    }

    // A capture gap of a job cut at the boundary, with a candidate applied,
    // arms the swap back in clock 7 of the next slot, unless an engine reset
    // begins in that clock.
    void test_reset_at_cut_end() {
        const Plan plan = {{4, 4, 4, 4}, {4, 4, 4, 4}, {0, 1, 2, 3}, {M_ADAPT, M_OFF, M_OFF, M_OFF}, -1};
        directed = true;
        for (int offset : {0, 1}) {
            label = std::string("engine reset ") + (offset == 0 ? "in" : "one clock after") +
                    " clock 7 of a job cut in capture";
            const std::string tag = label + ": ";
            start_plan(plan);
            for (long t = 0; t < 8; ++t) {
                run_slot(t, false);
                tick();
            }
            PathModel& m = model.p[0];
            check(model.cand_applied(m), tag + "candidate applied before slot 8");

            // slot 8 capture cut, its gap reported in clock 4 of slot 9
            Script late;
            late.path = 0;
            late.cap_delay = kSlotLen + 300;
            late.late_result = O_GAP;
            late.late_clock = 4;
            late.swap_delay = 400;
            late.expect_gain_ref = 0x8000;
            m.script = late;
            const long s9 = cycle + kSlotLen;
            while (cycle < s9 + 7) tick();

            drive_units();
            dut->clear = offset == 0;
            dut->clk = 0;
            dut->eval();
            const bool armed = dut->arm_req & 1u;
            edge();
            dut->clear = 1;
            uint32_t in_reset = 0;
            for (int c = 0; c < 20; ++c) {
                drive_units();
                dut->clk = 0;
                dut->eval();
                in_reset |= dut->arm_req;
                edge();
            }

            model.late_arms.clear();
            m.state = S_FRONT;
            m.kind = J_ADAPT;
            m.cut = true;
            model.reset_first = s9 + 7 + offset;
            if (model.before_reset(s9 + 7)) model.end_cut(0);
            const bool want = !model.late_arms.empty();
            check(armed == want, tag + (want ? "swap back armed in clock 7" : "no swap back armed in clock 7"));
            check(in_reset == 0, tag + "no swap armed in the reset");
            dut->clear = 0;
            reset();
            cap = align = acc = sol = Unit();
        }
        directed = false;
        label = "schedule";
    }

    // ------------------------------------------------------------------------
    // Job period 0, directed
    // ------------------------------------------------------------------------
    // Every path runs MONITOR jobs and no two paths release in one slot, so
    // each release is dispatched in its own slot and a release in any other
    // slot would be dispatched too.
    struct PeriodCase {
        const char* name;
        Plan plan;
        std::vector<RuleWrite> writes;
        std::vector<long> releases[kPaths];
    };

    void test_period_zero() {
        constexpr long kRunSlots = 24;
        const int mon = M_MONITOR;
        const std::vector<PeriodCase> cases = {
            // Paths 0 and 1 hold period 0 from the reset. Paths 2 and 3 take
            // it after their phase, written in clock 2 of slot 8 and in clock
            // 3 of slot 9, so path 2 has no release in slot 9 and path 3 a
            // last one in slot 10.
            {"period_zero_reset",
             {{0, 0, 4, 4}, {4, 4, 4, 4}, {0, 3, 1, 2}, {mon, mon, mon, mon}, -1},
             {{8, 2, 2, 0x04, 0}, {9, 3, 3, 0x04, 0}},
             {{0}, {3}, {1, 5}, {2, 6, 10}}},
            // Path 0 takes period 0 ahead of its phase. Path 1 takes period 0
            // and phase 11 after releases from slot 0. Path 2 leaves period 0
            // for period 5 and releases again in slots 1 + 5k. Path 3 takes
            // period 0 in clock 3 of its phase slot, which still releases
            // the slot after.
            {"period_zero_running",
             {{3, 2, 0, 1}, {4, 4, 4, 4}, {9, 0, 1, 13}, {mon, mon, mon, mon}, -1},
             {{4, 100, 0, 0x04, 0}, {7, 100, 1, 0x04, 0}, {7, 101, 1, 0x0C, 11}, {12, 100, 2, 0x04, 5},
              {13, 3, 3, 0x04, 0}},
             {{9}, {0, 2, 4, 6, 8, 11}, {1, 16, 21}, {13, 14}}},
        };

        char name[160];
        directed = true;
        fault_path = -1;
        for (const PeriodCase& c : cases) {
            label = c.name;
            start_plan(c.plan);
            rule_writes = c.writes;

            for (long t = 0; t < kRunSlots; ++t) {
                run_slot(t, false);

                // releases by hand, in the reference and in the design
                int want = -1;
                for (int i = 0; i < kPaths; ++i) {
                    const std::vector<long>& list = c.releases[i];
                    const bool due = std::find(list.begin(), list.end(), t) != list.end();
                    if (due) want = i;
                    std::snprintf(name, sizeof name, "%s slot %ld path %d: reference %s, expected %s", c.name, t,
                                  i, model.p[i].released ? "releases" : "holds",
                                  due ? "a release" : "no release");
                    check(model.p[i].released == due, name);
                }
                std::snprintf(name, sizeof name, "%s slot %ld: capture of path %d, path %d released", c.name, t,
                              seen_cap_path, want);
                check(seen_cap_path == want, name);
                tick();
            }

            // every job completed, none missed
            for (int i = 0; i < kPaths; ++i) {
                const uint32_t base = 0x200u + 0x40u * i;
                uint32_t status = 0, misses = 0, completes = 0;
                reg_peek(base + 0x10, status);
                reg_peek(base + 0x18, misses);
                reg_peek(base + 0x30, completes);
                const size_t jobs = c.releases[i].size();
                std::snprintf(name, sizeof name,
                              "%s path %d: JOB_STATUS 0x%x, MISS_COUNT %u, COMPLETE_COUNT %u, committed, 0 and %zu "
                              "expected",
                              c.name, i, status, misses, completes, jobs);
                check((status & 0xFu) == O_COMMITTED && misses == 0 && completes == jobs, name);
            }
        }
        rule_writes.clear();
        directed = false;
        label = "schedule";
    }
};

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    Bench bench(context.get());
    auto section = [&bench](const std::string& title, void (Bench::*test)()) {
        std::printf("-- %s\n", title.c_str());
        const int before = bench.failed;
        bench.printed = 0;
        (bench.*test)();
        if (bench.failed > before) std::printf("   %d checks failed\n", bench.failed - before);
    };
    section("engine register reset values and access types", &Bench::test_registers);
    section("coefficient store writes at the register file pace", &Bench::test_store_writes);
    section("normal equation window words", &Bench::test_ne_window);
    section("mode changes against swaps of the old owner, directed", &Bench::test_mode_owners);
    section("QUARANTINE_CLEAR around a capture fault of the same path",
            &Bench::test_clear_meets_fault);
    section("ENG_SLOT_LEN writes around a slot boundary", &Bench::test_slot_length);
    section("ENG_SLOT_LEN below the smallest slot", &Bench::test_short_slots);
    section("ENG_FAULT_LIMIT taken at the capture start", &Bench::test_fault_limit_take);
    section("last good window through MONITOR and starting-vector loads",
            &Bench::test_start_window);
    section("starting vectors of two paths in consecutive slots of the smallest length",
            &Bench::test_start_back_to_back);
    section("starting vector loaded into the slot of the solve window",
            &Bench::test_start_over_window);
    section("starting vectors whose conversion faults", &Bench::test_start_fault);
    section("save of a solve ending at the slot end, next solve from clock 1",
            &Bench::test_save_across_boundary);
    section("save of a solved vector through an engine reset", &Bench::test_save_through_reset);
    section("schedule, " + std::to_string(kSlots) + " slots of " + std::to_string(kSlotLen) +
                " clocks against the model",
            &Bench::test_schedule);
    section("slack drops, directed", &Bench::test_slack_cases);
    section("capture results across the slot boundary, directed", &Bench::test_late_capture);
    section(std::to_string(kDropRuns) + " schedules with short deadlines, " +
                std::to_string(kDropSlots) + " slots each against the model",
            &Bench::test_drop_schedule);
    section("capture cut in slots of the smallest length", &Bench::test_short_slot_capture);
    section("releases in slots of a length below the smallest", &Bench::test_short_length_release);
    section("engine reset in the clock of a load end or a health judgment",
            &Bench::test_reset_at_set_change);
    section("engine reset in clock 7 of a job cut in capture", &Bench::test_reset_at_cut_end);
    section("job period 0 from the reset and written while running, directed", &Bench::test_period_zero);
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    std::printf("sched: %d passed, %d failed\n", bench.passed, bench.failed);
    return bench.failed == 0 ? 0 : 1;
}
