// ============================================================================
// hld_tb_health_tests.cpp : consecutive faults across mode changes
// ============================================================================

#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_slot.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kEntries = kHldEngMaxBasis;
const int kBasis = 2;
const uint32_t kFaultLimit = 4;

std::string num(int64_t v) { return std::to_string(v); }

// ============================================================================
// Bench
// ============================================================================
struct Vector {
  int32_t re[kEntries] = {};
  int32_t im[kEntries] = {};
};

struct Bench {
  HldEnv& env;
  int path = 0;
  uint32_t fault_limit = kFaultLimit;
  uint32_t slot_len = 0;
  int64_t slot0 = 0;
  // JOB_STATUS at every check, in order
  std::string trail;

  explicit Bench(HldEnv& e) : env(e) {}
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * slot_len; }
  void run_to(int slot, int64_t clock) {
    int64_t target = slot_start(slot) + clock;
    if (target > env.now()) env.run(target - env.now());
  }
};

// term 0 at powers 0 and 1
uint32_t basis_word(int j) { return uint32_t(j) << 3; }

void write_store(HldEnv& env, int p, const Vector& v) {
  for (int j = 0; j < kEntries; j++) {
    env.wr_ok(HLD_COEF_STORE(p, j), uint32_t(v.re[j]) & 0xFFFFFFu);
    env.wr_ok(HLD_COEF_STORE(p, j) + 4, uint32_t(v.im[j]) & 0xFFFFFFu);
  }
}

// The tested path alone in ADAPT, period 5 and phase 0, from an engine reset
void start(Bench& b, const Vector& store) {
  HldEnv& env = b.env;
  const int q = b.path;
  b.slot_len = hld_work_slot(kBasis);
  hld_drive_multitone(env, 1000);
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, b.slot_len);
  env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(kBasis));
  env.wr_ok(HLD_ENG_FAULT_LIMIT, b.fault_limit);
  for (int j = 0; j < kBasis; j++) env.wr_ok(HLD_ENG_BASIS(j), basis_word(j));
  env.wr_ok(HLD_JOB_PERIOD(q), 5);
  env.wr_ok(HLD_JOB_PHASE(q), 0);
  write_store(env, q, store);
  env.wr_ok(HLD_MODE(q), HLD_MODE_ADAPT);
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.slot0 = release->perform + 1;
}

// ============================================================================
// Checks
// ============================================================================
struct Expect {
  int outcome = kHldOutNone;
  int consecutive = 0;
  bool quarantined = false;
  uint32_t faults = 0;
  uint32_t completes = 0;
  // flags raised since the last check
  bool fault_flag = false;
  bool quarantine_flag = false;
};

uint32_t status_word(const Expect& x) {
  return uint32_t(x.outcome) | (x.quarantined ? 1u << 4 : 0u) | uint32_t(x.consecutive) << 8;
}

void check_path(Bench& b, const Expect& x, const std::string& tag) {
  HldEnv& env = b.env;
  const int q = b.path;

  const uint32_t status = env.rd(HLD_JOB_STATUS(q)) & 0xFF1Fu;
  b.trail += " " + hld_hex(status);
  env.check(status == status_word(x), tag + ": JOB_STATUS " + hld_hex(status) + ", " + hld_hex(status_word(x)) +
                                          " expected (outcome " + num(x.outcome) + ", " + num(x.consecutive) +
                                          " consecutive faults" + (x.quarantined ? ", quarantined)" : ")"));
  const uint32_t faults = env.rd(HLD_FAULT_COUNT(q));
  env.check(faults == x.faults, tag + ": FAULT_COUNT " + num(faults) + ", " + num(x.faults) + " expected");
  const uint32_t completes = env.rd(HLD_COMPLETE_COUNT(q));
  env.check(completes == x.completes, tag + ": COMPLETE_COUNT " + num(completes) + ", " + num(x.completes) + " expected");
  const uint32_t misses = env.rd(HLD_MISS_COUNT(q));
  env.check(misses == 0, tag + ": MISS_COUNT " + num(misses));

  const uint32_t raw = env.rd(HLD_IRQ_RAW);
  const bool fault_flag = (raw & HLD_IRQ_JOB_FAULT(q)) != 0;
  const bool quarantine_flag = (raw & HLD_IRQ_QUARANTINE(q)) != 0;
  env.check(fault_flag == x.fault_flag, tag + ": JOB_FAULT flag " + num(fault_flag) + ", " + num(x.fault_flag) + " expected");
  env.check(quarantine_flag == x.quarantine_flag,
            tag + ": QUARANTINE flag " + num(quarantine_flag) + ", " + num(x.quarantine_flag) + " expected");
  const uint32_t flags = raw & (HLD_IRQ_JOB_FAULT(q) | HLD_IRQ_QUARANTINE(q));
  if (flags) env.wr_ok(HLD_IRQ_STATUS, flags);
}

void check_mode(Bench& b, uint32_t mode, const std::string& tag) {
  const uint32_t seen = (b.env.rd(HLD_PATH_STATUS(b.path)) >> HLD_PATH_STATUS_MODE_SHIFT) & 3;
  b.env.check(seen == mode, tag + ": effective MODE " + num(seen) + ", " + num(mode) + " expected");
}

// A MODE write performed after clock 1 of slot s takes effect in clock 1 of
// slot s + 1 when the path has no job in capture or solve and no armed swap.
void change_mode(Bench& b, int slot, uint32_t mode, const Expect& x, const std::string& tag) {
  b.env.wr_ok(HLD_MODE(b.path), mode);
  b.run_to(slot + 1, 200);
  check_mode(b, mode, tag);
  check_path(b, x, tag);
}

// ============================================================================
// Faults across OFF and MONITOR, then quarantine across OFF and MONITOR
// ============================================================================
// The starting vector overflows every LUT entry, so each ADAPT job of the
// path is a starting-vector job dispatched in its release slot 5k that ends
// with a conversion fault in slot 5k + 1 and completes in step 1 of slot
// 5k + 2. No job captures and the path never swaps.
//
//   slot    0  1  2  3  4  5  6  7  8  9 10 11 12 13 14 15 16 17
//   mode    A  A  A  A  A  A  A  A  O  A  A  A  A  M  A  A  A  A
//   fault      1              2              3              4  quarantine
//
// The quarantined path then goes OFF for slot 18, MONITOR for slots 19 to 21
// and ADAPT from slot 22. It releases nothing until QUARANTINE_CLEAR in slot
// 27. The release of slot 30 loads a legal starting vector in slot 31.
void fault_count_modes(HldEnv& env, int q) {
  bool ready = env.check(env.engine_model(), "the engine model is not built into this testbench");
  if (!env.check(env.obs.available(), "the PA model is not built into this testbench") || !ready) return;
  env.mark_unhealthy(q);

  Vector faulty, legal;
  faulty.re[0] = 0x7FFFFF;
  faulty.im[0] = -300;
  faulty.re[1] = 1200;
  legal.re[0] = 65536;
  legal.im[0] = -420;
  legal.re[1] = 1500;
  legal.im[1] = 310;

  Bench b(env);
  b.path = q;
  start(b, faulty);
  Expect x;
  x.outcome = kHldOutConversion;

  // two faults in ADAPT
  b.run_to(2, 200);
  check_mode(b, HLD_MODE_ADAPT, "slot 2");
  x.consecutive = 1;
  x.faults = x.completes = 1;
  x.fault_flag = true;
  check_path(b, x, "first fault");
  b.run_to(7, 200);
  x.consecutive = 2;
  x.faults = x.completes = 2;
  check_path(b, x, "second fault");

  // out to OFF and back
  x.fault_flag = false;
  change_mode(b, 7, HLD_MODE_OFF, x, "OFF after two faults");
  change_mode(b, 8, HLD_MODE_ADAPT, x, "ADAPT after OFF");

  // third fault counted on top of the first two
  b.run_to(12, 200);
  x.consecutive = 3;
  x.faults = x.completes = 3;
  x.fault_flag = true;
  check_path(b, x, "third fault");

  // out to MONITOR and back, with no release in MONITOR
  x.fault_flag = false;
  change_mode(b, 12, HLD_MODE_MONITOR, x, "MONITOR after three faults");
  change_mode(b, 13, HLD_MODE_ADAPT, x, "ADAPT after MONITOR");

  // fourth fault reaches ENG_FAULT_LIMIT
  b.run_to(17, 200);
  x.consecutive = 4;
  x.quarantined = true;
  x.faults = x.completes = 4;
  x.fault_flag = x.quarantine_flag = true;
  check_path(b, x, "fourth fault");

  // quarantined path through OFF, with a legal starting vector written there
  x.fault_flag = x.quarantine_flag = false;
  change_mode(b, 17, HLD_MODE_OFF, x, "quarantined, OFF");
  write_store(env, q, legal);
  change_mode(b, 18, HLD_MODE_MONITOR, x, "quarantined, MONITOR");

  // no MONITOR job at the release of slot 20
  b.run_to(21, 200);
  check_path(b, x, "quarantined, MONITOR release");
  const uint32_t index = env.rd(HLD_CAPTURE_INDEX(q));
  env.check(index == 0, "quarantined, MONITOR release: CAPTURE_INDEX " + num(index) + ", no capture expected");

  // no ADAPT job at the release of slot 25
  change_mode(b, 21, HLD_MODE_ADAPT, x, "quarantined, ADAPT");
  b.run_to(27, 200);
  check_path(b, x, "quarantined, ADAPT release");

  // the clear keeps the last outcome
  env.wr_ok(HLD_QUARANTINE_CLEAR(q), 1);
  x.consecutive = 0;
  x.quarantined = false;
  check_path(b, x, "QUARANTINE_CLEAR");

  // the next job loads the starting vector
  b.run_to(32, 200);
  check_mode(b, HLD_MODE_ADAPT, "slot 32");
  const uint32_t status = env.rd(HLD_JOB_STATUS(q)) & 0xFF1Fu;
  env.check(status == kHldOutCommitted, "legal load: JOB_STATUS " + hld_hex(status) + ", " +
                                            hld_hex(kHldOutCommitted) + " expected");
  const uint32_t faults = env.rd(HLD_FAULT_COUNT(q));
  env.check(faults == 4, "legal load: FAULT_COUNT " + num(faults) + ", 4 expected");
  std::string differs;
  for (int j = 0; j < kEntries; j++) {
    const uint32_t re = env.rd(HLD_GOOD_WINDOW(q, j)), im = env.rd(HLD_GOOD_WINDOW(q, j) + 4);
    if (re != uint32_t(legal.re[j]) || im != uint32_t(legal.im[j]))
      differs += " entry " + num(j) + " (" + num(int32_t(re)) + ", " + num(int32_t(im)) + ")";
  }
  env.check(differs.empty(), "legal load: last good window differs from the starting vector in" + differs);

  const uint32_t misses = env.rd(HLD_MISS_COUNT(q));
  env.check(misses == 0, "MISS_COUNT " + num(misses) + " at the end");
  env.note("JOB_STATUS at each check:" + b.trail + ", after the load " + hld_hex(status));
  for (int p = 0; p < kPaths; p++) env.tx[p].enabled = false;
  env.run(400);
}

void test_eng_fault_count_modes(HldEnv& env) { fault_count_modes(env, 0); }

// ============================================================================
// ENG_FAULT_LIMIT of 0
// ============================================================================
// Section 5.6: a limit of 0 never quarantines. Six conversion faults in a
// row count up in JOB_STATUS and leave the path released every five slots.
void test_eng_fault_limit_zero(HldEnv& env) {
  bool ready = env.check(env.engine_model(), "the engine model is not built into this testbench");
  if (!env.check(env.obs.available(), "the PA model is not built into this testbench") || !ready) return;
  const int q = 2;
  env.mark_unhealthy(q);

  Vector faulty;
  faulty.re[0] = 0x7FFFFF;
  faulty.im[1] = -700;

  Bench b(env);
  b.path = q;
  b.fault_limit = 0;
  start(b, faulty);
  Expect x;
  x.outcome = kHldOutConversion;
  for (int fault = 1; fault <= 6; fault++) {
    b.run_to(5 * fault - 3, 200);
    x.consecutive = fault;
    x.faults = x.completes = uint32_t(fault);
    x.fault_flag = true;
    check_path(b, x, "fault " + num(fault) + " with ENG_FAULT_LIMIT 0");
  }
  env.note("JOB_STATUS at each check:" + b.trail);
  for (int p = 0; p < kPaths; p++) env.tx[p].enabled = false;
  env.run(400);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_health_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_fault_count_modes", test_eng_fault_count_modes, true, false, {1}, 1300000},
      {"eng_fault_limit_zero", test_eng_fault_limit_zero, true, false, {1}, 1300000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
