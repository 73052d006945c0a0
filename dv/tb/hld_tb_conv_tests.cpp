// ============================================================================
// hld_tb_conv_tests.cpp : starting vectors that fail their conversion
// ============================================================================

#include <algorithm>
#include <array>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_engine_ref.h"
#include "hld_tb_slot.h"
#include "hld_tb_solve_watch.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kEntries = kHldEngMaxBasis;
const int64_t kLutMax = 131071;
const int64_t kLutMin = -131072;
const uint32_t kShortSlot = 64;

std::string num(int64_t v) { return std::to_string(v); }

std::string path_name(int p) { return "path " + num(p); }

// ============================================================================
// Vectors and their conversion
// ============================================================================
struct Vector {
  std::array<int32_t, kEntries> re{};
  std::array<int32_t, kEntries> im{};
  int32_t word(int k) const { return k & 1 ? im[size_t(k / 2)] : re[size_t(k / 2)]; }
};

uint32_t basis_word(int term, int power) { return uint32_t(term) | uint32_t(power) << 3; }

// R[i][p] = round(32768 * ((i + 0.5) / 64)^p), exact
int64_t power_table(int bin, int power) {
  unsigned __int128 top = 32768, bottom = 1;
  for (int k = 0; k < power; k++) {
    top *= unsigned(2 * bin + 1);
    bottom *= 128;
  }
  return int64_t((top + bottom / 2) / bottom);
}

struct FaultEntries {
  int count = 0;
  int term = -1;
  int bin = -1;
};

// LUT entries of a starting vector outside the signed 18-bit range, every bin
// up to the fill bin 63 of a starting vector
FaultEntries conversion_faults(const Vector& v, int n, const uint32_t* basis) {
  FaultEntries f;
  for (int t = 0; t < 8; t++) {
    for (int i = 0; i < 64; i++) {
      int64_t re = 0, im = 0;
      bool used = false;
      for (int j = 0; j < n; j++) {
        if (int(basis[j] & 7) != t) continue;
        int64_t r = power_table(i, int((basis[j] >> 3) & 7));
        re += int64_t(v.re[size_t(j)]) * r;
        im += int64_t(v.im[size_t(j)]) * r;
        used = true;
      }
      if (!used) continue;
      re = (re + (1 << 14)) >> 15;
      im = (im + (1 << 14)) >> 15;
      if (re >= kLutMin && re <= kLutMax && im >= kLutMin && im <= kLutMax) continue;
      if (f.count++ == 0) {
        f.term = t;
        f.bin = i;
      }
    }
  }
  return f;
}

std::string words_text(const Vector& v, int n) {
  std::string s;
  for (int k = 0; k < 2 * n; k++) s += (k ? " " : "") + num(v.word(k));
  return "(" + s + ")";
}

// ============================================================================
// Bench
// ============================================================================
struct Bench {
  HldEnv& env;
  int num_basis = 2;
  uint32_t basis[kEntries] = {};
  uint32_t slot_len = 0;
  uint32_t mode[kPaths] = {0, 0, 0, 0};
  uint32_t period[kPaths] = {4, 4, 4, 4};
  uint32_t phase[kPaths] = {0, 1, 2, 3};
  Vector store[kPaths];
  // length of slot 0 where it differs from the others
  uint32_t first_len = 0;
  int64_t slot0 = 0;

  explicit Bench(HldEnv& e) : env(e) {
    for (int j = 0; j < kEntries; j++) basis[j] = basis_word(j / 4, j % 4);
  }
  int64_t slot_start(int slot) const {
    if (slot == 0) return slot0;
    return slot0 + int64_t(first_len ? first_len : slot_len) + int64_t(slot - 1) * slot_len;
  }
  void run_to(int slot, int64_t clock) {
    int64_t target = slot_start(slot) + clock;
    if (target > env.now()) env.run(target - env.now());
  }
};

void write_store(HldEnv& env, int p, const Vector& v) {
  for (int j = 0; j < kEntries; j++) {
    env.wr_ok(HLD_COEF_STORE(p, j), uint32_t(v.re[size_t(j)]) & 0xFFFFFFu);
    env.wr_ok(HLD_COEF_STORE(p, j) + 4, uint32_t(v.im[size_t(j)]) & 0xFFFFFFu);
  }
}

// engine reset with writes made while it is held, slot 0 from its release
void restart(Bench& b, const std::function<void()>& in_reset) {
  HldEnv& env = b.env;
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  if (in_reset) in_reset();
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.slot0 = release->perform + 1;
}

void start(Bench& b) {
  HldEnv& env = b.env;
  if (b.slot_len == 0) b.slot_len = hld_work_slot(b.num_basis);
  hld_drive_multitone(env, 1000);
  restart(b, [&]() {
    env.wr_ok(HLD_ENG_SLOT_LEN, b.slot_len);
    env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(b.num_basis));
    for (int j = 0; j < b.num_basis; j++) env.wr_ok(HLD_ENG_BASIS(j), b.basis[j]);
    for (int p = 0; p < kPaths; p++) {
      env.wr_ok(HLD_JOB_PERIOD(p), b.period[p]);
      env.wr_ok(HLD_JOB_PHASE(p), b.phase[p]);
      env.wr_ok(HLD_GAIN_REF(p), 0);
      write_store(env, p, b.store[p]);
      env.wr_ok(HLD_MODE(p), b.mode[p]);
    }
    env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  });
}

void stop_traffic(HldEnv& env) {
  env.check_health_counts();
  for (int p = 0; p < kPaths; p++) env.tx[p].enabled = false;
  env.run(400);
}

uint32_t effective_mode(HldEnv& env, int p) { return (env.rd(HLD_PATH_STATUS(p)) >> HLD_PATH_STATUS_MODE_SHIFT) & 3; }

// ============================================================================
// Window reads
// ============================================================================
std::vector<uint32_t> read_words(HldEnv& env, uint32_t base, int words) {
  std::vector<uint32_t> list;
  for (int k = 0; k < words; k++) list.push_back(env.rd(base + 4u * uint32_t(k)));
  return list;
}

Vector model_solve_window(HldEnv& env) {
  Vector v;
  HldEngineRef* model = env.engine_ref();
  for (int j = 0; j < kEntries && model; j++) {
    v.re[size_t(j)] = int32_t(model->reg_read(HLD_SOLVE_WINDOW(j)).data);
    v.im[size_t(j)] = int32_t(model->reg_read(HLD_SOLVE_WINDOW(j) + 4).data);
  }
  return v;
}

// first word that differs from v, -1 when all of the first n entries agree
int differs(const std::vector<uint32_t>& words, const Vector& v, int n, std::string* seen) {
  int first = -1;
  for (int k = 0; k < 2 * n && k < int(words.size()); k++) {
    if (words[size_t(k)] == uint32_t(v.word(k))) continue;
    if (seen) *seen += " word " + num(k) + " " + num(int32_t(words[size_t(k)]));
    if (first < 0) first = k;
  }
  return first;
}

// Solve window words 0 .. 2n - 1 read back to back until clock stop, with
// each word compared with the old and the new vector. Clocks are counted from
// base by the sample clock after the AR handshake. Without an old vector the
// window is not defined, so words that are not of the new vector are counted
// and not failed.
struct WindowWatch {
  int reads = 0;
  int neither = 0;
  int undefined = 0;
  int64_t first_new = -1;
  int64_t last_old = -1;
  int64_t last_read = -1;
  std::string first_bad;
};

WindowWatch watch_window(HldEnv& env, int n, const Vector* old_vector, const Vector& new_vector, int64_t base, int64_t stop) {
  WindowWatch w;
  int k = 0;
  while (env.now() < stop) {
    auto op = env.post_read(HLD_SOLVE_WINDOW(0) + 4u * uint32_t(k));
    env.wait(op);
    const int64_t at = op->ar_hs + 1 - base;
    const uint32_t now_word = uint32_t(new_vector.word(k));
    const bool is_new = op->rdata == now_word;
    const bool is_old = old_vector && op->rdata == uint32_t(old_vector->word(k));
    w.reads++;
    w.last_read = at;
    if (is_new && !is_old && w.first_new < 0) w.first_new = at;
    if (is_old && !is_new) w.last_old = at;
    if (!old_vector && !is_new) w.undefined++;
    if (old_vector && !is_new && !is_old) {
      if (w.neither++ == 0)
        w.first_bad = "word " + num(k) + " read " + hld_hex(op->rdata) + " in clock " + num(at) + ", old " +
                      hld_hex(uint32_t(old_vector->word(k))) + ", new " + hld_hex(now_word);
    }
    k = (k + 1) % (2 * n);
  }
  return w;
}

std::string watch_text(const WindowWatch& w) {
  return num(w.reads) + " reads to clock " + num(w.last_read) + ", first new word in clock " + num(w.first_new) +
         ", last old word in clock " + num(w.last_old) + ", " + num(w.neither) + " of neither vector" +
         (w.undefined ? ", " + num(w.undefined) + " undefined words not of the new vector" : "");
}

// One solve slot read back to back from its clock 0
WindowWatch watch_solve_slot(Bench& b, int slot, const Vector* old_vector, const Vector& new_vector,
                             const std::string& tag) {
  b.run_to(slot, 0);
  WindowWatch w = watch_window(b.env, b.num_basis, old_vector, new_vector, b.slot_start(slot), b.slot_start(slot + 1) - 100);
  b.env.note(tag + ": solve window " + watch_text(w));
  b.env.check(w.neither == 0, tag + ": " + num(w.neither) + " solve window words of neither vector, first " + w.first_bad);
  return w;
}

// ============================================================================
// Job outcome checks
// ============================================================================
struct Expect {
  int outcome = kHldOutConversion;
  int consecutive = 1;
  uint32_t faults = 0;
  Vector window;
  Vector good;
};

// read at least 8 clocks into the slot after the solve slot
void check_outcome(Bench& b, int q, const Expect& x, const std::string& tag) {
  HldEnv& env = b.env;
  const uint32_t status = env.rd(HLD_JOB_STATUS(q));
  env.check(int(status & 0xF) == x.outcome && int((status >> 8) & 0xFF) == x.consecutive && !((status >> 4) & 1),
            tag + ": JOB_STATUS " + hld_hex(status) + ", outcome " + num(x.outcome) + " with " + num(x.consecutive) +
                " consecutive faults expected");
  const uint32_t faults = env.rd(HLD_FAULT_COUNT(q));
  env.check(faults == x.faults, tag + ": FAULT_COUNT " + num(faults) + ", " + num(x.faults) + " expected");
  const uint32_t last = (env.rd(HLD_ENG_STATUS) >> 6) & 3;
  env.check(last == uint32_t(q), tag + ": ENG_STATUS[7:6] " + num(last) + ", " + path_name(q) + " expected");

  const uint32_t irq = env.rd(HLD_IRQ_RAW) & HLD_IRQ_JOB_FAULT(q);
  env.check((irq != 0) == (x.outcome != kHldOutCommitted), tag + ": JOB_FAULT flag " + num(irq != 0));
  if (irq) env.wr_ok(HLD_IRQ_STATUS, irq);

  std::string seen;
  bool same = differs(read_words(env, HLD_SOLVE_WINDOW(0), 2 * b.num_basis), x.window, b.num_basis, &seen) < 0;
  env.check(same, tag + ": solve window differs from " + words_text(x.window, b.num_basis) + " in" + seen);
  seen.clear();
  same = differs(read_words(env, HLD_GOOD_WINDOW(q, 0), 2 * kEntries), x.good, kEntries, &seen) < 0;
  env.check(same, tag + ": last good window of " + path_name(q) + " differs in" + seen);
}

void check_mode(HldEnv& env, int q, uint32_t mode, const std::string& tag) {
  uint32_t seen = effective_mode(env, q);
  env.check(seen == mode, tag + ": effective MODE of " + path_name(q) + " " + num(seen) + ", " + num(mode) + " expected");
}

void check_stimulus(HldEnv& env, const Vector& v, int n, const uint32_t* basis, int count, int term, int bin,
                    const std::string& name) {
  FaultEntries f = conversion_faults(v, n, basis);
  env.check(f.count == count && (count == 0 || (f.term == term && f.bin == bin)),
            name + " overflows " + num(f.count) + " LUT entries, the first in term " + num(f.term) + " bin " + num(f.bin) +
                ", " + num(count) + " planned");
}

// Quarantine clear, OFF from the given slot, a new starting vector written
// there and ADAPT requested again
void store_in_off(Bench& b, int q, int slot, const Vector& vector) {
  HldEnv& env = b.env;
  env.wr_ok(HLD_QUARANTINE_CLEAR(q), 1);
  env.wr_ok(HLD_MODE(q), HLD_MODE_OFF);
  b.run_to(slot, 200);
  check_mode(env, q, HLD_MODE_OFF, "slot " + num(slot));
  write_store(env, q, vector);
  env.wr_ok(HLD_MODE(q), HLD_MODE_ADAPT);
}

// ============================================================================
// Small set, entry 0 at 2^23 - 1
// ============================================================================
// Path q, period 3 and phase 1, enters ADAPT in slot 0. Its starting-vector
// jobs are dispatched in slots 1 and 4 and fault in slots 2 and 5. It then
// leaves ADAPT for slot 7, takes a second overflowing vector that differs
// from the first in every word, faults with it in slot 11, leaves ADAPT for
// slot 13 and loads a legal vector in slot 17.
void start_fault_small(HldEnv& env, int q) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  b.num_basis = 2;
  b.period[q] = 3;
  b.phase[q] = 1;

  Vector first, second, legal, zero;
  first.re[0] = 0x7FFFFF;
  second.re[0] = 0x7FFFFF - 5;
  second.im[0] = -1700;
  second.re[1] = 2300;
  second.im[1] = -900;
  legal.re[0] = 65536;
  legal.im[0] = 350;
  legal.re[1] = -1200;
  legal.im[1] = 640;
  check_stimulus(env, first, 2, b.basis, 64, 0, 0, "first vector");
  check_stimulus(env, second, 2, b.basis, 64, 0, 0, "second vector");
  check_stimulus(env, legal, 2, b.basis, 0, -1, -1, "legal vector");
  b.store[q] = first;
  start(b);

  // ADAPT from slot 1, starting-vector job dispatched there
  b.run_to(0, 100);
  env.wr_ok(HLD_MODE(q), HLD_MODE_ADAPT);
  b.run_to(1, 200);
  check_mode(env, q, HLD_MODE_ADAPT, "slot 1");

  // first fault, the window not defined before it
  watch_solve_slot(b, 2, nullptr, first, "slot 2");
  b.run_to(3, 200);
  Expect x;
  x.faults = 1;
  x.window = first;
  x.good = zero;
  check_outcome(b, q, x, "first fault");

  // second fault, no load without a fault yet
  watch_solve_slot(b, 5, &first, first, "slot 5");
  b.run_to(6, 200);
  x.faults = 2;
  x.consecutive = 2;
  check_outcome(b, q, x, "second fault");

  // QUARANTINE_CLEAR restarts the consecutive-fault count before the path
  // leaves ADAPT, so the third fault counts one
  store_in_off(b, q, 7, second);

  // third fault with the second vector
  watch_solve_slot(b, 11, &first, second, "slot 11");
  b.run_to(12, 200);
  x.faults = 3;
  x.consecutive = 1;
  x.window = second;
  check_outcome(b, q, x, "third fault");
  store_in_off(b, q, 13, legal);

  // legal vector loaded
  watch_solve_slot(b, 17, &second, legal, "slot 17");
  b.run_to(18, 200);
  x.outcome = kHldOutCommitted;
  x.consecutive = 0;
  x.window = legal;
  x.good = legal;
  check_outcome(b, q, x, "legal load");
  stop_traffic(env);
}

void test_start_fault_small_0(HldEnv& env) { start_fault_small(env, 0); }
void test_start_fault_small_1(HldEnv& env) { start_fault_small(env, 1); }
void test_start_fault_small_2(HldEnv& env) { start_fault_small(env, 2); }
void test_start_fault_small_3(HldEnv& env) { start_fault_small(env, 3); }

// ============================================================================
// Starting vector over the candidate in the solve window
// ============================================================================
// Path 1, period 3 and phase 0, loads a legal starting vector in slot 1 and
// solves a candidate in slot 4, which the solve window then holds. The path
// leaves ADAPT for slot 6, takes an overflowing vector and enters ADAPT
// again, so its starting-vector job of slot 9 copies that vector over the
// candidate in slot 10. The job of slot 12 converts it again in slot 13.
void start_fault_keep(HldEnv& env, int q) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  b.num_basis = 2;
  b.period[q] = 3;
  b.phase[q] = 0;
  b.mode[q] = HLD_MODE_ADAPT;

  Vector legal, faulty;
  legal.re[0] = 65536;
  legal.im[0] = -250;
  legal.re[1] = 900;
  legal.im[1] = -400;
  faulty.re[0] = 0x7FFFFF;
  faulty.im[0] = 1100;
  faulty.re[1] = -2100;
  faulty.im[1] = 770;
  check_stimulus(env, legal, 2, b.basis, 0, -1, -1, "legal vector");
  check_stimulus(env, faulty, 2, b.basis, 64, 0, 0, "overflowing vector");
  b.store[q] = legal;
  start(b);

  // starting vector and candidate
  b.run_to(2, 200);
  Expect x;
  x.outcome = kHldOutCommitted;
  x.consecutive = 0;
  x.window = legal;
  x.good = legal;
  check_outcome(b, q, x, "starting vector");
  b.run_to(4, 200);
  env.wr_ok(HLD_MODE(q), HLD_MODE_OFF);
  b.run_to(5, 200);
  uint32_t status = env.rd(HLD_JOB_STATUS(q));
  env.check((status & 0xF) == kHldOutCommitted, "candidate: JOB_STATUS " + hld_hex(status) + ", committed expected");
  const Vector candidate = model_solve_window(env);
  std::string seen;
  bool same = differs(read_words(env, HLD_SOLVE_WINDOW(0), 4), candidate, 2, &seen) < 0;
  env.check(same, "candidate: solve window differs from the model's cn in" + seen);
  env.check(differs(read_words(env, HLD_SOLVE_WINDOW(0), 4), legal, 2, nullptr) >= 0,
            "candidate: the solve window still holds the starting vector, so old and new cannot be told apart");
  env.note("candidate cn of " + path_name(q) + " " + words_text(candidate, 2));

  // out of ADAPT, overflowing vector written, back in ADAPT
  b.run_to(6, 200);
  check_mode(env, q, HLD_MODE_OFF, "slot 6");
  write_store(env, q, faulty);
  env.wr_ok(HLD_MODE(q), HLD_MODE_ADAPT);
  b.run_to(7, 200);
  check_mode(env, q, HLD_MODE_ADAPT, "slot 7");
  b.run_to(9, 200);
  seen.clear();
  same = differs(read_words(env, HLD_SOLVE_WINDOW(0), 4), candidate, 2, &seen) < 0;
  env.check(same, "slot 9: solve window no longer holds the candidate:" + seen);

  watch_solve_slot(b, 10, &candidate, faulty, "slot 10");
  b.run_to(11, 200);
  x.outcome = kHldOutConversion;
  x.consecutive = 1;
  x.faults = 1;
  x.window = faulty;
  check_outcome(b, q, x, "fault over the candidate");

  watch_solve_slot(b, 13, &faulty, faulty, "slot 13");
  b.run_to(14, 200);
  x.consecutive = 2;
  x.faults = 2;
  check_outcome(b, q, x, "second fault");
  stop_traffic(env);
}

void test_start_fault_keep(HldEnv& env) { start_fault_keep(env, 1); }

// ============================================================================
// Fault in a later LUT entry
// ============================================================================
// Path 2, period 3 and phase 0, loads a legal vector in slot 1, leaves ADAPT
// for slot 3, takes a vector whose first overflowing LUT entry is not entry
// 0 of term 0, and faults with it in slots 7 and 10.
struct LaterFault {
  uint32_t basis1;
  Vector late;
  int count, term, bin;
};

void start_fault_later(HldEnv& env, int q, const LaterFault& plan) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  b.num_basis = 2;
  b.basis[1] = plan.basis1;
  b.period[q] = 3;
  b.phase[q] = 0;
  b.mode[q] = HLD_MODE_ADAPT;

  Vector legal;
  legal.re[0] = 65536;
  legal.im[0] = 420;
  legal.re[1] = 1500;
  legal.im[1] = -330;
  const Vector& late = plan.late;
  check_stimulus(env, legal, 2, b.basis, 0, -1, -1, "legal vector");
  check_stimulus(env, late, 2, b.basis, plan.count, plan.term, plan.bin, "late vector");
  b.store[q] = legal;
  start(b);

  b.run_to(1, 200);
  env.wr_ok(HLD_MODE(q), HLD_MODE_OFF);
  b.run_to(2, 200);
  Expect x;
  x.outcome = kHldOutCommitted;
  x.consecutive = 0;
  x.window = legal;
  x.good = legal;
  check_outcome(b, q, x, "starting vector");

  b.run_to(3, 200);
  check_mode(env, q, HLD_MODE_OFF, "slot 3");
  write_store(env, q, late);
  env.wr_ok(HLD_MODE(q), HLD_MODE_ADAPT);

  const std::string where = "term " + num(plan.term) + " bin " + num(plan.bin);
  watch_solve_slot(b, 7, &legal, late, "slot 7");
  b.run_to(8, 200);
  x.outcome = kHldOutConversion;
  x.consecutive = 1;
  x.faults = 1;
  x.window = late;
  check_outcome(b, q, x, "fault in " + where);

  watch_solve_slot(b, 10, &late, late, "slot 10");
  b.run_to(11, 200);
  x.consecutive = 2;
  x.faults = 2;
  check_outcome(b, q, x, "second fault in " + where);
  stop_traffic(env);
}

// Entry 1 of 6,000,000 at power 1 of term 0 gives bin i the value
// 6000000 * (2i + 1) / 128, so bin 0 holds 46,875 and bins 1 to 63 overflow.
void test_start_fault_bin1(HldEnv& env) {
  LaterFault plan{basis_word(0, 1), Vector(), 63, 0, 1};
  plan.late.re[0] = 2000;
  plan.late.im[0] = -1234;
  plan.late.re[1] = 6000000;
  plan.late.im[1] = 2500;
  start_fault_later(env, 2, plan);
}

// Basis 1 at term 7, power 1: an entry 1 of 132,200 overflows bin 63 of term
// 7 alone, (132200 * 32512 + 2^14) >> 15 = 131,168.
void test_start_fault_last(HldEnv& env) {
  LaterFault plan{basis_word(7, 1), Vector(), 1, 7, 63};
  plan.late.re[0] = 70000;
  plan.late.im[0] = -1234;
  plan.late.re[1] = 132200;
  plan.late.im[1] = 2500;
  start_fault_later(env, 2, plan);
}

// ============================================================================
// Engine reset in the copy
// ============================================================================
// Path 3, period 3 and phase 0, stays in ADAPT through every engine reset,
// so each reset is followed by a starting-vector job dispatched in slot 0
// that converts in slot 1. Slot 0 lasts 64 clocks, enough for a job that
// does not capture, and slot 1 is written in clock 10 of slot 0.
//
// The fault of an overflowing vector came later when the job before it had
// faulted than when it had loaded, so each sweep fixes the job before every
// reset pass: a whole fault, or a whole load of a legal vector. Each sweep
// first measures the fault twice. Its reset passes then write a new
// overflowing vector and begin an engine reset in one clock of slot 1, every
// clock from 1 up to the fault, through the copy, and twice after it. The
// specification leaves the copy and fault clocks open, so the model is given
// the measured span with 8 clocks of margin on each side and no reset is
// placed inside it.
const uint32_t kFaultSlot = 2000;

// Overflowing vector k, positive real and negative imaginary words, and
// legal vector k, words of the other sign from entry 1 on. Vectors k and
// k + 1 differ in every word.
Vector sweep_vector(int k, int n) {
  const int m = k % 64;
  Vector v;
  for (int j = 0; j < n; j++) {
    v.re[size_t(j)] = 500 * j + 7 * m + 3;
    v.im[size_t(j)] = -(450 * j + 11 * m + 5);
  }
  v.re[0] = 0x7FFFFF - m;
  return v;
}

Vector legal_vector(int k, int n) {
  const int m = k % 64;
  Vector v;
  for (int j = 0; j < n; j++) {
    v.re[size_t(j)] = -(300 + 11 * j + m);
    v.im[size_t(j)] = 200 + 7 * j + m;
  }
  v.re[0] = 65536 - m;
  return v;
}

// Slot clocks of a conversion fault bounded by JOB_STATUS, FAULT_COUNT and
// word 0 of the solve window, sampled in turn. A status register shows an
// event of clock E from a clock in E .. E + 3 (section 5.1), and a window word
// is sampled somewhere between the AR handshake and rvalid.
struct FaultClocks {
  int64_t busy_first = -1;
  int64_t busy_last = -1;
  int64_t first = -1;
  int64_t last = -1;
  std::string text;
};

FaultClocks watch_fault(HldEnv& env, int q, uint32_t word_before, int64_t base, int64_t stop) {
  FaultClocks f;
  const uint32_t faults_before = env.rd(HLD_FAULT_COUNT(q));
  int64_t before[3] = {-1, -1, -1}, after[3] = {-1, -1, -1};
  while (env.now() < stop && (after[0] < 0 || after[1] < 0 || after[2] < 0)) {
    HldSampled status = hld_sample(env, HLD_ENG_STATUS);
    if (((status.value >> 5) & 1) && int((status.value >> 3) & 3) == q) {
      if (f.busy_first < 0) f.busy_first = status.clock - base;
      f.busy_last = status.clock - base;
    }
    HldSampled job = hld_sample(env, HLD_JOB_STATUS(q));
    if (after[0] < 0) {
      if (int(job.value & 0xF) == kHldOutConversion) after[0] = job.clock - base;
      else before[0] = job.clock - 2 - base;
    }
    HldSampled count = hld_sample(env, HLD_FAULT_COUNT(q));
    if (after[1] < 0) {
      if (count.value != faults_before) after[1] = count.clock - base;
      else before[1] = count.clock - 2 - base;
    }
    auto op = env.post_read(HLD_SOLVE_WINDOW(0));
    env.wait(op);
    if (after[2] < 0) {
      if (op->rdata != word_before) after[2] = op->resp_clock - base;
      else before[2] = op->ar_hs + 1 - base;
    }
  }
  const char* names[] = {"JOB_STATUS", "FAULT_COUNT", "window"};
  f.first = std::max<int64_t>(0, std::min({before[0], before[1], before[2]}));
  f.last = std::max({after[0], after[1], after[2]});
  if (after[0] < 0 || after[1] < 0 || after[2] < 0) f.last = -1;
  f.text = "solve busy " + num(f.busy_first) + "-" + num(f.busy_last);
  for (int i = 0; i < 3; i++) f.text += ", " + std::string(names[i]) + " " + num(before[i]) + "-" + num(after[i]);
  return f;
}

// A vector of the window whole, or a word of neither vector
enum WindowKind { kOld, kNew, kMixed, kNeither };

WindowKind window_kind(const std::vector<uint32_t>& words, const Vector& old_vector, const Vector& new_vector, int n) {
  bool all_old = true, all_new = true, some_neither = false;
  for (int k = 0; k < 2 * n; k++) {
    bool is_old = words[size_t(k)] == uint32_t(old_vector.word(k));
    bool is_new = words[size_t(k)] == uint32_t(new_vector.word(k));
    all_old = all_old && is_old;
    all_new = all_new && is_new;
    some_neither = some_neither || (!is_old && !is_new);
  }
  return some_neither ? kNeither : all_old ? kOld : all_new ? kNew : kMixed;
}

const char* kind_name(WindowKind kind) {
  static const char* names[] = {"old", "new", "mixed", "neither"};
  return names[kind];
}

// reset clocks with the same window kind joined into ranges
std::string runs_text(const std::vector<std::pair<int64_t, WindowKind>>& kinds) {
  std::string s;
  for (size_t i = 0; i < kinds.size();) {
    size_t j = i;
    while (j + 1 < kinds.size() && kinds[j + 1].second == kinds[i].second) j++;
    s += " " + num(kinds[i].first) + (j > i ? "-" + num(kinds[j].first) : "") + ":" + kind_name(kinds[i].second);
    i = j + 1;
  }
  return s;
}

struct ResetRun {
  Bench& b;
  int q;
  uint32_t load_slot;
  Vector window;
  Vector good;
  uint32_t faults = 0;
  int serial = 0;
};

// engine reset with v written in it, slot 0 of 64 clocks, then slot 1 of the given length
void pass_start(ResetRun& r, const Vector& v, uint32_t slot1) {
  HldEnv& env = r.b.env;
  restart(r.b, [&]() {
    write_store(env, r.q, v);
    env.wr_ok(HLD_ENG_SLOT_LEN, kShortSlot);
  });
  r.b.first_len = kShortSlot;
  r.b.slot_len = slot1;
  auto write = env.post_write(HLD_ENG_SLOT_LEN, slot1, r.b.slot0 + 9, true);
  env.wait(write);
  env.check(write->perform == r.b.slot0 + 10, "ENG_SLOT_LEN written in clock " + num(write->perform - r.b.slot0) +
                                                  " of slot 0, clock 10 intended");
}

// one starting-vector job run whole, a load or a fault, optionally with the fault clocks measured
void whole_job(ResetRun& r, bool load, const std::string& tag, FaultClocks* clocks = nullptr) {
  HldEnv& env = r.b.env;
  const int n = r.b.num_basis;
  const Vector v = load ? legal_vector(++r.serial, n) : sweep_vector(++r.serial, n);
  pass_start(r, v, load ? r.load_slot : kFaultSlot);
  if (clocks) {
    r.b.run_to(1, 0);
    *clocks = watch_fault(env, r.q, uint32_t(r.window.word(0)), r.b.slot_start(1), r.b.slot_start(2) - 200);
  }
  r.b.run_to(2, 200);
  Expect x;
  x.outcome = load ? kHldOutCommitted : kHldOutConversion;
  x.consecutive = load ? 0 : 1;
  x.faults = r.faults += load ? 0 : 1;
  x.window = v;
  x.good = load ? v : r.good;
  check_outcome(r.b, r.q, x, tag);
  r.window = v;
  r.good = x.good;
}

// Resets swept over slot 1 of a fault that follows a whole fault, or a whole load
void reset_sweep(ResetRun& r, bool after_load) {
  HldEnv& env = r.b.env;
  Bench& b = r.b;
  const int q = r.q, n = b.num_basis;
  const std::string regime = after_load ? "after a load" : "after a fault";

  int64_t fault_first = -1, fault_last = -1;
  for (int pass = 0; pass < 2; pass++) {
    whole_job(r, after_load, regime + ", measure " + num(pass + 1) + ", job before");
    FaultClocks clocks;
    whole_job(r, false, regime + ", measure " + num(pass + 1), &clocks);
    env.note(regime + ": fault " + num(pass + 1) + " at " + num(n) + " basis functions, clocks of slot 1: " + clocks.text);
    if (!env.check(clocks.last >= 0, regime + ": no conversion fault seen in slot 1")) return;
    fault_first = pass ? std::min(fault_first, clocks.first) : clocks.first;
    fault_last = std::max(fault_last, clocks.last);
  }
  fault_first -= 8;
  fault_last += 8;
  if (HldEngineRef* model = env.engine_ref()) model->set_solve_end_clocks(-1, -1, fault_first, fault_last, 0);
  env.note(regime + ": resets kept out of slot-1 clocks " + num(fault_first + 1) + " to " + num(fault_last));

  std::vector<int64_t> points;
  for (int64_t c = 1; c <= fault_first; c++) points.push_back(c);
  points.push_back(fault_last + 1);
  points.push_back(fault_last + 200);

  int old_count = 0, new_count = 0, bad = 0;
  std::string first_bad;
  std::vector<std::pair<int64_t, WindowKind>> kinds;
  for (int64_t c : points) {
    const std::string where = regime + ", reset in slot 1 clock " + num(c);
    whole_job(r, after_load, where + ", job before");
    const Vector next = sweep_vector(++r.serial, n);
    pass_start(r, next, kFaultSlot);

    // reset placed to begin in clock c
    const int64_t aim = b.slot_start(1) + c;
    auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
    env.wait(assert_reset);
    env.check(assert_reset->perform + 1 == aim, where + ": reset began " + num(assert_reset->perform + 1 - aim) +
                                                    " clocks from its aim");
    env.run(20);
    WindowKind held = window_kind(read_words(env, HLD_SOLVE_WINDOW(0), 2 * n), r.window, next, n);
    auto release = env.post_write(HLD_CTRL, 0);
    env.wait(release);
    b.slot0 = release->perform + 1;
    env.run(100);
    WindowKind after = window_kind(read_words(env, HLD_SOLVE_WINDOW(0), 2 * n), r.window, next, n);

    // a reset after the fault keeps it, one before it abandons the conversion
    const bool ended = c > fault_last;
    const WindowKind want = ended ? kNew : kOld;
    if (ended) r.faults++;
    const uint32_t counted = env.rd(HLD_FAULT_COUNT(q));
    const uint32_t flag = env.rd(HLD_IRQ_RAW) & HLD_IRQ_JOB_FAULT(q);
    bool ok = held == want && after == want && counted == r.faults && (flag != 0) == ended;
    if (!ok && bad++ == 0)
      first_bad = where + ": window " + kind_name(held) + " in the reset and " + kind_name(after) + " after it, " +
                  kind_name(want) + " expected, FAULT_COUNT " + num(counted) + " for " + num(r.faults) + ", JOB_FAULT " +
                  num(flag != 0);
    if (flag) env.wr_ok(HLD_IRQ_STATUS, flag);
    r.faults = counted;
    if (after == kOld) old_count++;
    if (after == kNew) new_count++;
    kinds.push_back({c, after});
    if (after == kNew) r.window = next;
    if (after == kMixed || after == kNeither) r.window = model_solve_window(env);
  }
  env.note(regime + ": window after a reset at slot-1 clock:" + runs_text(kinds));
  env.check(bad == 0, regime + ": " + num(bad) + " of " + num(int64_t(points.size())) +
                          " resets left an unexpected window or count, first " + first_bad);
  env.check(old_count > 0 && new_count > 0, regime + ": the sweep never kept the old vector or never reached the new one");
}

void start_fault_reset(HldEnv& env, int q, int n) {
  if (!hld_bench_ready(env)) return;
  Bench b(env);
  b.num_basis = n;
  b.slot_len = hld_work_slot(2);
  b.period[q] = 3;
  b.phase[q] = 0;
  b.mode[q] = HLD_MODE_ADAPT;
  const Vector legal = legal_vector(0, n);
  check_stimulus(env, legal, n, b.basis, 0, -1, -1, "legal vector");
  check_stimulus(env, legal_vector(63, n), n, b.basis, 0, -1, -1, "legal vector 63");
  check_stimulus(env, sweep_vector(63, n), n, b.basis, 64, 0, 0, "overflowing vector 63");
  b.store[q] = legal;
  start(b);

  // Legal load with the full slot. The loads of the sweeps get a slot 1 of
  // a quarter more than this load takes, plus 1,000 clocks.
  b.run_to(1, 0);
  int64_t load_end = -1;
  while (env.now() < b.slot_start(2) - 200 && load_end < 0) {
    HldSampled job = hld_sample(env, HLD_JOB_STATUS(q));
    if (int(job.value & 0xF) == kHldOutCommitted) load_end = job.clock - b.slot_start(1);
  }
  if (!env.check(load_end >= 0, "legal vector: no committed outcome seen in slot 1")) return;
  const uint32_t load_slot = uint32_t((load_end + load_end / 4 + 1000 + 999) / 1000 * 1000);
  env.note("legal vector at " + num(n) + " basis functions: committed by slot-1 clock " + num(load_end) +
           ", later loads in a slot 1 of " + num(load_slot) + " clocks");
  b.run_to(2, 200);
  Expect x;
  x.outcome = kHldOutCommitted;
  x.consecutive = 0;
  x.window = legal;
  x.good = legal;
  check_outcome(b, q, x, "legal vector");

  ResetRun r{b, q, load_slot, legal, legal};
  reset_sweep(r, false);
  reset_sweep(r, true);

  // one more conversion read whole
  whole_job(r, true, "final load");
  const Vector last = sweep_vector(++r.serial, n);
  const Vector before = r.window;
  pass_start(r, last, kFaultSlot);
  watch_solve_slot(b, 1, &before, last, "final pass");
  b.run_to(2, 200);
  x.outcome = kHldOutConversion;
  x.consecutive = 1;
  x.faults = ++r.faults;
  x.window = last;
  x.good = r.good;
  check_outcome(b, q, x, "final pass");
  stop_traffic(env);
}

void test_start_fault_reset(HldEnv& env) { start_fault_reset(env, 3, 2); }
void test_start_fault_reset_32(HldEnv& env) { start_fault_reset(env, 3, 32); }

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_conversion_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_start_fault_small_0",  test_start_fault_small_0,  true, false, {1}, 900000},
      {"eng_start_fault_small_1",  test_start_fault_small_1,  true, false, {1}, 900000},
      {"eng_start_fault_small_2",  test_start_fault_small_2,  true, false, {1}, 900000},
      {"eng_start_fault_small_3",  test_start_fault_small_3,  true, false, {1}, 900000},
      {"eng_start_fault_keep",     test_start_fault_keep,     true, false, {1}, 700000},
      {"eng_start_fault_bin1",     test_start_fault_bin1,     true, false, {1}, 600000},
      {"eng_start_fault_last",     test_start_fault_last,     true, false, {1}, 600000},
      {"eng_start_fault_reset",    test_start_fault_reset,    true, false, {1}, 5000000},
      {"eng_start_fault_reset_32", test_start_fault_reset_32, true, false, {1}, 7000000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
