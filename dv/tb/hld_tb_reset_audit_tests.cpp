// ============================================================================
// hld_tb_reset_audit_tests.cpp : engine reset at a job end in clock 7
// ============================================================================

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kPath = 0;
const double kFsIn = 368.64e6;
const int kRecordLen = 8192;

const int64_t kBeats = 2048;
const int64_t kObsOffset = 64;
const int64_t kSettle = 16;
const int64_t kDrainEnd = HldEngineModel::kDrainEndClock;

// period of three slots: start vector in slot 1, candidate solved in slot 4,
// applied in slot 5 and judged by the capture of slot 6
const uint32_t kPeriod = 3;
const int kJudgeSlot = 6;

std::string num(int64_t v) { return std::to_string(v); }

// ============================================================================
// Bench
// ============================================================================
struct Stimulus {
  int64_t blind_from = -1, blind_until = -1;
  int64_t stall = -1;
};

struct Bench {
  HldEnv& env;
  uint32_t slot_len = 0;
  int64_t slot0 = 0;
  std::shared_ptr<Stimulus> stimulus = std::make_shared<Stimulus>();

  explicit Bench(HldEnv& e) : env(e) {}
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * slot_len; }
  int64_t last() const { return int64_t(slot_len) - 1; }
};

// slot that covers the capture, alignment and accumulation of one function
uint32_t adapt_slot() {
  int64_t capture = kSettle + kObsOffset + kBeats + 100;
  return uint32_t((capture + HldEngineModel::kAlignEnd + HldEngineModel::accumulate_clocks(1) + 999) / 1000 * 1000);
}

// traffic on path 0 only, a linear PA, observed beats and DAC stalls from the hook
void bench_start(Bench& b) {
  HldEnv& env = b.env;
  auto record = std::make_shared<std::vector<HldIq>>(hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, 8000.0));
  auto next = std::make_shared<size_t>(0);
  env.obs.setup(false);
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = p == kPath;
    env.dac[p].ready = 1.0;
    env.dac[p].stalled = false;
  }
  env.tx[kPath].gap = 0.0;
  env.tx[kPath].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
  env.mark_unhealthy(kPath);
  env.run(400);

  // The hook sets the DAC ready of the next clock
  auto stimulus = b.stimulus;
  HldEnv* ep = &env;
  env.obs.on_clock = [stimulus, ep](int64_t now, uint32_t, int64_t) {
    const Stimulus& s = *stimulus;
    int64_t port = now + ep->obs.cable_delay;
    ep->obs.valid = port >= s.blind_from && port < s.blind_until ? 0.0 : 1.0;
    ep->dac[kPath].stalled = now + 1 == s.stall;
  };
}

// ADAPT on path 0 with one basis function, a boundary on every beat
void bench_reset(Bench& b) {
  HldEnv& env = b.env;
  *b.stimulus = Stimulus();
  auto hold = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wait(hold);
  b.slot_len = adapt_slot();
  env.wr_ok(HLD_ENG_SLOT_LEN, b.slot_len);
  env.wr_ok(HLD_ENG_SETTLE, uint32_t(kSettle));
  env.wr_ok(HLD_ENG_OBS_OFFSET, uint32_t(kObsOffset));
  env.wr_ok(HLD_ENG_NUM_BASIS, 1);
  env.wr_ok(HLD_ENG_BASIS(0), 0);
  env.wr_ok(HLD_ENG_TERM_CFG(0), 0);
  env.wr_ok(HLD_ENG_FAULT_LIMIT, 4);
  for (int p = 0; p < kPaths; p++) env.wr_ok(HLD_MODE(p), p == kPath ? HLD_MODE_ADAPT : HLD_MODE_OFF);
  env.wr_ok(HLD_JOB_PERIOD(kPath), kPeriod);
  env.wr_ok(HLD_JOB_DEADLINE(kPath), 4);
  env.wr_ok(HLD_JOB_PHASE(kPath), 0);
  env.wr_ok(HLD_GAIN_REF(kPath), 0);
  env.wr_ok(HLD_COEF_STORE(kPath, 0), 65536);
  env.wr_ok(HLD_COEF_STORE(kPath, 0) + 4, 0);
  env.wr_ok(HLD_BOUNDARY_OFFSET(kPath), 0);
  env.wr_ok(HLD_BOUNDARY_PERIOD(kPath), 1);
  for (uint32_t addr : {HLD_FAULT_COUNT(kPath), HLD_MISS_COUNT(kPath), HLD_COMPLETE_COUNT(kPath)}) env.wr_ok(addr, 0);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.slot0 = release->perform + 1;
}

void run_to(Bench& b, int slot, int64_t clock) {
  hld_run_until(b.env, b.slot_start(slot) + clock);
}

// Capture gap in slot clock e: the observed beats are withheld so that the
// first transmit clock is e - 1000, and a DAC beat refused in e - 1 stops
// the path in e.
void place_gap(Bench& b, int slot, int64_t e) {
  Stimulus s;
  s.blind_from = b.slot_start(slot);
  s.blind_until = b.slot_start(slot) + e - 1000 - kSettle;
  s.stall = b.slot_start(slot) + e - 1;
  *b.stimulus = s;
}

std::string status_text(uint32_t status) {
  return "outcome " + num(status & 0xF) + ", consecutive " + num((status >> 8) & 0xFF);
}

// ============================================================================
// Cases
// ============================================================================
// The capture of slot 6 judges the candidate and ends with a capture gap in
// clock L-3, so its checks drain past the boundary and the job ends in clock
// 7 of slot 7 with the swap back to the last good bank. An engine reset that
// begins in clock 7 abandons the job, so nothing is counted and no swap is
// armed. One that begins in clock 8 finds the fault counted and the swap
// armed, which stays armed and takes the next beat.
struct ResetCase {
  int64_t first_clock;
  bool job_ended;
};

void reset_case(Bench& b, const ResetCase& c) {
  HldEnv& env = b.env;
  const std::string tag = "reset from clock " + num(c.first_clock) + " of slot " + num(kJudgeSlot + 1) + ": ";
  bench_reset(b);

  // candidate applied in slot 5, stimulus of the judging capture in place
  run_to(b, kJudgeSlot - 1, 100);
  const int64_t e = b.last() - 3;
  place_gap(b, kJudgeSlot, e);
  uint32_t bank = env.rd(HLD_PATH_STATUS(kPath)) & HLD_PATH_STATUS_DPD_BANK;
  uint32_t good = env.rd(HLD_GOOD_WINDOW(kPath, 0));
  uint32_t applied = env.rd(HLD_SOLVE_WINDOW(0));
  env.check(good == 65536 && applied != good,
            tag + "last good word " + hld_hex(good) + " and solve word " + hld_hex(applied) +
                " in slot 5, the starting vector and a candidate expected");

  // engine reset from the case clock of slot 7
  run_to(b, kJudgeSlot, b.last() - 40);
  uint32_t swap_index = env.rd(HLD_SWAP_INDEX(kPath));
  uint32_t complete_before = env.rd(HLD_COMPLETE_COUNT(kPath));
  const int64_t aim = b.slot_start(kJudgeSlot + 1) + c.first_clock;
  auto hold = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
  env.wait(hold);
  env.check(hold->perform + 1 == aim,
            tag + "reset began in clock " + num(hold->perform + 1 - b.slot_start(kJudgeSlot + 1)));
  int64_t model_slot = -1, model_clock = -1;
  HldEngineRef* model = env.engine_ref();
  env.check(model && model->capture_end(&model_slot, &model_clock) && model_slot == kJudgeSlot && model_clock == e,
            tag + "the model ends the capture in slot " + num(model_slot) + " clock " + num(model_clock) + ", slot " +
                num(kJudgeSlot) + " clock " + num(e) + " intended");

  // state well into the reset
  env.run(60);
  uint32_t status = env.rd(HLD_JOB_STATUS(kPath));
  uint32_t faults = env.rd(HLD_FAULT_COUNT(kPath));
  uint32_t complete = env.rd(HLD_COMPLETE_COUNT(kPath));
  uint32_t path_status = env.rd(HLD_PATH_STATUS(kPath));
  uint32_t now_index = env.rd(HLD_SWAP_INDEX(kPath));
  bool swapped = (path_status & HLD_PATH_STATUS_DPD_BANK) != bank || now_index != swap_index;
  env.check(status == 0, tag + "JOB_STATUS " + status_text(status) + ", the reset value expected");
  env.check(faults == (c.job_ended ? 1u : 0u),
            tag + "FAULT_COUNT " + num(faults) + ", " + (c.job_ended ? "1" : "0") + " expected");
  env.check(complete == complete_before, tag + "COMPLETE_COUNT " + num(complete) + ", " + num(complete_before) +
                                             " before the reset, no completion expected");
  env.check((path_status & HLD_PATH_STATUS_SWAP_ARMED) == 0,
            tag + "swap still armed, PATH_STATUS " + hld_hex(path_status));
  env.check(swapped == c.job_ended, tag + "bank " + (swapped ? "swapped back" : "kept") + " in the reset, " +
                                        (c.job_ended ? "the swap back" : "the candidate kept") + " expected");

  // the candidate stays where it was for a while
  if (!c.job_ended) {
    env.run(400);
    path_status = env.rd(HLD_PATH_STATUS(kPath));
    env.check((path_status & (HLD_PATH_STATUS_DPD_BANK | HLD_PATH_STATUS_SWAP_ARMED)) == bank &&
                  env.rd(HLD_SWAP_INDEX(kPath)) == swap_index,
              tag + "PATH_STATUS " + hld_hex(path_status) + " 400 clocks later, the candidate still applied expected");
  }
  env.note(tag + "JOB_STATUS " + status_text(status) + ", FAULT_COUNT " + num(faults) + ", bank " +
           (swapped ? "swapped back" : "kept"));
}

void test_eng_reset_late_end(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  for (const ResetCase& c : {ResetCase{kDrainEnd, false}, ResetCase{kDrainEnd + 1, true}}) reset_case(b, c);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  env.run(200);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_reset_audit_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_reset_late_end", test_eng_reset_late_end, true, false, {1}, 2000000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
