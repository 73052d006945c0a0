// ============================================================================
// hld_tb_reset_hold_tests.cpp : engine reset beside a job end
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

// capture settings and the clocks of a job after its capture end
const int64_t kBeats = 2048;
const int64_t kSettle = 16;
const int64_t kObsOffset = 64;
const int64_t kCheckLatency = HldEngineModel::kCheckLatency;
const int64_t kDrainEnd = HldEngineModel::kDrainEndClock;
const int64_t kAlignEnd = HldEngineModel::kAlignEnd;

// clocks the engine reset is held
const int64_t kHold = 300;

std::string num(int64_t v) { return std::to_string(v); }

// ============================================================================
// Bench
// ============================================================================
// Path 0 alone carries traffic into a linear PA. The observed beats of
// clock lost (at the port) are withheld, and so are those from blind_from
// up to blind_until, which places the first transmit clock of a capture.
struct Stimulus {
  int64_t blind_from = -1, blind_until = -1;
  int64_t lost = -1;
};

struct Setup {
  uint32_t slot_len = 0;
  uint32_t period = 3;
  uint32_t deadline = 3;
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

  auto stimulus = b.stimulus;
  HldEnv* ep = &env;
  env.obs.on_clock = [stimulus, ep](int64_t now, uint32_t, int64_t) {
    const Stimulus& s = *stimulus;
    int64_t port = now + ep->obs.cable_delay;
    bool blind = port >= s.blind_from && port < s.blind_until;
    ep->obs.valid = blind || port == s.lost ? 0.0 : 1.0;
  };
}

// Configuration written in an engine reset, counters and flags cleared, and
// slot 0 after the release. Path 0 runs in ADAPT from slot 0.
void bench_reset(Bench& b, const Setup& s) {
  HldEnv& env = b.env;
  *b.stimulus = Stimulus();
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  b.slot_len = s.slot_len;
  env.wr_ok(HLD_ENG_SLOT_LEN, s.slot_len);
  env.wr_ok(HLD_ENG_SETTLE, uint32_t(kSettle));
  env.wr_ok(HLD_ENG_OBS_OFFSET, uint32_t(kObsOffset));
  env.wr_ok(HLD_ENG_NUM_BASIS, 1);
  env.wr_ok(HLD_ENG_BASIS(0), 0);
  env.wr_ok(HLD_ENG_TERM_CFG(0), 0);
  for (int p = 0; p < kPaths; p++) env.wr_ok(HLD_MODE(p), p == kPath ? HLD_MODE_ADAPT : HLD_MODE_OFF);
  env.wr_ok(HLD_JOB_PERIOD(kPath), s.period);
  env.wr_ok(HLD_JOB_DEADLINE(kPath), s.deadline);
  env.wr_ok(HLD_JOB_PHASE(kPath), 0);
  env.wr_ok(HLD_GAIN_REF(kPath), 0);
  env.wr_ok(HLD_COEF_STORE(kPath, 0), 65536);
  env.wr_ok(HLD_COEF_STORE(kPath, 0) + 4, 0);
  env.wr_ok(HLD_BOUNDARY_OFFSET(kPath), 0);
  env.wr_ok(HLD_BOUNDARY_PERIOD(kPath), 1);
  for (uint32_t addr : {HLD_FAULT_COUNT(kPath), HLD_MISS_COUNT(kPath), HLD_COMPLETE_COUNT(kPath)}) env.wr_ok(addr, 0);
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.slot0 = release->perform + 1;
}

void run_to(HldEnv& env, int64_t clock) {
  if (clock > env.now()) env.run(clock - env.now());
}

// Write performed in clock aim, returning the response
uint32_t write_at(HldEnv& env, uint32_t addr, uint32_t data, int64_t aim, const std::string& tag) {
  run_to(env, aim - 20);
  auto op = env.post_write(addr, data, aim - 1, true);
  env.wait(op, 40000);
  env.check(op->perform == aim, tag + "write of " + hld_hex(data) + " to " + hld_hex(addr) + " performed " +
                                    num(op->perform - aim) + " clocks from its aim");
  return op->resp;
}

// Read sampled in clock aim and compared by the scoreboard. The model's
// value goes to *model.
uint32_t read_at(HldEnv& env, uint32_t addr, int64_t aim, uint32_t* model, const std::string& tag) {
  run_to(env, aim - 20);
  auto op = env.post_read(addr, aim - 1, true);
  env.wait(op, 40000);
  env.check(op->ar_hs + 1 == aim && op->resp == HLD_RESP_OKAY,
            tag + "read of " + hld_hex(addr) + " sampled " + num(op->ar_hs + 1 - aim) + " clocks from its aim");
  if (model) *model = op->exp_data;
  return op->rdata;
}

// Design and model agree on the expected value of a read. Returns the
// masked value read.
uint32_t expect_at(HldEnv& env, uint32_t addr, uint32_t mask, uint32_t want, int64_t aim, const std::string& what,
                   const std::string& tag) {
  uint32_t model = 0;
  uint32_t seen = read_at(env, addr, aim, &model, tag);
  env.check((seen & mask) == want && (model & mask) == want,
            tag + what + " reads " + hld_hex(seen & mask) + ", the model " + hld_hex(model & mask) + ", " +
                hld_hex(want) + " expected");
  return seen & mask;
}

// Clock in which the beat of a SWAP_INDEX value entered the actuator, from
// a SAMPLE_INDEX read sampled in clock stamp, while the path advances in
// every clock
int64_t swap_clock(HldEnv& env, int64_t stamp, const std::string& tag) {
  uint32_t sample = read_at(env, HLD_SAMPLE_INDEX(kPath), stamp, nullptr, tag);
  uint32_t index = env.rd(HLD_SWAP_INDEX(kPath));
  return stamp + int64_t(int32_t(index + HLD_DPD_INDEX_OFFSET - sample));
}

// ============================================================================
// Swap back of a job ended in clock 7
// ============================================================================
// With a period of three slots the path loads its starting vector from slot
// 0, judges it in slot 3 and applies the candidate solved there in slot 5.
// The capture of slot 6 judges the candidate and loses one observed beat in
// clock L - 4, so its checks drain into slot 7 and its feedback-loss fault
// ends the job in clock 7, where it would arm the swap back. An engine
// reset that begins in clock 7 abandons the job with its outcome, its fault
// and its swap. One that begins in clock 8 keeps all three, and the swap
// armed in clock 7 takes the first beat of the reset.
uint32_t adapt_slot() {
  int64_t capture = kSettle + kObsOffset + kBeats + 100;
  return uint32_t((capture + kAlignEnd + HldEngineModel::accumulate_clocks(1) + 999) / 1000 * 1000);
}

void late_end_pass(Bench& b, int64_t reset_clock) {
  HldEnv& env = b.env;
  const std::string tag = "reset from clock " + num(reset_clock) + " of slot 7: ";
  const bool kept = reset_clock > kDrainEnd;
  Setup setup;
  setup.slot_len = adapt_slot();
  bench_reset(b, setup);

  // candidate applied in slot 5, every job committed so far
  run_to(env, b.slot_start(5) + 100);
  uint32_t status = env.rd(HLD_PATH_STATUS(kPath));
  const uint32_t candidate = status & HLD_PATH_STATUS_DPD_BANK;
  env.check((status & (HLD_PATH_STATUS_DPD_VALID | HLD_PATH_STATUS_SWAP_ARMED)) == HLD_PATH_STATUS_DPD_VALID,
            tag + "PATH_STATUS " + hld_hex(status) + " in slot 5, a valid bank and no swap armed expected");
  env.check(env.rd(HLD_FAULT_COUNT(kPath)) == 0 && env.rd(HLD_COMPLETE_COUNT(kPath)) == 2,
            tag + "placement: the starting vector and the candidate have not both completed by slot 5");

  // one observed beat lost in clock L - 4 of slot 6, inside the observed window
  const int64_t e = b.last() - 4;
  const int64_t a = e - kObsOffset - 1000;
  Stimulus s;
  s.blind_from = b.slot_start(6);
  s.blind_until = b.slot_start(6) + a - kSettle;
  s.lost = b.slot_start(6) + e;
  *b.stimulus = s;
  env.check(e + kCheckLatency > b.last() + 1, tag + "placement: the checks of clock " + num(e) + " do not drain");

  write_at(env, HLD_CTRL, HLD_CTRL_ENGINE_RESET, b.slot_start(7) + reset_clock - 1, tag);
  int64_t model_slot = -1, model_clock = -1;
  HldEngineRef* model = env.engine_ref();
  env.check(model && model->capture_end(&model_slot, &model_clock) && model_slot == 6 && model_clock == e,
            tag + "placement: the model ends the capture in slot " + num(model_slot) + " clock " + num(model_clock) +
                ", slot 6 clock " + num(e) + " intended");

  // bank, swap, outcome and fault in the reset
  const int64_t first = b.slot_start(7) + reset_clock;
  const uint32_t bank = kept ? candidate ^ HLD_PATH_STATUS_DPD_BANK : candidate;
  const uint32_t fields = HLD_PATH_STATUS_DPD_BANK | HLD_PATH_STATUS_SWAP_ARMED;
  uint32_t seen = expect_at(env, HLD_PATH_STATUS(kPath), fields, bank, first + 40, "PATH_STATUS bank and swap", tag);
  expect_at(env, HLD_JOB_STATUS(kPath), 0xFFFF, 0, first + 60, "JOB_STATUS", tag);
  expect_at(env, HLD_FAULT_COUNT(kPath), 0xFFFFFFFF, kept ? 1 : 0, first + 80, "FAULT_COUNT", tag);
  expect_at(env, HLD_IRQ_RAW, HLD_IRQ_JOB_FAULT(kPath), kept ? HLD_IRQ_JOB_FAULT(kPath) : 0, first + 100,
            "JOB_FAULT", tag);
  if (kept) {
    int64_t beat = swap_clock(env, first + 120, tag);
    env.check(beat == first, tag + "swap back taken in clock " + num(beat - b.slot_start(7)) + " of slot 7, clock " +
                                 num(reset_clock) + " expected");
  }

  // nothing changes until the release
  write_at(env, HLD_CTRL, 0, first + kHold - 1, tag);
  expect_at(env, HLD_PATH_STATUS(kPath), fields, bank, first + kHold + 20, "PATH_STATUS bank and swap after the reset",
            tag);
  env.note(tag + "bank " + ((seen & HLD_PATH_STATUS_DPD_BANK) == candidate ? "kept on the candidate" : "swapped back") +
           ", " + (kept ? "swapped back" : "kept") + " expected");
}

void test_eng_reset_late_loss(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  late_end_pass(b, kDrainEnd + 1);
  late_end_pass(b, kDrainEnd);
}

// ============================================================================
// Swap beat in the clocks before an engine reset
// ============================================================================
// The starting vector of path 0, released in slot 0 with a deadline of two
// slots, loads in slot 1, and its swap is armed in clock 0 of slot 2.
// BOUNDARY_PERIOD holds the swap to a beat in clock 1 or 2 of slot 3, where
// the path releases again with a period of three slots. The job completes
// late in the clock of its beat, with one miss, and the release of clock 2
// is dropped with another. The counters and flags hold the events of the
// clocks before the first clock of an engine reset and none of the later
// ones.
const uint32_t kSwapSlot = 29000;
const int64_t kReleaseClock = 2;
const int64_t kPeriodLead = 1000;

struct BeatCase {
  int64_t beat;
  int64_t reset;
};

void swap_beat_pass(Bench& b, const BeatCase& c) {
  HldEnv& env = b.env;
  const std::string tag = "beat in clock " + num(c.beat) + ", reset from clock " + num(c.reset) + " of slot 3: ";
  const bool completed = c.beat < c.reset;
  const bool dropped = kReleaseClock < c.reset;
  const uint32_t misses = (completed ? 1u : 0u) + (dropped ? 1u : 0u);
  Setup setup;
  setup.slot_len = kSwapSlot;
  setup.deadline = 2;
  bench_reset(b, setup);

  // boundaries at the write + 1 and one period later
  const int64_t beat = b.slot_start(3) + c.beat;
  const int64_t write = b.slot_start(2) - kPeriodLead;
  write_at(env, HLD_BOUNDARY_PERIOD(kPath), uint32_t(beat - write - 1), write, tag);
  expect_at(env, HLD_PATH_STATUS(kPath), HLD_PATH_STATUS_SWAP_ARMED, HLD_PATH_STATUS_SWAP_ARMED, b.slot_start(2) + 100,
            "PATH_STATUS swap armed", tag);
  write_at(env, HLD_CTRL, HLD_CTRL_ENGINE_RESET, b.slot_start(3) + c.reset - 1, tag);

  const int64_t first = b.slot_start(3) + c.reset;
  int64_t seen = swap_clock(env, first + 40, tag);
  env.check(seen == beat, tag + "placement: swap beat in clock " + num(seen - b.slot_start(3)) + " of slot 3, clock " +
                              num(c.beat) + " intended");
  uint32_t missed = expect_at(env, HLD_MISS_COUNT(kPath), 0xFFFFFFFF, misses, first + 80, "MISS_COUNT", tag);
  uint32_t done = expect_at(env, HLD_COMPLETE_COUNT(kPath), 0xFFFFFFFF, completed ? 1 : 0, first + 100, "COMPLETE_COUNT",
                            tag);
  expect_at(env, HLD_FAULT_COUNT(kPath), 0xFFFFFFFF, 0, first + 120, "FAULT_COUNT", tag);
  expect_at(env, HLD_IRQ_RAW, HLD_IRQ_DEADLINE_MISS(kPath), misses ? HLD_IRQ_DEADLINE_MISS(kPath) : 0, first + 140,
            "DEADLINE_MISS", tag);
  write_at(env, HLD_CTRL, 0, first + kHold - 1, tag);
  env.note(tag + "MISS_COUNT " + num(missed) + " of " + num(misses) + ", COMPLETE_COUNT " + num(done) + " of " +
           (completed ? "1" : "0") + " expected");
}

void test_eng_reset_swap_beat(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  const std::vector<BeatCase> cases = {{2, 4}, {2, 3}, {1, 3}, {1, 2}};
  for (const BeatCase& c : cases) swap_beat_pass(b, c);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_reset_hold_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_reset_late_loss", test_eng_reset_late_loss, true, false, {1}, 700000},
      {"eng_reset_swap_beat", test_eng_reset_swap_beat, true, false, {1}, 700000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
