// ============================================================================
// hld_tb_eng_tests.cpp : adaptation engine tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "hld_tb_engine_ref.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const double kFsIn = 368.64e6;
const int kRecordLen = 8192;
const uint32_t kRefreshLimit = 737280;

std::string num(int64_t v) { return std::to_string(v); }

std::string fixed(double v, int digits) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.*f", digits, v);
  return text;
}

std::string path_name(int p) { return "path " + num(p); }

// ============================================================================
// Engine set-up
// ============================================================================
// Slot that covers the work of a dispatch slot at n basis functions, plus
// 10 % and 2,000 clocks because the work figures are approximate.
// HLD_TB_ENG_SLOT replaces it, to find the slot the design needs.
uint32_t work_clocks(int n) {
  int passes = std::max(n + 1, (n * (n + 1) / 2 + n + 15) / 16);
  return 16000 + 4020 * uint32_t(passes);
}

uint32_t work_slot(int n) {
  const char* text = std::getenv("HLD_TB_ENG_SLOT");
  if (text) return uint32_t(std::strtoul(text, nullptr, 0));
  uint32_t work = work_clocks(n);
  return (work + work / 10 + 2000 + 999) / 1000 * 1000;
}

// obs_path_sel reaches its new position within this many clocks of a slot
const int64_t kSelectWindow = 8;

struct EngConfig {
  uint32_t slot_len = 0;
  int num_basis = 4;
  uint32_t obs_power_min = 0x100;
  uint32_t lambda = 0;
  uint32_t mu = 0x8000;
  uint32_t ceiling = 0xF600;
  uint32_t fault_limit = 4;
  uint32_t settle = 256;
  uint32_t mode[kPaths] = {0, 0, 0, 0};
  uint32_t period[kPaths] = {4, 4, 4, 4};
  uint32_t deadline[kPaths] = {4, 4, 4, 4};
  uint32_t phase[kPaths] = {0, 1, 2, 3};
  uint32_t gain_ref[kPaths] = {0, 0, 0, 0};
  bool gmp = true;
  double rms = 8000.0;
  double transient = 120.0;
};

struct Eng {
  HldEnv& env;
  EngConfig cfg;
  int64_t slot0 = 0;
  std::vector<HldIq> record;
  std::shared_ptr<double> level[kPaths];

  explicit Eng(HldEnv& e) : env(e) {
    for (auto& l : level) l = std::make_shared<double>(1.0);
  }
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * cfg.slot_len; }
  int slot_now() const { return int((env.now() - slot0) / int64_t(cfg.slot_len)); }
};

// term t: power p of basis j = 4t + p
uint32_t basis_word(int j) { return uint32_t(j / 4) | uint32_t(j % 4) << 3; }

uint32_t term_word(int t) {
  int sig = t & 3, env = t < 4 ? t & 3 : (t + 1) & 3;
  return uint32_t(sig) << 1 | uint32_t(env) << 3;
}

bool engine_ready(HldEnv& env) {
  bool ok = true;
  if (!env.engine_model()) ok = env.check(false, "the engine model is not built into this testbench");
  if (!env.obs.available()) ok = env.check(false, "the PA model is not built into this testbench") && ok;
  return ok;
}

void drive_record(Eng& e, int p) {
  auto record = std::make_shared<std::vector<HldIq>>(e.record);
  auto next = std::make_shared<size_t>(0);
  auto level = e.level[p];
  e.env.tx[p].source = [record, next, level]() {
    const HldIq& s = (*record)[(*next)++ % record->size()];
    auto scale = [&](int32_t v) { return int32_t(std::max(-32767.0, std::min(32767.0, std::round(v * *level)))); };
    return HldIq{scale(s.i), scale(s.q)};
  };
  e.env.tx[p].enabled = true;
  e.env.tx[p].gap = 0.0;
  e.env.dac[p].ready = 1.0;
  e.env.dac[p].stalled = false;
}

// configuration in the engine reset, slot 0 starts after its release
void start(Eng& e) {
  HldEnv& env = e.env;
  if (e.cfg.slot_len == 0) e.cfg.slot_len = work_slot(e.cfg.num_basis);
  const EngConfig& c = e.cfg;
  e.record = hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, c.rms);
  env.obs.setup(c.gmp, c.transient);
  for (int p = 0; p < kPaths; p++) drive_record(e, p);

  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, c.slot_len);
  env.wr_ok(HLD_ENG_SETTLE, c.settle);
  env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(c.num_basis));
  env.wr_ok(HLD_ENG_MU, c.mu);
  env.wr_ok(HLD_ENG_LAMBDA, c.lambda);
  env.wr_ok(HLD_ENG_FAULT_LIMIT, c.fault_limit);
  env.wr_ok(HLD_ENG_NMSE_CEILING, c.ceiling);
  env.wr_ok(HLD_ENG_OBS_POWER_MIN, c.obs_power_min);
  for (int j = 0; j < c.num_basis; j++)
    env.wr_ok(HLD_ENG_BASIS(j), basis_word(j));
  for (int t = 0; t < 8; t++) env.wr_ok(HLD_ENG_TERM_CFG(t), term_word(t));
  for (int p = 0; p < kPaths; p++) {
    env.wr_ok(HLD_JOB_PERIOD(p), c.period[p]);
    env.wr_ok(HLD_JOB_DEADLINE(p), c.deadline[p]);
    env.wr_ok(HLD_JOB_PHASE(p), c.phase[p]);
    env.wr_ok(HLD_GAIN_REF(p), c.gain_ref[p]);
    for (int j = 0; j < c.num_basis; j++) {
      env.wr_ok(HLD_COEF_STORE(p, j), j == 0 ? 65536 : 0);
      env.wr_ok(HLD_COEF_STORE(p, j) + 4, 0);
    }
    env.wr_ok(HLD_MODE(p), c.mode[p]);
  }
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  e.slot0 = release->perform + 1;
}

void run_to(Eng& e, int slot, int64_t offset) {
  int64_t target = e.slot_start(slot) + offset;
  if (target > e.env.now()) e.env.run(target - e.env.now());
}

// ----------------------------------------------------------------------------
// Job status of one path
// ----------------------------------------------------------------------------
struct JobView {
  int slot = 0;
  uint32_t status = 0;
  uint32_t complete = 0;
  uint32_t faults = 0;
  uint32_t misses = 0;
  uint32_t swap_index = 0;
  uint32_t capture_index = 0;
  int32_t nmse = 0;
  uint32_t path_status = 0;
  int outcome() const { return int(status & 0xF); }
  bool quarantined() const { return (status >> 4) & 1; }
  int consecutive() const { return int((status >> 8) & 0xFF); }
};

JobView view(Eng& e, int p) {
  HldEnv& env = e.env;
  JobView v;
  v.slot = e.slot_now();
  v.status = env.rd(HLD_JOB_STATUS(p));
  v.complete = env.rd(HLD_COMPLETE_COUNT(p));
  v.faults = env.rd(HLD_FAULT_COUNT(p));
  v.misses = env.rd(HLD_MISS_COUNT(p));
  v.swap_index = env.rd(HLD_SWAP_INDEX(p));
  v.capture_index = env.rd(HLD_CAPTURE_INDEX(p));
  v.nmse = int32_t(int16_t(env.rd(HLD_LAST_NMSE(p)) & 0xFFFF));
  v.path_status = env.rd(HLD_PATH_STATUS(p));
  return v;
}

using Trace = std::vector<std::array<JobView, kPaths>>;

// one view of every path in the middle of each slot
void trace_slots(Eng& e, int first, int last, Trace* trace, uint32_t paths = 0xF) {
  for (int slot = first; slot <= last; slot++) {
    run_to(e, slot, e.cfg.slot_len / 2);
    std::array<JobView, kPaths> row;
    for (int p = 0; p < kPaths; p++)
      if ((paths >> p) & 1) row[size_t(p)] = view(e, p);
    trace->push_back(row);
  }
}

// outcomes of the jobs that ended between consecutive views
std::vector<int> outcomes(const Trace& trace, int p) {
  std::vector<int> list;
  for (size_t k = 1; k < trace.size(); k++) {
    const JobView &a = trace[k - 1][size_t(p)], &b = trace[k][size_t(p)];
    bool ended = b.complete != a.complete || b.faults != a.faults || b.status != a.status || b.misses != a.misses ||
                 b.capture_index != a.capture_index;
    if (ended) list.push_back(b.outcome());
  }
  return list;
}

std::string list_text(const std::vector<int>& v) {
  std::string s;
  for (int x : v) s += (s.empty() ? "" : ",") + num(x);
  return "[" + s + "]";
}

int count_of(const std::vector<int>& v, int x) { return int(std::count(v.begin(), v.end(), x)); }

// swap instants of a path from SWAP_INDEX, in order
std::vector<uint32_t> swaps(const Trace& trace, int p) {
  std::vector<uint32_t> list;
  for (size_t k = 0; k < trace.size(); k++) {
    uint32_t s = trace[k][size_t(p)].swap_index;
    bool swapped = k == 0 ? (trace[k][size_t(p)].path_status & HLD_PATH_STATUS_DPD_VALID) != 0
                          : s != trace[k - 1][size_t(p)].swap_index;
    if (swapped) list.push_back(s);
  }
  return list;
}

// obs_path_sel changes only in the first clocks of a slot
void check_switch_times(Eng& e) {
  int bad = 0;
  std::string offsets;
  for (auto& sw : e.env.obs.switches) {
    if (sw.first < e.slot0) continue;
    int64_t offset = (sw.first - e.slot0) % int64_t(e.cfg.slot_len);
    if (offset < kSelectWindow) continue;
    bad++;
    if (bad <= 4) offsets += " " + num(offset);
  }
  e.env.check(bad == 0, num(bad) + " changes of obs_path_sel " + num(kSelectWindow) + " or more clocks into a slot, at" + offsets +
                            " clocks");
  uint32_t slot = e.env.rd(HLD_ENG_SLOT_INDEX);
  int now = e.slot_now();
  e.env.check(int(slot) == now || int(slot) == now - 1, "ENG_SLOT_INDEX reads " + num(slot) + ", slot " + num(now) + " expected");
}

// longest capture and solve busy stretches seen in ENG_STATUS over some slots
void busy_profile(Eng& e, int slots) {
  int64_t end = e.env.now() + int64_t(slots) * e.cfg.slot_len;
  int64_t capture_from = -1, solve_from = -1, capture_max = 0, solve_max = 0;
  while (e.env.now() < end) {
    int64_t t = e.env.now();
    uint32_t status = e.env.rd(HLD_ENG_STATUS);
    bool capture = (status >> 2) & 1, solve = (status >> 5) & 1;
    if (capture && capture_from < 0) capture_from = t;
    if (!capture && capture_from >= 0) capture_max = std::max(capture_max, t - capture_from), capture_from = -1;
    if (solve && solve_from < 0) solve_from = t;
    if (!solve && solve_from >= 0) solve_max = std::max(solve_max, t - solve_from), solve_from = -1;
    e.env.run(40);
  }
  e.env.note("ENG_STATUS busy: capture up to " + num(capture_max) + " clocks, solve up to " + num(solve_max) +
             " clocks, slot " + num(e.cfg.slot_len));
}

// ENG_STATUS polled through one slot, with the mid-slot view of every path
std::string busy_slot(Eng& e, int slot, Trace* trace) {
  HldEnv& env = e.env;
  int64_t first = -1, last = -1;
  int64_t solve_first = -1, solve_last = -1;
  uint32_t capture_path = 0, solve_path = 0;
  bool viewed = false;
  run_to(e, slot, 0);
  while (env.now() < e.slot_start(slot + 1) - 100) {
    if (!viewed && env.now() >= e.slot_start(slot) + e.cfg.slot_len / 2) {
      std::array<JobView, kPaths> row;
      for (int p = 0; p < kPaths; p++) row[size_t(p)] = view(e, p);
      trace->push_back(row);
      viewed = true;
    }
    int64_t offset = env.now() - e.slot_start(slot);
    uint32_t status = env.rd(HLD_ENG_STATUS);
    if ((status >> 2) & 1) {
      if (first < 0) first = offset;
      last = offset;
      capture_path = status & 3;
    }
    if ((status >> 5) & 1) {
      if (solve_first < 0) solve_first = offset;
      solve_last = offset;
      solve_path = (status >> 3) & 3;
    }
    env.run(200);
  }
  std::string line = "slot " + num(slot) + ":";
  line += first < 0 ? " no capture" : " capture path " + num(capture_path) + " " + num(first) + "-" + num(last);
  line += solve_first < 0 ? ", no solve" : ", solve path " + num(solve_path) + " " + num(solve_first) + "-" + num(solve_last);
  return line + " clocks";
}

void stop_traffic(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
  }
  env.run(400);
}

// ============================================================================
// Targets
// ============================================================================
void test_eng_refresh(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.slot_len = 180000;
  e.cfg.num_basis = 32;
  // The delayed high powers are nearly collinear, so a pivot of the Cholesky
  // can fall to its rounding level. A ridge of 2^-10 of the unit diagonal keeps
  // every pivot 2^20 LSB clear of it. Centred on the applied vector, it damps
  // the change between refreshes and does not shrink the coefficients.
  e.cfg.lambda = 64;
  for (int p = 0; p < kPaths; p++) e.cfg.mode[p] = HLD_MODE_ADAPT;
  start(e);

  Trace trace;
  trace_slots(e, 0, 5, &trace);
  busy_profile(e, 2);
  trace_slots(e, 8, 15, &trace);
  for (int p = 0; p < kPaths; p++) {
    auto list = swaps(trace, p);
    uint32_t worst = 0;
    for (size_t k = 1; k < list.size(); k++) worst = std::max(worst, list[k] - list[k - 1]);
    env.check(list.size() >= 3, path_name(p) + ": " + num(int64_t(list.size())) + " swaps in 16 slots, at least 3 expected");
    env.check(worst <= kRefreshLimit, path_name(p) + ": refresh interval " + num(worst) + " clocks, limit " + num(kRefreshLimit));
    const JobView& last = trace.back()[size_t(p)];
    env.check(last.misses == 0 && last.faults == 0, path_name(p) + ": " + num(last.misses) + " misses, " + num(last.faults) + " faults");
    env.note(path_name(p) + ": " + num(int64_t(list.size())) + " swaps, longest interval " + fixed(worst / 368640.0, 3) +
             " ms (limit 2.000), outcomes " + list_text(outcomes(trace, p)));
  }
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Solver against numpy.linalg.lstsq
// ============================================================================
void test_eng_lstsq(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.num_basis = 8;
  e.cfg.lambda = uint32_t(env.seed == 1 ? 0 : 200);
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  e.cfg.period[0] = 3;
  e.cfg.deadline[0] = 3;
  start(e);

  run_to(e, 1, 0);
  busy_profile(e, 3);

  // first solved candidate: the job after the starting vector
  Trace trace;
  bool solved = false;
  for (int slot = 1; slot < 14 && !solved; slot++) {
    trace_slots(e, slot, slot, &trace, 1);
    solved = trace.back()[0].complete >= 2;
  }
  if (!env.check(solved, "no candidate solved on path 0 in 14 slots")) return;
  uint32_t status = env.rd(HLD_ENG_STATUS);
  env.check(((status >> 6) & 3) == 0, "ENG_STATUS last solve path " + num((status >> 6) & 3));

  const int n = e.cfg.num_basis, entries = n * (n + 1) / 2 + n;
  std::string dir = hld_build_dir() + "/eng";
  std::string file = dir + "/lstsq_seed" + num(int64_t(env.seed)) + ".txt";
  if (!env.check(std::system(("mkdir -p " + dir).c_str()) == 0, "cannot create " + dir)) return;
  FILE* f = std::fopen(file.c_str(), "w");
  if (!env.check(f != nullptr, "cannot write " + file)) return;
  std::fprintf(f, "count %d\nlambda %u\n", n, e.cfg.lambda);
  for (int k = 0; k < entries; k++) {
    uint32_t re = env.rd(HLD_NE_WINDOW(k)), im = env.rd(HLD_NE_WINDOW(k) + 4), ex = env.rd(HLD_NE_WINDOW(k) + 8);
    std::fprintf(f, "entry %d %d %d %u\n", k, int32_t(re), int32_t(im), ex);
  }
  for (int j = 0; j < n; j++) {
    uint32_t re = env.rd(HLD_SOLVE_WINDOW(j)), im = env.rd(HLD_SOLVE_WINDOW(j) + 4);
    std::fprintf(f, "cn %d %d %d\n", j, int32_t(re << 8) >> 8, int32_t(im << 8) >> 8);
  }
  // the set applied during the capture is the starting vector
  std::fprintf(f, "centre 0 65536 0\n");
  std::fclose(f);

  std::string log = file + ".log";
  int rc = std::system(("python3 dv/scripts/check_lstsq.py " + file + " > " + log + " 2>&1").c_str());
  FILE* r = std::fopen(log.c_str(), "r");
  char line[1024];
  while (r && std::fgets(line, sizeof(line), r)) {
    std::string text(line);
    while (!text.empty() && text.back() == '\n') text.pop_back();
    env.note(text);
  }
  if (r) std::fclose(r);
  env.check(rc == 0, "check_lstsq.py exit status " + num(rc) + ", see " + log);
  stop_traffic(env);
}

// ============================================================================
// Isolation of a faulted path
// ============================================================================
struct RunRecord {
  uint32_t slot_len = 0;
  std::vector<HldDacRecord> beats[kPaths];
  std::vector<uint32_t> swap_list[kPaths];
  std::vector<uint32_t> captures[kPaths];
  std::vector<int> outcome_list[kPaths];
  uint32_t misses[kPaths] = {};
};

// faulted: path 2 loses its feedback, then saturates, then its PA changes
void isolation_run(HldEnv& env, bool faulted, uint32_t late_period, RunRecord* out) {
  Eng e(env);
  e.cfg.num_basis = 4;
  for (int p = 0; p < kPaths; p++) e.cfg.mode[p] = HLD_MODE_ADAPT;
  start(e);
  Eng* ep = &e;
  if (faulted) {
    env.obs.on_clock = [ep, &env](int64_t clock, uint32_t, int64_t) {
      int slot = int((clock - ep->slot0) / int64_t(ep->cfg.slot_len));
      env.obs.vanish[2] = slot >= 6 && slot < 8;
      env.obs.overdrive[2] = slot >= 10 && slot < 12 ? 5.0 : 1.0;
      if (slot == 13 && (clock - ep->slot0) % int64_t(ep->cfg.slot_len) == 0) env.obs.set_pa(2, true, 0.7, 1.0);
    };
  }
  if (late_period) {
    // path 1 waits for a distant boundary after its first candidate
    run_to(e, 5, 100);
    env.wr_ok(HLD_BOUNDARY_PERIOD(1), late_period);
  }
  Trace trace;
  trace_slots(e, 1, 15, &trace);
  env.obs.on_clock = nullptr;
  out->slot_len = e.cfg.slot_len;
  for (int p = 0; p < kPaths; p++) {
    out->swap_list[p] = swaps(trace, p);
    for (auto& row : trace) out->captures[p].push_back(row[size_t(p)].capture_index);
    out->outcome_list[p] = outcomes(trace, p);
    out->misses[p] = trace.back()[size_t(p)].misses;
  }
  check_switch_times(e);
  stop_traffic(env);
  for (int p = 0; p < kPaths; p++) out->beats[p] = env.dac[p].beats;
}

void compare_runs(HldEnv& env, const RunRecord& a, const RunRecord& b, int odd_path, uint32_t slot_len) {
  for (int p = 0; p < kPaths; p++) {
    if (p == odd_path) continue;
    size_t n = std::min(a.beats[p].size(), b.beats[p].size()), differ = 0;
    for (size_t k = 0; k < n; k++) {
      const HldDacRecord &x = a.beats[p][k], &y = b.beats[p][k];
      if (x.s0.i != y.s0.i || x.s0.q != y.s0.q || x.s1.i != y.s1.i || x.s1.q != y.s1.q) differ++;
    }
    env.check(differ == 0 && a.beats[p].size() == b.beats[p].size(),
              path_name(p) + ": " + num(int64_t(differ)) + " DAC beats differ from the run without the faulted path");
    env.check(a.misses[p] == 0 && b.misses[p] == 0, path_name(p) + ": healthy path missed a deadline");
    size_t m = std::min(a.swap_list[p].size(), b.swap_list[p].size());
    env.check(a.swap_list[p].size() == b.swap_list[p].size(), path_name(p) + ": swap count changed by the faulted path");
    for (size_t k = 0; k < m; k++) {
      int64_t delay = int64_t(int32_t(a.swap_list[p][k] - b.swap_list[p][k]));
      env.check(delay >= 0 && delay <= int64_t(slot_len), path_name(p) + ": swap " + num(int64_t(k)) + " moved by " +
                                                             num(delay) + " clocks, at most one slot allowed");
    }
    env.check(a.captures[p] == b.captures[p], path_name(p) + ": capture instants changed by the faulted path");
  }
}

void test_eng_isolation(HldEnv& env) {
  if (!engine_ready(env)) return;
  RunRecord faulted, clean;
  isolation_run(env, true, 0, &faulted);
  HldEnv twin(env.seed, true, false);
  twin.watchdog = env.watchdog;
  try {
    isolation_run(twin, false, 0, &clean);
  } catch (const HldWatchdog&) {
    twin.fail("cycle watchdog expired in the run without faults");
  }
  for (auto& f : twin.failures()) env.fail("run without faults: " + f);
  compare_runs(env, faulted, clean, 2, faulted.slot_len);
  auto& list = faulted.outcome_list[2];
  env.check(count_of(list, 4) >= 1, "path 2: no feedback-loss outcome in " + list_text(list));
  env.check(count_of(list, 5) >= 1, "path 2: no saturation outcome in " + list_text(list));
  for (int p = 0; p < kPaths; p++)
    env.note(path_name(p) + ": faulted run outcomes " + list_text(faulted.outcome_list[p]) + ", clean run " +
             list_text(clean.outcome_list[p]));
}

// ============================================================================
// Late swap of one path (DR-13)
// ============================================================================
void test_eng_late_swap(HldEnv& env) {
  if (!engine_ready(env)) return;
  RunRecord late, prompt;
  isolation_run(env, false, 200000, &late);
  HldEnv twin(env.seed, true, false);
  twin.watchdog = env.watchdog;
  try {
    isolation_run(twin, false, 0, &prompt);
  } catch (const HldWatchdog&) {
    twin.fail("cycle watchdog expired in the run with a prompt swap");
  }
  for (auto& f : twin.failures()) env.fail("run with a prompt swap: " + f);
  compare_runs(env, late, prompt, 1, late.slot_len);
  auto& list = late.outcome_list[1];
  env.check(late.misses[1] >= 1, "path 1: the late completion counted no miss");
  env.check(count_of(list, 11) >= 1, "path 1: no dropped release while the late swap waited, outcomes " + list_text(list));
  env.note("path 1 outcomes with the late swap " + list_text(list) + ", misses " + num(late.misses[1]));
}

// ============================================================================
// Observation corner cases
// ============================================================================
// jobs of paths 0 and 1 alternate so the switch moves before every capture
void test_eng_settle(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.mode[0] = e.cfg.mode[1] = HLD_MODE_ADAPT;
  e.cfg.phase[1] = 2;
  e.cfg.transient = 200.0;
  env.obs.valid = 0.97;
  start(e);

  // valid gaps are harmless outside the windows, so they stop before each capture
  Eng* ep = &e;
  env.obs.on_clock = [ep, &env](int64_t clock, uint32_t, int64_t) {
    int64_t in_slot = (clock - ep->slot0) % int64_t(ep->cfg.slot_len);
    env.obs.valid = in_slot < 300 ? 0.97 : 1.0;
  };
  Trace trace;
  trace_slots(e, 1, 12, &trace, 3);
  auto good0 = outcomes(trace, 0), good1 = outcomes(trace, 1);
  env.check(count_of(good0, 1) >= 2 && count_of(good1, 1) >= 2,
            "transient inside ENG_SETTLE: outcomes " + list_text(good0) + " " + list_text(good1));
  int32_t nmse_settled = trace.back()[0].nmse;

  // the transient now outlasts the settle count and reaches the window
  env.obs.on_clock = nullptr;
  env.obs.valid = 1.0;
  env.obs.setup(false, 20000.0);
  env.wr_ok(HLD_ENG_SETTLE, 16);
  Trace late;
  trace_slots(e, 13, 20, &late, 3);
  auto bad0 = outcomes(late, 0);
  int32_t nmse_unsettled = late.back()[0].nmse;
  bool worse = nmse_unsettled > nmse_settled + 3 * 256 || count_of(bad0, 1) < int(bad0.size());
  env.check(worse, "a transient inside the window changed nothing: NMSE " + num(nmse_settled) + " -> " + num(nmse_unsettled) +
                       ", outcomes " + list_text(bad0));
  env.note("settled NMSE " + fixed(nmse_settled / 256.0, 2) + " dB, transient in the window " +
           fixed(nmse_unsettled / 256.0, 2) + " dB, outcomes " + list_text(bad0));
  check_switch_times(e);
  stop_traffic(env);
}

// faults in the middle of a capture window of path 0
void test_eng_feedback_faults(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.fault_limit = 16;
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  e.cfg.period[0] = 3;
  e.cfg.deadline[0] = 3;
  start(e);

  // slot 9 vanish, 12 saturation, 15 valid gaps, 18 correlation floor
  Eng* ep = &e;
  env.obs.on_clock = [ep, &env](int64_t clock, uint32_t, int64_t) {
    int64_t since = clock - ep->slot0;
    int slot = int(since / int64_t(ep->cfg.slot_len));
    int64_t in_slot = since % int64_t(ep->cfg.slot_len);
    bool mid = in_slot >= 1300 && in_slot < 1700;
    env.obs.vanish[0] = slot == 9 && mid;
    env.obs.overdrive[0] = slot == 12 && mid ? 4.0 : 1.0;
    env.obs.valid = slot == 15 && mid ? 0.995 : 1.0;
  };
  Trace trace;
  trace_slots(e, 1, 17, &trace, 1);
  env.wr_ok(HLD_ENG_CORR_MIN, 0xFFFF);
  trace_slots(e, 18, 19, &trace, 1);
  env.wr_ok(HLD_ENG_CORR_MIN, 0x4000);
  trace_slots(e, 20, 22, &trace, 1);
  env.obs.on_clock = nullptr;

  auto at = [&](int slot) { return trace[size_t(slot - 1)][0].outcome(); };
  env.check(at(10) == 4, "feedback vanishing in mid-capture: outcome " + num(at(10)) + ", expected 4");
  env.check(at(13) == 5, "feedback saturating in mid-capture: outcome " + num(at(13)) + ", expected 5");
  env.check(at(16) == 4, "a missing observed beat in the window: outcome " + num(at(16)) + ", expected 4");
  env.check(at(19) == 6, "correlation below ENG_CORR_MIN: outcome " + num(at(19)) + ", expected 6");
  env.check(at(22) == 1, "job after the faults: outcome " + num(at(22)) + ", expected 1");
  env.check(trace.back()[0].faults >= 4, "FAULT_COUNT " + num(trace.back()[0].faults) + " after four faults");
  env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_JOB_FAULT(0)) != 0, "JOB_FAULT(0) not raised");
  env.note("outcomes " + list_text(outcomes(trace, 0)));
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Software swap meeting a capture start (MONITOR)
// ============================================================================
struct IndexClock {
  uint32_t value;
  int64_t clock;
};

void load_identity(HldEnv& env, int p) {
  env.wr_ok(HLD_DPD_TERM_CFG(p, 0), HLD_TERM_CFG(1, 0, 0));
  for (int i = 0; i < 64; i++) {
    env.wr_ok(HLD_DPD_LUT_STAGE(p), 65536);
    env.wr_ok(HLD_DPD_LUT(p, 0, i), 0);
  }
}

void test_eng_swap_capture(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.mode[0] = HLD_MODE_MONITOR;
  e.cfg.period[0] = 3;
  e.cfg.deadline[0] = 3;
  start(e);

  auto op = env.post_read(HLD_SAMPLE_INDEX(0));
  env.wait(op);
  IndexClock base{op->rdata, op->ar_hs + 1};

  // the switch stays on path 0, so the first capture of slot 3 gives the aim
  run_to(e, 4, 1000);
  uint32_t first = env.rd(HLD_CAPTURE_INDEX(0));
  int64_t aim = (base.clock + int64_t(int32_t(first + 103 - base.value)) - e.slot0) % int64_t(e.cfg.slot_len);
  env.check(aim >= int64_t(e.cfg.settle) && aim < int64_t(e.cfg.settle) + kSelectWindow,
            "first capture starts " + num(aim) + " clocks into its slot, ENG_SETTLE plus up to " + num(kSelectWindow - 1) +
                " expected");
  int same = 0, before = 0, after = 0;
  for (int job = 0; job < 6; job++) {
    int slot = 6 + 3 * job;
    run_to(e, slot - 1, 2000);
    load_identity(env, 0);
    int64_t when = e.slot_start(slot) + aim + (job - 3);
    auto w = env.post_write(HLD_SWAP_REQ(0), 1, when - 1, true);
    env.wait(w, 40000);
    env.check(w->resp == HLD_RESP_OKAY, "SWAP_REQ in MONITOR refused");
    run_to(e, slot + 1, 1000);
    uint32_t capture = env.rd(HLD_CAPTURE_INDEX(0)), swap_at = env.rd(HLD_SWAP_INDEX(0));
    int64_t capture_clock = base.clock + int64_t(int32_t(capture + 103 - base.value));
    int64_t offset = w->perform - capture_clock;
    if (offset >= -1 && offset <= 1) {
      same++;
      env.cover("SWAP_REQ in the clock of a capture start");
    }
    bool clear_before = int32_t(capture - swap_at) > 0;
    bool held_after = int32_t(swap_at - capture) >= 2048;
    (clear_before ? before : after)++;
    env.check(clear_before || held_after, "job " + num(job) + ": swap beat " + num(swap_at) + " inside the capture window from " +
                                              num(capture));
  }
  env.check(same > 0, "no SWAP_REQ met a capture start within one clock");
  env.note("swaps before the capture " + num(before) + ", held to its end " + num(after) + ", near the start " + num(same));
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Deadline misses, drops and overruns
// ============================================================================
void test_eng_miss_overrun(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.mode[0] = e.cfg.mode[1] = HLD_MODE_ADAPT;
  e.cfg.deadline[0] = 1;
  e.cfg.period[1] = 1;
  e.cfg.phase[1] = 0;
  start(e);

  Trace trace;
  trace_slots(e, 1, 10, &trace, 3);
  const JobView &p0 = trace.back()[0], &p1 = trace.back()[1];
  env.check(p0.misses >= 2 && p0.complete == 0, "path 0 with a negative slack: misses " + num(p0.misses) + ", completions " +
                                                    num(p0.complete));
  env.check(p0.outcome() == 11, "path 0 outcome " + num(p0.outcome()) + ", expected 11 (dropped)");
  env.check(int8_t(env.rd(HLD_MIN_SLACK(0)) & 0xFF) == -1, "MIN_SLACK of path 0 not -1");
  env.check(p1.misses >= 2 && count_of(outcomes(trace, 1), 11) >= 1, "path 1 released every slot: misses " +
                                                                          num(p1.misses) + ", outcomes " + list_text(outcomes(trace, 1)));
  uint32_t raw = env.rd(HLD_IRQ_RAW);
  env.check((raw & HLD_IRQ_DEADLINE_MISS(0)) && (raw & HLD_IRQ_DEADLINE_MISS(1)), "DEADLINE_MISS flags " + hld_hex(raw));
  env.note("path 0 misses " + num(p0.misses) + ", path 1 misses " + num(p1.misses) + " outcomes " + list_text(outcomes(trace, 1)));

  // slots too short for a capture
  env.wr_ok(HLD_MODE(0), HLD_MODE_OFF);
  env.wr_ok(HLD_MODE(1), HLD_MODE_OFF);
  env.wr_ok(HLD_MODE(3), HLD_MODE_MONITOR);
  env.wr_ok(HLD_JOB_DEADLINE(3), 4);
  run_to(e, 14, 0);
  env.wr_ok(HLD_ENG_SLOT_LEN, 2000);
  run_to(e, 15, 40000);
  uint32_t faults = env.rd(HLD_FAULT_COUNT(3)), status = env.rd(HLD_JOB_STATUS(3));
  env.check((status & 0xF) == 9 && faults >= 1, "short slot: path 3 outcome " + num(status & 0xF) + ", faults " + num(faults) +
                                                    ", expected overruns");
  env.note("short slot: path 3 faults " + num(faults) + ", outcome " + num(status & 0xF));
  stop_traffic(env);
}

// ============================================================================
// Divergence, rollback and quarantine
// ============================================================================
void test_eng_rollback_quarantine(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  e.cfg.period[0] = 3;
  e.cfg.deadline[0] = 3;
  e.cfg.fault_limit = 3;
  e.cfg.ceiling = 0x8000;
  start(e);

  // every candidate is above the ceiling
  Trace trace;
  trace_slots(e, 1, 13, &trace, 1);
  auto list = outcomes(trace, 0);
  env.check(count_of(list, 2) >= 2, "no rollback with the ceiling at -128 dB, outcomes " + list_text(list));
  env.check(!trace.back()[0].quarantined(), "rollbacks alternating with reference captures quarantined the path");

  // feedback lost for good: quarantine
  env.wr_ok(HLD_ENG_NMSE_CEILING, 0xF600);
  env.obs.vanish[0] = true;
  Trace lost;
  trace_slots(e, 14, 26, &lost, 1);
  const JobView& q = lost.back()[0];
  env.check(q.quarantined() && q.consecutive() == 3, "no quarantine after three faults, JOB_STATUS " + hld_hex(q.status));
  env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_QUARANTINE(0)) != 0, "QUARANTINE(0) not raised");
  int quiet = 0;
  for (size_t k = 1; k < lost.size(); k++)
    if (lost[k - 1][0].quarantined() && lost[k][0].faults == lost[k - 1][0].faults && lost[k][0].complete == lost[k - 1][0].complete)
      quiet++;
  env.check(quiet >= 4, "a quarantined path kept running jobs");

  // clearing restores the jobs
  env.obs.vanish[0] = false;
  env.wr_ok(HLD_QUARANTINE_CLEAR(0), 1);
  Trace back;
  trace_slots(e, 27, 32, &back, 1);
  env.check(!back.back()[0].quarantined(), "QUARANTINE_CLEAR did not clear");
  env.check(back.back()[0].complete > back.front()[0].complete, "no job completed after QUARANTINE_CLEAR");
  env.note("ceiling outcomes " + list_text(list) + ", loss " + list_text(outcomes(lost, 0)) + ", cleared " +
           list_text(outcomes(back, 0)));
  stop_traffic(env);
}

// ============================================================================
// Design-review cases
// ============================================================================
Eng* single_path(Eng& e, double rms, uint32_t limit = 4) {
  e.cfg.num_basis = 4;
  e.cfg.rms = rms;
  e.cfg.obs_power_min = 0x20;
  e.cfg.fault_limit = limit;
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  e.cfg.period[0] = 3;
  e.cfg.deadline[0] = 3;
  start(e);
  return &e;
}

// DR-1
void test_eng_load_step(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 7000.0);
  Trace trace;
  trace_slots(e, 1, 10, &trace, 1);
  *e.level[0] = std::pow(10.0, 4.0 / 20.0);
  Trace step;
  trace_slots(e, 11, 22, &step, 1);
  auto list = outcomes(step, 0);
  env.check(!step.back()[0].quarantined(), "quarantined after a 4 dB load step, outcomes " + list_text(list));
  env.check(count_of(list, 1) >= 2, "fewer than two commits after the load step, outcomes " + list_text(list));
  env.check(step.back()[0].consecutive() < 2, "consecutive faults " + num(step.back()[0].consecutive()) + " at the end");
  env.note("before " + list_text(outcomes(trace, 0)) + ", after the step " + list_text(list));
  stop_traffic(env);
}

// DR-2
void test_eng_low_bins(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 3000.0);
  Trace trace;
  trace_slots(e, 1, 16, &trace, 1);
  auto list = outcomes(trace, 0);
  uint32_t status = env.rd(HLD_ENG_STATUS), top = (status >> 8) & 0x3F;
  env.check(top > 0 && top < 42, "highest bin " + num(top) + ", the case needs captures below bin 42");
  env.check(count_of(list, 8) == 0, "conversion faults with low captures, outcomes " + list_text(list));
  env.check(count_of(list, 1) >= 3, "fewer than three commits with low captures, outcomes " + list_text(list));
  env.note("highest bin " + num(top) + ", outcomes " + list_text(list));
  stop_traffic(env);
}

// DR-11
void test_eng_low_then_full(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 1800.0);
  Trace trace;
  trace_slots(e, 1, 10, &trace, 1);
  *e.level[0] = 4.5;
  Trace full;
  trace_slots(e, 11, 22, &full, 1);
  auto list = outcomes(full, 0);
  env.check(count_of(list, 8) == 0 && !full.back()[0].quarantined(), "lock-out after low traffic, outcomes " + list_text(list));
  env.check(count_of(list, 1) >= 2, "fewer than two commits at full traffic, outcomes " + list_text(list));
  env.note("low " + list_text(outcomes(trace, 0)) + ", full " + list_text(list));
  stop_traffic(env);
}

// DR-9: linear gain of the PA output over many refreshes with GAIN_REF fixed
void test_eng_gain_creep(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gain_ref[0] = uint32_t(std::lround(32768.0 / 0.85));
  single_path(e, 8000.0);
  std::vector<double> gains;
  for (int k = 0; k < 7; k++) {
    int slot = 5 + 3 * k;
    run_to(e, slot, 3000);
    env.obs.taps[0].clear();
    env.obs.pa_out[0].clear();
    env.obs.recording[0] = true;
    env.run(4096);
    env.obs.recording[0] = false;
    // gain of the output over the input at the best lag
    auto& u = env.obs.taps[0];
    auto& y = env.obs.pa_out[0];
    double best = 0.0;
    for (size_t lag = 0; lag < 96; lag++) {
      HldCx c(0, 0);
      double pu = 0.0;
      for (size_t n = lag; n < std::min(u.size(), y.size()); n++) {
        c += y[n] * std::conj(u[n - lag]);
        pu += std::norm(u[n - lag]);
      }
      if (pu > 0.0) best = std::max(best, std::abs(c) / pu);
    }
    gains.push_back(20.0 * std::log10(best));
  }
  double low = *std::min_element(gains.begin() + 2, gains.end()), high = *std::max_element(gains.begin() + 2, gains.end());
  env.check(high - low <= 0.5, "linear gain moved " + fixed(high - low, 2) + " dB over the refreshes, limit 0.5");
  env.check(env.rd(HLD_GAIN_REF(0)) == e.cfg.gain_ref[0], "GAIN_REF changed");
  std::string text;
  for (double g : gains) text += " " + fixed(g, 2);
  env.note("PA gain per refresh (dB):" + text);
  stop_traffic(env);
}

// DR-10: the feedback saturates while a candidate is applied
void test_eng_bad_candidate(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 8000.0, 3);
  Trace trace;
  trace_slots(e, 1, 9, &trace, 1);
  uint32_t bank_good = trace.back()[0].path_status & HLD_PATH_STATUS_DPD_BANK;
  env.check(trace.back()[0].complete >= 2, "no candidate applied before the fault");

  env.obs.overdrive[0] = 6.0;
  Trace bad;
  trace_slots(e, 10, 21, &bad, 1);
  auto list = outcomes(bad, 0);
  env.check(count_of(list, 5) >= 1, "no saturation outcome, outcomes " + list_text(list));
  env.check(bad.back()[0].quarantined(), "not quarantined after repeated saturation");
  uint32_t status = env.rd(HLD_PATH_STATUS(0));
  env.check((status & HLD_PATH_STATUS_SWAP_ARMED) == 0, "swap still armed in quarantine");
  env.note("candidate bank " + num(bank_good >> 1) + ", bank in quarantine " + num((status >> 1) & 1) + ", outcomes " +
           list_text(list));
  stop_traffic(env);
}

// DR-14: a healthy path that transmits zeros
void test_eng_no_signal(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 8000.0, 3);
  *e.level[0] = 0.0;
  Trace trace;
  trace_slots(e, 1, 16, &trace, 1);
  auto list = outcomes(trace, 0);
  env.check(count_of(list, 10) >= 4, "fewer than four no-signal outcomes, " + list_text(list));
  env.check(trace.back()[0].faults == 0 && !trace.back()[0].quarantined(), "a path with no traffic was faulted");
  *e.level[0] = 1.0;
  Trace back;
  trace_slots(e, 17, 24, &back, 1);
  env.check(count_of(outcomes(back, 0), 1) >= 1, "no commit once traffic returned, " + list_text(outcomes(back, 0)));
  env.note("silent " + list_text(list) + ", traffic back " + list_text(outcomes(back, 0)));
  stop_traffic(env);
}

// PATH_STATUS of path 0 polled every few hundred clocks
struct StatusSample {
  int64_t clock;
  uint32_t status;
};

// DR-5: MODE written while the solver loads the inactive bank
void test_eng_mode_during_load(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 8000.0);
  Trace trace;
  trace_slots(e, 1, 6, &trace, 1);
  // the job captured in slot 6 loads in slot 7
  run_to(e, 7, 3000);
  env.wr_ok(HLD_MODE(0), HLD_MODE_OFF);
  uint32_t status = env.rd(HLD_PATH_STATUS(0));
  env.check(((status >> 8) & 3) == HLD_MODE_OFF && ((status >> 10) & 3) == HLD_MODE_ADAPT,
            "after the MODE write PATH_STATUS " + hld_hex(status) + ", expected MODE_REQ OFF and MODE ADAPT");
  env.check(env.write(HLD_DPD_TERM_CFG(0, 0), 1) == HLD_RESP_SLVERR, "inactive bank write accepted while the engine loads");

  std::vector<StatusSample> samples;
  while (env.now() < e.slot_start(11)) {
    samples.push_back({env.now(), env.rd(HLD_PATH_STATUS(0))});
    env.run(300);
  }
  int64_t last_armed = -1, first_off = -1;
  for (auto& s : samples) {
    if (s.status & HLD_PATH_STATUS_SWAP_ARMED) last_armed = s.clock;
    if (first_off < 0 && ((s.status >> 10) & 3) == HLD_MODE_OFF) first_off = s.clock;
  }
  env.check(first_off > 0, "MODE never became OFF");
  env.check(last_armed < first_off, "MODE became OFF while a swap was armed");
  env.check(first_off >= e.slot_start(8), "MODE became OFF inside the solve slot");
  env.check(env.write(HLD_DPD_TERM_CFG(0, 0), 1) == HLD_RESP_OKAY, "inactive bank write refused in OFF");
  env.note("MODE OFF seen at slot " + num((first_off - e.slot0) / e.cfg.slot_len));
  stop_traffic(env);
}

// DR-6: path reset while the engine swap waits for its boundary
void test_eng_reset_swap_armed(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 8000.0);
  env.wr_ok(HLD_BOUNDARY_PERIOD(0), 17280);
  bool reset_done = false;
  uint32_t complete_before = 0;
  for (int k = 0; k < 400 && !reset_done; k++) {
    uint32_t status = env.rd(HLD_PATH_STATUS(0));
    if (status & HLD_PATH_STATUS_SWAP_ARMED) {
      complete_before = env.rd(HLD_COMPLETE_COUNT(0));
      env.wr_ok(HLD_PATH_CTRL(0), HLD_PATH_CTRL_RESET);
      env.run(40);
      env.wr_ok(HLD_PATH_CTRL(0), 0);
      uint32_t after = env.rd(HLD_PATH_STATUS(0));
      env.check((after & HLD_PATH_STATUS_SWAP_ARMED) != 0 || (after & HLD_PATH_STATUS_DPD_BANK) != (status & HLD_PATH_STATUS_DPD_BANK),
                "path reset dropped the engine swap");
      reset_done = true;
    } else {
      env.run(500);
    }
  }
  if (!env.check(reset_done, "no armed engine swap seen")) return;
  env.run(20000);
  uint32_t status = env.rd(HLD_PATH_STATUS(0));
  env.check((status & HLD_PATH_STATUS_SWAP_ARMED) == 0, "swap still armed 20,000 clocks after the path reset");
  env.check(env.rd(HLD_COMPLETE_COUNT(0)) > complete_before, "the job did not complete when its swap took effect");
  env.check(env.rd(HLD_MISS_COUNT(0)) == 0, "deadline miss after the path reset");
  stop_traffic(env);
}

// DR-7: a boundary period far beyond the refresh interval makes a late completion
void test_eng_boundary_period(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  start(e);
  Trace trace;
  trace_slots(e, 1, 9, &trace, 1);
  env.check(trace.back()[0].misses == 0, "misses with a boundary period of 1");

  // Set in the dispatch slot, after the capture, so the swap of either outcome
  // waits five slots: a commit arms at the end of the solve slot, a rollback
  // at the end of this one.
  int next = 0;
  for (int s = 10; s < 20 && !next; s++)
    if (s % 4 == 0) next = s;
  run_to(e, next, 5000);
  env.wr_ok(HLD_BOUNDARY_PERIOD(0), 5 * e.cfg.slot_len);
  env.wr_ok(HLD_BOUNDARY_OFFSET(0), 5 * e.cfg.slot_len - 1);
  Trace late;
  trace_slots(e, next, next + 9, &late, 1);
  uint32_t misses = late.back()[0].misses;
  env.check(misses >= 1, "a completion five slots late counted no miss");
  env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_DEADLINE_MISS(0)) != 0, "DEADLINE_MISS(0) not raised");
  env.note("misses " + num(misses) + ", outcomes " + list_text(outcomes(late, 0)));
  stop_traffic(env);
}

// DR-12: writes refused while the engine swap is armed, MODE waits for it
void test_eng_write_block(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  single_path(e, 8000.0);
  env.wr_ok(HLD_BOUNDARY_PERIOD(0), 17280);
  bool seen = false;
  for (int k = 0; k < 400 && !seen; k++) {
    uint32_t status = env.rd(HLD_PATH_STATUS(0));
    if (!(status & HLD_PATH_STATUS_SWAP_ARMED)) {
      env.run(500);
      continue;
    }
    seen = true;
    env.check(env.write(HLD_DPD_LUT_STAGE(0), 5) == HLD_RESP_OKAY, "DPD_LUT_STAGE refused");
    env.check(env.write(HLD_DPD_TERM_CFG(0, 1), 1) == HLD_RESP_SLVERR, "term write accepted with an engine swap armed");
    env.check(env.write(HLD_DPD_LUT(0, 1, 3), 5) == HLD_RESP_SLVERR, "LUT write accepted with an engine swap armed");
    env.check(env.write(HLD_SWAP_REQ(0), 1) == HLD_RESP_SLVERR, "SWAP_REQ accepted with an engine swap armed");
    env.check(env.write(HLD_COEF_STORE(0, 0), 1) == HLD_RESP_SLVERR, "coefficient store write accepted in ADAPT");
    env.wr_ok(HLD_MODE(0), HLD_MODE_OFF);
    uint32_t now = env.rd(HLD_PATH_STATUS(0));
    if (now & HLD_PATH_STATUS_SWAP_ARMED)
      env.check(((now >> 10) & 3) == HLD_MODE_ADAPT, "MODE left ADAPT with the swap armed");
  }
  if (!env.check(seen, "no armed engine swap seen")) return;
  env.run(3 * int64_t(e.cfg.slot_len));
  uint32_t status = env.rd(HLD_PATH_STATUS(0));
  env.check(((status >> 10) & 3) == HLD_MODE_OFF, "MODE not OFF three slots after the swap");
  env.check(env.write(HLD_DPD_TERM_CFG(0, 1), 1) == HLD_RESP_OKAY, "term write refused in OFF after the drain");
  env.check(env.write(HLD_COEF_STORE(0, 0), 65536) == HLD_RESP_OKAY, "coefficient store write refused in OFF");
  stop_traffic(env);
}

// ============================================================================
// MONITOR
// ============================================================================
void test_eng_monitor(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  // GAIN_REF is latched only by an ADAPT capture, and 0 would report 0 dB
  for (int p = 0; p < kPaths; p++) {
    e.cfg.mode[p] = HLD_MODE_MONITOR;
    e.cfg.gain_ref[p] = 0x8000;
  }
  start(e);

  // sample index of every clock's advance, traffic never pauses
  int64_t base_clock[kPaths];
  uint32_t base_index[kPaths];
  for (int p = 0; p < kPaths; p++) {
    auto op = env.post_read(HLD_SAMPLE_INDEX(p));
    env.wait(op);
    base_clock[p] = op->ar_hs + 1;
    base_index[p] = op->rdata;
  }

  Trace trace;
  trace_slots(e, 1, 10, &trace);
  for (int p = 0; p < kPaths; p++) {
    // the first captured beat enters the actuator ENG_SETTLE clocks after the switch moved
    std::string offsets;
    int wrong = 0;
    for (size_t k = 1; k < trace.size(); k++) {
      uint32_t c = trace[k][size_t(p)].capture_index;
      if (c == trace[k - 1][size_t(p)].capture_index) continue;
      int64_t clock = base_clock[p] + int64_t(int32_t(c + HLD_DPD_INDEX_OFFSET - base_index[p]));
      int64_t slot_start = e.slot0 + (clock - e.slot0) / int64_t(e.cfg.slot_len) * int64_t(e.cfg.slot_len);
      int64_t switch_clock = -1;
      for (auto& sw : env.obs.switches)
        if (sw.first >= slot_start && sw.first < slot_start + kSelectWindow && int(sw.second) == p) switch_clock = sw.first;
      int64_t from = switch_clock >= 0 ? switch_clock : slot_start;
      offsets += " " + num(clock - from - int64_t(e.cfg.settle));
      if (switch_clock < 0 || clock != switch_clock + int64_t(e.cfg.settle)) wrong++;
    }
    env.check(wrong == 0, path_name(p) + ": capture starts at" + offsets +
                              " clocks from ENG_SETTLE after the switch, 0 expected with a switch in every slot");
    const JobView& last = trace.back()[size_t(p)];
    env.check(last.complete >= 2, path_name(p) + ": MONITOR completed " + num(last.complete) + " jobs");
    env.check((last.path_status & HLD_PATH_STATUS_DPD_VALID) == 0 && last.swap_index == 0, path_name(p) + ": MONITOR swapped a bank");
    env.check(last.nmse < 0, path_name(p) + ": LAST_NMSE " + num(last.nmse) + " not reported");
    env.note(path_name(p) + ": NMSE " + fixed(last.nmse / 256.0, 2) + " dB, outcomes " + list_text(outcomes(trace, p)));
  }
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Resets in mid-job
// ============================================================================
void test_eng_reset_engine(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.mode[0] = e.cfg.mode[1] = HLD_MODE_ADAPT;
  start(e);
  Trace trace;
  trace_slots(e, 1, 5, &trace, 3);

  // engine reset in the capture of path 1 (slot 5) and in its solve slot
  for (int round = 0; round < 2; round++) {
    run_to(e, round == 0 ? 9 : 14, round == 0 ? 1500 : 6000);
    env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
    env.run(100);
    // The release write holds the write channel until its response, so only
    // the read can meet the first clock. The write follows as early as it can.
    auto release = env.post_write(HLD_CTRL, 0);
    env.run_until([&]() { return release->perform >= 0; }, 4000, "engine reset release");
    int64_t first = release->perform + 1;
    auto read = env.post_read(HLD_ENG_SLOT_INDEX, first, true);
    auto write = env.post_write(HLD_ENG_MU, 0x6000, first, true);
    env.wait(read);
    env.wait(write);
    env.wait(release);
    if (env.check(read->ar_hs == first, "read in the first clock after the engine reset not accepted in that clock"))
      env.cover("access in the first clock after an engine reset");
    env.check(write->resp == HLD_RESP_OKAY && write->aw_hs <= first + 2, "write just after the engine reset not accepted");
    env.check(read->rdata == 0, "ENG_SLOT_INDEX after the engine reset reads " + num(read->rdata));
    env.check(env.rd(HLD_ENG_MU) == 0x6000 && env.rd(HLD_COEF_STORE(0, 0)) == 65536, "configuration lost in the engine reset");
    e.slot0 = first;
  }
  Trace after;
  trace_slots(e, 1, 9, &after, 3);
  for (int p = 0; p < 2; p++)
    env.check(after.back()[size_t(p)].complete > trace.back()[size_t(p)].complete,
              path_name(p) + ": no job completed after the engine resets");
  check_switch_times(e);
  stop_traffic(env);
}

void test_eng_reset_rstn(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  start(e);
  run_to(e, 8, 1200);
  env.reset_rstn(4);
  int64_t first = env.now();
  auto read = env.post_read(HLD_MODE(0), first, true);
  auto write = env.post_write(HLD_ENG_SETTLE, 300, first, true);
  env.wait(read);
  env.wait(write);
  if (env.check(read->ar_hs == first && write->aw_hs == first && write->w_hs == first,
                "access in the first clock after rst_n not accepted in that clock"))
    env.cover("access in the first clock after rst_n in mid-job");
  env.check(read->rdata == 0, "MODE after rst_n reads " + num(read->rdata));
  env.check(env.rd(HLD_ENG_SETTLE) == 300, "write in the first clock after rst_n lost");
  env.check(env.rd(HLD_ENG_SLOT_LEN) == 180000 && env.rd(HLD_JOB_STATUS(0)) == 0 && env.rd(HLD_COMPLETE_COUNT(0)) == 0,
            "engine registers not at their reset values after rst_n");
  env.check((env.rd(HLD_PATH_STATUS(0)) & (HLD_PATH_STATUS_DPD_VALID | HLD_PATH_STATUS_SWAP_ARMED)) == 0,
            "bank still valid or swap armed after rst_n");
  env.run(3000);
  stop_traffic(env);
}

// ============================================================================
// Random mix
// ============================================================================
void test_eng_random(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = env.rng.chance(0.5);
  e.cfg.num_basis = env.rng.range(1, 8);
  e.cfg.rms = env.rng.range(3000, 9000);
  for (int p = 0; p < kPaths; p++) {
    e.cfg.mode[p] = uint32_t(env.rng.range(0, 2));
    e.cfg.period[p] = uint32_t(env.rng.range(3, 6));
    e.cfg.deadline[p] = uint32_t(env.rng.range(2, 6));
    e.cfg.phase[p] = uint32_t(env.rng.range(0, 5));
  }
  start(e);
  Eng* ep = &e;
  auto faults = std::make_shared<std::vector<int>>();
  for (int s = 0; s < 20; s++) faults->push_back(env.rng.range(0, 9));
  env.obs.on_clock = [ep, faults, &env](int64_t clock, uint32_t sel, int64_t) {
    int slot = int((clock - ep->slot0) / int64_t(ep->cfg.slot_len));
    int kind = slot >= 0 && slot < int(faults->size()) ? (*faults)[size_t(slot)] : 0;
    for (int p = 0; p < kPaths; p++) {
      env.obs.vanish[p] = kind == 1 && int(sel) == p;
      env.obs.overdrive[p] = kind == 2 ? 5.0 : 1.0;
    }
    env.obs.valid = kind == 3 ? 0.999 : 1.0;
  };
  Trace trace;
  std::vector<std::string> history;
  for (int slot = 1; slot <= 13; slot++) history.push_back(busy_slot(e, slot, &trace));
  env.obs.on_clock = nullptr;
  env.note("basis functions " + num(e.cfg.num_basis) + ", slot " + num(e.cfg.slot_len) + " clocks, work " +
           num(work_clocks(e.cfg.num_basis)) + " clocks");
  for (auto& line : history) env.note(line);
  for (int p = 0; p < kPaths; p++) {
    for (size_t k = 1; k < trace.size(); k++) {
      const JobView &a = trace[k - 1][size_t(p)], &b = trace[k][size_t(p)];
      env.check(b.complete >= a.complete && b.faults >= a.faults && b.misses >= a.misses, path_name(p) + ": a counter went down");
      env.check(!(a.quarantined() && b.quarantined()) || b.complete == a.complete, path_name(p) + ": jobs ran in quarantine");
    }
    env.note(path_name(p) + ": mode " + num(e.cfg.mode[p]) + " period " + num(e.cfg.period[p]) + " deadline " +
             num(e.cfg.deadline[p]) + " phase " + num(e.cfg.phase[p]) + ", outcomes " + list_text(outcomes(trace, p)));
  }
  check_switch_times(e);
  stop_traffic(env);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_engine_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_refresh",             test_eng_refresh,             true, false, {1},       3300000},
      {"eng_lstsq",               test_eng_lstsq,               true, false, {1, 2},    1000000},
      {"eng_isolation",           test_eng_isolation,           true, false, {1},       800000},
      {"eng_settle",              test_eng_settle,              true, false, {1},       1100000},
      {"eng_feedback_faults",     test_eng_feedback_faults,     true, false, {1},       1200000},
      {"eng_swap_capture",        test_eng_swap_capture,        true, false, {1},       1200000},
      {"eng_miss_overrun",        test_eng_miss_overrun,        true, false, {1},       800000},
      {"eng_rollback_quarantine", test_eng_rollback_quarantine, true, false, {1},       1700000},
      {"eng_load_step",           test_eng_load_step,           true, false, {1},       1200000},
      {"eng_low_bins",            test_eng_low_bins,            true, false, {1},       900000},
      {"eng_mode_during_load",    test_eng_mode_during_load,    true, false, {1},       600000},
      {"eng_reset_swap_armed",    test_eng_reset_swap_armed,    true, false, {1},       600000},
      {"eng_boundary_period",     test_eng_boundary_period,     true, false, {1},       1200000},
      {"eng_gain_creep",          test_eng_gain_creep,          true, false, {1},       1200000},
      {"eng_bad_candidate",       test_eng_bad_candidate,       true, false, {1},       1200000},
      {"eng_low_then_full",       test_eng_low_then_full,       true, false, {1},       1200000},
      {"eng_write_block",         test_eng_write_block,         true, false, {1},       700000},
      {"eng_late_swap",           test_eng_late_swap,           true, false, {1},       800000},
      {"eng_no_signal",           test_eng_no_signal,           true, false, {1},       1300000},
      {"eng_monitor",             test_eng_monitor,             true, false, {1},       600000},
      {"eng_reset_engine",        test_eng_reset_engine,        true, false, {1},       1300000},
      {"eng_reset_rstn",          test_eng_reset_rstn,          true, false, {1},       450000},
      {"eng_random",              test_eng_random,              true, false, {1, 2},    1000000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
