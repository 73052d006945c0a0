// ============================================================================
// hld_tb_time_tests.cpp : engine job timing at the slot end
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <memory>
#include <string>

#include "hld_engine_model.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

using namespace hld_late;

bool bench_ready(HldEnv& env) {
  bool ok = true;
  if (!env.engine_model()) ok = env.check(false, "the engine model is not built into this testbench");
  if (!env.obs.available()) ok = env.check(false, "the PA model is not built into this testbench") && ok;
  return ok;
}

// ============================================================================
// Late capture faults, MONITOR
// ============================================================================
// Each case runs from an engine reset with a release in every slot. The
// capture of slot 0 ends by the fault in one of the last eight clocks. A job
// whose checks drain past the boundary ends in clock 7 of slot 1, and the
// release of slot 1 is dropped with one miss. Saturation runs with a fault
// limit of one, so its fault also quarantines the path, and with MODE OFF
// written in slot 0, which a job ended in clock 7 holds back to slot 2.
uint32_t monitor_slot() {
  int64_t capture = kSettle + kObsOffset + kBeats + 100;
  return uint32_t((capture + kAlignEnd + 500 + 999) / 1000 * 1000);
}

void late_fault_monitor(HldEnv& env, int first_kind, int last_kind) {
  if (!bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  Setup setup;
  setup.slot_len = monitor_slot();

  for (int kind = first_kind; kind <= last_kind; kind++) {
    for (int64_t back = 7; back >= 0; back--) {
      setup.fault_limit = kind == kSaturation ? 1 : 4;
      bench_reset(b, setup);
      int64_t e = b.last() - back;
      std::string tag = std::string("MONITOR ") + kind_name(kind) + " in clock L-" + num(back) + ": ";
      bool late = drains(e, b.last());
      bool fault = kind_fault(kind);
      bool quarantine = kind == kSaturation;
      int64_t end_clock = late ? kDrainEnd : 0;

      Stimulus s;
      int64_t a = place_late(b, &s, 0, kind, e);
      *b.stimulus = s;
      if (quarantine) env.wr_ok(HLD_MODE(kPath), HLD_MODE_OFF);

      // outcome and flags in slot 1
      run_to(b, 0, b.last() - 20);
      check_flags(b, tag, fault, quarantine, 1, end_clock);
      check_end(b, tag, 0, e);
      run_to(b, 1, 100);
      uint32_t status = env.rd(HLD_JOB_STATUS(kPath));
      uint32_t want = uint32_t(kind_outcome(kind)) | (quarantine ? 1u << 4 : 0) | (fault ? 1u << 8 : 0);
      env.check(status == want, tag + "JOB_STATUS " + status_text(status) + ", " + status_text(want) + " expected");
      uint32_t faults = env.rd(HLD_FAULT_COUNT(kPath)), misses = env.rd(HLD_MISS_COUNT(kPath));
      env.check(faults == (fault ? 1u : 0u), tag + "FAULT_COUNT " + num(faults));
      env.check(misses == (late ? 1u : 0u), tag + "MISS_COUNT " + num(misses) + ", the release of slot 1 " +
                                                 (late ? "dropped" : "pending") + " expected");
      env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_DEADLINE_MISS(kPath)) == (late ? HLD_IRQ_DEADLINE_MISS(kPath) : 0u),
                tag + "DEADLINE_MISS flag differs from the dropped release");
      uint32_t index = env.rd(HLD_CAPTURE_INDEX(kPath));
      env.check(index == index_at(b, b.slot_start(0) + a),
                tag + "CAPTURE_INDEX " + num(index) + ", sample of slot clock " + num(a) + " expected");
      auto mode_now = [&]() { return (env.rd(HLD_PATH_STATUS(kPath)) >> HLD_PATH_STATUS_MODE_SHIFT) & 3; };
      if (quarantine) {
        uint32_t mode = mode_now();
        env.check(mode == (late ? HLD_MODE_MONITOR : HLD_MODE_OFF),
                  tag + "effective MODE " + num(mode) + " in slot 1, the change " + (late ? "held back" : "made") + " expected");
      }

      // next job: none in quarantine, otherwise the release of slot 1 or 2 commits
      run_to(b, late ? 3 : 2, 100);
      status = env.rd(HLD_JOB_STATUS(kPath));
      uint32_t complete = env.rd(HLD_COMPLETE_COUNT(kPath));
      if (quarantine) {
        env.check(status == want && complete == 1, tag + "jobs after the quarantine, JOB_STATUS " + status_text(status) +
                                                       ", COMPLETE_COUNT " + num(complete));
        env.check(mode_now() == HLD_MODE_OFF, tag + "MODE not OFF after slot 1");
      } else {
        env.check(status == kHldOutCommitted && complete >= 2,
                  tag + "next job JOB_STATUS " + status_text(status) + ", COMPLETE_COUNT " + num(complete));
      }
      env.check(env.rd(HLD_MISS_COUNT(kPath)) == (late ? 1u : 0u), tag + "a miss after slot 1");
      env.note(tag + (late ? "ended in clock 7 of slot 1" : "ended in step 1 of slot 1"));
    }
  }

  // An engine reset from clock 3 of slot 1 meets a job whose checks still drain, which counts as in
  // capture, so the job is abandoned after the release of slot 1 was dropped
  if (first_kind == kGap) {
    setup.fault_limit = 4;
    bench_reset(b, setup);
    const int64_t e = b.last() - 3;
    const std::string tag = "engine reset in clock 3 after a capture gap in clock L-3: ";
    Stimulus s;
    place_late(b, &s, 0, kGap, e);
    *b.stimulus = s;
    run_to(b, 0, b.last() - 20);
    auto hold = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, b.slot_start(1) + 1, true);
    env.wait(hold);
    env.check(hold->perform + 1 == b.slot_start(1) + 3, tag + "reset began in clock " + num(hold->perform + 1 - b.slot_start(1)));
    check_end(b, tag, 0, e);
    env.run(40);
    uint32_t status = env.rd(HLD_JOB_STATUS(kPath)), faults = env.rd(HLD_FAULT_COUNT(kPath));
    uint32_t complete = env.rd(HLD_COMPLETE_COUNT(kPath)), misses = env.rd(HLD_MISS_COUNT(kPath));
    uint32_t raw = env.rd(HLD_IRQ_RAW);
    env.check(status == 0 && faults == 0 && complete == 0 && (raw & HLD_IRQ_JOB_FAULT(kPath)) == 0,
              tag + "JOB_STATUS " + status_text(status) + ", FAULT_COUNT " + num(faults) + ", COMPLETE_COUNT " +
                  num(complete) + ", JOB_FAULT " + num((raw >> 16) & 1) + ", the job abandoned expected");
    env.check(misses == 1, tag + "MISS_COUNT " + num(misses) + ", the release of slot 1 dropped before the reset");
    auto release = env.post_write(HLD_CTRL, 0);
    env.wait(release);
    b.slot0 = release->perform + 1;
    run_to(b, 0, 100);
  }
  check_engine_end(b);
}

// ============================================================================
// Late capture faults, ADAPT with a candidate applied
// ============================================================================
// One path in ADAPT with a period of three slots and a boundary on every
// beat. The starting vector is applied in slot 2, the capture of slot 3
// solves a candidate that is applied in slot 5, so the capture of slot 6
// judges it. A capture-gap, feedback-loss or saturation fault swaps back
// to the last good bank, in clock 1 after step 1 or in clock 8 after a job
// that ends in clock 7. The next job judges the good set and applies a new
// candidate, so a case runs every six slots. A no-signal capture leaves the
// candidate applied, and the next release is the next case.
void late_fault_adapt(HldEnv& env, int kind) {
  if (!bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  Setup setup;
  setup.mode = HLD_MODE_ADAPT;
  setup.period = 3;
  setup.slot_len = adapt_slot(setup.num_basis);
  bench_reset(b, setup);
  *b.stimulus = Stimulus();

  const bool swap_back = kind != kNoSignal;
  const int step = swap_back ? 6 : 3;
  uint32_t faults = 0;
  run_to(b, 5, 100);
  stamp_index(b);
  uint32_t swap_index = env.rd(HLD_SWAP_INDEX(kPath));
  uint32_t bank = env.rd(HLD_PATH_STATUS(kPath)) & HLD_PATH_STATUS_DPD_BANK;

  for (int64_t back = 7; back >= 0; back--) {
    int slot = 6 + step * int(7 - back);
    int64_t e = b.last() - back;
    std::string tag = std::string("ADAPT ") + kind_name(kind) + " in clock L-" + num(back) + ", slot " + num(slot) + ": ";
    bool late = drains(e, b.last());
    bool fault = kind_fault(kind);
    int64_t end_clock = late ? kDrainEnd : 0;

    // the stimulus is in place before the capture of the slot settles
    run_to(b, slot - 1, 100);
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
    Stimulus s;
    int64_t a = place_late(b, &s, slot, kind, e);
    *b.stimulus = s;
    run_to(b, slot, b.last() - 20);
    check_flags(b, tag, fault, false, slot + 1, end_clock);
    check_end(b, tag, slot, e);
    run_to(b, slot + 1, 100);
    uint32_t status = env.rd(HLD_JOB_STATUS(kPath));
    uint32_t want = uint32_t(kind_outcome(kind)) | (fault ? 1u << 8 : 0);
    env.check(status == want, tag + "JOB_STATUS " + status_text(status) + ", " + status_text(want) + " expected");
    faults += fault ? 1 : 0;
    uint32_t count = env.rd(HLD_FAULT_COUNT(kPath));
    env.check(count == faults, tag + "FAULT_COUNT " + num(count) + ", " + num(faults) + " expected");
    env.check(env.rd(HLD_MISS_COUNT(kPath)) == 0, tag + "a deadline miss counted");
    uint32_t index = env.rd(HLD_CAPTURE_INDEX(kPath));
    env.check(index == index_at(b, b.slot_start(slot) + a),
              tag + "CAPTURE_INDEX " + num(index) + ", sample of slot clock " + num(a) + " expected");

    // swap back, armed from clock 1 after step 1 or from clock 8 after a job ended in clock 7
    stamp_index(b);
    uint32_t path_status = env.rd(HLD_PATH_STATUS(kPath));
    uint32_t now_index = env.rd(HLD_SWAP_INDEX(kPath));
    env.check((path_status & HLD_PATH_STATUS_SWAP_ARMED) == 0, tag + "swap still armed, PATH_STATUS " + hld_hex(path_status));
    if (swap_back) {
      int64_t aim = b.slot_start(slot + 1) + (late ? kDrainEnd + 1 : 1);
      int64_t seen = clock_of(b, now_index);
      env.check(now_index != swap_index && seen == aim,
                tag + "swap back in clock " + num(seen - b.slot_start(slot + 1)) + " of slot " + num(slot + 1) + ", clock " +
                    num(aim - b.slot_start(slot + 1)) + " expected");
      env.check((path_status & HLD_PATH_STATUS_DPD_BANK) != bank, tag + "bank not swapped back");
      bank = path_status & HLD_PATH_STATUS_DPD_BANK;

      // the next job judges the good set and applies a new candidate
      run_to(b, slot + 5, 100);
      status = env.rd(HLD_JOB_STATUS(kPath));
      env.check(status == kHldOutCommitted, tag + "next job JOB_STATUS " + status_text(status) + ", committed expected");
      path_status = env.rd(HLD_PATH_STATUS(kPath));
      env.check((path_status & HLD_PATH_STATUS_DPD_BANK) != bank, tag + "no candidate applied after the next job");
      bank = path_status & HLD_PATH_STATUS_DPD_BANK;
      swap_index = env.rd(HLD_SWAP_INDEX(kPath));
    } else {
      env.check(now_index == swap_index && (path_status & HLD_PATH_STATUS_DPD_BANK) == bank,
                tag + "the candidate was swapped out");
    }
    env.note(tag + (late ? "ended in clock 7" : "ended in step 1"));
  }

  // a last normal job judges the candidate
  int slot = 6 + step * 8;
  run_to(b, slot + 2, 100);
  uint32_t status = env.rd(HLD_JOB_STATUS(kPath));
  env.check((status & 0xF) == kHldOutCommitted || (status & 0xF) == kHldOutRolledBack,
            "job after the cases: JOB_STATUS " + status_text(status));
  check_engine_end(b);
}

void test_eng_late_loss_monitor(HldEnv& env) { late_fault_monitor(env, kGap, kFeedback); }
void test_eng_late_checks_monitor(HldEnv& env) { late_fault_monitor(env, kSaturation, kNoSignal); }

void test_eng_late_gap_adapt(HldEnv& env) { late_fault_adapt(env, kGap); }
void test_eng_late_feedback_adapt(HldEnv& env) { late_fault_adapt(env, kFeedback); }
void test_eng_late_saturate_adapt(HldEnv& env) { late_fault_adapt(env, kSaturation); }
void test_eng_late_silent_adapt(HldEnv& env) { late_fault_adapt(env, kNoSignal); }

// ============================================================================
// Alignment end at the slot end
// ============================================================================
// A capture without fault ends in the last clock that still gives an outcome
// and in the clock after it, which ends the job as an overrun in step 1. The
// MONITOR job aligns only, and its capture also ends in the last clock whose
// held-delay decision falls in the slot and in the clock after it. The ADAPT
// job judges the starting vector in slot 3 and accumulates as well, with
// GAIN_REF latched in its alignment end, so its alignment and its
// accumulation each end in the last clock of the slot or in the clock after.
struct AlignCase {
  uint32_t mode;
  int slot;
  int64_t e;
  bool outcome;
  bool nmse;
  bool held;
};

void align_end_case(Bench& b, Setup setup, const AlignCase& c) {
  HldEnv& env = b.env;
  bench_reset(b, setup);
  const bool adapt = c.mode == HLD_MODE_ADAPT;
  if (adapt) *b.stimulus = Stimulus();
  std::string tag = std::string(adapt ? "ADAPT" : "MONITOR") + " capture end in clock L-" + num(b.last() - c.e) + ": ";
  env.check(!drains(c.e, b.last()), tag + "the case drains past the boundary, the alignment end is too short to test");

  // observed beats from the slot start up to the capture are withheld
  run_to(b, c.slot - 1, 100);
  Stimulus s;
  int64_t a = c.e - kObsOffset - (kBeats - 1);
  place_start(b, &s, c.slot, a);
  *b.stimulus = s;
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  run_to(b, c.slot, b.last() - 20);
  check_flags(b, tag, !c.outcome, false, c.slot + 1, 0);
  check_end(b, tag, c.slot, c.e);

  // MONITOR ends in step 1, ADAPT once its set is loaded at the end of the solve slot
  int seen_slot = adapt ? c.slot + 2 : c.slot + 1;
  run_to(b, seen_slot, 100);
  uint32_t status = env.rd(HLD_JOB_STATUS(kPath));
  uint32_t want = c.outcome ? uint32_t(kHldOutCommitted) : uint32_t(kHldOutOverrun) | 1u << 8;
  env.check(status == want, tag + "JOB_STATUS " + status_text(status) + ", " + status_text(want) + " expected");
  uint32_t nmse = env.rd(HLD_LAST_NMSE(kPath));
  env.check((nmse != 0) == c.nmse, tag + "LAST_NMSE " + hld_hex(nmse) + (c.nmse ? ", an NMSE" : ", none") + " expected");
  uint32_t gain = env.rd(HLD_GAIN_REF(kPath));
  if (adapt) env.check((gain != 0) == c.nmse, tag + "GAIN_REF " + hld_hex(gain) + (c.nmse ? ", latched" : ", 0") + " expected");
  uint32_t delay = env.rd(HLD_ENG_DELAY(kPath));
  env.check(((delay & HLD_ENG_DELAY_HELD) != 0) == c.held,
            tag + "ENG_DELAY " + hld_hex(delay) + (c.held ? ", a held delay" : ", none held") + " expected");
  uint32_t path_status = env.rd(HLD_PATH_STATUS(kPath));
  env.check((path_status & HLD_PATH_STATUS_SWAP_ARMED) == 0, tag + "swap armed, PATH_STATUS " + hld_hex(path_status));

  // the next job runs with no stimulus, an ADAPT one solves and loads in the slot after it
  int next = adapt ? c.slot + 3 : c.slot + 1;
  run_to(b, next + (adapt ? 2 : 1), 100);
  status = env.rd(HLD_JOB_STATUS(kPath));
  env.check((status & 0xFF0F) == kHldOutCommitted || (adapt && c.outcome && (status & 0xF) == kHldOutRolledBack),
            tag + "next job JOB_STATUS " + status_text(status));
  env.note(tag + "JOB_STATUS " + status_text(want) + ", next " + status_text(status));
}

void test_eng_align_end(HldEnv& env) {
  if (!bench_ready(env)) return;
  Bench b(env);
  bench_start(b);

  // a MONITOR job with GAIN_REF 0 gets a zero gain and reports 0 dB
  Setup monitor;
  monitor.slot_len = monitor_slot();
  monitor.gain_ref = 0x8000;
  Setup adapt;
  adapt.mode = HLD_MODE_ADAPT;
  adapt.period = 3;
  adapt.slot_len = adapt_slot(adapt.num_basis);

  const int64_t decision = HldEngineModel::kDelayDecision;
  int64_t last = int64_t(monitor.slot_len) - 1;
  int64_t align_last = last_outcome_end(last, false, monitor.num_basis);
  for (int k = 0; k < 2; k++)
    align_end_case(b, monitor, AlignCase{HLD_MODE_MONITOR, 0, align_last + k, k == 0, k == 0, true});
  for (int k = 0; k < 2; k++)
    align_end_case(b, monitor, AlignCase{HLD_MODE_MONITOR, 0, last - decision + k, false, false, k == 0});

  last = int64_t(adapt.slot_len) - 1;
  align_last = last_outcome_end(last, false, adapt.num_basis);
  int64_t accumulate_last = last_outcome_end(last, true, adapt.num_basis);
  for (int k = 0; k < 2; k++)
    align_end_case(b, adapt, AlignCase{HLD_MODE_ADAPT, 3, accumulate_last + k, k == 0, true, true});
  for (int k = 0; k < 2; k++)
    align_end_case(b, adapt, AlignCase{HLD_MODE_ADAPT, 3, align_last + k, false, k == 0, true});
  check_engine_end(b);
}

// ============================================================================
// Accepted candidate through an accumulation overrun
// ============================================================================
// The bench of the late ADAPT cases without stimulus. The candidate solved
// from the capture of slot 3 is applied in slot 5, and slot 6 is cut so that
// the capture of slot 6 reaches its alignment end but not its accumulation
// end. The candidate accepted at the alignment end stays the last good
// vector after the overrun, and stays applied. The case runs at 1, 5 and 8
// basis functions, each from its own engine reset.
void overrun_keeps_good(Bench& b, int n) {
  HldEnv& env = b.env;
  Setup setup;
  setup.mode = HLD_MODE_ADAPT;
  setup.period = 3;
  setup.num_basis = n;
  setup.slot_len = adapt_slot(setup.num_basis);
  bench_reset(b, setup);
  const std::string tag = "N " + num(n) + ": ";
  *b.stimulus = Stimulus();

  // capture end of slot 3, which the capture of slot 6 repeats
  run_to(b, 4, 100);
  int64_t model_slot = -1, e = -1;
  HldEngineRef* model = env.engine_ref();
  if (!env.check(model && model->capture_end(&model_slot, &e) && model_slot == 3,
                 tag + "the model has no capture end in slot 3")) return;
  const int64_t align_end = e + kAlignEnd;
  const int64_t short_len = (align_end + accumulate_clocks(setup.num_basis) / 2 + 999) / 1000 * 1000;

  // candidate applied in slot 5, the starting vector still the last good one
  run_to(b, 5, 100);
  uint32_t bank = env.rd(HLD_PATH_STATUS(kPath)) & HLD_PATH_STATUS_DPD_BANK;
  std::vector<uint32_t> candidate, start;
  for (int j = 0; j < setup.num_basis; j++)
    for (uint32_t part : {0u, 4u}) {
      candidate.push_back(env.rd(HLD_SOLVE_WINDOW(j) + part));
      start.push_back(env.rd(HLD_GOOD_WINDOW(kPath, j) + part));
    }
  env.check(candidate != start, tag + "the candidate equals the starting vector, the case cannot tell them apart");
  env.check(start[0] == 65536 && start[1] == 0, tag + "last good window " + hld_hex(start[0]) + " " + hld_hex(start[1]) +
                                                    " in slot 5, the starting vector expected");

  // slot 6 cut between the alignment end and the accumulation end, slot 7 long again
  env.wr_ok(HLD_ENG_SLOT_LEN, uint32_t(short_len));
  const int64_t start6 = b.slot_start(6);
  env.run(start6 + 100 - env.now());
  env.wr_ok(HLD_ENG_SLOT_LEN, setup.slot_len);
  const int64_t start7 = start6 + short_len;
  env.run(start7 + 200 - env.now());
  env.check(model->capture_end(&model_slot, &e) && model_slot == 6 && e + kAlignEnd <= short_len - 1 &&
                e + kAlignEnd + accumulate_clocks(setup.num_basis) > short_len - 1,
            tag + "capture of slot " + num(model_slot) + " ends in clock " + num(e) + ", slot 6 of " + num(short_len) +
                " clocks does not cut it between its alignment and accumulation ends");

  uint32_t status = env.rd(HLD_JOB_STATUS(kPath));
  uint32_t want = uint32_t(kHldOutOverrun) | 1u << 8;
  env.check(status == want, tag + "JOB_STATUS " + status_text(status) + ", " + status_text(want) + " expected");
  uint32_t path_status = env.rd(HLD_PATH_STATUS(kPath));
  env.check((path_status & HLD_PATH_STATUS_DPD_BANK) == bank && (path_status & HLD_PATH_STATUS_SWAP_ARMED) == 0,
            tag + "the candidate was swapped out after the overrun, PATH_STATUS " + hld_hex(path_status));
  std::vector<uint32_t> good;
  for (int j = 0; j < setup.num_basis; j++)
    for (uint32_t part : {0u, 4u}) good.push_back(env.rd(HLD_GOOD_WINDOW(kPath, j) + part));
  for (size_t k = 0; k < good.size(); k++)
    env.check(good[k] == candidate[k], tag + "last good window word " + num(int64_t(k)) + " reads " + hld_hex(good[k]) +
                                           " after the overrun, the candidate's " + hld_hex(candidate[k]) + " expected");

  // slot count with the one short slot
  int64_t slot = 7 + (env.now() - start7) / int64_t(setup.slot_len);
  int64_t read = env.rd(HLD_ENG_SLOT_INDEX);
  env.check(read == slot || read == slot - 1, tag + "ENG_SLOT_INDEX reads " + num(read) + ", slot " + num(slot) + " expected");
  env.note(tag + "capture end " + num(e) + ", slot 6 cut to " + num(short_len) + " clocks");
}

void test_eng_overrun_keeps_good(HldEnv& env) {
  if (!bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  for (int n : {1, 5, 8}) overrun_keeps_good(b, n);
}

}  // namespace

void hld_add_time_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_align_end",              test_eng_align_end,              true, false, {1}, 2000000},
      {"eng_late_loss_monitor",      test_eng_late_loss_monitor,      true, false, {1}, 1500000},
      {"eng_late_checks_monitor",    test_eng_late_checks_monitor,    true, false, {1}, 1500000},
      {"eng_late_gap_adapt",         test_eng_late_gap_adapt,         true, false, {1}, 3000000},
      {"eng_late_feedback_adapt",    test_eng_late_feedback_adapt,    true, false, {1}, 3000000},
      {"eng_late_saturate_adapt",    test_eng_late_saturate_adapt,    true, false, {1}, 3000000},
      {"eng_late_silent_adapt",      test_eng_late_silent_adapt,      true, false, {1}, 2000000},
      {"eng_overrun_keeps_good",     test_eng_overrun_keeps_good,     true, false, {1, 2}, 3000000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
