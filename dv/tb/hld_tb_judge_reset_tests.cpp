// ============================================================================
// hld_tb_judge_reset_tests.cpp : engine reset around a candidate's judgement
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_slot.h"
#include "hld_tb_solve_watch.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kPath  = 0;
const int kBasis = 4;
const int kWords = 2 * kBasis;

const uint32_t kSettle    = 256;
const uint32_t kObsOffset = 64;
const uint32_t kLambda    = 64;

// every candidate passes the health monitor
const uint32_t kMarginOpen  = 0x7FFF;
const uint32_t kCeilingOpen = 0x7FFF;

// ============================================================================
// Slot plan
// ============================================================================
// Period 3 from phase 0: the starting vector is loaded in slot 1 and applied
// in slot 2, candidate A is captured in slot 3, solved in slot 4 and applied
// in slot 5, and the capture of slot 6 judges it. Slots without work are
// short, and slot 7 (or slot 0 after a reset) leaves room for window reads.
const uint32_t kIdleSlot  = 200;
const uint32_t kLoadSlot  = 6000;
const uint32_t kAfterSlot = 5000;
const int      kJudgeSlot = 6;
const int      kPlanSlots = 8;

// clocks from the judgement to the far resets on either side
const int64_t kFar = 1000;

// two-pass window reads before giving up
const int kReadTries = 8;

const int64_t kAlignEnd = HldEngineModel::kAlignEnd;

std::string num(int64_t v) { return std::to_string(v); }

using Words = std::vector<uint32_t>;

struct Bench {
  HldEnv& env;
  uint32_t work = hld_work_slot(kBasis, kSettle, kObsOffset);
  int64_t start[kPlanSlots + 1] = {};
  int entered = -1;

  explicit Bench(HldEnv& e) : env(e) {}
  uint32_t length(int slot) const {
    static const int kinds[kPlanSlots] = {0, 1, 0, 2, 1, 0, 2, 3};
    const uint32_t lengths[4] = {kIdleSlot, kLoadSlot, work, kAfterSlot};
    return slot < kPlanSlots ? lengths[kinds[slot]] : kAfterSlot;
  }
  int64_t at(int slot, int64_t clock) const { return start[slot] + clock; }
};

// Vectors of one pass, read in slot 5
struct Vectors {
  Words old_good;
  Words candidate;
  bool ok = false;
};

// ============================================================================
// Windows
// ============================================================================
Words read_once(HldEnv& env, uint32_t base) {
  Words words(kWords);
  for (int k = 0; k < kWords; k++) words[size_t(k)] = env.rd(base + 4u * uint32_t(k));
  return words;
}

// Two passes repeated until they agree, which section 5.7 gives as a whole
// vector. An empty result means they never agreed.
Words read_whole(HldEnv& env, uint32_t base) {
  for (int tries = 0; tries < kReadTries; tries++) {
    Words first = read_once(env, base);
    if (read_once(env, base) == first) return first;
  }
  return Words();
}

std::string words_text(const Words& words) {
  std::string text;
  for (uint32_t w : words) text += " " + hld_hex(w);
  return text.empty() ? " (no agreeing passes)" : text;
}

// ============================================================================
// Pass
// ============================================================================
// Engine reset with the configuration, slot 0 after its release
void pass_start(Bench& b) {
  HldEnv& env = b.env;
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, b.length(0));
  env.wr_ok(HLD_ENG_SETTLE, kSettle);
  env.wr_ok(HLD_ENG_OBS_OFFSET, kObsOffset);
  env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(kBasis));
  env.wr_ok(HLD_ENG_LAMBDA, kLambda);
  env.wr_ok(HLD_ENG_NMSE_MARGIN, kMarginOpen);
  env.wr_ok(HLD_ENG_NMSE_CEILING, kCeilingOpen);
  for (int j = 0; j < kBasis; j++) env.wr_ok(HLD_ENG_BASIS(j), uint32_t(j) << 3);
  env.wr_ok(HLD_JOB_PERIOD(kPath), 3);
  env.wr_ok(HLD_JOB_PHASE(kPath), 0);
  env.wr_ok(HLD_GAIN_REF(kPath), 0);
  for (int j = 0; j < kBasis; j++) {
    env.wr_ok(HLD_COEF_STORE(kPath, j), j == 0 ? 65536 : 0);
    env.wr_ok(HLD_COEF_STORE(kPath, j) + 4, 0);
  }
  env.wr_ok(HLD_MODE(kPath), HLD_MODE_ADAPT);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.start[0] = release->perform + 1;
  for (int k = 0; k < kPlanSlots; k++) b.start[k + 1] = b.start[k] + b.length(k);
  b.entered = -1;
}

// Runs to clock 10 of the slot, writing ENG_SLOT_LEN of the next slot in
// every slot passed
void enter(Bench& b, int slot) {
  HldEnv& env = b.env;
  for (int k = b.entered + 1; k <= slot; k++) {
    hld_run_until(env, b.at(k, 10));
    env.wr_ok(HLD_ENG_SLOT_LEN, b.length(k + 1));
    env.check(env.now() < b.at(k + 1, 0), "ENG_SLOT_LEN of slot " + num(k + 1) + " written after slot " + num(k) + " ended");
    b.entered = k;
  }
}

// Slots 0 to 5: the starting vector is the last good vector and candidate A
// is applied
Vectors run_to_candidate(Bench& b) {
  HldEnv& env = b.env;
  Vectors v;
  enter(b, 3);
  const uint32_t bank = env.rd(HLD_PATH_STATUS(kPath)) & HLD_PATH_STATUS_DPD_BANK;
  enter(b, 5);
  v.candidate = read_whole(env, HLD_SOLVE_WINDOW(0));
  v.old_good = read_whole(env, HLD_GOOD_WINDOW(kPath, 0));
  const uint32_t status = env.rd(HLD_PATH_STATUS(kPath));

  Words start(kWords, 0);
  start[0] = 65536;
  int shared = 0;
  for (int k = 0; k < kWords && !v.candidate.empty(); k++) shared += v.candidate[size_t(k)] == start[size_t(k)];
  bool ok = env.check(v.old_good == start, "last good window in slot 5 reads" + words_text(v.old_good) +
                                               ", the starting vector expected");
  ok = env.check(!v.candidate.empty() && shared <= 1,
                 "candidate A" + words_text(v.candidate) + " shares " + num(shared) + " words with the starting vector") && ok;
  ok = env.check((status & HLD_PATH_STATUS_DPD_BANK) != bank && (status & HLD_PATH_STATUS_SWAP_ARMED) == 0,
                 "candidate A not applied in slot 5, PATH_STATUS " + hld_hex(status)) && ok;
  v.ok = ok;
  return v;
}

// capture of slot 6 ended in slot clock e in the reference model
bool check_capture_end(Bench& b, int64_t e, const std::string& tag) {
  int64_t slot = -1, clock = -1;
  HldEngineRef* model = b.env.engine_ref();
  bool known = model && model->capture_end(&slot, &clock);
  return b.env.check(known && slot == kJudgeSlot && clock == e,
                     tag + "the model ends the capture in slot " + num(slot) + " clock " + num(clock) + ", slot " +
                         num(kJudgeSlot) + " clock " + num(e) + " measured");
}

// ============================================================================
// Judgement clock, measured without a reset
// ============================================================================
// Sections 6.6 and 6.3 place the judgement in the alignment end, clock
// e + 13,628 after the capture end e. The capture of a flowing path ends
// with its last observed beat, ENG_OBS_OFFSET + 2,047 clocks after the first
// transmit clock a, whose sample CAPTURE_INDEX gives. The sample index of
// path 0 advances in every clock, so one SAMPLE_INDEX read dates it.
// LAST_NMSE is polled around the same clock for comparison.
struct Judgement {
  int64_t e = -1;
  int64_t clock = -1;
  int64_t nmse_first = -1;
  int64_t nmse_last = -1;
  bool ok = false;
};

Judgement measure(Bench& b) {
  HldEnv& env = b.env;
  Judgement j;
  pass_start(b);
  Vectors v = run_to_candidate(b);
  if (!v.ok) return j;

  // date the sample index, then poll LAST_NMSE around the latest judgement
  enter(b, kJudgeSlot);
  HldSampled stamp = hld_sample(env, HLD_SAMPLE_INDEX(kPath));
  const int64_t latest = hld_capture_end_bound(kSettle, kObsOffset) + kAlignEnd;
  hld_run_until(env, b.at(kJudgeSlot, latest - 200));
  HldSampled before = hld_sample(env, HLD_LAST_NMSE(kPath));
  const uint32_t old_nmse = before.value;
  while (env.now() < b.at(kJudgeSlot, latest + 200)) {
    HldSampled seen = hld_sample(env, HLD_LAST_NMSE(kPath));
    if (seen.value == old_nmse) {
      before = seen;
      continue;
    }
    j.nmse_first = before.clock - 2 - b.start[kJudgeSlot];
    j.nmse_last = seen.clock - b.start[kJudgeSlot];
    break;
  }
  env.check(j.nmse_last >= 0, "LAST_NMSE kept " + hld_hex(old_nmse) + " around the alignment end of slot 6");

  // capture end from CAPTURE_INDEX, final from the next boundary
  enter(b, kJudgeSlot + 1);
  const uint32_t slot = env.rd(HLD_ENG_SLOT_INDEX);
  env.check(slot == uint32_t(kJudgeSlot + 1), "reset-free pass: ENG_SLOT_INDEX reads " + num(slot) + " in slot 7");
  const uint32_t index = env.rd(HLD_CAPTURE_INDEX(kPath));
  const int64_t a = stamp.clock + int64_t(int32_t(index + HLD_DPD_INDEX_OFFSET - stamp.value)) - b.start[kJudgeSlot];
  j.e = a + kObsOffset + kHldEngBeats - 1;
  j.clock = j.e + kAlignEnd;
  const bool dated = check_capture_end(b, j.e, "reset-free pass: ");

  // A judged good, shown whole after the slot of the change
  Words good = read_whole(env, HLD_GOOD_WINDOW(kPath, 0));
  const uint32_t job = env.rd(HLD_JOB_STATUS(kPath));
  const bool accepted = env.check(good == v.candidate, "reset-free pass: last good window in slot 7 reads" +
                                                           words_text(good) + ", candidate A" + words_text(v.candidate) +
                                                           " expected");
  env.check((job & 0xF) == kHldOutCommitted, "reset-free pass: JOB_STATUS " + hld_hex(job) + " in slot 7, committed expected");
  env.note("reset-free pass: first transmit clock " + num(a) + ", capture end " + num(j.e) + ", judgement in slot-6 clock " +
           num(j.clock) + ", LAST_NMSE changed in clocks " + num(j.nmse_first) + " .. " + num(j.nmse_last));
  j.ok = dated && accepted;
  return j;
}

// ============================================================================
// Reset passes
// ============================================================================
// The engine reset begins in slot-6 clock r and is released a few clocks
// later. Section 3.1 abandons an alignment in flight from the first clock of
// the reset, so with J the judgement clock of the reset-free pass the
// judgement is lost when r <= J and has already replaced the last good
// vector when r > J. Either way the window keeps its vector through the
// reset (section 5.7), so the passes after the release must agree on one
// vector, whole.
struct ResetResult {
  bool candidate = false;
  bool whole = false;
};

ResetResult reset_pass(Bench& b, const Judgement& j, int64_t clock) {
  HldEnv& env = b.env;
  ResetResult r;
  const std::string tag = "reset in slot-6 clock " + num(clock) + " (judgement " + num(j.clock) + "): ";
  pass_start(b);
  Vectors v = run_to_candidate(b);
  if (!v.ok) return r;

  enter(b, kJudgeSlot);
  const int64_t aim = b.at(kJudgeSlot, clock);
  hld_run_until(env, aim - 12);
  check_capture_end(b, j.e, tag);
  auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
  env.wait(assert_reset);
  const int64_t first = assert_reset->perform + 1;
  env.check(first == aim, tag + "reset began " + num(first - aim) + " clocks from its aim");
  auto release = env.post_write(HLD_CTRL, 0, first + 2, true);
  env.wait(release);
  b.start[0] = release->perform + 1;

  // slot 0 after the reset, where nothing changes either window
  Words good = read_whole(env, HLD_GOOD_WINDOW(kPath, 0));
  Words solved = read_once(env, HLD_SOLVE_WINDOW(0));
  env.check(env.now() < b.start[0] + kAfterSlot, tag + "window reads ran past slot 0 after the reset");
  r.candidate = good == v.candidate;
  r.whole = r.candidate || good == v.old_good;
  const bool want = clock > j.clock;
  env.check(r.whole && r.candidate == want,
            tag + "last good window" + words_text(good) + " after the reset, " +
                (want ? "candidate A" + words_text(v.candidate) : "the old vector" + words_text(v.old_good)) +
                " whole expected");
  env.check(solved == v.candidate, tag + "solve window" + words_text(solved) + " after the reset, A expected");
  return r;
}

// ============================================================================
// Test
// ============================================================================
// One path in ADAPT judges candidate A good in slot 6. A reset-free pass
// dates the judgement, and each later pass is cut by an engine reset that
// begins in one clock of a sweep: every clock from two before to two after
// both the judgement and the LAST_NMSE change, and one far on either side.
void test_eng_reset_judge(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  hld_drive_multitone(env, 0);

  const Judgement j = measure(b);
  if (!j.ok) return;

  int64_t low = j.clock, high = j.clock;
  if (j.nmse_last >= 0) {
    low = std::min(low, j.nmse_first);
    high = std::max(high, j.nmse_last);
  }
  std::vector<int64_t> clocks = {j.clock - kFar};
  for (int64_t clock = low - 2; clock <= high + 2; clock++) clocks.push_back(clock);
  clocks.push_back(j.clock + kFar);

  std::string seen;
  for (int64_t clock : clocks) {
    ResetResult r = reset_pass(b, j, clock);
    seen += " " + num(clock - j.clock) + ":" + (r.whole ? (r.candidate ? "A" : "old") : "mixed");
  }
  env.note("last good window after a reset, by clock from the judgement:" + seen);

  // only path 0 captures
  int moved = 0;
  for (const auto& change : env.obs.switches) moved += change.second != uint32_t(kPath);
  env.check(moved == 0, num(moved) + " changes of obs_path_sel away from path 0");

  env.check_health_counts();
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
  }
  env.run(400);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_judge_reset_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_reset_judge", test_eng_reset_judge, true, false, {1}, 1500000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
