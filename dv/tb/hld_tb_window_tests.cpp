// ============================================================================
// hld_tb_window_tests.cpp : solve window across a starting-vector copy
// ============================================================================

#include <cmath>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_solve_watch.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kBasis = 32;

// slots 0, 1 and 3 short, the solve slots 2 and 4 long
const uint32_t kShortSlot = 200;
const uint32_t kLongSlot = 60000;
const int kSlots = 6;

const uint32_t kPeriod = 8;
const uint32_t kOldPhase = 1;
const uint32_t kNewPhase = 3;

// first clock of slot 4 from which the window is read
const int64_t kReadFrom = 30;

std::string num(int64_t v) { return std::to_string(v); }

std::string path_name(int p) { return "path " + num(p); }

// ============================================================================
// Recommended 32-function set
// ============================================================================
struct Term {
  int sig;
  int env;
  int first;
  int last;
};

const Term kSet32[] = {{0, 0, 0, 7}, {1, 1, 0, 6}, {2, 2, 0, 6}, {0, 1, 1, 4}, {3, 3, 0, 2}, {1, 0, 1, 3}};
const int kTerms = int(sizeof(kSet32) / sizeof(kSet32[0]));

struct BasisEntry {
  int term;
  int power;
};

std::vector<BasisEntry> basis_set() {
  std::vector<BasisEntry> set;
  for (int t = 0; t < kTerms; t++)
    for (int p = kSet32[t].first; p <= kSet32[t].last; p++) set.push_back({t, p});
  return set;
}

uint32_t term_cfg(int t) { return t < kTerms ? uint32_t(kSet32[t].sig) << 1 | uint32_t(kSet32[t].env) << 3 : 0; }

// ============================================================================
// Starting vectors
// ============================================================================
struct StartVector {
  int32_t re[kBasis];
  int32_t im[kBasis];
};

// word k of the window (entry k / 2, re then im), read back sign-extended
uint32_t window_word(const StartVector& v, int k) {
  int32_t value = k & 1 ? v.im[k / 2] : v.re[k / 2];
  return uint32_t(int32_t(uint32_t(value) << 8) >> 8);
}

// Every word nonzero. The old vector is positive in re and negative in im,
// the new one the other way round, so no word is shared.
StartVector old_vector() {
  StartVector v;
  for (int j = 0; j < kBasis; j++) {
    v.re[j] = 1099 + 29 * (j - 27);
    v.im[j] = -(211 + 13 * j);
  }
  return v;
}

// Entry 0 at the top of the store range when fault is set
StartVector new_vector(bool fault) {
  StartVector v;
  for (int j = 0; j < kBasis; j++) {
    v.re[j] = -3431 + 41 * (j - 27);
    v.im[j] = 523 + 17 * j;
  }
  if (fault) v.re[0] = 0x7FFFFF;
  return v;
}

// Conversion of a starting vector with fill bin 63, false on a LUT entry
// outside the signed 18-bit range
bool converts(const StartVector& v) {
  const std::vector<BasisEntry> set = basis_set();
  for (int t = 0; t < kTerms; t++) {
    for (int i = 0; i < 64; i++) {
      int64_t re = 0, im = 0;
      for (int j = 0; j < kBasis; j++) {
        if (set[size_t(j)].term != t) continue;
        int64_t r = std::llround(32768.0 * std::pow((i + 0.5) / 64.0, set[size_t(j)].power));
        re += int64_t(v.re[j]) * r;
        im += int64_t(v.im[j]) * r;
      }
      re = (re + (1 << 14)) >> 15;
      im = (im + (1 << 14)) >> 15;
      if (re < -131072 || re > 131071 || im < -131072 || im > 131071) return false;
    }
  }
  return true;
}

// ============================================================================
// Bench
// ============================================================================
struct Bench {
  HldEnv& env;
  int old_path;
  int new_path;
  StartVector old_words;
  StartVector new_words;
  int64_t slot_start[kSlots + 1] = {};

  Bench(HldEnv& e, int r, int q, bool fault)
      : env(e), old_path(r), new_path(q), old_words(old_vector()), new_words(new_vector(fault)) {}
  int64_t at(int slot, int64_t clock) const { return slot_start[slot] + clock; }
};

void write_store(HldEnv& env, int p, const StartVector& v) {
  for (int j = 0; j < kBasis; j++) {
    env.wr_ok(HLD_COEF_STORE(p, j), uint32_t(v.re[j]) & 0xFFFFFFu);
    env.wr_ok(HLD_COEF_STORE(p, j) + 4, uint32_t(v.im[j]) & 0xFFFFFFu);
  }
}

std::vector<uint32_t> read_words(HldEnv& env, uint32_t base) {
  std::vector<uint32_t> words;
  for (int k = 0; k < 2 * kBasis; k++) words.push_back(env.rd(base + 4u * uint32_t(k)));
  return words;
}

// words that differ from v, as text, empty when all agree
std::string differs(const std::vector<uint32_t>& words, const StartVector* v) {
  std::string text;
  int count = 0;
  for (int k = 0; k < int(words.size()); k++) {
    uint32_t want = v ? window_word(*v, k) : 0;
    if (words[size_t(k)] == want) continue;
    if (++count <= 4) text += " word " + num(k) + " " + hld_hex(words[size_t(k)]) + " for " + hld_hex(want);
  }
  if (count > 4) text += " and " + num(count - 4) + " more";
  return text;
}

// ENG_SLOT_LEN written from clock 20 of a slot, for the next slot
void write_slot_len(Bench& b, int slot, uint32_t length) {
  HldEnv& env = b.env;
  const int64_t aim = b.at(slot, 20);
  hld_run_until(env, aim - 10);
  auto write = env.post_write(HLD_ENG_SLOT_LEN, length, aim, true);
  env.wait(write);
  const int64_t end = b.slot_start[slot + 1];
  env.check(write->perform > b.slot_start[slot] && write->perform < end,
            "ENG_SLOT_LEN " + num(length) + " performed in clock " + num(write->perform - b.slot_start[slot]) +
                " of slot " + num(slot));
}

// Both paths in ADAPT from the engine reset, the old one dispatched in slot
// 1 and the new one in slot 3, each converting in the next slot
void bench_start(Bench& b) {
  HldEnv& env = b.env;
  const std::vector<BasisEntry> set = basis_set();
  hld_drive_multitone(env, 0);

  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, kShortSlot);
  env.wr_ok(HLD_ENG_NUM_BASIS, kBasis);
  env.wr_ok(HLD_ENG_LAMBDA, 64);
  for (int j = 0; j < kBasis; j++)
    env.wr_ok(HLD_ENG_BASIS(j), uint32_t(set[size_t(j)].term) | uint32_t(set[size_t(j)].power) << 3);
  for (int t = 0; t < 8; t++) env.wr_ok(HLD_ENG_TERM_CFG(t), term_cfg(t));
  for (int p : {b.old_path, b.new_path}) {
    env.wr_ok(HLD_JOB_PERIOD(p), kPeriod);
    env.wr_ok(HLD_JOB_PHASE(p), p == b.old_path ? kOldPhase : kNewPhase);
    write_store(env, p, p == b.old_path ? b.old_words : b.new_words);
    env.wr_ok(HLD_MODE(p), HLD_MODE_ADAPT);
  }
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);

  // slot plan
  const uint32_t lengths[kSlots] = {kShortSlot, kShortSlot, kLongSlot, kShortSlot, kLongSlot, kLongSlot};
  b.slot_start[0] = release->perform + 1;
  for (int k = 0; k < kSlots; k++) b.slot_start[k + 1] = b.slot_start[k] + lengths[k];
}

// Slots 1 to 3: the old path's starting vector is converted and loaded in
// slot 2 and becomes the window. Runs to clock 10 of slot 4.
void old_vector_in_window(Bench& b) {
  HldEnv& env = b.env;
  write_slot_len(b, 1, kLongSlot);

  hld_run_until(env, b.at(2, 10));
  HldSolveWatch load;
  while (env.now() < b.at(2, kLongSlot - 2000) && load.status_new < 0) {
    HldSampled job = hld_sample(env, HLD_JOB_STATUS(b.old_path));
    if (int(job.value & 0xF) == kHldOutCommitted) load.status_new = job.clock - b.slot_start[2];
    else load.status_old = job.clock - b.slot_start[2];
  }
  env.check(load.status_new >= 0, path_name(b.old_path) + ": no committed outcome of its starting vector in slot 2");
  std::string seen = differs(read_words(env, HLD_SOLVE_WINDOW(0)), &b.old_words);
  env.check(seen.empty(), "slot 2, after the load of " + path_name(b.old_path) + ": solve window differs in" + seen);
  env.note(path_name(b.old_path) + ": starting vector committed in slot 2 between clocks " + num(load.status_old) +
           " and " + num(load.status_new));
  write_slot_len(b, 2, kShortSlot);

  write_slot_len(b, 3, kLongSlot);
  hld_run_until(env, b.at(3, 60));
  uint32_t status = env.rd(HLD_ENG_STATUS);
  env.check(int((status >> 6) & 3) == b.old_path, "slot 3: ENG_STATUS " + hld_hex(status) + ", last solve of " +
                                                      path_name(b.old_path) + " expected");

  hld_run_until(env, b.at(4, 5));
  uint32_t slot = env.rd(HLD_ENG_SLOT_INDEX);
  env.check(slot == 4, "ENG_SLOT_INDEX reads " + num(slot) + " in clock 5 of slot 4 of the plan");
}

// After slot 4: the new path's job outcome and both windows of each path
void after_new_job(Bench& b, int outcome) {
  HldEnv& env = b.env;
  hld_run_until(env, b.at(5, 100));
  uint32_t job = env.rd(HLD_JOB_STATUS(b.new_path));
  env.check(int(job & 0xF) == outcome, path_name(b.new_path) + ": JOB_STATUS " + hld_hex(job) + ", outcome " +
                                            num(outcome) + " expected");
  uint32_t faults = env.rd(HLD_FAULT_COUNT(b.new_path));
  uint32_t want_faults = outcome == kHldOutCommitted ? 0 : 1;
  env.check(faults == want_faults, path_name(b.new_path) + ": FAULT_COUNT " + num(faults) + ", " + num(want_faults) +
                                       " expected");
  uint32_t status = env.rd(HLD_ENG_STATUS);
  env.check(int((status >> 6) & 3) == b.new_path, "slot 5: ENG_STATUS " + hld_hex(status) + ", last solve of " +
                                                      path_name(b.new_path) + " expected");

  std::string seen = differs(read_words(env, HLD_SOLVE_WINDOW(0)), &b.new_words);
  env.check(seen.empty(), "slot 5: solve window differs from the starting vector of " + path_name(b.new_path) + " in" + seen);

  // a faulted load leaves the last good vector, 0 before the first load
  const StartVector* good = outcome == kHldOutCommitted ? &b.new_words : nullptr;
  seen = differs(read_words(env, HLD_GOOD_WINDOW(b.new_path, 0)), good);
  env.check(seen.empty(), "slot 5: last good window of " + path_name(b.new_path) + " differs in" + seen);
  seen = differs(read_words(env, HLD_GOOD_WINDOW(b.old_path, 0)), &b.old_words);
  env.check(seen.empty(), "slot 5: last good window of " + path_name(b.old_path) + " differs in" + seen);
  job = env.rd(HLD_JOB_STATUS(b.old_path));
  env.check(int(job & 0xF) == kHldOutCommitted, path_name(b.old_path) + ": JOB_STATUS " + hld_hex(job) + " after its starting vector");
}

void stop_traffic(HldEnv& env) {
  env.check_health_counts();
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
  }
  env.run(400);
}

// ============================================================================
// Window read in the conversion of a faulting starting vector
// ============================================================================
// Entry 0 of the new path's vector takes every bin of term 0 out of the LUT
// range, so its conversion in slot 4 ends with the conversion fault. From
// clock 30 of slot 4 entries 31 down to 16 are read back to back, the part
// of the window that the copy writes around the conversion start.
void fault_window(HldEnv& env, int r, int q) {
  if (!hld_bench_ready(env)) return;
  Bench b(env, r, q, true);
  env.check(converts(b.old_words), "the old starting vector does not convert by section 6.5");
  env.check(!converts(b.new_words), "the new starting vector converts by section 6.5, a fault is intended");
  env.mark_unhealthy(q);
  bench_start(b);
  old_vector_in_window(b);

  std::vector<HldAxiOpPtr> reads;
  for (int j = kBasis - 1; j >= kBasis / 2; j--)
    for (uint32_t part : {0u, 4u}) reads.push_back(env.post_read(HLD_SOLVE_WINDOW(j) + part, b.at(4, kReadFrom), true));
  env.wait(reads.back(), 8000);

  int old_count = 0, new_count = 0, wrong = 0;
  std::string wrong_text, entry27;
  for (const HldAxiOpPtr& op : reads) {
    const int k = int((op->addr - HLD_SOLVE_WINDOW(0)) / 4);
    const int64_t clock = op->ar_hs + 1 - b.slot_start[4];
    const bool done = op->state == HldAxiOp::DONE && op->resp == HLD_RESP_OKAY;
    const uint32_t was = window_word(b.old_words, k), now = window_word(b.new_words, k);
    if (done && op->rdata == was) old_count++;
    else if (done && op->rdata == now) new_count++;
    else if (++wrong <= 4)
      wrong_text += " " + hld_hex(op->addr) + " in clock " + num(clock) + " answered " + (done ? hld_hex(op->rdata) : "nothing") +
                    " for " + hld_hex(was) + " or " + hld_hex(now);
    if (k == 2 * 27) entry27 = hld_hex(op->addr) + " in clock " + num(clock) + " answered " + hld_hex(op->rdata);
  }
  env.check(wrong == 0, "slot 4: " + num(wrong) + " of " + num(int64_t(reads.size())) +
                            " solve window reads of neither starting vector:" + wrong_text);
  env.note("slot 4: " + num(int64_t(reads.size())) + " reads from clock " + num(reads.front()->ar_hs + 1 - b.slot_start[4]) +
           " to " + num(reads.back()->ar_hs + 1 - b.slot_start[4]) + ", " + num(old_count) + " old and " + num(new_count) +
           " new words, " + entry27);

  after_new_job(b, kHldOutConversion);
  stop_traffic(env);
}

void test_eng_start_fault_window_32(HldEnv& env) { fault_window(env, 0, 1); }
void test_eng_start_fault_window_32_reverse(HldEnv& env) { fault_window(env, 3, 2); }

// ============================================================================
// Window read across the copy and the end of a conversion
// ============================================================================
// The new vector converts. From clock 30 of slot 4 all 64 words are read in
// passes back to back, from entry 31 down as in the faulting case, with
// JOB_STATUS of the new path sampled between passes, until a pass after the
// committed outcome. A word is of either
// vector throughout, and of the new one once the load has ended.
void test_eng_start_window_copy_32(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  Bench b(env, 0, 1, false);
  env.check(converts(b.old_words) && converts(b.new_words), "a starting vector does not convert by section 6.5");
  bench_start(b);
  old_vector_in_window(b);

  const int words = 2 * kBasis;
  const int64_t stop = b.at(4, kLongSlot - 4000);
  int64_t committed = -1;
  int passes = 0, mixed = 0, wrong = 0, stale = 0, returned = 0;
  int64_t first_new = -1, last_old = -1;
  std::vector<bool> seen_new(size_t(words), false);
  std::string wrong_text;
  hld_run_until(env, b.at(4, kReadFrom - 10));
  bool last_pass = false;
  while (!last_pass && env.now() < stop) {
    last_pass = committed >= 0;
    std::vector<HldAxiOpPtr> reads;
    for (int k = words - 1; k >= 0; k--)
      reads.push_back(env.post_read(HLD_SOLVE_WINDOW(0) + 4u * uint32_t(k), passes == 0 ? b.at(4, kReadFrom) : 0, true));
    env.wait(reads.back(), 8000);
    passes++;

    int olds = 0, news = 0;
    for (const HldAxiOpPtr& read : reads) {
      const HldAxiOp& op = *read;
      const int k = int((op.addr - HLD_SOLVE_WINDOW(0)) / 4);
      const int64_t clock = op.ar_hs + 1 - b.slot_start[4];
      const bool done = op.state == HldAxiOp::DONE && op.resp == HLD_RESP_OKAY;
      const uint32_t was = window_word(b.old_words, k), now = window_word(b.new_words, k);
      if (done && op.rdata == now) {
        news++;
        seen_new[size_t(k)] = true;
        if (first_new < 0) first_new = clock;
        continue;
      }
      if (done && op.rdata == was) {
        olds++;
        last_old = clock;
        if (seen_new[size_t(k)]) returned++;
        if (committed >= 0 && clock > committed) stale++;
        continue;
      }
      if (++wrong <= 4)
        wrong_text += " " + hld_hex(op.addr) + " in clock " + num(clock) + " answered " + (done ? hld_hex(op.rdata) : "nothing") +
                      " for " + hld_hex(was) + " or " + hld_hex(now);
    }
    if (olds > 0 && news > 0) mixed++;

    if (committed < 0) {
      HldSampled job = hld_sample(env, HLD_JOB_STATUS(b.new_path));
      if (int(job.value & 0xF) == kHldOutCommitted) committed = job.clock - b.slot_start[4];
    }
  }

  env.check(wrong == 0, "slot 4: " + num(wrong) + " solve window reads of neither starting vector:" + wrong_text);
  env.check(committed >= 0, path_name(b.new_path) + ": no committed outcome in slot 4 by clock " + num(stop - b.slot_start[4]));
  env.check(stale == 0, "slot 4: " + num(stale) + " words of the old vector read after the committed outcome in clock " +
                            num(committed));
  env.check(last_old >= 0, "slot 4: no word of the old vector read from clock " + num(kReadFrom) +
                               ", the reads do not cross the conversion end");
  env.note("slot 4: " + num(passes) + " passes of " + num(words) + " words from clock " + num(kReadFrom) + ", " + num(mixed) +
           " of them mixed, first new word in clock " + num(first_new) + ", last old word in clock " + num(last_old) +
           ", committed by clock " + num(committed) + ", " + num(returned) + " words back to old after new");

  after_new_job(b, kHldOutCommitted);
  stop_traffic(env);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_window_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_start_fault_window_32",         test_eng_start_fault_window_32,         true, false, {1}, 400000},
      {"eng_start_fault_window_32_reverse", test_eng_start_fault_window_32_reverse, true, false, {1}, 400000},
      {"eng_start_window_copy_32",          test_eng_start_window_copy_32,          true, false, {1}, 400000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
