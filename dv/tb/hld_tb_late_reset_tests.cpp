// ============================================================================
// hld_tb_late_reset_tests.cpp : engine reset at a late swap back
// ============================================================================

#include <cstdint>
#include <string>
#include <vector>

#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

using namespace hld_late;

// ============================================================================
// Engine reset around the clock-7 end of a judging job
// ============================================================================
// Path 0 in ADAPT with a period of three slots applies its first candidate
// in slot 5, and the capture of slot 6 judges it. An observed beat lost in
// clock L-3 of slot 6 ends that capture with a feedback-loss fault whose
// checks drain past the boundary, so the job ends in clock 7 of slot 7 and
// its swap back to the last good bank reaches the path there.
//
// A reset-free pass with a boundary on every beat finds that clock as the
// swap beat less one. Three passes then begin an engine reset one clock
// before it, in it and one clock after it. One write to BOUNDARY_PERIOD in
// slot 6 leaves a single boundary beat in slot 7, at clock kBeatClock inside
// the reset, so a swap armed before the reset waits there. Each pass starts
// a new ADAPT epoch.
const int kJudgeSlot = 6;
const int kEndSlot = kJudgeSlot + 1;
const int64_t kEndBack = 3;

const int64_t kPeriodWrite = 200;
const int64_t kBeatClock = 400;
const int64_t kReleaseClock = 700;

// reset values of the job registers (sections 3.1 and 5.6)
const uint32_t kMinSlackReset = 0x7F;

struct Counts {
  uint32_t faults = 0;
  uint32_t misses = 0;
  uint32_t completes = 0;
};

Counts counts(HldEnv& env) {
  Counts c;
  c.faults = env.rd(HLD_FAULT_COUNT(kPath));
  c.misses = env.rd(HLD_MISS_COUNT(kPath));
  c.completes = env.rd(HLD_COMPLETE_COUNT(kPath));
  return c;
}

std::string counts_text(const Counts& c) {
  return "FAULT_COUNT " + num(c.faults) + ", MISS_COUNT " + num(c.misses) + ", COMPLETE_COUNT " + num(c.completes);
}

bool same_counts(const Counts& a, const Counts& b) {
  return a.faults == b.faults && a.misses == b.misses && a.completes == b.completes;
}

uint32_t bank_of(uint32_t path_status) { return path_status & HLD_PATH_STATUS_DPD_BANK; }
bool armed_in(uint32_t path_status) { return (path_status & HLD_PATH_STATUS_SWAP_ARMED) != 0; }

// State of the path in slot 5, with the candidate on air
struct Applied {
  uint32_t bank = 0;
  uint32_t swap_index = 0;
  Counts counts;
  int64_t lost_beat = 0;
  int64_t first_transmit = 0;
};

// New epoch up to slot 5, the candidate checked and the stimulus of slot 6 in place
Applied apply_candidate(Bench& b, const Setup& setup, bool beat_in_reset, const std::string& tag) {
  HldEnv& env = b.env;
  bench_reset(b, setup);
  *b.stimulus = Stimulus();

  // candidate solved in slot 3, swapped in by step 1 of slot 5
  run_to(b, kJudgeSlot - 1, 100);
  stamp_index(b);
  Applied x;
  const uint32_t path_status = env.rd(HLD_PATH_STATUS(kPath));
  const uint32_t job = env.rd(HLD_JOB_STATUS(kPath));
  x.bank = bank_of(path_status);
  x.swap_index = env.rd(HLD_SWAP_INDEX(kPath));
  x.counts = counts(env);
  const int64_t swap = clock_of(b, x.swap_index) - b.slot_start(kJudgeSlot - 1);
  env.check(job == kHldOutCommitted && (path_status & HLD_PATH_STATUS_DPD_VALID) && !armed_in(path_status) &&
                swap >= 0 && swap < 100 && x.counts.completes == 2 && x.counts.faults == 0 && x.counts.misses == 0,
            tag + "candidate not applied in slot 5: JOB_STATUS " + hld_hex(job) + ", PATH_STATUS " + hld_hex(path_status) +
                ", last swap in clock " + num(swap) + " of slot 5, " + counts_text(x.counts) +
                ", two completions and a committed job expected");
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);

  Stimulus s;
  const int64_t e = b.last() - kEndBack;
  x.first_transmit = place_late(b, &s, kJudgeSlot, kFeedback, e);
  x.lost_beat = e;
  *b.stimulus = s;
  env.check(drains(e, b.last()), tag + "placement: a capture end in clock " + num(e) + " does not drain into slot 7");

  if (beat_in_reset) {
    // The write makes the next advance a boundary beat, and the period puts the one after it in slot 7
    const int64_t aim = b.slot_start(kJudgeSlot) + kPeriodWrite;
    const uint32_t period = uint32_t(b.slot_start(kEndSlot) + kBeatClock - (aim + 1));
    run_to(b, kJudgeSlot, kPeriodWrite - 20);
    auto write = env.post_write(HLD_BOUNDARY_PERIOD(kPath), period, aim - 1, true);
    env.wait(write);
    env.check(write->perform == aim && write->resp == HLD_RESP_OKAY,
              tag + "BOUNDARY_PERIOD written " + num(write->perform - aim) + " clocks from its aim");
  }
  return x;
}

// The job registers that an engine reset returns to their reset values
void check_reset_values(HldEnv& env, const std::string& tag) {
  const uint32_t job = env.rd(HLD_JOB_STATUS(kPath));
  const uint32_t capture = env.rd(HLD_CAPTURE_INDEX(kPath));
  const uint32_t nmse = env.rd(HLD_LAST_NMSE(kPath));
  const uint32_t slack = env.rd(HLD_MIN_SLACK(kPath));
  env.check(job == 0 && capture == 0 && nmse == 0 && slack == kMinSlackReset,
            tag + "JOB_STATUS " + hld_hex(job) + ", CAPTURE_INDEX " + hld_hex(capture) + ", LAST_NMSE " + hld_hex(nmse) +
                ", MIN_SLACK " + hld_hex(slack) + ", reset values expected");
}

// ----------------------------------------------------------------------------
// Reset-free pass
// ----------------------------------------------------------------------------
// Returns the slot-7 clock in which the swap back reached the path
int64_t reference_pass(Bench& b, const Setup& setup) {
  HldEnv& env = b.env;
  const std::string tag = "no reset: ";
  const Applied x = apply_candidate(b, setup, false, tag);

  run_to(b, kJudgeSlot, b.last() - 20);
  check_flags(b, tag, true, false, kEndSlot, kDrainEnd);
  check_end(b, tag, kJudgeSlot, x.lost_beat);

  // swap back taken, the job completed with its fault
  run_to(b, kEndSlot, 100);
  stamp_index(b);
  const uint32_t path_status = env.rd(HLD_PATH_STATUS(kPath));
  const uint32_t swap_index = env.rd(HLD_SWAP_INDEX(kPath));
  const uint32_t job = env.rd(HLD_JOB_STATUS(kPath));
  const uint32_t capture = env.rd(HLD_CAPTURE_INDEX(kPath));
  const Counts after = counts(env);
  const uint32_t want = uint32_t(kHldOutFeedback) | 1u << 8;
  env.check(job == want, tag + "JOB_STATUS " + status_text(job) + ", " + status_text(want) + " expected");
  env.check(after.faults == x.counts.faults + 1 && after.misses == x.counts.misses &&
                after.completes == x.counts.completes + 1,
            tag + counts_text(after) + " after " + counts_text(x.counts) + ", one fault and one completion expected");
  env.check(capture == index_at(b, b.slot_start(kJudgeSlot) + x.first_transmit),
            tag + "CAPTURE_INDEX " + num(capture) + ", sample of slot clock " + num(x.first_transmit) + " expected");
  env.check(!armed_in(path_status) && bank_of(path_status) != x.bank,
            tag + "PATH_STATUS " + hld_hex(path_status) + ", the last good bank selected and no swap armed expected");

  // With a boundary on every beat the swap takes the clock after its request reaches the path
  const bool swapped = swap_index != x.swap_index;
  const int64_t beat = clock_of(b, swap_index) - b.slot_start(kEndSlot);
  env.check(swapped && beat == kDrainEnd + 1, tag + "swap back in clock " + num(beat) + " of slot 7, clock " +
                                                  num(kDrainEnd + 1) + " expected");
  const int64_t arm = swapped && beat > 0 ? beat - 1 : kDrainEnd;
  env.note(tag + "swap back in clock " + num(beat) + " of slot 7, so its request reached the path in clock " + num(arm));
  return arm;
}

// ----------------------------------------------------------------------------
// Reset passes
// ----------------------------------------------------------------------------
// The reset begins in slot-7 clock arm + offset. From clock arm on the job
// has ended and its swap back is armed, so it outlives the reset and the
// fault stays counted. Up to clock arm the job is still in capture and is
// abandoned with nothing counted and nothing armed.
void reset_pass(Bench& b, const Setup& setup, int64_t arm, int64_t offset) {
  HldEnv& env = b.env;
  const int64_t first = arm + offset;
  const bool armed = offset > 0;
  const std::string tag = "reset from clock " + num(first) + " of slot 7: ";
  const Applied x = apply_candidate(b, setup, true, tag);
  const int64_t base = b.slot_start(kEndSlot);

  // The reset begins in the clock after the write, and the observation port refuses beats from it
  run_to(b, kJudgeSlot, b.last() - 20);
  auto hold = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, base + first - 2, true);
  env.wait(hold);
  env.check(hold->perform + 1 == base + first, tag + "reset began in clock " + num(hold->perform + 1 - base));
  env.check(env.obs_taken(base + first - 1) && !env.obs_taken(base + first),
            tag + "observed beats taken in clocks " + num(first - 1) + " and " + num(first) + ": " +
                num(env.obs_taken(base + first - 1)) + ", " + num(env.obs_taken(base + first)) + ", 1 and 0 expected");
  check_end(b, tag, kJudgeSlot, x.lost_beat);

  // armed in the reset, waiting for the beat
  uint32_t path_status = read_at(b, HLD_PATH_STATUS(kPath), kEndSlot, kBeatClock - 100);
  env.check(armed_in(path_status) == armed && bank_of(path_status) == x.bank,
            tag + "PATH_STATUS " + hld_hex(path_status) + " before the beat, the candidate bank selected and " +
                (armed ? "the swap back armed" : "no swap armed") + " expected");

  // the beat takes the swap back, or finds nothing armed
  path_status = read_at(b, HLD_PATH_STATUS(kPath), kEndSlot, kBeatClock + 50);
  stamp_index(b);
  const uint32_t swap_index = env.rd(HLD_SWAP_INDEX(kPath));
  const uint32_t bank = armed ? x.bank ^ HLD_PATH_STATUS_DPD_BANK : x.bank;
  env.check(!armed_in(path_status) && bank_of(path_status) == bank,
            tag + "PATH_STATUS " + hld_hex(path_status) + " after the beat, " +
                (armed ? "the last good bank selected" : "the candidate bank kept") + " and no swap armed expected");
  if (armed) {
    const int64_t beat = clock_of(b, swap_index) - base;
    env.check(swap_index != x.swap_index && beat == kBeatClock,
              tag + "swap back in clock " + num(beat) + " of slot 7, the beat of clock " + num(kBeatClock) + " expected");
  } else {
    env.check(swap_index == x.swap_index, tag + "SWAP_INDEX moved from " + num(x.swap_index) + " to " + num(swap_index) +
                                              ", no swap expected");
  }

  // The job outcome is cleared either way. Only a job that ended before the reset counts its fault,
  // and the swap it armed is no completion.
  check_reset_values(env, tag);
  const Counts in_reset = counts(env);
  Counts want = x.counts;
  want.faults += armed ? 1 : 0;
  env.check(same_counts(in_reset, want), tag + counts_text(in_reset) + " in the reset, " + counts_text(want) + " expected");
  const uint32_t raw = env.rd(HLD_IRQ_RAW);
  const uint32_t flags = HLD_IRQ_JOB_FAULT(kPath) | HLD_IRQ_DEADLINE_MISS(kPath) | HLD_IRQ_QUARANTINE(kPath);
  const uint32_t want_flags = armed ? HLD_IRQ_JOB_FAULT(kPath) : 0;
  env.check((raw & flags) == want_flags, tag + "IRQ_RAW " + hld_hex(raw) + ", job flags " + hld_hex(want_flags) + " expected");

  // After the reset the path keeps its bank, and a further beat passes before the new epoch arms anything
  auto release = env.post_write(HLD_CTRL, 0, base + kReleaseClock - 1, true);
  env.wait(release);
  b.slot0 = release->perform + 1;
  run_to(b, 1, b.slot_len / 2);
  const uint32_t later_status = env.rd(HLD_PATH_STATUS(kPath));
  const uint32_t later_index = env.rd(HLD_SWAP_INDEX(kPath));
  const Counts later = counts(env);
  env.check(!armed_in(later_status) && bank_of(later_status) == bank && later_index == swap_index,
            tag + "after the reset: PATH_STATUS " + hld_hex(later_status) + ", SWAP_INDEX " + num(later_index) +
                ", bank and last swap unchanged since the reset expected");
  env.check(same_counts(later, want), tag + "after the reset: " + counts_text(later) + ", " + counts_text(want) + " expected");
  env.note(tag + "PATH_STATUS " + hld_hex(path_status) + " after the beat, SWAP_INDEX " +
           (swap_index == x.swap_index ? "unchanged" : "moved") + ", " + counts_text(in_reset) + " in the reset, " +
           (armed ? "swap back" : "no swap") + " expected");
}

void test_eng_reset_late_swap(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  bench_start(b);
  Setup setup;
  setup.mode = HLD_MODE_ADAPT;
  setup.period = 3;
  setup.slot_len = adapt_slot(setup.num_basis);

  const int64_t arm = reference_pass(b, setup);
  for (int64_t offset : {0, -1, 1}) reset_pass(b, setup, arm, offset);
  check_engine_end(b);
  env.check(env.compared_beats() > 0, "no DAC beat compared with the model");
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_late_reset_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_reset_late_swap", test_eng_reset_late_swap, true, false, {1}, 1500000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
