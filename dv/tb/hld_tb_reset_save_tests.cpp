// ============================================================================
// hld_tb_reset_save_tests.cpp : engine reset while a solved vector is stored
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_slot.h"
#include "hld_tb_solve_watch.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;

const uint32_t kLambda = 64;

// Step of the jobs after A, so that C differs from A in every word. A job
// takes it in clock 5 of its dispatch slot.
const uint32_t kMuA = 0x8000;
const uint32_t kMuC = 0x4000;

// -128 dB rolls every candidate back, -10 dB (the reset value) accepts them
const uint32_t kCeilingLow = 0x8000;
const uint32_t kCeilingDefault = 0xF600;

// ============================================================================
// Slot plan
// ============================================================================
// With a period of 3 slots from phase 0 the path converts its starting vector
// in slot 1, captures A in slot 3 and solves it in slot 4, judges A in slot
// 6 and, with A rolled back, captures C in slot 9 and solves it in slot 10
// into the set slot that held A. An accepted A solves C in slot 7 instead.
// Slots without work are short.
const uint32_t kPeriod = 3;
const uint32_t kIdleSlot = 200;
// slot 0 after the reset of a pass, long enough for the window reads
const uint32_t kAfterSlot = 20000;
const int kPlanSlots = 11;

// solve slots and the judgement of A
const int kStartSolve = 1;
const int kFirstSolve = 4;
const int kJudgeSlot = 6;
const int kRollbackSolve = 10;
const int kAcceptSolve = 7;

// window read passes until two agree, as section 5.7 gives
const int kReadTries = 8;

std::string num(int64_t v) { return std::to_string(v); }

using Words = std::vector<uint32_t>;

// ----------------------------------------------------------------------------
// Passes
// ----------------------------------------------------------------------------
struct Pass {
  const char* name;
  int basis;
  int path;
  bool accepted;
  // reset in the solve itself, before its end
  bool early;
  // clocks from the latest solve end to the first clock of the reset
  int64_t delay;
  // clocks the reset is held
  int64_t hold;
  bool read_in_reset;
};

// Solve end of the refresh and load end of the starting vector, first and
// last possible slot clock of each
struct EndClocks {
  int64_t start_first = -1, start_last = -1;
  int64_t solve_first = -1, solve_last = -1;
  bool known() const { return start_last >= 0 && solve_last >= 0; }
};

struct Bench {
  HldEnv& env;
  int basis = 0;
  int words = 0;
  int64_t slot_start[kPlanSlots + 1] = {};
  uint32_t length[kPlanSlots] = {};
  std::map<int, EndClocks> ends;
  explicit Bench(HldEnv& e) : env(e) {}
  int64_t at(int slot, int64_t clock) const { return slot_start[slot] + clock; }
};

// term t: power p of basis j = 4t + p, delays as in the engine tests
uint32_t basis_word(int j) { return uint32_t(j / 4) | uint32_t(j % 4) << 3; }

uint32_t term_word(int t) {
  int sig = t & 3, env = t < 4 ? t & 3 : (t + 1) & 3;
  return uint32_t(sig) << 1 | uint32_t(env) << 3;
}

// solve slot that covers the conversion and load of a starting vector and
// the solve, conversion and load of a refresh
uint32_t solve_slot_len(int basis) { return basis <= 4 ? 6000 : 60000; }

// ============================================================================
// Window words
// ============================================================================
Words read_words(HldEnv& env, uint32_t base, int count) {
  Words words;
  for (int k = 0; k < count; k++) words.push_back(env.rd(base + 4u * uint32_t(k)));
  return words;
}

// word of a signed 24-bit vector entry as read back
uint32_t coef_word(int32_t value) { return uint32_t(int32_t(uint32_t(value) << 8) >> 8); }

Words model_words(HldEnv& env, uint32_t base, int count) {
  Words words;
  for (int k = 0; k < count; k++) words.push_back(coef_word(int32_t(env.engine_ref()->reg_read(base + 4u * uint32_t(k)).data)));
  return words;
}

std::string words_text(const Words& words) {
  std::string text;
  for (uint32_t w : words) text += " " + hld_hex(w);
  return text;
}

// "C whole", "A whole", or which words are of which vector
std::string describe(const Words& seen, const Words& a, const Words& c) {
  if (seen == c) return "C whole";
  if (seen == a) return "A whole";
  std::string text;
  for (size_t k = 0; k < seen.size(); k++)
    text += seen[k] == c[k] ? "C" : seen[k] == a[k] ? "A" : "x";
  return "words " + text + " (" + words_text(seen) + " )";
}

int of_neither(const Words& seen, const Words& a, const Words& c) {
  int count = 0;
  for (size_t k = 0; k < seen.size(); k++)
    if (seen[k] != a[k] && seen[k] != c[k]) count++;
  return count;
}

int nonzero(const Words& words) {
  int count = 0;
  for (uint32_t w : words) count += w != 0;
  return count;
}

int shared(const Words& a, const Words& c) {
  int count = 0;
  for (size_t k = 0; k < a.size(); k++) count += a[k] == c[k];
  return count;
}

// Two passes over the window, repeated until they agree (section 5.7)
struct VectorRead {
  bool agreed = false;
  Words words;
  std::vector<Words> passes;
};

VectorRead read_vector(HldEnv& env, uint32_t base, int count) {
  VectorRead r;
  for (int tries = 0; tries < kReadTries && !r.agreed; tries++) {
    Words first = read_words(env, base, count);
    Words second = read_words(env, base, count);
    r.passes.push_back(first);
    r.passes.push_back(second);
    r.agreed = first == second;
    r.words = second;
  }
  return r;
}

// ============================================================================
// Reference solve
// ============================================================================
// cn of section 6.5 solved by the model's arithmetic from the model's normal
// equation window and last good vector of the path, the set applied during
// the capture
Words model_solution(HldEnv& env, int basis, int path, bool* fault) {
  HldEngineRef* model = env.engine_ref();
  HldEngNormal normal;
  normal.count = basis;
  const int upper = basis * (basis + 1) / 2;
  for (int k = 0; k < upper + basis; k++) {
    HldEngEntry entry;
    entry.re = int32_t(model->reg_read(HLD_NE_WINDOW(k)).data);
    entry.im = int32_t(model->reg_read(HLD_NE_WINDOW(k) + 4).data);
    entry.exp = int(model->reg_read(HLD_NE_WINDOW(k) + 8).data);
    (k < upper ? normal.a : normal.b).push_back(entry);
  }
  std::vector<HldEngCoef> applied(kHldEngMaxBasis);
  for (int j = 0; j < kHldEngMaxBasis; j++) {
    applied[size_t(j)].re = int32_t(model->reg_read(HLD_GOOD_WINDOW(path, j)).data);
    applied[size_t(j)].im = int32_t(model->reg_read(HLD_GOOD_WINDOW(path, j) + 4).data);
  }
  HldEngSolve solve = hld_eng_solve(normal, kLambda, applied.data());
  *fault = solve.fault;
  Words words;
  for (int j = 0; j < basis && !solve.fault; j++) {
    words.push_back(coef_word(solve.cn[size_t(j)].re));
    words.push_back(coef_word(solve.cn[size_t(j)].im));
  }
  return words;
}

// ============================================================================
// Pass set-up
// ============================================================================
void plan_slots(Bench& b, bool accepted) {
  const uint32_t w = hld_work_slot(b.basis), s = solve_slot_len(b.basis), i = kIdleSlot;
  const uint32_t rollback[kPlanSlots] = {i, s, i, w, s, i, w, i, i, w, s};
  const uint32_t accept[kPlanSlots] = {i, s, i, w, s, i, w, s, i, i, i};
  for (int k = 0; k < kPlanSlots; k++) b.length[k] = accepted ? accept[k] : rollback[k];
}

// Engine reset with the configuration of the pass, slot 0 after its release
void pass_start(Bench& b, const Pass& pass) {
  HldEnv& env = b.env;
  b.basis = pass.basis;
  b.words = 2 * pass.basis;
  plan_slots(b, pass.accepted);
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, b.length[0]);
  env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(b.basis));
  env.wr_ok(HLD_ENG_LAMBDA, kLambda);
  env.wr_ok(HLD_ENG_MU, kMuA);
  env.wr_ok(HLD_ENG_NMSE_CEILING, pass.accepted ? kCeilingDefault : kCeilingLow);
  for (int j = 0; j < b.basis; j++) env.wr_ok(HLD_ENG_BASIS(j), basis_word(j));
  for (int t = 0; t < 8; t++) env.wr_ok(HLD_ENG_TERM_CFG(t), term_word(t));
  for (int p = 0; p < kPaths; p++) {
    if (p != pass.path) {
      env.wr_ok(HLD_MODE(p), HLD_MODE_OFF);
      continue;
    }
    env.wr_ok(HLD_JOB_PERIOD(p), kPeriod);
    env.wr_ok(HLD_JOB_PHASE(p), 0);
    env.wr_ok(HLD_GAIN_REF(p), 0);
    for (int j = 0; j < b.basis; j++) {
      env.wr_ok(HLD_COEF_STORE(p, j), j == 0 ? 65536 : 0);
      env.wr_ok(HLD_COEF_STORE(p, j) + 4, 0);
    }
    env.wr_ok(HLD_MODE(p), HLD_MODE_ADAPT);
  }
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.slot_start[0] = release->perform + 1;
  for (int k = 0; k < kPlanSlots; k++) b.slot_start[k + 1] = b.slot_start[k] + b.length[k];
}

// Clock 20 of the slot, with the length of the next slot written
void enter_slot(Bench& b, int slot, uint32_t next_length) {
  HldEnv& env = b.env;
  const int64_t aim = b.at(slot, 20);
  if (env.now() > aim - 4) {
    env.check(false, "slot " + num(slot) + " of the plan entered late, at clock " + num(env.now() - b.slot_start[slot]));
    return;
  }
  hld_run_until(env, aim - 4);
  auto write = env.post_write(HLD_ENG_SLOT_LEN, next_length, aim, true);
  env.wait(write);
  env.check(write->perform >= b.slot_start[slot] && write->perform < b.slot_start[slot + 1],
            "ENG_SLOT_LEN for slot " + num(slot + 1) + " performed outside slot " + num(slot));
}

// ============================================================================
// Clocks measured from outside
// ============================================================================
// A status field shows an event of clock E from a clock in E .. E + 3, so a
// sample without it at clock o and one with it at clock n give E in o - 2 .. n.
struct EventRange {
  int64_t first = -1;
  int64_t last = -1;
};

// Committed outcome of the path in JOB_STATUS, read back to back
EventRange poll_committed(Bench& b, int slot, int path, int64_t until) {
  HldEnv& env = b.env;
  int64_t before = -1;
  while (env.now() < b.at(slot, until)) {
    HldSampled job = hld_sample(env, HLD_JOB_STATUS(path));
    int64_t clock = job.clock - b.slot_start[slot];
    if (int(job.value & 0xF) == kHldOutCommitted && before >= 0) return {before - 2, clock};
    if (int(job.value & 0xF) != kHldOutCommitted) before = clock;
  }
  return {};
}

// End of the solve busy bit of the path in ENG_STATUS, read back to back
EventRange poll_solve_end(Bench& b, int slot, int path, int64_t until) {
  HldEnv& env = b.env;
  int64_t busy_at = -1;
  while (env.now() < b.at(slot, until)) {
    HldSampled status = hld_sample(env, HLD_ENG_STATUS);
    int64_t clock = status.clock - b.slot_start[slot];
    bool busy = ((status.value >> 5) & 1) && int((status.value >> 3) & 3) == path;
    if (busy) busy_at = clock;
    else if (busy_at >= 0) return {busy_at - 2, clock};
  }
  return {};
}

std::string range_text(const EventRange& r) { return num(r.first) + " .. " + num(r.last); }

// ============================================================================
// One pass
// ============================================================================
void run_pass(Bench& b, const Pass& pass) {
  HldEnv& env = b.env;
  const int p = pass.path;
  const std::string tag = std::string(pass.name) + ": ";
  const int solve_slot = pass.accepted ? kAcceptSolve : kRollbackSolve;
  pass_start(b, pass);
  EndClocks& ends = b.ends[pass.basis];
  const bool measure = !ends.known();
  if (!measure) env.engine_ref()->set_solve_end_clocks(ends.start_first, ends.start_last, -1, -1, ends.solve_last - ends.start_last);

  // starting vector, slots 0 to 2
  enter_slot(b, 0, b.length[1]);
  enter_slot(b, kStartSolve, b.length[2]);
  if (measure) {
    EventRange load = poll_committed(b, kStartSolve, p, b.length[kStartSolve] - 300);
    ends.start_first = load.first;
    ends.start_last = load.last;
    env.note(num(pass.basis) + " basis functions: starting vector load end in slot-1 clock " + range_text(load));
    env.check(load.last >= 0, tag + "no committed outcome of the starting vector in slot 1");
  }
  enter_slot(b, 2, b.length[3]);

  // candidate A, captured in slot 3 and solved in slot 4
  enter_slot(b, 3, b.length[4]);
  Words start = read_words(env, HLD_SOLVE_WINDOW(0), b.words);
  enter_slot(b, kFirstSolve, b.length[5]);
  bool fault = false;
  Words a_model = model_solution(env, b.basis, p, &fault);
  env.check(!fault, tag + "the model solve of A faults");
  if (measure) {
    EventRange end = poll_solve_end(b, kFirstSolve, p, b.length[kFirstSolve] - 300);
    ends.solve_first = end.first;
    ends.solve_last = end.last;
    env.note(num(pass.basis) + " basis functions: refresh solve end in its slot at clock " + range_text(end));
    if (!env.check(ends.known(), tag + "no end of the starting-vector load or of the refresh solve seen")) return;
    // The model takes the refresh end as the load end of the starting
    // vector plus the solve clocks, so both ranges end together.
    env.engine_ref()->set_solve_end_clocks(ends.start_first, ends.start_last, -1, -1, ends.solve_last - ends.start_last);
  }
  enter_slot(b, 5, b.length[6]);
  env.wr_ok(HLD_ENG_MU, kMuC);

  // judgement of A in slot 6
  enter_slot(b, kJudgeSlot, b.length[7]);
  VectorRead a_read = read_vector(env, HLD_SOLVE_WINDOW(0), b.words);
  const Words a = a_read.words;
  env.check(a_read.agreed && a == a_model && !fault,
            tag + "solve window after slot 4 reads" + words_text(a) + ", A of the model" + words_text(a_model));
  env.check(nonzero(a) >= 3 && a != start, tag + "A" + words_text(a) + " has fewer than 3 nonzero words or is the starting vector");
  if (a != a_model || fault) return;
  if (pass.accepted) {
    enter_slot(b, kAcceptSolve, kAfterSlot);
    Words good = read_words(env, HLD_GOOD_WINDOW(p, 0), b.words);
    env.check(good == a, tag + "A not accepted, last good window" + words_text(good));
  } else {
    enter_slot(b, 7, b.length[8]);
    enter_slot(b, 8, b.length[9]);
    enter_slot(b, 9, b.length[10]);
    uint32_t status = env.rd(HLD_JOB_STATUS(p));
    env.check(int(status & 0xF) == kHldOutRolledBack, tag + "JOB_STATUS " + hld_hex(status) + " after slot 6, A not rolled back");
    Words held = read_words(env, HLD_SOLVE_WINDOW(0), b.words);
    env.check(held == a, tag + "solve window" + words_text(held) + " after the rollback, A expected");
    enter_slot(b, kRollbackSolve, kAfterSlot);
  }

  // C, from the normal equations of its capture. The design's last good and
  // normal equation windows are read so that the harness compares them with
  // the model (the B entries alone at 32 basis functions).
  Words c = model_solution(env, b.basis, p, &fault);
  if (!env.check(!fault, tag + "the model solve of C faults")) return;
  if (!pass.early) {
    read_words(env, HLD_GOOD_WINDOW(p, 0), b.words);
    const int upper = b.basis * (b.basis + 1) / 2;
    for (int k = b.basis <= 4 ? 0 : upper; k < upper + b.basis; k++)
      for (uint32_t part : {0u, 4u, 8u}) env.rd(HLD_NE_WINDOW(k) + part);
  }
  const int same = shared(a, c);
  env.check(same * 4 <= b.words && nonzero(c) >= 3,
            tag + "C" + words_text(c) + " shares " + num(same) + " words with A or has fewer than 3 nonzero words");

  // reset placed from the measured solve end
  const int64_t end_first = ends.solve_first, end_last = ends.solve_last;
  // A refresh stays busy longer than a starting vector by its solve less the
  // copy of the vector, so half of that difference lies in the solve.
  const int64_t clock = pass.early ? (end_last - ends.start_last) / 2 : end_last + pass.delay;
  const int64_t aim = b.at(solve_slot, clock);
  if (pass.delay >= 20) {
    hld_run_until(env, b.at(solve_slot, end_first - 40));
    EventRange seen = poll_solve_end(b, solve_slot, p, clock - 20);
    env.check(seen.last >= 0 && seen.first <= end_last && seen.last >= end_first && seen.last < clock,
              tag + "solve end in clock " + range_text(seen) + " of this pass, " + range_text({end_first, end_last}) +
                  " measured first, reset in clock " + num(clock));
  }
  if (!env.check(env.now() < aim - 12, tag + "window reads ran past the reset clock")) return;
  hld_run_until(env, aim - 12);
  auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
  auto status = env.post_read(HLD_ENG_STATUS, aim - 2, true);
  env.wait(assert_reset);
  env.wait(status);
  const int64_t reset_first = assert_reset->perform + 1;
  env.check(reset_first == aim, tag + "reset began " + num(reset_first - aim) + " clocks from its aim");
  const bool busy = ((status->rdata >> 5) & 1) && int((status->rdata >> 3) & 3) == p;
  if (pass.early || pass.delay >= 5)
    env.check(busy == pass.early, tag + "ENG_STATUS " + hld_hex(status->rdata) + " in clock " +
                                      num(status->ar_hs + 1 - b.slot_start[solve_slot]) + ", solve busy " +
                                      (pass.early ? "expected" : "not expected"));

  // held, with the window read in one pass
  std::string in_reset;
  int reads_in_reset = 0, wrong_in_reset = 0;
  while (pass.read_in_reset && env.now() < reset_first + pass.hold - 20 * b.words) {
    Words seen = read_words(env, HLD_SOLVE_WINDOW(0), b.words);
    reads_in_reset++;
    wrong_in_reset += of_neither(seen, a, c);
    in_reset += "\n      clock " + num(env.now() - reset_first) + ": " + describe(seen, a, c);
  }
  auto release = env.post_write(HLD_CTRL, 0, std::max(env.now(), reset_first + pass.hold - 2), true);
  env.wait(release);
  const int64_t held = release->perform - reset_first + 1;
  if (pass.read_in_reset) {
    env.check(reads_in_reset >= 2 && wrong_in_reset == 0,
              tag + num(wrong_in_reset) + " words of neither A nor C in " + num(reads_in_reset) + " passes during the reset");
    env.note(tag + "window passes during the reset, ending at clocks from its start:" + in_reset);
  }
  env.check(held >= pass.hold, tag + "reset held " + num(held) + " clocks");

  // window after the release
  const int64_t slot0 = release->perform + 1;
  VectorRead after = read_vector(env, HLD_SOLVE_WINDOW(0), b.words);
  const Words& want = pass.early ? a : c;
  const char* want_name = pass.early ? "A" : "C";
  int wrong = 0;
  for (const Words& seen : after.passes) wrong += of_neither(seen, a, c);
  env.check(env.now() < slot0 + kAfterSlot, tag + "window reads ran into slot 1 after the reset");
  env.check(wrong == 0, tag + num(wrong) + " words of neither A nor C read after the reset");
  env.check(after.agreed && after.words == want,
            tag + "solve window " + describe(after.words, a, c) + " after the reset, " + want_name + " whole expected (" +
                num(int64_t(after.passes.size())) + " passes" + (after.agreed ? "" : ", never agreeing") + ")");
  env.check(model_words(env, HLD_SOLVE_WINDOW(0), b.words) == want, tag + "the model's solve window is not " + want_name);
  env.note(tag + "reset in solve-slot clock " + num(clock) + ", held " + num(held) + " clocks, first pass " +
           describe(after.passes.front(), a, c) + ", agreed " + describe(after.words, a, c) + " after " +
           num(int64_t(after.passes.size())) + " passes, " + num(same) + " words shared by A and C");
}

// ============================================================================
// Test
// ============================================================================
// Resets after the solve end of C are placed from the latest clock in which
// the solve busy bit can have cleared, so "1 clock after" may be up to 6
// clocks after the real end. The store of a solved vector grows with the
// basis count, so the later resets are repeated at 32 basis functions.
void test_eng_reset_save(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  hld_drive_multitone(env, 0);

  const std::vector<Pass> passes = {
      {"4 functions, A accepted, reset 1 clock after the solve end of C",    4,  0, true,  false, 1,   4,   false},
      {"4 functions, A rolled back, reset 1 clock after the solve end of C", 4,  0, false, false, 1,   4,   false},
      {"4 functions, A rolled back, reset 5 clocks after",                   4,  0, false, false, 5,   4,   false},
      {"4 functions, A rolled back, reset 20 clocks after",                  4,  0, false, false, 20,  4,   false},
      {"4 functions, A rolled back, reset 40 clocks after",                  4,  0, false, false, 40,  4,   false},
      {"4 functions, A rolled back, reset 80 clocks after",                  4,  0, false, false, 80,  4,   false},
      {"4 functions, A rolled back, reset 130 clocks after",                 4,  0, false, false, 130, 4,   false},
      {"4 functions, A rolled back, reset 200 clocks after",                 4,  0, false, false, 200, 4,   false},
      {"4 functions, A rolled back, reset 1 clock after, held 400 clocks",   4,  0, false, false, 1,   400, true},
      {"4 functions, A rolled back, reset in the solve of C",                4,  0, false, true,  0,   4,   false},
      {"4 functions, path 3, A rolled back, reset 5 clocks after",           4,  3, false, false, 5,   4,   false},
      {"32 functions, A rolled back, reset 20 clocks after",                 32, 0, false, false, 20,  4,   false},
      {"32 functions, A rolled back, reset 40 clocks after",                 32, 0, false, false, 40,  4,   false},
      {"32 functions, A rolled back, reset 60 clocks after",                 32, 0, false, false, 60,  4,   false},
      {"32 functions, A rolled back, reset 80 clocks after",                 32, 0, false, false, 80,  4,   false},
      {"32 functions, A accepted, reset 40 clocks after",                    32, 0, true,  false, 40,  4,   false},
  };
  for (const Pass& pass : passes) {
    run_pass(b, pass);
    if (!b.ends[pass.basis].known()) break;
  }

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
void hld_add_reset_save_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_reset_save", test_eng_reset_save, true, false, {1}, 6000000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
