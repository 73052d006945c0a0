// ============================================================================
// hld_tb_load_end_tests.cpp : engine reset in the load-end clock
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_solve_watch.h"
#include "hld_tb_bench.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kWords = 2 * kHldEngMaxBasis;

// slot 0 and the slots after the solve slot are short, the solve slot long
const uint32_t kShortSlot = 64;
const uint32_t kSolveSlot = 6000;
const int64_t kSolveLengthClock = 10;
const int64_t kShortLengthClock = 20;

// resets swept this many clocks either side of the measured load end
const int64_t kMargin = 6;

std::string num(int64_t v) { return std::to_string(v); }

std::string path_name(int p) { return "path " + num(p); }

// ============================================================================
// Starting vectors
// ============================================================================
// Entry 0 of vector k is 40,000 + 1,000 k in its real part, and every other
// word is small, nonzero and of one path and one k only, so the two words of
// entry 0 already name the vector. With one basis function at power 0 the
// table is entry 0 itself, so k up to 91 converts.
using Words = std::vector<uint32_t>;

Words start_vector(int path, int k) {
  Words words(kWords);
  words[0] = uint32_t(40000 + 1000 * k);
  for (int w = 1; w < kWords; w++) {
    int32_t magnitude = 256 * w + 64 * path + k;
    words[size_t(w)] = uint32_t(w & 1 ? -magnitude : magnitude);
  }
  return words;
}

// ============================================================================
// Bench
// ============================================================================
struct Bench {
  HldEnv& env;
  int path;
  std::vector<Words> vectors;
  int64_t slot0 = 0;
  // vectors that the windows hold, as indices into vectors
  int good = -1;
  int solve = -1;

  Bench(HldEnv& e, int p) : env(e), path(p) {}
  int64_t solve_slot() const { return slot0 + kShortSlot; }
  int next() const { return int(vectors.size()); }
};

void write_store(Bench& b, const Words& words) {
  for (int w = 0; w < kWords; w++) b.env.wr_ok(HLD_COEF_STORE(b.path, 0) + 4u * uint32_t(w), words[size_t(w)] & 0xFFFFFFu);
}

// Engine reset released with the next vector in the store, slot 0 short
void release_with_next(Bench& b) {
  b.vectors.push_back(start_vector(b.path, b.next()));
  write_store(b, b.vectors.back());
  auto release = b.env.post_write(HLD_CTRL, 0);
  b.env.wait(release);
  b.slot0 = release->perform + 1;
}

void start_path(Bench& b) {
  HldEnv& env = b.env;
  env.mark_unhealthy(b.path);
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, kShortSlot);
  env.wr_ok(HLD_ENG_SETTLE, 0);
  env.wr_ok(HLD_ENG_OBS_OFFSET, 4);
  env.wr_ok(HLD_ENG_NUM_BASIS, 1);
  env.wr_ok(HLD_ENG_BASIS(0), 0);
  for (int p = 0; p < kPaths; p++)
    if (p != b.path) env.wr_ok(HLD_MODE(p), HLD_MODE_OFF);
  env.wr_ok(HLD_JOB_PERIOD(b.path), 1);
  env.wr_ok(HLD_JOB_PHASE(b.path), 0);
  env.wr_ok(HLD_MODE(b.path), HLD_MODE_ADAPT);
  release_with_next(b);
}

// ENG_SLOT_LEN written in clock 10 of slot 0 and clock 20 of the solve slot
void lengthen_solve_slot(Bench& b) {
  HldEnv& env = b.env;
  auto longer = env.post_write(HLD_ENG_SLOT_LEN, kSolveSlot, b.slot0 + kSolveLengthClock - 1, true);
  env.wait(longer);
  auto shorter = env.post_write(HLD_ENG_SLOT_LEN, kShortSlot, b.solve_slot() + kShortLengthClock - 1, true);
  env.wait(shorter);
  env.check(longer->perform == b.slot0 + kSolveLengthClock && shorter->perform == b.solve_slot() + kShortLengthClock,
            path_name(b.path) + ": ENG_SLOT_LEN written in clocks " + num(longer->perform - b.slot0) + " of slot 0 and " +
                num(shorter->perform - b.solve_slot()) + " of slot 1");
}

// ============================================================================
// Windows held in an engine reset
// ============================================================================
// Engine reset that begins in the given clock, its write performed in the clock before
int64_t reset_at(Bench& b, int64_t aim) {
  HldEnv& env = b.env;
  hld_run_until(env, aim - 10);
  auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
  env.wait(assert_reset);
  const int64_t first = assert_reset->perform + 1;
  env.check(first == aim, path_name(b.path) + ": engine reset began " + num(first - aim) + " clocks from its aim");
  return first;
}

struct Shown {
  int good = -1;
  int solve = -1;
  bool steady = true;
  std::string text;
};

int vector_of(const Bench& b, const Words& words) {
  for (size_t k = 0; k < b.vectors.size(); k++)
    if (std::equal(words.begin(), words.end(), b.vectors[k].begin())) return int(k);
  return -1;
}

std::string vector_name(int k) { return k < 0 ? "no single vector" : "V" + num(k); }

// Entry 0 of the solve window (the job's only basis function) and the whole
// last good window, read in two passes from clock 4 of the reset
Shown read_windows(Bench& b, int64_t reset_first) {
  HldEnv& env = b.env;
  std::vector<Words> passes;
  int64_t start = reset_first + 3;
  for (int pass = 0; pass < 2; pass++) {
    std::vector<HldAxiOpPtr> reads;
    for (int w = 0; w < 2; w++) reads.push_back(env.post_read(HLD_SOLVE_WINDOW(0) + 4u * uint32_t(w), start, true));
    for (int w = 0; w < kWords; w++) reads.push_back(env.post_read(HLD_GOOD_WINDOW(b.path, 0) + 4u * uint32_t(w)));
    start = 0;
    env.wait(reads.back(), 20000);
    Words words;
    for (const HldAxiOpPtr& op : reads)
      words.push_back(op->state == HldAxiOp::DONE && op->resp == HLD_RESP_OKAY ? op->rdata : ~0u);
    passes.push_back(words);
  }

  Shown s;
  const Words& last = passes.back();
  s.steady = passes.front() == last;
  s.solve = vector_of(b, Words(last.begin(), last.begin() + 2));
  s.good = vector_of(b, Words(last.begin() + 2, last.end()));
  s.text = "solve window " + (s.solve < 0 ? hld_hex(last[0]) + " " + hld_hex(last[1]) : vector_name(s.solve)) +
           ", last good window " + (s.good < 0 ? "word 0 " + hld_hex(last[2]) : vector_name(s.good));
  return s;
}

// ============================================================================
// Load end measured without a reset
// ============================================================================
// JOB_STATUS read back to back through the solve slot. The slot then ends,
// and a reset in slot 2 shows the vector in both windows. The release of
// slot 2 is dropped while the swap is armed, so JOB_STATUS is not read there.
HldSolveWatch whole_load(Bench& b) {
  HldEnv& env = b.env;
  const int k = b.next() - 1;
  lengthen_solve_slot(b);
  HldSolveWatch w;
  while (env.now() < b.solve_slot() + kSolveSlot - 200 && w.status_new < 0) {
    HldSampled job = hld_sample(env, HLD_JOB_STATUS(b.path));
    if (int(job.value & 0xF) == kHldOutCommitted) w.status_new = job.clock - b.solve_slot();
    else w.status_old = job.clock - b.solve_slot();
  }
  env.check(w.status_new >= 0, path_name(b.path) + ": no committed outcome of " + vector_name(k) + " in its solve slot");

  Shown s = read_windows(b, reset_at(b, b.solve_slot() + kSolveSlot + 30));
  env.check(s.steady && s.good == k && s.solve == k,
            path_name(b.path) + ": after the whole load of " + vector_name(k) + ", " + s.text);
  b.good = s.good;
  b.solve = s.solve;
  return w;
}

// ============================================================================
// Reset sweep over the load end
// ============================================================================
struct StepResult {
  int64_t clock;
  bool took_new;
  std::string text;
};

// joined into ranges of reset clocks with the same outcome
std::string sweep_text(const std::vector<StepResult>& steps) {
  std::string s;
  for (size_t i = 0; i < steps.size();) {
    size_t j = i;
    while (j + 1 < steps.size() && steps[j + 1].text == steps[i].text) j++;
    s += "\n      " + num(steps[i].clock) + (j > i ? "-" + num(steps[j].clock) : "") + ": " + steps[i].text;
    i = j + 1;
  }
  return s;
}

// Sections 3.1 and 5.7: a load still in flight in the first clock of the
// reset is abandoned and leaves both windows on the old vector, and a load
// that ended before it has moved both. The load ends in the clock in which
// JOB_STATUS takes the committed outcome, which the reset-free passes bound
// to first .. last, so a reset up to first keeps the old vector and one after
// last shows the new one.
void sweep(Bench& b, int64_t first, int64_t last) {
  HldEnv& env = b.env;
  const std::string tag = path_name(b.path) + ", reset in solve-slot clock ";
  std::vector<StepResult> steps;
  int bad = 0;
  for (int64_t clock = first - kMargin; clock <= last + kMargin; clock++) {
    const int k = b.next() - 1;
    const int old_good = b.good, old_solve = b.solve;
    lengthen_solve_slot(b);
    Shown s = read_windows(b, reset_at(b, b.solve_slot() + clock));

    const bool good_new = s.good == k, solve_new = s.solve == k;
    const bool whole = s.steady && (good_new || s.good == old_good) && (solve_new || s.solve == old_solve);
    std::string fault;
    if (!whole) fault = "a window read other than the old or the new vector whole";
    else if (s.good != s.solve) fault = "the windows show different vectors";
    else if (good_new && clock <= first) fault = "the new vector, before the earliest load end";
    else if (!good_new && clock > last) fault = "the old vector, after the latest load end";
    if (!fault.empty() && bad++ < 4)
      env.fail(tag + num(clock) + ": " + fault + ", " + s.text + " (old " + vector_name(old_good) + " and " +
               vector_name(old_solve) + ", new " + vector_name(k) + ")");

    steps.push_back({clock, good_new && solve_new, s.good == s.solve && s.good >= 0 ? (good_new ? "new" : "old") : s.text});
    if (s.good >= 0) b.good = s.good;
    if (s.solve >= 0) b.solve = s.solve;
    release_with_next(b);
  }
  env.note(path_name(b.path) + ": windows after a reset in solve-slot clock" + sweep_text(steps));
  env.check(bad == 0, path_name(b.path) + ": " + num(bad) + " of " + num(int64_t(steps.size())) + " resets failed");

  // one change across the sweep, the load end in the clock before it
  int changes = 0;
  int64_t load_end = -1;
  for (size_t i = 1; i < steps.size(); i++) {
    if (steps[i].took_new == steps[i - 1].took_new) continue;
    changes++;
    load_end = steps[i].clock - 1;
  }
  env.check(changes == 1 && steps.front().took_new == false,
            path_name(b.path) + ": the windows did not move to the new vector exactly once across the sweep");
  if (changes == 1)
    env.note(path_name(b.path) + ": a reset from solve-slot clock " + num(load_end) +
             " keeps the old vector and one from the clock after it the new, so the load ends in clock " + num(load_end));
}

// ============================================================================
// Test
// ============================================================================
// Each path in turn alone in ADAPT with period 1, one basis function and a
// 6,000-clock solve slot after a 64-clock slot 0. Two whole loads bound the
// load end, then every reset of the sweep writes the next vector and the
// path starts again with it. A final whole load shows that the path still
// loads after the sweep.
void test_load_end_windows(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  hld_drive_multitone(env, 1000);
  for (int p = 0; p < kPaths; p++) {
    Bench b(env, p);
    start_path(b);

    int64_t first = -1, last = -1;
    for (int pass = 0; pass < 2; pass++) {
      HldSolveWatch w = whole_load(b);
      env.note(path_name(p) + ": whole load of " + vector_name(b.good) + ", JOB_STATUS old in solve-slot clock " +
               num(w.status_old) + ", committed in clock " + num(w.status_new));
      if (!env.check(w.status_old >= 0 && w.status_new >= 0, path_name(p) + ": load end not bounded by JOB_STATUS"))
        return;
      first = pass ? std::min(first, hld_event_first(w)) : hld_event_first(w);
      last = std::max(last, w.status_new);
      release_with_next(b);
    }
    if (HldEngineRef* model = env.engine_ref()) model->set_solve_end_clocks(first, last, -1, -1, 0);
    env.note(path_name(p) + ": load end in solve-slot clocks " + num(first) + " to " + num(last));

    sweep(b, first, last);
    whole_load(b);
    env.wr_ok(HLD_MODE(p), HLD_MODE_OFF);
    env.wr_ok(HLD_CTRL, 0);
  }

  env.check_health_counts();
  for (int p = 0; p < kPaths; p++) env.tx[p].enabled = false;
  env.run(400);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_load_end_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_reset_load_end_windows", test_load_end_windows, true, false, {1}, 800000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
