// ============================================================================
// hld_tb_period_tests.cpp : job period of 0
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_bench.h"
#include "hld_tb_slot.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const double kFsIn = 368.64e6;
const int kRecordLen = 8192;
const uint32_t kSettle = 16;
const uint32_t kObsOffset = 64;
const uint32_t kDeadline = 4;
const int64_t kSelectClock = HldEngineModel::kSelectClock;

// Counters are read from this clock of a slot, after the boundary events
// and their status lag. Capture index and outcome are read this many
// clocks before the slot ends, after the capture and alignment of the slot.
const int64_t kEarlyClock = 12;
const int64_t kLateLead = 200;

// NMSE margin and ceiling that no candidate can exceed, so every refresh
// commits
const uint32_t kNoDivergence = 0x7FFF;

std::string num(int64_t v) { return std::to_string(v); }

std::string path_name(int p) { return "path " + num(p); }

// MONITOR work of a dispatch slot with 10 % and 2,000 clocks of margin
uint32_t monitor_slot() {
  int64_t work = hld_capture_end_bound(kSettle, kObsOffset) + HldEngineModel::kAlignEnd;
  return uint32_t((work + work / 10 + 2000 + 999) / 1000 * 1000);
}

// ============================================================================
// Expected jobs
// ============================================================================
// Every job of these schedules is released in a slot of its own, so it is
// dispatched in its release slot. A MONITOR job completes in step 1 of the
// next slot. An ADAPT job loads in the next slot and completes at the swap
// beat early in the slot after, where its swap is armed. The outcome of a
// MONITOR job is written at its alignment end, that of an ADAPT job at the
// load end, at a clock of the solve slot that the specification leaves open.
struct Job {
  int path;
  int slot;
  bool captures;
  int complete;
  int outcome_open;
  int outcome_from;
};

Job monitor(int path, int slot) { return Job{path, slot, true, slot + 1, slot, slot}; }
Job start_vector(int path, int slot) { return Job{path, slot, false, slot + 2, slot + 1, slot + 2}; }
Job refresh(int path, int slot) { return Job{path, slot, true, slot + 2, slot + 1, slot + 2}; }

struct RuleWrite {
  int slot;
  int64_t clock;
  uint32_t addr;
  uint32_t data;
  const char* name;
};

struct Rule {
  uint32_t mode;
  uint32_t period;
  uint32_t phase;
};

struct Schedule {
  const char* name;
  uint32_t slot_len;
  uint32_t fault_limit;
  Rule rule[kPaths];
  std::vector<RuleWrite> writes;
  std::vector<Job> jobs;
  int last;
};

// ============================================================================
// Bench
// ============================================================================
struct Bench {
  HldEnv& env;
  uint32_t slot_len = 0;
  int64_t slot0 = 0;
  uint32_t capture_index[kPaths] = {};

  explicit Bench(HldEnv& e) : env(e) {}
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * slot_len; }
};

// traffic on every path into the linear PA
void bench_start(Bench& b) {
  HldEnv& env = b.env;
  auto record = std::make_shared<std::vector<HldIq>>(hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, 8000.0));
  env.obs.setup(false);
  for (int p = 0; p < kPaths; p++) {
    auto next = std::make_shared<size_t>(size_t(p) * 2048);
    env.tx[p].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
    env.tx[p].enabled = true;
    env.tx[p].gap = 0.0;
    env.dac[p].ready = 1.0;
    env.dac[p].stalled = false;
  }
  env.run(400);
}

// configuration in an engine reset, counters and flags cleared, slot 0 after the release
void bench_reset(Bench& b, const Schedule& s) {
  HldEnv& env = b.env;
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  b.slot_len = s.slot_len;
  env.wr_ok(HLD_ENG_SLOT_LEN, s.slot_len);
  env.wr_ok(HLD_ENG_SETTLE, kSettle);
  env.wr_ok(HLD_ENG_OBS_OFFSET, kObsOffset);
  env.wr_ok(HLD_ENG_NUM_BASIS, 1);
  env.wr_ok(HLD_ENG_BASIS(0), 0);
  env.wr_ok(HLD_ENG_TERM_CFG(0), 0);
  env.wr_ok(HLD_ENG_FAULT_LIMIT, s.fault_limit);
  env.wr_ok(HLD_ENG_NMSE_MARGIN, kNoDivergence);
  env.wr_ok(HLD_ENG_NMSE_CEILING, kNoDivergence);

  // the store is written while the effective mode is OFF, before MODE
  for (int p = 0; p < kPaths; p++) {
    env.wr_ok(HLD_COEF_STORE(p, 0), 65536);
    env.wr_ok(HLD_COEF_STORE(p, 0) + 4, 0);
  }
  for (int p = 0; p < kPaths; p++) {
    const Rule& r = s.rule[p];
    env.wr_ok(HLD_MODE(p), r.mode);
    env.wr_ok(HLD_JOB_PERIOD(p), r.period);
    env.wr_ok(HLD_JOB_DEADLINE(p), kDeadline);
    env.wr_ok(HLD_JOB_PHASE(p), r.phase);
    // MONITOR reports its NMSE against a fixed gain, ADAPT latches its own
    env.wr_ok(HLD_GAIN_REF(p), r.mode == HLD_MODE_ADAPT ? 0 : 0x8000);
    env.wr_ok(HLD_BOUNDARY_OFFSET(p), 0);
    env.wr_ok(HLD_BOUNDARY_PERIOD(p), 1);
    for (uint32_t addr : {HLD_FAULT_COUNT(p), HLD_MISS_COUNT(p), HLD_COMPLETE_COUNT(p)}) env.wr_ok(addr, 0);
  }
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  for (int p = 0; p < kPaths; p++) b.capture_index[p] = env.rd(HLD_CAPTURE_INDEX(p));

  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.slot0 = release->perform + 1;
}

void run_to(Bench& b, int slot, int64_t clock) {
  int64_t target = b.slot_start(slot) + clock;
  if (target > b.env.now()) b.env.run(target - b.env.now());
}

// write performed in the given clock of a slot and answered OKAY
void write_at(Bench& b, const RuleWrite& w, const std::string& tag) {
  HldEnv& env = b.env;
  int64_t aim = b.slot_start(w.slot) + w.clock;
  if (aim - 20 > env.now()) env.run(aim - 20 - env.now());
  auto op = env.post_write(w.addr, w.data, aim - 1, true);
  env.wait(op, 40000);
  env.check(op->perform == aim && op->resp == HLD_RESP_OKAY,
            tag + w.name + " performed " + num(op->perform - aim) + " clocks from clock " + num(w.clock) + " of slot " +
                num(w.slot) + ", response " + num(op->resp));
}

// ============================================================================
// Checks
// ============================================================================
std::string switch_text(const std::vector<std::pair<int, int>>& list) {
  std::string text;
  for (const auto& s : list) text += " " + num(s.second) + "@" + num(s.first);
  return list.empty() ? " none" : text;
}

// obs_path_sel moves in clock 6 of every slot whose capture belongs to a
// path other than the last one selected, from 0 after the engine reset
void check_switches(Bench& b, const Schedule& s, const std::string& tag) {
  std::vector<Job> captures;
  for (const Job& job : s.jobs)
    if (job.captures) captures.push_back(job);
  std::sort(captures.begin(), captures.end(), [](const Job& x, const Job& y) { return x.slot < y.slot; });

  std::vector<std::pair<int, int>> expected, seen;
  int selected = 0;
  for (const Job& job : captures) {
    if (job.path != selected) expected.push_back({job.slot, job.path});
    selected = job.path;
  }

  int off_clock = 0;
  for (const auto& sw : b.env.obs.switches) {
    if (sw.first < b.slot0) continue;
    int64_t since = sw.first - b.slot0;
    int slot = int(since / int64_t(b.slot_len));
    seen.push_back({slot, int(sw.second)});
    if (since % int64_t(b.slot_len) != kSelectClock) off_clock++;
  }
  b.env.check(seen == expected && off_clock == 0,
              tag + "obs_path_sel moved to path@slot" + switch_text(seen) + " (" + num(off_clock) +
                  " outside clock 6), expected" + switch_text(expected));
  b.env.note(tag + "obs_path_sel moved to path@slot" + switch_text(seen));
}

// Counters early in slot t: completions by their slot, no miss
void check_counters(Bench& b, const Schedule& s, int slot, uint32_t paths, const std::string& tag) {
  HldEnv& env = b.env;
  run_to(b, slot, kEarlyClock);
  for (int p = 0; p < kPaths; p++) {
    if (!((paths >> p) & 1)) continue;
    uint32_t want = 0;
    for (const Job& job : s.jobs) want += job.path == p && job.complete <= slot;
    uint32_t complete = env.rd(HLD_COMPLETE_COUNT(p));
    uint32_t misses = env.rd(HLD_MISS_COUNT(p));
    env.check(complete == want, tag + path_name(p) + ": COMPLETE_COUNT reads " + num(complete) + " early in slot " +
                                    num(slot) + ", " + num(want) + " expected");
    env.check(misses == 0, tag + path_name(p) + ": MISS_COUNT reads " + num(misses) + " early in slot " + num(slot) +
                               ", 0 expected");
  }
}

// Capture index and outcome late in slot t: the index moves only in the
// slot of a capture, and JOB_STATUS holds committed once a job reached it
void check_late(Bench& b, const Schedule& s, int slot, uint32_t paths, const std::string& tag) {
  HldEnv& env = b.env;
  run_to(b, slot, int64_t(b.slot_len) - kLateLead);
  for (int p = 0; p < kPaths; p++) {
    if (!((paths >> p) & 1)) continue;
    bool captured = false, known = false, open = false;
    for (const Job& job : s.jobs) {
      if (job.path != p) continue;
      captured = captured || (job.captures && job.slot == slot);
      known = known || job.outcome_from <= slot;
      open = open || job.outcome_open == slot;
    }
    uint32_t index = env.rd(HLD_CAPTURE_INDEX(p));
    bool moved = index != b.capture_index[p];
    b.capture_index[p] = index;
    env.check(moved == captured, tag + path_name(p) + ": CAPTURE_INDEX " + (moved ? "moved" : "kept") + " in slot " +
                                     num(slot) + ", " + (captured ? "a capture" : "none") + " expected");

    uint32_t status = env.rd(HLD_JOB_STATUS(p)) & 0xFFFF;
    uint32_t want = known ? uint32_t(kHldOutCommitted) : 0;
    bool either = open && !known;
    bool ok = status == want || (either && status == uint32_t(kHldOutCommitted));
    env.check(ok, tag + path_name(p) + ": JOB_STATUS reads " + hld_hex(status) + " late in slot " + num(slot) + ", " +
                      hld_hex(want) + (either ? " or " + hld_hex(kHldOutCommitted) : "") + " expected");
  }
}

void check_end(Bench& b, const std::string& tag) {
  HldEnv& env = b.env;
  for (int p = 0; p < kPaths; p++) {
    uint32_t faults = env.rd(HLD_FAULT_COUNT(p));
    env.check(faults == 0, tag + path_name(p) + ": FAULT_COUNT reads " + num(faults) + ", 0 expected");
  }
  uint32_t raw = env.rd(HLD_IRQ_RAW);
  uint32_t flags = raw & (0xFu << 24 | 0xFu << 20 | 0xFu << 16);
  env.check(flags == 0, tag + "IRQ_RAW " + hld_hex(raw) + ", no job fault, quarantine or deadline miss expected");
}

// ============================================================================
// Schedules
// ============================================================================
void run_schedule(Bench& b, const Schedule& s) {
  HldEnv& env = b.env;
  const std::string tag = std::string(s.name) + ": ";
  uint32_t paths = 0;
  for (int p = 0; p < kPaths; p++)
    if (s.rule[p].mode != HLD_MODE_OFF) paths |= 1u << p;

  // one job per slot, so each is dispatched in its release slot
  std::vector<int> slots;
  for (const Job& job : s.jobs) slots.push_back(job.slot);
  std::sort(slots.begin(), slots.end());
  env.check(std::adjacent_find(slots.begin(), slots.end()) == slots.end(), tag + "placement: two jobs share a slot");

  bench_reset(b, s);
  size_t next = 0;
  for (int slot = 0; slot <= s.last; slot++) {
    for (; next < s.writes.size() && s.writes[next].slot == slot && s.writes[next].clock < kEarlyClock; next++)
      write_at(b, s.writes[next], tag);
    check_counters(b, s, slot, paths, tag);
    for (; next < s.writes.size() && s.writes[next].slot == slot; next++) write_at(b, s.writes[next], tag);
    check_late(b, s, slot, paths, tag);
  }
  env.check(next == s.writes.size(), tag + "placement: " + num(int64_t(s.writes.size() - next)) + " writes not made");
  std::string counts;
  for (int p = 0; p < kPaths; p++)
    if ((paths >> p) & 1) counts += " " + num(env.rd(HLD_COMPLETE_COUNT(p)));
  env.note(tag + "COMPLETE_COUNT of the active paths" + counts + " late in slot " + num(s.last));
  check_switches(b, s, tag);
  check_end(b, tag);

  uint32_t slot = env.rd(HLD_ENG_SLOT_INDEX);
  env.check(slot == uint32_t(s.last), tag + "ENG_SLOT_INDEX reads " + num(slot) + ", " + num(s.last) + " expected");
}

// The slot index runs past the width of JOB_PHASE. With slots of 64 clocks
// every capture is cut at the slot end, so each job ends as an overrun in
// clock 7 of the next slot, and a fault limit of 0 keeps the paths out of
// quarantine.
void run_long_count(Bench& b) {
  HldEnv& env = b.env;
  const std::string tag = "slot count past 255: ";
  Schedule s;
  s.name = "slot count past 255";
  s.slot_len = HldEngineModel::kSlotLenMin;
  s.fault_limit = 0;
  s.rule[0] = Rule{HLD_MODE_MONITOR, 100, 10};
  s.rule[1] = Rule{HLD_MODE_MONITOR, 0, 3};
  s.rule[2] = Rule{HLD_MODE_OFF, 4, 2};
  s.rule[3] = Rule{HLD_MODE_OFF, 4, 3};
  s.jobs = {monitor(1, 3), monitor(0, 10), monitor(0, 110), monitor(0, 210)};
  s.last = 300;

  bench_reset(b, s);
  run_to(b, s.last, 20);
  check_switches(b, s, tag);

  struct Count {
    int path;
    uint32_t jobs;
  };
  for (const Count& c : {Count{0, 3}, Count{1, 1}}) {
    int p = c.path;
    uint32_t complete = env.rd(HLD_COMPLETE_COUNT(p));
    uint32_t faults = env.rd(HLD_FAULT_COUNT(p));
    uint32_t misses = env.rd(HLD_MISS_COUNT(p));
    uint32_t status = env.rd(HLD_JOB_STATUS(p)) & 0xFFFF;
    uint32_t want_status = uint32_t(kHldOutOverrun) | c.jobs << 8;
    env.check(complete == c.jobs && faults == c.jobs && misses == 0,
              tag + path_name(p) + ": COMPLETE_COUNT " + num(complete) + ", FAULT_COUNT " + num(faults) +
                  ", MISS_COUNT " + num(misses) + ", " + num(c.jobs) + ", " + num(c.jobs) + " and 0 expected");
    env.check(status == want_status,
              tag + path_name(p) + ": JOB_STATUS reads " + hld_hex(status) + ", " + hld_hex(want_status) + " expected");
  }
  uint32_t slot = env.rd(HLD_ENG_SLOT_INDEX);
  env.check(slot == uint32_t(s.last), tag + "ENG_SLOT_INDEX reads " + num(slot) + ", " + num(s.last) + " expected");
}

void test_eng_period_zero(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  const uint32_t monitor_len = monitor_slot();
  const uint32_t adapt_len = hld_work_slot(1, kSettle, kObsOffset);

  // Path 1 (MONITOR) releases in slot 3 and path 2 (ADAPT) loads its
  // starting vector from slot 5, once each. Path 0 captures in the even
  // slots, so slots 1, 7, 9 and 11 stay free for a wrong release.
  Schedule ahead;
  ahead.name = "phase ahead";
  ahead.slot_len = monitor_len;
  ahead.fault_limit = 4;
  ahead.rule[0] = Rule{HLD_MODE_MONITOR, 2, 0};
  ahead.rule[1] = Rule{HLD_MODE_MONITOR, 0, 3};
  ahead.rule[2] = Rule{HLD_MODE_ADAPT, 0, 5};
  ahead.rule[3] = Rule{HLD_MODE_OFF, 4, 3};
  for (int slot = 0; slot <= 10; slot += 2) ahead.jobs.push_back(monitor(0, slot));
  ahead.jobs.push_back(monitor(1, 3));
  ahead.jobs.push_back(start_vector(2, 5));
  ahead.last = 11;
  run_schedule(b, ahead);

  // Path 3 releases in slot 0 by the phase taken in the reset, and path 0
  // captures in the odd slots
  Schedule first;
  first.name = "phase 0";
  first.slot_len = monitor_len;
  first.fault_limit = 4;
  first.rule[0] = Rule{HLD_MODE_MONITOR, 2, 1};
  first.rule[1] = Rule{HLD_MODE_OFF, 4, 1};
  first.rule[2] = Rule{HLD_MODE_OFF, 4, 2};
  first.rule[3] = Rule{HLD_MODE_MONITOR, 0, 0};
  first.jobs = {monitor(3, 0), monitor(0, 1), monitor(0, 3), monitor(0, 5), monitor(0, 7)};
  first.last = 8;
  run_schedule(b, first);

  // A period of 0 written to running paths. The rule of the release at
  // slot t + 1 is taken in clock 3 of slot t. Path 1 gets it in clock 2 of
  // slot 4, so its phase 1 has passed from the release of slot 5 on. Path 2
  // gets it in clock 3 of slot 5, so slot 6 still releases by period 4,
  // and with phase 9 written in the same slot it releases once more, in
  // slot 9. The old rules would release path 1 in slots 5, 9 and 13 and
  // path 2 in slots 10 and 14.
  Schedule written;
  written.name = "period written";
  written.slot_len = adapt_len;
  written.fault_limit = 4;
  written.rule[0] = Rule{HLD_MODE_MONITOR, 4, 0};
  written.rule[1] = Rule{HLD_MODE_MONITOR, 4, 1};
  written.rule[2] = Rule{HLD_MODE_ADAPT, 4, 2};
  written.rule[3] = Rule{HLD_MODE_OFF, 4, 3};
  written.writes = {{4, 2, HLD_JOB_PERIOD(1), 0, "JOB_PERIOD 0 of path 1 in clock 2"},
                    {5, 3, HLD_JOB_PERIOD(2), 0, "JOB_PERIOD 0 of path 2 in clock 3"},
                    {5, 1000, HLD_JOB_PHASE(2), 9, "JOB_PHASE 9 of path 2"}};
  written.jobs = {monitor(0, 0),      monitor(0, 4), monitor(0, 8), monitor(0, 12), monitor(1, 1),
                  start_vector(2, 2), refresh(2, 6), refresh(2, 9)};
  written.last = 14;
  run_schedule(b, written);

  run_long_count(b);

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
void hld_add_period_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_period_zero", test_eng_period_zero, true, false, {1}, 1400000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
