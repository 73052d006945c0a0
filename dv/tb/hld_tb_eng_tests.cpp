// ============================================================================
// hld_tb_eng_tests.cpp : adaptation engine tests
// ============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>

#include "hld_engine_model.h"
#include "hld_tb_engine_ref.h"
#include "hld_tb_slot.h"
#include "hld_tb_solve_watch.h"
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
// slot clock in which obs_path_sel shows the path of a capture
const int64_t kSelectClock = 6;

struct EngConfig {
  uint32_t slot_len = 0;
  int num_basis = 4;
  uint32_t obs_power_min = 0x100;
  uint32_t lambda = 0;
  uint32_t mu = 0x8000;
  uint32_t ceiling = 0xF600;
  uint32_t fault_limit = 4;
  uint32_t settle = 256;
  uint32_t obs_offset = 64;
  uint32_t mode[kPaths] = {0, 0, 0, 0};
  uint32_t period[kPaths] = {4, 4, 4, 4};
  uint32_t deadline[kPaths] = {4, 4, 4, 4};
  uint32_t phase[kPaths] = {0, 1, 2, 3};
  uint32_t gain_ref[kPaths] = {0, 0, 0, 0};
  bool gmp = true;
  double rms = 8000.0;
  double transient = 120.0;
  // further writes in the engine reset, such as starting vectors
  std::function<void(HldEnv&)> in_reset;
};

struct Eng {
  HldEnv& env;
  EngConfig cfg;
  int64_t slot0 = 0;
  int64_t first_slot0 = 0;
  // first clock of each engine reset, with the slot 0 that followed it
  std::vector<std::pair<int64_t, int64_t>> resets;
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
  if (e.cfg.slot_len == 0) e.cfg.slot_len = hld_work_slot(e.cfg.num_basis, e.cfg.settle);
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
  if (c.obs_offset != 64) env.wr_ok(HLD_ENG_OBS_OFFSET, c.obs_offset);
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
  if (c.in_reset) c.in_reset(env);
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  e.slot0 = e.first_slot0 = release->perform + 1;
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

// obs_path_sel changes only in clock 6 of a slot, or to 0 in an engine reset
void check_switch_times(Eng& e) {
  int bad = 0;
  std::string offsets;
  for (auto& sw : e.env.obs.switches) {
    int64_t slot0 = e.first_slot0;
    bool in_reset = false;
    for (auto& r : e.resets) {
      in_reset = in_reset || (sw.first >= r.first && sw.first < r.second);
      if (sw.first >= r.second) slot0 = r.second;
    }
    if (sw.first < e.first_slot0) continue;
    int64_t offset = (sw.first - slot0) % int64_t(e.cfg.slot_len);
    if (in_reset ? sw.second == 0 : offset == kSelectClock) continue;
    bad++;
    if (bad <= 4) offsets += " " + num(offset) + (in_reset ? " (in a reset)" : "");
  }
  e.env.check(bad == 0, num(bad) + " changes of obs_path_sel outside clock " + num(kSelectClock) + " of a slot, at" + offsets +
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
  env.check_health_counts();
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
    env.mark_unhealthy(2);
    env.obs.on_clock = [ep, &env](int64_t clock, uint32_t, int64_t) {
      int slot = int((clock - ep->slot0) / int64_t(ep->cfg.slot_len));
      env.obs.vanish[2] = slot >= 6 && slot < 8;
      env.obs.overdrive[2] = slot >= 10 && slot < 12 ? 5.0 : 1.0;
      if (slot == 13 && (clock - ep->slot0) % int64_t(ep->cfg.slot_len) == 0) env.obs.set_pa(2, true, 0.7, 1.0);
    };
  }
  // both runs view the same clocks, so the views compare
  Trace trace;
  trace_slots(e, 1, 4, &trace);
  if (late_period) {
    // path 1 waits for a distant boundary after its first candidate
    env.mark_unhealthy(1);
    run_to(e, 5, 100);
    env.wr_ok(HLD_BOUNDARY_PERIOD(1), late_period);
  }
  trace_slots(e, 5, 15, &trace);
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
    int64_t first = -1;
    for (size_t k = 0; k < n; k++) {
      const HldDacRecord &x = a.beats[p][k], &y = b.beats[p][k];
      if (x.s0.i != y.s0.i || x.s0.q != y.s0.q || x.s1.i != y.s1.i || x.s1.q != y.s1.q) {
        if (!differ) first = x.clock;
        differ++;
      }
    }
    env.check(differ == 0 && a.beats[p].size() == b.beats[p].size(),
              path_name(p) + ": " + num(int64_t(differ)) + " DAC beats differ from the run without the faulted path, the first in clock " +
                  num(first) + ", beats " + num(int64_t(a.beats[p].size())) + " and " + num(int64_t(b.beats[p].size())));
    env.check(a.misses[p] == 0 && b.misses[p] == 0, path_name(p) + ": healthy path missed a deadline");
    size_t m = std::min(a.swap_list[p].size(), b.swap_list[p].size());
    env.check(a.swap_list[p].size() == b.swap_list[p].size(), path_name(p) + ": swap count changed by the faulted path");
    for (size_t k = 0; k < m; k++) {
      int64_t delay = int64_t(int32_t(a.swap_list[p][k] - b.swap_list[p][k]));
      env.check(delay >= 0 && delay <= int64_t(slot_len), path_name(p) + ": swap " + num(int64_t(k)) + " moved by " +
                                                             num(delay) + " clocks, at most one slot allowed");
    }
    if (!env.check(a.captures[p] == b.captures[p], path_name(p) + ": capture instants changed by the faulted path")) {
      std::string text;
      for (size_t k = 0; k < std::min(a.captures[p].size(), b.captures[p].size()); k++)
        if (a.captures[p][k] != b.captures[p][k]) text += " view " + num(int64_t(k)) + ": " + num(a.captures[p][k]) + " / " + num(b.captures[p][k]);
      env.note(path_name(p) + ": CAPTURE_INDEX views that differ:" + text);
    }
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
  env.mark_unhealthy(0);
  env.mark_unhealthy(1);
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
  env.mark_unhealthy(0);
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

// Boundary beats every kSwapPeriod clocks, written so that they fall at
// slot clock kSwapPeriod - lead, before or after the capture start.
const uint32_t kSwapPeriod = 400;

struct SwapCase {
  int64_t request;
  int64_t lead;
};

void test_eng_swap_capture(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  e.cfg.mode[0] = HLD_MODE_MONITOR;
  e.cfg.period[0] = 3;
  e.cfg.deadline[0] = 3;
  start(e);

  auto op = env.post_read(HLD_SAMPLE_INDEX(0));
  env.wait(op);
  IndexClock base{op->rdata, op->ar_hs + 1};
  auto clock_of = [&](uint32_t index) { return base.clock + int64_t(int32_t(index + HLD_DPD_INDEX_OFFSET - base.value)); };

  // Requests in clocks 3 to 5 reach the path, later ones are held. Every
  // observed beat is valid, so the capture starts in clock 6 + ENG_SETTLE
  // unless a swap is still armed then.
  const int64_t aim = kSelectClock + int64_t(e.cfg.settle);
  const int64_t offset = 64;
  const std::vector<SwapCase> cases = {
      {3, 100},       {4, 100},   {5, 100},       {4, 300},   {5, 300},       {6, 100},
      {7, 100},       {aim - 2, 100}, {aim - 1, 100}, {aim, 100}, {aim + 1, 100}, {aim + 2, 100},
  };
  int reached = 0, held = 0, waited = 0;
  for (size_t job = 0; job < cases.size(); job++) {
    const SwapCase& c = cases[job];
    int slot = 3 + 3 * int(job);
    run_to(e, slot - 1, 2000);
    load_identity(env, 0);
    auto period = env.post_write(HLD_BOUNDARY_PERIOD(0), kSwapPeriod, e.slot_start(slot) - c.lead - 1, true);
    env.wait(period, 40000);
    auto w = env.post_write(HLD_SWAP_REQ(0), 1, e.slot_start(slot) + c.request - 1, true);
    env.wait(w, 40000);
    int64_t request = w->perform - e.slot_start(slot);
    env.check(w->resp == HLD_RESP_OKAY && request == c.request,
              "job " + num(int64_t(job)) + ": SWAP_REQ performed in slot clock " + num(request) + ", " + num(c.request) +
                  " intended, response " + num(w->resp));
    run_to(e, slot + 1, 1000);

    // expected clocks from section 6.2
    int64_t slot_start = e.slot_start(slot);
    int64_t first_boundary = period->perform + 1;
    auto boundary_from = [&](int64_t clock) {
      int64_t k = (clock - first_boundary + kSwapPeriod - 1) / kSwapPeriod;
      return first_boundary + std::max<int64_t>(k, 0) * kSwapPeriod;
    };
    int64_t start_expected = slot_start + aim, swap_expected = 0;
    if (c.request < kSelectClock) {
      swap_expected = boundary_from(w->perform + 1);
      start_expected = std::max(start_expected, swap_expected + 1);
    } else {
      swap_expected = boundary_from(start_expected + offset + kHldEngBeats - 1 + 7 + 1);
    }
    uint32_t capture = env.rd(HLD_CAPTURE_INDEX(0)), swap_at = env.rd(HLD_SWAP_INDEX(0));
    int64_t capture_clock = clock_of(capture), swap_clock = clock_of(swap_at);
    env.check(capture_clock == start_expected, "job " + num(int64_t(job)) + ", request in clock " + num(c.request) +
                                                   ": capture starts in slot clock " + num(capture_clock - slot_start) +
                                                   ", " + num(start_expected - slot_start) + " expected");
    env.check(swap_clock == swap_expected, "job " + num(int64_t(job)) + ", request in clock " + num(c.request) +
                                               ": swap beat in slot clock " + num(swap_clock - slot_start) + ", " +
                                               num(swap_expected - slot_start) + " expected");
    env.check((env.rd(HLD_JOB_STATUS(0)) & 0xF) == 1, "job " + num(int64_t(job)) + ": MONITOR job not committed");
    if (c.request < kSelectClock) reached++;
    else held++;
    if (start_expected > slot_start + aim) waited++;
    if (std::abs(w->perform - capture_clock) <= 1) env.cover("SWAP_REQ in the clock of a capture start");
  }
  env.check(waited >= 2, "no capture waited for the swap beat of a request before the hold");
  env.note("requests reaching the path " + num(reached) + ", held " + num(held) + ", captures waiting for the swap " +
           num(waited));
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
  env.mark_unhealthy(0);
  env.mark_unhealthy(1);
  env.mark_unhealthy(3);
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
  env.mark_unhealthy(0);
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

  env.mark_unhealthy(0);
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
  env.mark_unhealthy(0);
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
  env.mark_unhealthy(0);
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
// Mode change meeting a swap beat at the slot boundary
// ============================================================================
// A path's boundaries are stopped by an offset above the period, so an armed
// swap waits. A BOUNDARY_PERIOD write of offset + 1 performed in clock w then
// places the swap beat in clock w + 1 + offset, on a path that advances in
// every clock.
enum EdgeSwapKind {
  kEdgeNoSwap,
  kEdgeEngine,
  kEdgeSoftware,
  kEdgeRequest,
  kEdgeStoppedRequest,
  kEdgeLutWrite,
  kEdgeStoreWrite,
  kEdgeHeld
};

struct EdgePath {
  const char* name;
  uint32_t mode;
  uint32_t phase;
  uint32_t period;
  uint32_t deadline;
  uint32_t new_mode;
  int write_slot;
  EdgeSwapKind swap;
  int beat_slot;
  // stopped request: slot of the beat that takes it
  int release_slot = -1;
  // slot clock to which the clock of the run is added, for the beat of a
  // swap or the SWAP_REQ of a request
  int64_t base_clock = 0;
  // no valid observed beat through this slot
  int blind_slot = -1;
  // the beat may come before the swap is armed, and a later boundary takes it
  bool beat_ahead = false;
  // observed beats of the blind slot let through from seen_from up to seen_until plus the clock of the
  // run, port clocks from the slot start, none when seen_from is negative
  int64_t seen_from = -1;
  int64_t seen_until = -1;
  // identity tables written to the inactive bank in the engine reset, so a
  // software swap keeps the observed signal
  bool identity = false;
};

struct EdgePlan {
  const char* name;
  int last_slot;
  EdgePath path[kPaths];
};

const int64_t kEdgeSweepClock = 100;
const int64_t kEdgeWriteClock = 600;
const int64_t kEdgeReleaseClock = 10000;

uint32_t edge_offset(int p) { return 3000 + 500 * uint32_t(p); }

std::string mode_name(uint32_t mode) {
  static const char* const names[] = {"OFF", "MONITOR", "ADAPT", "OFF"};
  return names[mode & 3];
}

bool edge_stopped(const EdgePath& c) {
  return c.swap == kEdgeEngine || c.swap == kEdgeSoftware || c.swap == kEdgeStoppedRequest;
}

// slot and slot clock of the beat that the boundary release places
int edge_beat_slot(const EdgePath& c) { return c.swap == kEdgeStoppedRequest ? c.release_slot : c.beat_slot; }

int64_t edge_beat_clock(const EdgePath& c, int64_t clock) {
  return c.swap == kEdgeStoppedRequest ? kEdgeReleaseClock : c.base_clock + clock;
}

// Model values of the registers read in one sweep
struct EdgeSweep {
  uint32_t path_status, job_status, faults, completes, misses;
  // clock of the last swap beat from the start of the run, -1 before it
  int64_t swap_clock;
  bool operator==(const EdgeSweep& o) const {
    return path_status == o.path_status && job_status == o.job_status && faults == o.faults && completes == o.completes &&
           misses == o.misses && swap_clock == o.swap_clock;
  }
};

using EdgeTrace = std::array<std::vector<EdgeSweep>, kPaths>;

// Counters and the bank run on across engine resets, so traces of two runs
// are compared from their first sweep on
std::vector<EdgeSweep> relative(const std::vector<EdgeSweep>& list) {
  std::vector<EdgeSweep> out;
  for (const EdgeSweep& w : list) {
    EdgeSweep r = w;
    r.path_status ^= list.front().path_status & HLD_PATH_STATUS_DPD_BANK;
    r.faults -= list.front().faults;
    r.completes -= list.front().completes;
    r.misses -= list.front().misses;
    out.push_back(r);
  }
  return out;
}

std::string sweep_text(const std::vector<EdgeSweep>& list) {
  std::string s;
  for (const EdgeSweep& w : list) {
    uint32_t armed = (w.path_status & HLD_PATH_STATUS_SWAP_ARMED) != 0, bank = (w.path_status & HLD_PATH_STATUS_DPD_BANK) != 0;
    s += (s.empty() ? "" : " ") + mode_name(w.path_status >> HLD_PATH_STATUS_MODE_SHIFT) + "/a" + num(armed) + "/b" +
         num(bank) + "/" + hld_hex(w.job_status) + "/f" + num(w.faults) + "/c" + num(w.completes) + "/m" + num(w.misses) +
         "/s" + num(w.swap_clock);
  }
  return s;
}

// read compared by the scoreboard, returning the model's value
uint32_t rd_model(HldEnv& env, uint32_t addr, uint32_t* seen = nullptr) {
  auto op = env.post_read(addr);
  bool done = env.wait(op) && op->state == HldAxiOp::DONE;
  env.check(done && op->resp == HLD_RESP_OKAY, "read of " + hld_hex(addr) + " answered " + num(done ? op->resp : 0xFF));
  if (seen) *seen = op->rdata;
  return op->exp_data;
}

enum EdgeActionKind { kEdgeSweep, kEdgeWrites, kEdgeBoundary, kEdgeTimedRequest };

struct EdgeAction {
  int64_t clock;
  EdgeActionKind kind;
  int index;
  bool operator<(const EdgeAction& other) const { return clock < other.clock; }
};

bool edge_timed(const EdgePath& c) {
  return c.swap == kEdgeRequest || c.swap == kEdgeStoppedRequest || c.swap == kEdgeLutWrite || c.swap == kEdgeStoreWrite;
}

uint32_t edge_timed_address(const EdgePath& c, int p) {
  if (c.swap == kEdgeLutWrite) return HLD_DPD_LUT(p, 0, 5);
  if (c.swap == kEdgeStoreWrite) return HLD_COEF_STORE(p, 0);
  return HLD_SWAP_REQ(p);
}

uint32_t edge_timed_data(const EdgePath& c) {
  if (c.swap == kEdgeLutWrite) return 0x1234;
  if (c.swap == kEdgeStoreWrite) return 40000;
  return 1;
}

using EdgeResponses = std::array<uint32_t, kPaths>;

// clock: slot clock of the swap beat, or added to the clock of a timed write. Without responses every
// timed write must be accepted, with them its response is returned for the test to judge.
void edge_run(Eng& e, const EdgePlan& plan, int64_t clock, const IndexClock* base, EdgeTrace* trace = nullptr,
              EdgeResponses* responses = nullptr) {
  HldEnv& env = e.env;
  const std::string tag = std::string(plan.name) + ", clock " + num(clock) + ", ";

  // configuration in the engine reset
  auto hold = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wait(hold);
  env.check(hold->resp == HLD_RESP_OKAY, tag + "engine reset write answered " + num(hold->resp));
  for (int p = 0; p < kPaths; p++) {
    const EdgePath& c = plan.path[p];
    env.wr_ok(HLD_BOUNDARY_OFFSET(p), 0);
    env.wr_ok(HLD_BOUNDARY_PERIOD(p), 1);
    if (edge_stopped(c)) env.wr_ok(HLD_BOUNDARY_OFFSET(p), edge_offset(p));
    env.wr_ok(HLD_JOB_PERIOD(p), c.period);
    env.wr_ok(HLD_JOB_DEADLINE(p), c.deadline);
    env.wr_ok(HLD_JOB_PHASE(p), c.phase);
    env.wr_ok(HLD_MODE(p), c.mode);
    if (c.identity) load_identity(env, p);
  }
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  e.slot0 = release->perform + 1;
  e.resets.push_back({hold->perform + 1, e.slot0});

  // observed beats withheld at the port through the blind slots, ahead of the cable
  Eng* ep = &e;
  env.obs.on_clock = [ep, &env, &plan, clock](int64_t now, uint32_t, int64_t) {
    int64_t port = now + env.obs.cable_delay;
    int slot = port < ep->slot0 ? -1 : int((port - ep->slot0) / int64_t(ep->cfg.slot_len));
    int64_t offset = port - ep->slot_start(slot);
    bool blind = false;
    for (const EdgePath& c : plan.path) {
      if (c.blind_slot < 0 || c.blind_slot != slot) continue;
      bool seen = c.seen_from >= 0 && offset >= c.seen_from && offset < c.seen_until + clock;
      blind = blind || !seen;
    }
    env.obs.valid = blind ? 0.0 : 1.0;
  };

  // actions in time order
  std::vector<EdgeAction> actions;
  for (int slot = 1; slot <= plan.last_slot; slot++)
    actions.push_back({e.slot_start(slot) + kEdgeSweepClock, kEdgeSweep, slot});
  for (int p = 0; p < kPaths; p++) {
    const EdgePath& c = plan.path[p];
    if (c.write_slot >= 0) actions.push_back({e.slot_start(c.write_slot) + kEdgeWriteClock, kEdgeWrites, p});
    if (edge_stopped(c))
      actions.push_back({e.slot_start(edge_beat_slot(c)) + edge_beat_clock(c, clock) - 1 - int64_t(edge_offset(p)),
                         kEdgeBoundary, p});
    if (edge_timed(c)) actions.push_back({e.slot_start(c.beat_slot) + c.base_clock + clock, kEdgeTimedRequest, p});
  }
  std::stable_sort(actions.begin(), actions.end());

  // effective mode seen in each sweep
  std::string modes[kPaths];
  for (const EdgeAction& a : actions) {
    if (a.kind == kEdgeSweep) {
      // The scoreboard compares every read with the model, most values are not used here
      run_to(e, a.index, kEdgeSweepClock);
      env.rd(HLD_ENG_SLOT_INDEX);
      for (int p = 0; p < kPaths; p++) {
        const EdgePath& c = plan.path[p];
        EdgeSweep w;
        uint32_t status = 0;
        w.path_status = rd_model(env, HLD_PATH_STATUS(p), &status);
        env.rd(HLD_MODE(p));
        w.job_status = rd_model(env, HLD_JOB_STATUS(p));
        w.completes = rd_model(env, HLD_COMPLETE_COUNT(p));
        w.misses = rd_model(env, HLD_MISS_COUNT(p));
        w.faults = rd_model(env, HLD_FAULT_COUNT(p));
        env.rd(HLD_MIN_SLACK(p));
        env.rd(HLD_CAPTURE_INDEX(p));
        env.rd(HLD_LAST_NMSE(p));
        uint32_t swap_index = 0;
        uint32_t swap_model = rd_model(env, HLD_SWAP_INDEX(p), &swap_index);
        auto clock_of = [&](uint32_t index) {
          return base[p].clock + int64_t(int32_t(index + HLD_DPD_INDEX_OFFSET - base[p].value));
        };
        w.swap_clock = clock_of(swap_model) >= e.slot0 ? clock_of(swap_model) - e.slot0 : -1;
        if (trace) (*trace)[size_t(p)].push_back(w);
        modes[p] += (modes[p].empty() ? "" : ",") + mode_name(status >> HLD_PATH_STATUS_MODE_SHIFT);
        // first sweep after the beat
        int64_t aim = edge_beat_clock(c, clock);
        int beat_slot = edge_beat_slot(c);
        int sweep_slot = aim < kEdgeSweepClock ? beat_slot : beat_slot + 1;
        if (edge_stopped(c) && !c.beat_ahead && a.index == sweep_slot) {
          int64_t beat = clock_of(swap_index);
          env.check(beat == e.slot_start(beat_slot) + aim,
                    tag + path_name(p) + ": swap beat in slot clock " + num(beat - e.slot_start(beat_slot)) + ", " +
                        num(aim) + " intended");
        }
      }
    } else if (a.kind == kEdgeWrites) {
      const EdgePath& c = plan.path[a.index];
      run_to(e, c.write_slot, kEdgeWriteClock);
      if (c.swap == kEdgeSoftware || c.swap == kEdgeHeld) env.wr_ok(HLD_SWAP_REQ(a.index), 1);
      if (c.new_mode != c.mode) {
        env.wr_ok(HLD_MODE(a.index), c.new_mode);
        // the case needs the change still pending at the next boundary
        uint32_t status = env.rd(HLD_PATH_STATUS(a.index));
        env.check(((status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == c.mode,
                  tag + path_name(a.index) + ": MODE changed in the slot of its write, PATH_STATUS " + hld_hex(status));
      }
    } else {
      int p = a.index;
      const EdgePath& c = plan.path[p];
      bool timed = a.kind == kEdgeTimedRequest;
      uint32_t addr = timed ? edge_timed_address(c, p) : HLD_BOUNDARY_PERIOD(p);
      uint32_t data = timed ? edge_timed_data(c) : edge_offset(p) + 1;
      if (a.clock - 20 > env.now()) env.run(a.clock - 20 - env.now());
      auto op = env.post_write(addr, data, a.clock - 1, true);
      env.wait(op);
      bool judged = timed && responses;
      if (judged) (*responses)[size_t(p)] = op->resp;
      env.check(op->perform == a.clock && (judged || op->resp == HLD_RESP_OKAY),
                tag + path_name(p) + ": write to " + hld_hex(addr) + " performed " + num(op->perform - a.clock) +
                    " clocks from its aim, response " + num(op->resp));
    }
  }
  env.obs.on_clock = nullptr;
  env.obs.valid = 1.0;

  for (int p = 0; p < kPaths; p++)
    env.note(tag + path_name(p) + " " + plan.path[p].name + ": MODE in slots 1 to " + num(plan.last_slot) + " " + modes[p] +
             ", JOB_STATUS " + hld_hex(env.rd(HLD_JOB_STATUS(p))) + ", MISS_COUNT " + num(env.rd(HLD_MISS_COUNT(p))) +
             ", COMPLETE_COUNT " + num(env.rd(HLD_COMPLETE_COUNT(p))));
}

// time stamp of each path's sample index, to place swap beats
void index_clocks(HldEnv& env, IndexClock* base) {
  for (int p = 0; p < kPaths; p++) {
    auto op = env.post_read(HLD_SAMPLE_INDEX(p));
    env.wait(op);
    base[p] = IndexClock{op->rdata, op->ar_hs + 1};
  }
}

void test_eng_mode_swap_edge(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  for (int p = 0; p < kPaths; p++) env.mark_unhealthy(p);
  start(e);

  IndexClock base[kPaths];
  index_clocks(env, base);

  // Start-vector jobs only, so nothing is captured. Paths 0 and 2 leave ADAPT
  // while their start-vector swap waits for the beat, path 3 enters ADAPT with
  // a software swap waiting, and path 1 changes mode with no swap of its own.
  const EdgePlan swaps = {
      "swap beats",
      5,
      {{"ADAPT to OFF, engine swap beat in slot 3, release in slot 3", HLD_MODE_ADAPT, 0, 3, 4, HLD_MODE_OFF, 2,
        kEdgeEngine, 3},
       {"OFF to ADAPT in slot 3, no swap of its own", HLD_MODE_OFF, 3, 8, 4, HLD_MODE_ADAPT, 2, kEdgeNoSwap, -1},
       {"ADAPT to MONITOR, engine swap beat in slot 4, release in slot 4", HLD_MODE_ADAPT, 1, 3, 4, HLD_MODE_MONITOR, 3,
        kEdgeEngine, 4},
       {"OFF to ADAPT, software swap beat in slot 4", HLD_MODE_OFF, 20, 8, 4, HLD_MODE_ADAPT, 3, kEdgeSoftware, 4}}};

  // Path 1 goes to OFF with a job pending behind the start-vector job of
  // path 0, while path 2 takes a software swap beat. The SWAP_REQ of path 3
  // is performed in the given clock with every beat a boundary.
  const EdgePlan pending = {
      "pending job",
      3,
      {{"ADAPT, start-vector job dispatched in slot 1", HLD_MODE_ADAPT, 1, 8, 2, HLD_MODE_ADAPT, -1, kEdgeNoSwap, -1},
       {"ADAPT to OFF in slot 2 with a job pending", HLD_MODE_ADAPT, 1, 8, 6, HLD_MODE_OFF, 1, kEdgeNoSwap, -1},
       {"OFF, software swap beat in slot 2", HLD_MODE_OFF, 40, 8, 4, HLD_MODE_OFF, 1, kEdgeSoftware, 2},
       {"OFF to MONITOR, SWAP_REQ in slot 2", HLD_MODE_OFF, 40, 8, 4, HLD_MODE_MONITOR, 1, kEdgeRequest, 2}}};

  // clock -1 is the last clock of the slot before
  for (const EdgePlan* plan : {&swaps, &pending})
    for (int64_t clock : {-1, 0, 1}) edge_run(e, *plan, clock, base);
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Mode change meeting a held or late software swap
// ============================================================================
const EdgePath kEdgeIdle = {"OFF", HLD_MODE_OFF, 40, 8, 4, HLD_MODE_OFF, -1, kEdgeNoSwap, -1};

// an outcome seen in a sweep, then a second one in a later sweep
bool outcome_then(const std::vector<EdgeSweep>& list, int first, int then) {
  size_t k = 0;
  while (k < list.size() && int(list[k].job_status & 0xF) != first) k++;
  for (; k < list.size(); k++)
    if (int(list[k].job_status & 0xF) == then) return true;
  return false;
}

// First slot whose sweep shows the mode, with every software swap beat before
// that slot, or -1. Sweep k is taken in slot k + 1.
int mode_after_swap(const std::vector<EdgeSweep>& list, uint32_t mode, uint32_t slot_len) {
  for (size_t k = 0; k < list.size(); k++) {
    if (((list[k].path_status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) != mode) continue;
    int64_t start = int64_t(k + 1) * slot_len;
    for (size_t j = k; j < list.size(); j++)
      if (list[j].swap_clock >= start || list[j].swap_clock != list[k].swap_clock) return -1;
    return int(k + 1);
  }
  return -1;
}

void test_eng_mode_swap_held(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  for (int p = 0; p < kPaths; p++) env.mark_unhealthy(p);
  start(e);
  IndexClock base[kPaths];
  index_clocks(env, base);

  // SWAP_REQ of paths 0 and 1 in the last clock of the slot before their
  // release or in its clock 0, with OFF to ADAPT pending. The beat of path 0
  // waits until slot 4, after the starting-vector load at the end of slot 3,
  // and its next release is in slot 5. The beat of path 1 falls in its
  // dispatch slot, before the load.
  const EdgePlan load = {
      "starting-vector load",
      8,
      {{"OFF to ADAPT, SWAP_REQ at slot 2, beat in slot 4", HLD_MODE_OFF, 2, 3, 4, HLD_MODE_ADAPT, 1, kEdgeStoppedRequest, 2,
        4, 0, -1},
       {"OFF to ADAPT, SWAP_REQ at slot 3, beat in slot 3", HLD_MODE_OFF, 3, 8, 4, HLD_MODE_ADAPT, 2, kEdgeStoppedRequest, 3,
        3, 0, -1},
       kEdgeIdle,
       kEdgeIdle}};

  // The MONITOR capture of path 2 in slot 2 sees no valid observed beat, so
  // it ends as an overrun at the boundary of slot 3. Its SWAP_REQ is
  // performed in clock 5, 6 or 7 of slot 2, and MODE OFF is pending.
  const EdgePlan held = {
      "held request",
      5,
      {kEdgeIdle,
       kEdgeIdle,
       {"MONITOR to OFF, SWAP_REQ in capture slot 2, beat in slot 4", HLD_MODE_MONITOR, 2, 8, 4, HLD_MODE_OFF, 2,
        kEdgeStoppedRequest, 2, 4, kSelectClock, 2},
       kEdgeIdle}};

  // As above with the request performed in clock 600 and held. A boundary
  // beat in clock 1, 2 or 3 of slot 3 takes the request only if it was
  // handed over before it, otherwise the next boundary 4,001 beats later.
  const EdgePlan hand_over = {
      "hand-over",
      5,
      {kEdgeIdle,
       kEdgeIdle,
       {"MONITOR to OFF, SWAP_REQ held in capture slot 2, beat in slot 3", HLD_MODE_MONITOR, 2, 8, 4, HLD_MODE_OFF, 2,
        kEdgeSoftware, 3, -1, 2, 2, true},
       kEdgeIdle}};

  EdgeTrace load_trace[2], held_trace[3], hand_trace[3];
  for (int64_t clock : {-1, 0}) edge_run(e, load, clock, base, &load_trace[clock + 1]);
  for (int64_t clock : {-1, 0, 1}) edge_run(e, held, clock, base, &held_trace[clock + 1]);
  for (int64_t clock : {-1, 0, 1}) edge_run(e, hand_over, clock, base, &hand_trace[clock + 1]);

  // Model predictions, counters and bank from the first sweep of each run.
  // Each case must depend on the clock of its request.
  std::vector<EdgeSweep> load_path[2], held_path[3];
  for (int k = 0; k < 2; k++) {
    load_path[k] = relative(load_trace[k][0]);
    env.note("load, clock " + num(k - 1) + ", path 0 predicted " + sweep_text(load_path[k]));
    env.note("load, clock " + num(k - 1) + ", path 1 predicted " + sweep_text(relative(load_trace[k][1])));
  }
  for (int k = 0; k < 3; k++) {
    held_path[k] = relative(held_trace[k][2]);
    env.note("held, SWAP_REQ in clock " + num(kSelectClock + k - 1) + ", path 2 predicted " + sweep_text(held_path[k]));
  }
  // A request of clock 0 holds the change back like one of the clock before, so no load meets an armed
  // software swap. A held request holds it back like one armed in clock 5.
  // DPD_VALID of the first sweep depends on the runs before, so the fields of sweep_text are compared
  env.check(sweep_text(load_path[0]) == sweep_text(load_path[1]),
            "path 0: the model predicts differently for SWAP_REQ in clocks -1 and 0 of slot 2");
  for (int k = 0; k < 2; k++)
    env.check(!outcome_then(load_path[k], 9, 9), "path 0: the model predicts an overrun of the starting-vector load");
  for (int k = 0; k < 3; k++)
    env.check(mode_after_swap(held_path[k], HLD_MODE_OFF, e.cfg.slot_len) == 5,
              "path 2: the model changes the mode before the slot after the swap beat, request in clock " +
                  num(kSelectClock + k - 1));
  for (int k = 0; k < 3; k++) {
    int64_t aim = 3 * int64_t(e.cfg.slot_len) + 2 + k - 1;
    int64_t swap = hand_trace[k][2].back().swap_clock;
    env.note("hand-over, beat in clock " + num(k + 1) + ", path 2 predicted " + sweep_text(relative(hand_trace[k][2])));
    env.check((swap == aim) == (k == 2), "path 2: the model takes the handed-over request at " +
                                             num(swap - 3 * int64_t(e.cfg.slot_len)) + " in slot 3 with a beat in clock " +
                                             num(k + 1));
  }
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Software writes in the clock of a mode change
// ============================================================================
// First slot whose sweep shows the mode, or -1. Sweep k is taken in slot k + 1.
int mode_slot(const std::vector<EdgeSweep>& list, uint32_t mode) {
  for (size_t k = 0; k < list.size(); k++)
    if (((list[k].path_status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == mode) return int(k + 1);
  return -1;
}

std::string response_name(uint32_t resp) { return resp == HLD_RESP_OKAY ? "OKAY" : resp == HLD_RESP_SLVERR ? "SLVERR" : num(resp); }

// Expected outcome of a write in one clock of the change, from the specification
struct WriteExpect {
  bool accepted[3];
  int mode_slot[3];
};

void test_eng_mode_write_edge(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  start(e);
  IndexClock base[kPaths];
  index_clocks(env, base);

  // Every beat is a boundary, so a request of clock 0 is taken in clock 1.
  // Each path changes mode in its own slot and writes in clock 0, 1 or 2 of
  // it. The ADAPT paths release their starting-vector job after the change.
  const EdgePlan requests = {
      "writes in the clock of the change",
      7,
      {{"OFF to ADAPT in slot 2, SWAP_REQ", HLD_MODE_OFF, 3, 8, 4, HLD_MODE_ADAPT, 1, kEdgeRequest, 2},
       {"MONITOR to ADAPT in slot 3, SWAP_REQ", HLD_MODE_MONITOR, 4, 8, 4, HLD_MODE_ADAPT, 2, kEdgeRequest, 3},
       {"ADAPT to MONITOR in slot 4, SWAP_REQ", HLD_MODE_ADAPT, 40, 8, 4, HLD_MODE_MONITOR, 3, kEdgeRequest, 4},
       {"OFF to ADAPT in slot 5, inactive bank write", HLD_MODE_OFF, 6, 8, 4, HLD_MODE_ADAPT, 4, kEdgeLutWrite, 5}}};
  const WriteExpect request_expect[kPaths] = {
      {{true, false, false}, {3, 2, 2}},
      {{true, false, false}, {4, 3, 3}},
      {{false, true, true}, {4, 4, 4}},
      {{true, false, false}, {5, 5, 5}}};

  // The store write changes the starting vector that the job of slot 3 loads
  const EdgePlan store = {
      "coefficient store write in the clock of the change",
      5,
      {kEdgeIdle,
       kEdgeIdle,
       kEdgeIdle,
       {"OFF to ADAPT in slot 2, coefficient store write", HLD_MODE_OFF, 3, 8, 4, HLD_MODE_ADAPT, 1, kEdgeStoreWrite, 2}}};
  const WriteExpect store_expect = {{true, false, false}, {2, 2, 2}};

  for (int64_t clock = 0; clock <= 2; clock++) {
    for (const EdgePlan* plan : {&requests, &store}) {
      EdgeTrace trace;
      EdgeResponses responses{};
      edge_run(e, *plan, clock, base, &trace, &responses);
      for (int p = 0; p < kPaths; p++) {
        const EdgePath& c = plan->path[p];
        if (c.swap == kEdgeNoSwap) continue;
        const WriteExpect& expect = plan == &store ? store_expect : request_expect[p];
        std::string tag = std::string(plan->name) + ", clock " + num(clock) + ", " + path_name(p) + " " + c.name;
        uint32_t wanted = expect.accepted[clock] ? HLD_RESP_OKAY : HLD_RESP_SLVERR;
        env.check(responses[size_t(p)] == wanted,
                  tag + ": write answered " + response_name(responses[size_t(p)]) + ", " + response_name(wanted) + " expected");
        int slot = mode_slot(trace[size_t(p)], c.new_mode);
        env.check(slot == expect.mode_slot[clock], tag + ": the model changes the mode in slot " + num(slot) + ", " +
                                                       num(expect.mode_slot[clock]) + " expected");
        // the starting-vector job commits in the slot after its load
        if (c.new_mode == HLD_MODE_ADAPT && int(c.phase) + 2 <= plan->last_slot)
          env.check((trace[size_t(p)].back().job_status & 0xF) == kHldOutCommitted,
                    tag + ": JOB_STATUS " + hld_hex(trace[size_t(p)].back().job_status) + " after the starting vector");
      }
    }
  }
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Mode change meeting the hand-over of a held request
// ============================================================================
// The MONITOR capture of path 2 in slot 2 holds a SWAP_REQ with ADAPT
// pending. Observed beats are let through from seen_from only, so the
// capture settles and starts late, and they stop at e = seen_until + clock,
// which ends it with a feedback-loss fault. The hand-over at e + 7 falls in
// clock slot_len + clock of slot 2, from the clock before its last up to
// clock 2 of slot 3. Without observed beats the capture overruns and the
// hand-over is clock 2 of slot 3. Every beat is a boundary, so the swap beat
// follows the hand-over at once.
void test_eng_mode_held_edge(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  start(e);
  IndexClock base[kPaths];
  index_clocks(env, base);

  const int64_t slot_len = e.cfg.slot_len;
  const int64_t hand_over = HldEngineModel::kHandOverDelay;
  EdgePath held = {"MONITOR to ADAPT, SWAP_REQ held by the capture of slot 2", HLD_MODE_MONITOR, 2, 8, 4, HLD_MODE_ADAPT,
                   2, kEdgeHeld, -1, -1, 0, 2};
  held.seen_until = slot_len - hand_over;
  held.seen_from = held.seen_until - 1000;
  held.identity = true;
  EdgePath overrun = held;
  overrun.name = "MONITOR to ADAPT, SWAP_REQ held by the capture of slot 2, no observed beat";
  overrun.seen_from = overrun.seen_until = -1;

  const EdgePlan ends = {"capture end", 5, {kEdgeIdle, kEdgeIdle, held, kEdgeIdle}};
  const EdgePlan aborted = {"overrun", 5, {kEdgeIdle, kEdgeIdle, overrun, kEdgeIdle}};

  struct HeldCase {
    const EdgePlan* plan;
    int64_t clock;
    int64_t hand_over;
    int outcome;
    int mode_slot;
  };
  const HeldCase cases[] = {{&ends, -2, 2 * slot_len + slot_len - 2, kHldOutFeedback, 3},
                            {&ends, -1, 2 * slot_len + slot_len - 1, kHldOutFeedback, 4},
                            {&ends, 0, 3 * slot_len, kHldOutFeedback, 4},
                            {&ends, 1, 3 * slot_len + 1, kHldOutFeedback, 4},
                            {&ends, 2, 3 * slot_len + 2, kHldOutFeedback, 4},
                            {&aborted, 0, 3 * slot_len + HldEngineModel::kAbortHandOver, kHldOutOverrun, 4}};

  for (const HeldCase& k : cases) {
    EdgeTrace trace;
    edge_run(e, *k.plan, k.clock, base, &trace);
    const std::vector<EdgeSweep>& list = trace[2];
    std::string tag = std::string(k.plan->name) + ", clock " + num(k.clock) + ", path 2: ";
    env.note(tag + "model " + sweep_text(relative(list)));

    // the swap beat places the hand-over
    int64_t swap = list.back().swap_clock;
    env.check(swap == k.hand_over + 1, tag + "swap beat in clock " + num(swap - 2 * slot_len) + " from slot 2, " +
                                          num(k.hand_over + 1 - 2 * slot_len) + " intended");
    int slot = mode_after_swap(list, HLD_MODE_ADAPT, e.cfg.slot_len);
    env.check(slot == k.mode_slot, tag + "the model changes to ADAPT in slot " + num(slot) + " or after a swap beat, slot " +
                                       num(k.mode_slot) + " with no later swap expected");
    int outcome = -1;
    for (const EdgeSweep& w : list)
      if (int(w.job_status & 0xF) != kHldOutNone) outcome = int(w.job_status & 0xF);
    env.check(outcome == k.outcome, tag + "JOB_STATUS outcome " + num(outcome) + ", " + num(k.outcome) + " expected");
  }
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Last good window read across its update
// ============================================================================
struct WindowWord {
  uint32_t seen = 0;
  uint32_t model = 0;
};

using WindowPass = std::vector<WindowWord>;

uint32_t field24(uint32_t value) { return value & 0xFFFFFFu; }

WindowPass window_pass(HldEnv& env, int p, int words) {
  WindowPass pass;
  for (int k = 0; k < words; k++) {
    auto op = env.post_read(HLD_GOOD_WINDOW(p, 0) + 4u * uint32_t(k));
    bool done = env.wait(op) && op->state == HldAxiOp::DONE;
    env.check(done && op->resp == HLD_RESP_OKAY, "read of " + hld_hex(op->addr) + " answered " + num(done ? op->resp : 0xFF));
    pass.push_back(WindowWord{field24(op->rdata), field24(op->exp_data)});
  }
  return pass;
}

bool same_seen(const WindowPass& a, const WindowPass& b) {
  for (size_t k = 0; k < a.size(); k++)
    if (a[k].seen != b[k].seen) return false;
  return true;
}

bool is_vector(const WindowPass& pass, const std::vector<uint32_t>& vector) {
  for (size_t k = 0; k < pass.size(); k++)
    if (pass[k].seen != vector[k]) return false;
  return true;
}

// Every word is of one of the two vectors, and words of both are present
bool mixes(const WindowPass& pass, const std::vector<uint32_t>& old_vector, const std::vector<uint32_t>& new_vector) {
  bool old_only = false, new_only = false;
  for (size_t k = 0; k < pass.size(); k++) {
    uint32_t v = pass[k].seen;
    if (v != old_vector[k] && v != new_vector[k]) return false;
    old_only = old_only || (v == old_vector[k] && v != new_vector[k]);
    new_only = new_only || (v == new_vector[k] && v != old_vector[k]);
  }
  return old_only && new_only;
}

std::vector<uint32_t> model_vector(const WindowPass& pass) {
  std::vector<uint32_t> vector;
  for (const WindowWord& w : pass) vector.push_back(w.model);
  return vector;
}

void test_eng_window_read(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.lambda = 64;
  for (int p = 0; p < kPaths; p++) e.cfg.mode[p] = HLD_MODE_ADAPT;
  start(e);
  const int words = 2 * e.cfg.num_basis;

  // Each path's third job judges its first candidate, from slot 8 on. In
  // each dispatch slot the window of its path is read from the clock after
  // the capture start: by the two-pass method back to back, and pass by pass.
  int changed = 0, repeated = 0, mixed = 0, methods = 0;
  for (int slot = 8; slot < 16; slot++) {
    int p = slot % kPaths;
    run_to(e, slot, 100);
    std::vector<uint32_t> old_vector = model_vector(window_pass(env, p, words));
    std::vector<WindowPass> passes;
    std::vector<WindowPass> results;
    int64_t stop = e.slot_start(slot + 1) - 4000;
    while (env.now() < stop) {
      int tries = 0;
      WindowPass first, second;
      do {
        first = window_pass(env, p, words);
        second = window_pass(env, p, words);
        passes.push_back(first);
        passes.push_back(second);
        tries++;
      } while (!same_seen(first, second) && tries < 8);
      env.check(same_seen(first, second), path_name(p) + ", slot " + num(slot) + ": two passes disagree after 8 tries");
      results.push_back(second);
      if (tries > 1) repeated++;
      methods++;
    }
    run_to(e, slot + 1, 100);
    std::vector<uint32_t> new_vector = model_vector(window_pass(env, p, words));
    if (new_vector != old_vector) changed++;

    for (const WindowPass& result : results)
      env.check(is_vector(result, old_vector) || is_vector(result, new_vector),
                path_name(p) + ", slot " + num(slot) + ": two agreeing passes return neither the old nor the new vector");
    for (const WindowPass& pass : passes) {
      for (size_t k = 0; k < pass.size(); k++)
        env.check(pass[k].seen == old_vector[k] || pass[k].seen == new_vector[k],
                  path_name(p) + ", slot " + num(slot) + ": window word " + num(int64_t(k)) + " of neither vector");
      if (mixes(pass, old_vector, new_vector)) mixed++;
    }
  }
  env.note("last good window: " + num(changed) + " of 8 dispatch slots change the vector, " + num(methods) +
           " two-pass reads, " + num(repeated) + " of them repeated, " + num(mixed) + " single passes mixing both vectors");
  env.check(changed >= 2, "only " + num(changed) + " dispatch slots change the last good vector, 2 needed");
  env.check(repeated > 0, "no two-pass read met the update of the vector");
  env.check(mixed > 0, "no single pass met the update of the vector");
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
    // the first captured beat enters the actuator ENG_SETTLE clocks after clock 6, the switch clock
    std::string offsets;
    int wrong = 0;
    for (size_t k = 1; k < trace.size(); k++) {
      uint32_t c = trace[k][size_t(p)].capture_index;
      if (c == trace[k - 1][size_t(p)].capture_index) continue;
      int64_t clock = base_clock[p] + int64_t(int32_t(c + HLD_DPD_INDEX_OFFSET - base_index[p]));
      int64_t slot_start = e.slot0 + (clock - e.slot0) / int64_t(e.cfg.slot_len) * int64_t(e.cfg.slot_len);
      int64_t switch_clock = -1;
      for (auto& sw : env.obs.switches)
        if (sw.first == slot_start + kSelectClock && int(sw.second) == p) switch_clock = sw.first;
      int64_t from = switch_clock >= 0 ? switch_clock : slot_start;
      offsets += " " + num(clock - from - int64_t(e.cfg.settle));
      if (switch_clock < 0 || clock != switch_clock + int64_t(e.cfg.settle)) wrong++;
    }
    env.check(wrong == 0, path_name(p) + ": capture starts at" + offsets +
                              " clocks from ENG_SETTLE after the switch in clock 6, 0 expected with a switch in every slot");
    const JobView& last = trace.back()[size_t(p)];
    env.check(last.complete >= 2, path_name(p) + ": MONITOR completed " + num(last.complete) + " jobs");
    env.check((last.path_status & HLD_PATH_STATUS_DPD_VALID) == 0 && last.swap_index == 0, path_name(p) + ": MONITOR swapped a bank");
    env.check(last.nmse < 0, path_name(p) + ": LAST_NMSE " + num(last.nmse) + " not reported");
    env.note(path_name(p) + ": NMSE " + fixed(last.nmse / 256.0, 2) + " dB, outcomes " + list_text(outcomes(trace, p)));
  }
  check_switch_times(e);
  stop_traffic(env);
}

// A fault of a MONITOR job while the last ADAPT candidate is still applied.
// In MONITOR software owns the inactive bank, so the engine arms no swap.
void test_eng_monitor_fault(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  env.mark_unhealthy(0);
  single_path(e, 8000.0);
  Trace trace;
  trace_slots(e, 1, 8, &trace, 1);
  env.check(trace.back()[0].complete >= 3, "no candidate applied by slot 8");

  // MONITOR from slot 9, whose capture loses its feedback
  env.wr_ok(HLD_MODE(0), HLD_MODE_MONITOR);
  Eng* ep = &e;
  env.obs.on_clock = [ep, &env](int64_t clock, uint32_t, int64_t) {
    int64_t since = clock - ep->slot0;
    int slot = int(since / int64_t(ep->cfg.slot_len));
    int64_t in_slot = since % int64_t(ep->cfg.slot_len);
    env.obs.vanish[0] = slot == 9 && in_slot >= 1000 && in_slot < 2000;
  };
  uint32_t bank = env.rd(HLD_PATH_STATUS(0)) & HLD_PATH_STATUS_DPD_BANK;
  Trace monitor;
  trace_slots(e, 9, 12, &monitor, 1);
  env.obs.on_clock = nullptr;
  auto list = outcomes(monitor, 0);
  uint32_t status = env.rd(HLD_PATH_STATUS(0));
  env.check(((status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == HLD_MODE_MONITOR, "path 0 not in MONITOR, PATH_STATUS " + hld_hex(status));
  env.check(count_of(list, 4) >= 1, "no feedback-loss outcome in MONITOR, outcomes " + list_text(list));
  env.check((status & HLD_PATH_STATUS_DPD_BANK) == bank && (status & HLD_PATH_STATUS_SWAP_ARMED) == 0,
            "the engine swapped or armed a bank of a MONITOR path, PATH_STATUS " + hld_hex(status));
  env.note("MONITOR outcomes " + list_text(list));
  stop_traffic(env);
}

// ============================================================================
// Resets in mid-job
// ============================================================================
// Engine registers of one path, read in the engine reset
struct ResetView {
  uint32_t job_status, min_slack, last_nmse, capture_index, faults, misses, complete, gain_ref, path_status;
};

ResetView reset_view(HldEnv& env, int p) {
  return ResetView{env.rd(HLD_JOB_STATUS(p)),  env.rd(HLD_MIN_SLACK(p)),     env.rd(HLD_LAST_NMSE(p)),
                   env.rd(HLD_CAPTURE_INDEX(p)), env.rd(HLD_FAULT_COUNT(p)), env.rd(HLD_MISS_COUNT(p)),
                   env.rd(HLD_COMPLETE_COUNT(p)), env.rd(HLD_GAIN_REF(p)),  env.rd(HLD_PATH_STATUS(p))};
}

struct ResetPoint {
  const char* phase;
  int slot;
  int64_t clock;
};

// Paths 0 and 1 in ADAPT, path 2 in MONITOR. After each engine reset path 0
// loads its starting vector from slot 0, captures in slot 4, solves in slot 5
// and arms its swap in slot 6. Each reset of slot 4 begins in a phase of the
// capture slot or in the first clock after one ends, placed from the first
// transmit clock a and the capture end e of the first pass and the clocks of
// the alignment and accumulation after e. The specification gives no clock
// for the solve, conversion and load, so the solve-slot resets are placed by
// the solve busy bit of ENG_STATUS.
void test_eng_reset_engine(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  e.cfg.mode[0] = e.cfg.mode[1] = HLD_MODE_ADAPT;
  e.cfg.mode[2] = HLD_MODE_MONITOR;
  e.cfg.gain_ref[2] = 0x8000;
  start(e);

  // end of the solve work of path 0 in slot 5
  int64_t solve_end = 0;
  run_to(e, 5, 0);

  // capture of path 0 in slot 4, identical after every reset
  int64_t end_slot = -1, end = -1;
  HldEngineRef* model = env.engine_ref();
  if (!env.check(model && model->capture_end(&end_slot, &end) && end_slot == 4, "no capture end of path 0 in slot 4"))
    return;
  while (env.now() < e.slot_start(5) + int64_t(e.cfg.slot_len) / 2) {
    if ((env.rd(HLD_ENG_STATUS) >> 5) & 1) solve_end = env.now() - e.slot_start(5);
    env.run(20);
  }
  env.check(solve_end > 200, "no solve of path 0 seen in slot 5");

  auto op = env.post_read(HLD_SAMPLE_INDEX(2));
  env.wait(op);
  IndexClock base2{op->rdata, op->ar_hs + 1};

  const int64_t first = end - 64 - 2047;
  const int64_t align_end = end + HldEngineModel::kAlignEnd;
  const int64_t accumulate_end = align_end + HldEngineModel::accumulate_clocks(e.cfg.num_basis);
  env.check(first > kSelectClock + 160 && accumulate_end < int64_t(e.cfg.slot_len) - 1,
            "capture of slot 4 from clock " + num(first) + " with its work up to clock " + num(accumulate_end) +
                " leaves no room for the resets");
  env.note("slot 4: first transmit clock " + num(first) + ", capture end " + num(end) + ", alignment end " +
           num(align_end) + ", accumulation end " + num(accumulate_end));

  const std::vector<ResetPoint> points = {
      {"held software swap", 6, 1500},
      {"settling", 4, (kSelectClock + first) / 2},
      {"the first clock after settling", 4, first},
      {"capture", 4, (first + end) / 2},
      {"the first clock after the capture", 4, end + 1},
      {"alignment", 4, (end + align_end) / 2},
      {"the first clock after the alignment", 4, align_end + 1},
      {"accumulation", 4, (align_end + accumulate_end) / 2},
      {"the first clock after the accumulation", 4, accumulate_end + 1},
      {"solve", 5, 800},
      {"load", 5, std::max<int64_t>(solve_end - 60, 900)},
      {"swap armed", 6, 2000},
  };
  for (const ResetPoint& point : points) {
    std::string where = std::string("reset in ") + point.phase + ": ";
    bool held_swap = std::string(point.phase) == "held software swap";
    bool armed_swap = std::string(point.phase) == "swap armed";
    if (held_swap) {
      run_to(e, point.slot, 0);
      load_identity(env, 2);
      run_to(e, point.slot, 1000);
      env.check(env.write(HLD_SWAP_REQ(2), 1) == HLD_RESP_OKAY, where + "SWAP_REQ of the MONITOR path refused");
    }
    if (armed_swap) {
      // the swap armed in slot 6 waits for a boundary about 1.3 slots later
      run_to(e, point.slot - 1, int64_t(e.cfg.slot_len) / 2);
      env.wr_ok(HLD_BOUNDARY_PERIOD(0), uint32_t(e.cfg.slot_len * 2));
    }
    run_to(e, point.slot, point.clock - 160);
    ResetView before[kPaths];
    for (int p = 0; p < kPaths; p++) before[p] = reset_view(env, p);
    uint32_t irq_before = env.rd(HLD_IRQ_RAW);
    uint32_t mu = env.rd(HLD_ENG_MU);

    // the reset begins in the clock after the write is performed
    const int64_t aim = e.slot_start(point.slot) + point.clock;
    auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
    env.wait(assert_reset);
    int64_t reset_first = assert_reset->perform + 1;
    env.check(reset_first == aim, where + "reset began " + num(reset_first - aim) + " clocks from slot " + num(point.slot) +
                                      " clock " + num(point.clock));
    env.run(20);

    // in the reset
    ResetView held[kPaths];
    for (int p = 0; p < kPaths; p++) held[p] = reset_view(env, p);
    env.check(env.rd(HLD_ENG_SLOT_INDEX) == 0, where + "ENG_SLOT_INDEX not 0");
    env.check(env.rd(HLD_ENG_STATUS) == 0, where + "ENG_STATUS not 0");
    for (int p = 0; p < 3; p++) {
      const ResetView &b = before[p], &h = held[p];
      std::string name = where + path_name(p) + ": ";
      env.check(h.job_status == 0 && (h.min_slack & 0xFF) == 0x7F && h.last_nmse == 0 && h.capture_index == 0,
                name + "JOB_STATUS, MIN_SLACK, LAST_NMSE or CAPTURE_INDEX not at its reset value");
      env.check(h.faults == b.faults && h.misses == b.misses && h.complete == b.complete,
                name + "FAULT_COUNT, MISS_COUNT or COMPLETE_COUNT changed");
      env.check(h.gain_ref == b.gain_ref, name + "GAIN_REF changed");
      env.check(((h.path_status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == HLD_MODE_OFF &&
                    ((h.path_status >> HLD_PATH_STATUS_MODE_REQ_SHIFT) & 3) == e.cfg.mode[p],
                name + "effective MODE not OFF or MODE_REQ lost, PATH_STATUS " + hld_hex(h.path_status));
    }
    env.check((env.rd(HLD_IRQ_RAW) & irq_before) == irq_before, where + "interrupt flags cleared");
    env.check(env.rd(HLD_ENG_MU) == mu && env.rd(HLD_COEF_STORE(0, 0)) == 65536, where + "configuration lost");
    if (armed_swap)
      env.check((held[0].path_status & HLD_PATH_STATUS_SWAP_ARMED) != 0, where + "the armed swap of path 0 was dropped");
    if (point.slot == 5)
      env.check((held[0].path_status & HLD_PATH_STATUS_SWAP_ARMED) == 0, where + "a swap was armed for the abandoned load");
    // software owns the inactive bank while the effective mode is OFF
    env.check(env.write(HLD_DPD_TERM_CFG(0, 7), 0) == (armed_swap ? HLD_RESP_SLVERR : HLD_RESP_OKAY),
              where + "inactive bank write in the reset answered against section 3.1");

    // release, with a read and an observed beat in the first clock after it
    auto release = env.post_write(HLD_CTRL, 0);
    env.run_until([&]() { return release->perform >= 0; }, 4000, "engine reset release");
    int64_t first = release->perform + 1;
    auto read = env.post_read(HLD_ENG_SLOT_INDEX, first, true);
    env.wait(read);
    env.wait(release);
    bool accepted = read->ar_hs == first && env.obs_taken(first);
    if (env.check(accepted, where + "read or observed beat in the first clock after the reset not accepted"))
      env.cover("access in the first clock after an engine reset");
    env.check(read->rdata == 0, where + "ENG_SLOT_INDEX after the engine reset reads " + num(read->rdata));
    e.resets.push_back({reset_first, first});
    e.slot0 = first;

    if (held_swap) {
      // handed to the path in the second clock of the reset, armed from the third
      env.run(200);
      int64_t swap_clock = base2.clock + int64_t(int32_t(env.rd(HLD_SWAP_INDEX(2)) + HLD_DPD_INDEX_OFFSET - base2.value));
      env.check(swap_clock == reset_first + 2, where + "swap beat " + num(swap_clock - reset_first) +
                                                   " clocks after the reset began, 2 expected");
    }

    // nothing counted for the abandoned work
    run_to(e, 0, 3000);
    for (int p = 0; p < 3; p++) {
      ResetView now = reset_view(env, p);
      env.check(now.faults == held[p].faults && now.misses == held[p].misses && now.complete == held[p].complete &&
                    (now.job_status & 0xF) == 0,
                where + path_name(p) + ": an outcome or a count after the reset for abandoned work");
    }
    if (armed_swap) {
      uint32_t status = env.rd(HLD_PATH_STATUS(0));
      env.check((status & HLD_PATH_STATUS_SWAP_ARMED) != 0 && ((status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == HLD_MODE_OFF,
                where + "swap no longer armed, or MODE left OFF with it armed, PATH_STATUS " + hld_hex(status));
      uint32_t complete = env.rd(HLD_COMPLETE_COUNT(0));
      while ((env.rd(HLD_PATH_STATUS(0)) & HLD_PATH_STATUS_SWAP_ARMED) && env.now() < e.slot_start(3)) env.run(500);
      env.check((env.rd(HLD_PATH_STATUS(0)) & HLD_PATH_STATUS_SWAP_ARMED) == 0, where + "swap not taken");
      env.run(100);
      env.check(env.rd(HLD_COMPLETE_COUNT(0)) == complete, where + "the swap armed before the reset counted a completion");
      env.wr_ok(HLD_BOUNDARY_PERIOD(0), 1);
    }
  }

  // jobs resume after the last reset
  Trace after;
  trace_slots(e, 1, 9, &after, 7);
  for (int p = 0; p < 3; p++)
    env.check(after.back()[size_t(p)].complete > after.front()[size_t(p)].complete,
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

// ----------------------------------------------------------------------------
// Engine resets in the solve slot
// ----------------------------------------------------------------------------
using SolveWatch = HldSolveWatch;

SolveWatch watch_solve(Eng& e, int slot, bool commit) {
  run_to(e, slot, 0);
  return hld_watch_solve(e.env, e.slot_start(slot), e.slot_start(slot + 1) - 200, commit);
}

std::string watch_text(const SolveWatch& w) { return hld_watch_text(w); }

// JOB_STATUS of path 0 polled through one slot until it shows the outcome
SolveWatch watch_outcome(Eng& e, int slot, int outcome) {
  run_to(e, slot, 0);
  return hld_watch_outcome(e.env, e.slot_start(slot), e.slot_start(slot + 1) - 200, outcome);
}

int64_t event_first(const SolveWatch& w) { return hld_event_first(w); }

// engine reset with writes made while it is held, no checks
void reset_and_write(Eng& e, const std::vector<std::pair<uint32_t, uint32_t>>& writes) {
  HldEnv& env = e.env;
  auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wait(assert_reset);
  int64_t reset_first = assert_reset->perform + 1;
  for (auto& w : writes) env.wr_ok(w.first, w.second);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  e.resets.push_back({reset_first, release->perform + 1});
  e.slot0 = release->perform + 1;
}

// One engine reset beginning in the given clock of a solve slot of path 0,
// checked against section 3.1. The registers of the path are read before
// the solve slot, because JOB_STATUS may take the committed outcome at any
// clock of it. busy is the solve busy bit expected in the clock before the
// reset, -1 where it may be either.
void solve_slot_reset(Eng& e, const ResetPoint& point, int busy) {
  HldEnv& env = e.env;
  std::string where = std::string("reset in ") + point.phase + " (slot " + num(point.slot) + " clock " +
                      num(point.clock) + "): ";
  run_to(e, point.slot - 1, int64_t(e.cfg.slot_len) - 400);
  ResetView before = reset_view(env, 0);
  uint32_t irq_before = env.rd(HLD_IRQ_RAW);
  uint32_t mu = env.rd(HLD_ENG_MU);

  const int64_t aim = e.slot_start(point.slot) + point.clock;
  run_to(e, point.slot, point.clock - 40);
  auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
  auto status = env.post_read(HLD_ENG_STATUS, aim - 2, true);
  env.wait(assert_reset);
  env.wait(status);
  int64_t reset_first = assert_reset->perform + 1;
  env.check(reset_first == aim, where + "reset began " + num(reset_first - aim) + " clocks from its aim");
  bool solving = ((status->rdata >> 5) & 1) != 0;
  env.check(status->ar_hs + 1 == aim - 1 && (busy < 0 || solving == (busy == 1)),
            where + "placement: ENG_STATUS " + hld_hex(status->rdata) + " sampled " + num(aim - status->ar_hs - 1) +
                " clocks before the reset, solve busy " + (busy == 1 ? "expected" : "not expected"));
  env.run(20);

  // in the reset
  ResetView held = reset_view(env, 0);
  env.check(env.rd(HLD_ENG_SLOT_INDEX) == 0, where + "ENG_SLOT_INDEX not 0");
  env.check(env.rd(HLD_ENG_STATUS) == 0, where + "ENG_STATUS not 0");
  env.check(held.job_status == 0 && (held.min_slack & 0xFF) == 0x7F && held.last_nmse == 0 && held.capture_index == 0,
            where + "JOB_STATUS, MIN_SLACK, LAST_NMSE or CAPTURE_INDEX not at its reset value");
  env.check(held.faults == before.faults && held.misses == before.misses && held.complete == before.complete,
            where + "FAULT_COUNT, MISS_COUNT or COMPLETE_COUNT changed");
  env.check(held.gain_ref == before.gain_ref, where + "GAIN_REF changed");
  env.check(((held.path_status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == HLD_MODE_OFF &&
                ((held.path_status >> HLD_PATH_STATUS_MODE_REQ_SHIFT) & 3) == HLD_MODE_ADAPT,
            where + "effective MODE not OFF or MODE_REQ lost, PATH_STATUS " + hld_hex(held.path_status));
  const uint32_t bank = HLD_PATH_STATUS_DPD_BANK | HLD_PATH_STATUS_DPD_VALID;
  env.check((held.path_status & HLD_PATH_STATUS_SWAP_ARMED) == 0, where + "a swap was armed for the abandoned job");
  env.check((held.path_status & bank) == (before.path_status & bank),
            where + "bank select or valid flag changed, PATH_STATUS " + hld_hex(before.path_status) + " before, " +
                hld_hex(held.path_status) + " in the reset");
  env.check((env.rd(HLD_IRQ_RAW) & irq_before) == irq_before, where + "interrupt flags cleared");
  env.check(env.rd(HLD_ENG_MU) == mu && env.rd(HLD_COEF_STORE(0, 0)) == 65536, where + "configuration lost");
  env.check(env.rd(HLD_GOOD_WINDOW(0, 0)) == 65536 && env.rd(HLD_GOOD_WINDOW(0, 0) + 4) == 0,
            where + "last good vector of path 0 changed");
  env.check(env.write(HLD_DPD_TERM_CFG(0, 7), 0) == HLD_RESP_OKAY, where + "inactive bank write refused in the reset");

  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  e.resets.push_back({reset_first, release->perform + 1});
  e.slot0 = release->perform + 1;

  // nothing counted for the abandoned job, the next one starts again
  run_to(e, 0, 3000);
  ResetView now = reset_view(env, 0);
  env.check(now.faults == held.faults && now.misses == held.misses && now.complete == held.complete &&
                (now.job_status & 0xF) == 0,
            where + "an outcome or a count after the reset for the abandoned job");
  env.check((now.path_status & (bank | HLD_PATH_STATUS_SWAP_ARMED)) == (before.path_status & bank),
            where + "bank, valid flag or armed swap changed after the reset, PATH_STATUS " + hld_hex(now.path_status));
}

struct GoodWord {
  int32_t re, im;
  // entry 0 of the solve window, read in the same reset
  int32_t solve_re, solve_im;
};

// Engine reset placed to begin in the given clock of slot 1, with the words
// of basis 0 of the last good window of path 0 and of the solve window read
// while it is held
GoodWord reset_in_load_slot(Eng& e, int64_t clock) {
  HldEnv& env = e.env;
  const int64_t aim = e.slot_start(1) + clock;
  run_to(e, 1, clock - 40);
  auto assert_reset = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true);
  env.wait(assert_reset);
  int64_t reset_first = assert_reset->perform + 1;
  env.check(reset_first == aim, "reset in slot 1 clock " + num(clock) + " began " + num(reset_first - aim) +
                                    " clocks from its aim");
  env.run(20);
  GoodWord word{int32_t(env.rd(HLD_GOOD_WINDOW(0, 0))), int32_t(env.rd(HLD_GOOD_WINDOW(0, 0) + 4)),
                int32_t(env.rd(HLD_SOLVE_WINDOW(0))), int32_t(env.rd(HLD_SOLVE_WINDOW(0) + 4))};
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  e.resets.push_back({reset_first, release->perform + 1});
  e.slot0 = release->perform + 1;
  return word;
}

// Section 5.7: a starting vector becomes the last good vector in the clock
// in which its load ends, so an engine reset after that clock keeps it and
// one up to that clock keeps the vector before. Each pass first loads 65536
// whole, then writes 60000 in a reset and cuts its load at one clock. The
// load end is known to lie in first .. last, so each reset up to first must
// show the old vector, each one after last the new, and the window may
// change exactly once across the clocks in between.
//
// The load carries the converted set, so it never ends before the
// conversion that moves the solve window. Section 3.1 abandons a load still
// in flight in the first clock of the reset, so after every reset the last
// good window may show the new vector only where the solve window shows it
// too. This tells the load-end clock apart, which the single change of the
// last good window cannot.
void check_load_end_vector(Eng& e, int64_t first, int64_t last) {
  HldEnv& env = e.env;
  const int32_t old_vector = 65536, new_vector = 60000;
  std::vector<int64_t> clocks = {first - 16};
  for (int64_t clock = first - 1; clock <= last + 1; clock++) clocks.push_back(clock);
  clocks.push_back((last + e.cfg.slot_len) / 2);

  int64_t switched = -1;
  bool reverted = false;
  std::string seen, solve_seen;
  for (int64_t clock : clocks) {
    reset_and_write(e, {{HLD_COEF_STORE(0, 0), uint32_t(old_vector)}});
    run_to(e, 2, 100);
    env.check(env.rd(HLD_GOOD_WINDOW(0, 0)) == uint32_t(old_vector), "starting vector 65536 not the last good vector");
    env.check(env.rd(HLD_SOLVE_WINDOW(0)) == uint32_t(old_vector), "starting vector 65536 not in the solve window");
    reset_and_write(e, {{HLD_COEF_STORE(0, 0), uint32_t(new_vector)}});
    GoodWord word = reset_in_load_slot(e, clock);
    seen += " " + num(clock) + ":" + num(word.re);
    solve_seen += " " + num(clock) + ":" + num(word.solve_re);
    env.check(word.im == 0 && (word.re == old_vector || word.re == new_vector),
              "last good vector " + num(word.re) + "," + num(word.im) + " after a reset in slot 1 clock " + num(clock));
    env.check(word.solve_im == 0 && (word.solve_re == old_vector || word.solve_re == new_vector),
              "solve window " + num(word.solve_re) + "," + num(word.solve_im) + " after a reset in slot 1 clock " +
                  num(clock));
    env.check(word.re != new_vector || word.solve_re == new_vector,
              "reset in slot 1 clock " + num(clock) + ": last good window " + num(word.re) + ", solve window " +
                  num(word.solve_re) + ", the load ended without its conversion");
    // the reset begins in clock r, so a load that ends in clock r is cut
    if (clock <= first) env.check(word.re == old_vector, "reset in clock " + num(clock) + ", before the load end, took the new vector");
    if (clock > last) env.check(word.re == new_vector, "reset in clock " + num(clock) + ", after the load end, kept the old vector");
    if (word.re == new_vector && switched < 0) switched = clock;
    if (word.re == old_vector && switched >= 0) reverted = true;
  }
  env.note("last good vector after a reset at slot-1 clock:" + seen);
  env.note("solve window after a reset at slot-1 clock:" + solve_seen);
  env.check(switched >= 0 && !reverted, "last good vector did not change exactly once across the load end");
  if (switched >= 0) env.note("starting-vector load ends in slot-1 clock " + num(switched - 1));

  reset_and_write(e, {{HLD_COEF_STORE(0, 0), uint32_t(old_vector)}});
}

// Sections 3.1 and 6.7: a conversion fault ends the job before the reset, so
// it stays counted with its JOB_FAULT flag, while the reset clears
// JOB_STATUS. A reset in the conversion, before the fault, counts nothing.
void check_fault_then_reset(Eng& e, int64_t fault_first, int64_t fault_last) {
  HldEnv& env = e.env;
  const int64_t len = e.cfg.slot_len;
  for (int64_t clock : {fault_first - 200, fault_last + 8, (fault_last + len) / 2}) {
    std::string where = "conversion fault, reset in slot 1 clock " + num(clock) + ": ";
    reset_and_write(e, {{HLD_ENG_BASIS(0), 1u << 3}, {HLD_COEF_STORE(0, 0), 133000}});
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_JOB_FAULT(0));
    run_to(e, 0, 3000);
    ResetView before = reset_view(env, 0);
    reset_in_load_slot(e, clock);
    const bool counted = clock > fault_last;
    run_to(e, 0, 40);
    ResetView after = reset_view(env, 0);
    uint32_t irq = env.rd(HLD_IRQ_RAW);
    env.check(after.faults == before.faults + (counted ? 1 : 0),
              where + "FAULT_COUNT " + num(before.faults) + " before, " + num(after.faults) + " after");
    env.check(((irq & HLD_IRQ_JOB_FAULT(0)) != 0) == counted, where + "JOB_FAULT flag " + hld_hex(irq));
    env.check(after.job_status == 0 && after.misses == before.misses && after.complete == before.complete,
              where + "JOB_STATUS " + hld_hex(after.job_status) + " after the reset, or a miss or completion counted");
  }
  reset_and_write(e, {{HLD_ENG_BASIS(0), basis_word(0)}, {HLD_COEF_STORE(0, 0), 65536}});
}

// Path 0 alone in ADAPT at one basis function. After each engine reset it
// converts and loads its starting vector in slot 1, swaps in slot 2,
// captures in slot 4, solves, converts and loads in slot 5 and swaps in
// slot 6. The specification gives no clocks for this work, so the resets
// are placed by three clocks measured from outside:
//
// * the committed outcome of the starting vector, which section 5.7 puts
//   in the clock in which its load ends;
// * the conversion fault of a starting vector whose last bin overflows,
//   which comes before the end of the conversion and so before the load;
// * the end of the solve busy bit of ENG_STATUS in slot 5, which lies as
//   far after the end of the starting-vector load in slot 1 as the solve
//   of the refresh takes beyond the copy of the starting vector. The copy
//   can take longer, so the difference can be negative.
//
// The placement assumes that the conversion and the load take the same
// clocks in every pass and for both kinds of job. A pass whose copy lands in
// the set slot that the solve window shows can take longer, and the resets
// around the load end accept either outcome, so the sweep holds for it.
// Every clock in which the starting-vector load can end is swept, so one
// reset begins in its last clock and one in the first clock after it.
void test_eng_reset_solve_slot(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  start(e);
  const int64_t len = e.cfg.slot_len;

  SolveWatch load = watch_solve(e, 1, true);
  SolveWatch refresh = watch_solve(e, 5, false);
  env.note("starting vector in slot 1: " + watch_text(load));
  env.note("refresh in slot 5: " + watch_text(refresh));
  if (!env.check(load.busy_first >= 0 && load.status_new >= 0 && refresh.busy_first >= 0 && refresh.busy_last >= 0,
                 "no starting-vector load or refresh solve of path 0 seen"))
    return;

  // power 1 at 133,000 overflows bin 63 alone: (133000 * 32512 + 2^14) >> 15 = 131,960
  reset_and_write(e, {{HLD_ENG_BASIS(0), 1u << 3}, {HLD_COEF_STORE(0, 0), 133000}});
  SolveWatch fault = watch_outcome(e, 1, kHldOutConversion);
  env.note("conversion fault in slot 1: JOB_STATUS old at " + num(fault.status_old) + ", conversion at " +
           num(fault.status_new));
  if (!env.check(fault.status_new >= 0, "no conversion fault of the starting vector seen")) return;

  // The model cannot yet place this fault against a reset, so this slot must
  // end before the next one.
  run_to(e, 2, 100);
  reset_and_write(e, {{HLD_ENG_BASIS(0), basis_word(0)}, {HLD_COEF_STORE(0, 0), 65536}});

  const int64_t load_end_first = event_first(load), load_end_last = load.status_new;
  const int64_t convert = event_first(fault) - 8;
  const int64_t solve = refresh.busy_last - load.busy_last;
  // The model places work cut by a reset by these clocks, which the
  // specification leaves open.
  const int64_t fault_first = event_first(fault), fault_last = fault.status_new;
  if (HldEngineRef* model = env.engine_ref())
    model->set_solve_end_clocks(load_end_first, load_end_last, fault_first, fault_last, solve);
  env.check(convert > load.busy_first && convert < load_end_first - 40,
            "conversion fault at clock " + num(fault.status_new) + " leaves no room for a reset in the conversion");

  std::vector<std::pair<ResetPoint, int>> points = {
      {{"the conversion of the starting vector", 1, convert}, 1},
      {{"the load of the starting vector", 1, load_end_first - 16}, 1},
  };
  for (int64_t clock = load_end_first; clock <= load_end_last + 1; clock++)
    points.push_back({{"the end of the starting-vector load", 1, clock}, -1});
  points.push_back({{"the starting-vector slot after the load", 1, (load_end_last + len) / 2}, 0});
  points.push_back({{"the last clock of the starting-vector slot", 1, len - 1}, 0});
  points.push_back({{"the solve of the refresh", 5, std::max<int64_t>(solve / 2, refresh.busy_first + 1)}, 1});
  points.push_back({{"the conversion of the refresh", 5, convert + solve}, 1});
  points.push_back({{"the load of the refresh", 5, load_end_first - 16 + solve}, 1});
  points.push_back({{"the first clocks after the refresh load", 5, load_end_last + 1 + solve}, 0});
  points.push_back({{"the refresh slot after the load", 5, (load_end_last + solve + len) / 2}, 0});
  points.push_back({{"the last clock of the refresh slot", 5, len - 1}, 0});
  std::string placed;
  for (auto& point : points) placed += " " + num(point.first.slot) + ":" + num(point.first.clock);
  env.note("resets at slot:clock" + placed);
  for (auto& point : points) solve_slot_reset(e, point.first, point.second);

  // the starting vector loads again after the resets, and jobs complete
  uint32_t complete = env.rd(HLD_COMPLETE_COUNT(0));
  SolveWatch again = watch_solve(e, 1, true);
  env.note("starting vector after the resets: " + watch_text(again));
  env.check(again.busy_first >= 0 && again.busy_last >= 0 && again.status_new >= 0,
            "no starting-vector load committed in slot 1 after the resets: " + watch_text(again));
  run_to(e, 7, 0);
  env.check(env.rd(HLD_COMPLETE_COUNT(0)) >= complete + 2, "path 0: jobs did not complete after the engine resets");
  check_switch_times(e);
  stop_traffic(env);
}

// Path 0 alone in ADAPT at one basis function, as in eng_reset_solve_slot,
// with the load end and the conversion fault of its starting vector measured
// first and given to the model. Engine resets then cut a new starting vector
// around its load end and follow a conversion fault.
void test_eng_reset_load_end(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.gmp = false;
  e.cfg.num_basis = 1;
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  start(e);

  SolveWatch load = watch_solve(e, 1, true);
  env.note("starting vector in slot 1: " + watch_text(load));
  if (!env.check(load.status_new >= 0, "no starting-vector load of path 0 seen")) return;

  // The model publishes JOB_STATUS at the end of the solve slot, so that slot
  // must end before the next reset.
  run_to(e, 2, 100);

  // power 1 at 133,000 overflows bin 63 alone
  reset_and_write(e, {{HLD_ENG_BASIS(0), 1u << 3}, {HLD_COEF_STORE(0, 0), 133000}});
  SolveWatch fault = watch_outcome(e, 1, kHldOutConversion);
  env.note("conversion fault in slot 1: JOB_STATUS old at " + num(fault.status_old) + ", conversion at " +
           num(fault.status_new));
  if (!env.check(fault.status_new >= 0, "no conversion fault of the starting vector seen")) return;
  run_to(e, 2, 100);
  reset_and_write(e, {{HLD_ENG_BASIS(0), basis_word(0)}, {HLD_COEF_STORE(0, 0), 65536}});

  const int64_t load_first = event_first(load), load_last = load.status_new;
  const int64_t fault_first = event_first(fault), fault_last = fault.status_new;
  if (HldEngineRef* model = env.engine_ref()) model->set_solve_end_clocks(load_first, load_last, fault_first, fault_last, 0);
  check_load_end_vector(e, load_first, load_last);
  check_fault_then_reset(e, fault_first, fault_last);
  check_switch_times(e);
  stop_traffic(env);
}

// ============================================================================
// Random mix
// ============================================================================
enum EventKind { kVanish, kSaturate, kCarrierOff, kPathReset, kModeChange, kSwapRequest, kBackpressure, kEngineReset };

const char* event_name(int kind) {
  static const char* names[] = {"feedback vanishes", "feedback saturates", "carrier disabled", "path reset",
                                "mode change",       "swap request",       "DAC backpressure", "engine reset"};
  return names[kind];
}

struct RandomEvent {
  int kind;
  int path;
  int slot;
  int64_t clock;
};

struct RandomPlan {
  EngConfig cfg;
  std::vector<RandomEvent> events;
  uint32_t event_paths = 0;
  int trace_from = 0;
  int last_slot = 0;
};

// Every slot holds at most one release, so each path's capture instants
// depend on its own jobs alone (section 6.1).
RandomPlan random_plan(HldRng& rng) {
  RandomPlan plan;
  EngConfig& c = plan.cfg;
  c.gmp = rng.chance(0.5);
  c.num_basis = rng.range(1, 2);
  c.rms = rng.range(5000, 9000);
  // The shared receiver leaks the previously selected path into the new one.
  // A transient of 60 samples leaves no trace in any bit of the observed
  // window, so the receiver itself couples no paths in the twin comparison.
  c.transient = 60.0;
  // the feedback floor of the low-drive tests, as the lowest level reaches it
  c.obs_power_min = 0x20;
  uint32_t period = uint32_t(rng.range(4, 5));
  std::vector<uint32_t> phases;
  for (uint32_t k = 0; k < period; k++) phases.push_back(k);
  for (size_t k = phases.size() - 1; k > 0; k--) std::swap(phases[k], phases[size_t(rng.range(0, int(k)))]);
  for (int p = 0; p < kPaths; p++) {
    c.mode[p] = HLD_MODE_ADAPT;
    c.period[p] = period;
    c.deadline[p] = uint32_t(rng.range(2, int(period)));
    c.phase[p] = phases[size_t(p)];
  }

  // one to three paths take the path events, the others stay clean
  int count = rng.range(1, 3);
  std::vector<int> order = {0, 1, 2, 3};
  for (int k = 3; k > 0; k--) std::swap(order[size_t(k)], order[size_t(rng.range(0, k))]);
  for (int k = 0; k < count; k++) plan.event_paths |= 1u << order[size_t(k)];

  // Events follow each other 4,000 to 8,000 clocks apart, a feedback event
  // in the observed window of the next ADAPT capture of its path. The engine
  // reset falls between two of them and restarts the slot count, so the
  // events after it start again one period in.
  const int kinds[] = {kVanish, kSaturate, kCarrierOff, kPathReset, kModeChange, kSwapRequest, kBackpressure};
  const int64_t kLatest = 24000;
  int reset_after = rng.range(2, 5), slot = int(period);
  int64_t clock = 0;
  auto advance = [&]() {
    clock += rng.range(4000, 8000);
    if (clock > kLatest) {
      slot++;
      clock = rng.range(1000, 5000);
    }
  };
  for (int k = 0; k < 7; k++) {
    RandomEvent ev;
    ev.kind = kinds[k];
    ev.path = order[size_t(rng.range(0, count - 1))];
    if (ev.kind == kVanish || ev.kind == kSaturate) {
      int first = slot + 1;
      ev.slot = first + int((c.phase[ev.path] + period - uint32_t(first) % period) % period);
      ev.clock = kSelectClock + int64_t(c.settle) + 64 + rng.range(0, 1500);
      slot = ev.slot;
      clock = ev.clock + 1200;
    } else {
      advance();
      ev.slot = slot;
      ev.clock = clock;
    }
    plan.events.push_back(ev);
    if (k + 1 == reset_after) {
      // After the work of the slot, where every job has either ended or waits for its solve. The
      // accumulation of a capture that ends near clock 2,400 ends by clock 28,000, inside the slot.
      int64_t work = 2400 + HldEngineModel::kAlignEnd + HldEngineModel::accumulate_clocks(c.num_basis);
      plan.events.push_back(RandomEvent{kEngineReset, 0, slot + 1, work + rng.range(100, 600)});
      slot = int(period);
      clock = 0;
    }
  }
  plan.trace_from = slot + 1;
  plan.last_slot = slot + 3;
  return plan;
}

// carriers 0 and 1 on every path, thresholds near the signal peaks
void random_carriers(HldEnv& env, double rms) {
  for (int p = 0; p < kPaths; p++) {
    uint32_t thresh = uint32_t(rms * 2.2);
    env.wr_ok(HLD_CFR_THRESH1(p), thresh);
    env.wr_ok(HLD_CFR_THRESH2(p), thresh);
    const double centre[2] = {-15.0, 15.0};
    for (uint32_t c = 0; c < 2; c++) {
      env.wr_ok(HLD_CAR_CTRL(p, c), HLD_CAR_CTRL_ENABLE);
      env.wr_ok(HLD_CAR_FREQ(p, c), uint16_t(int16_t(std::lround(centre[c] * 65536.0 / 368.64))));
      env.wr_ok(HLD_CAR_WEIGHT(p, c), 3500);
      double fc = 0.5 * 40.0 / 368.64;
      for (uint32_t d = 0; d < HLD_PROTO_LEN; d++) {
        double x = 2.0 * fc * d;
        double sinc = d == 0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
        double window = 0.5 + 0.5 * std::cos(M_PI * d / 25.0);
        env.wr_ok(HLD_CAR_PROTO(p, c, d), uint16_t(int16_t(std::lround(32767.0 * sinc * window))));
      }
    }
    env.wr_ok(HLD_CFR_COMMIT(p), 1);
  }
}

void random_run(HldEnv& env, const RandomPlan& plan, bool path_events, RunRecord* out) {
  Eng e(env);
  e.cfg = plan.cfg;
  random_carriers(env, plan.cfg.rms);
  start(e);
  if (path_events)
    for (int p = 0; p < kPaths; p++)
      if ((plan.event_paths >> p) & 1) env.mark_unhealthy(p);

  // feedback windows follow the slot count of the current engine epoch
  Eng* ep = &e;
  auto vanish = std::make_shared<std::array<int64_t, 3>>(std::array<int64_t, 3>{-1, -1, -1});
  auto saturate = std::make_shared<std::array<int64_t, 3>>(std::array<int64_t, 3>{-1, -1, -1});
  env.obs.on_clock = [ep, vanish, saturate, &env](int64_t clock, uint32_t, int64_t) {
    for (int p = 0; p < kPaths; p++) {
      env.obs.vanish[p] = (*vanish)[2] == p && clock >= (*vanish)[0] && clock < (*vanish)[1];
      env.obs.overdrive[p] = (*saturate)[2] == p && clock >= (*saturate)[0] && clock < (*saturate)[1] ? 5.0 : 1.0;
    }
    (void)ep;
  };

  std::vector<std::string> done;
  for (const RandomEvent& ev : plan.events) {
    if (ev.kind != kEngineReset && !path_events) continue;
    int64_t at = e.slot_start(ev.slot) + ev.clock;
    if (!env.check(at > env.now(), std::string(event_name(ev.kind)) + " planned for clock " + num(at) + " already passed")) continue;
    run_to(e, ev.slot, ev.clock);
    int p = ev.path;
    switch (ev.kind) {
      case kVanish: *vanish = {at, at + 1200, p}; break;
      case kSaturate: *saturate = {at, at + 1200, p}; break;
      case kCarrierOff:
        env.wr_ok(HLD_CAR_CTRL(p, 1), 0);
        env.wr_ok(HLD_CFR_COMMIT(p), 1);
        break;
      case kPathReset:
        env.wr_ok(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET);
        env.run(40);
        env.wr_ok(HLD_PATH_CTRL(p), 0);
        env.cover("path reset in an engine test");
        break;
      case kModeChange: env.wr_ok(HLD_MODE(p), HLD_MODE_MONITOR); break;
      case kSwapRequest: env.write(HLD_SWAP_REQ(p), 1); break;
      case kBackpressure:
        env.dac[p].ready = 0.6;
        env.run(3000);
        env.dac[p].ready = 1.0;
        break;
      case kEngineReset: {
        // fixed clocks, so both runs reset in the same clocks
        auto set = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, at, true);
        env.wait(set);
        auto clear = env.post_write(HLD_CTRL, 0, set->perform + 300, true);
        env.wait(clear);
        e.resets.push_back({set->perform + 1, clear->perform + 1});
        e.slot0 = clear->perform + 1;
        env.note("engine reset from clock " + num(set->perform + 1) + ", slot 0 from clock " + num(e.slot0) + ", slots of " +
                 num(e.cfg.slot_len) + " clocks");
        break;
      }
      default: break;
    }
    done.push_back(std::string(event_name(ev.kind)) + (ev.kind == kEngineReset ? "" : " on " + path_name(p)) + " in slot " +
                   num(ev.slot) + " clock " + num(ev.clock));
  }
  Trace trace;
  trace_slots(e, plan.trace_from, plan.last_slot, &trace);
  for (int p = 0; p < kPaths; p++) {
    if (!((plan.event_paths >> p) & 1) || !path_events) continue;
    std::string text;
    for (auto& row : trace)
      text += " " + num(row[size_t(p)].slot) + ":" + num((row[size_t(p)].path_status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) + "/" +
              hld_hex(row[size_t(p)].status);
    env.note(path_name(p) + ": slot:mode/JOB_STATUS" + text);
  }
  env.obs.on_clock = nullptr;
  for (auto& line : done) env.note(line);
  for (int p = 0; p < kPaths; p++) {
    out->swap_list[p] = swaps(trace, p);
    out->outcome_list[p] = outcomes(trace, p);
    out->misses[p] = trace.back()[size_t(p)].misses;
    for (size_t k = 1; k < trace.size(); k++) {
      const JobView &a = trace[k - 1][size_t(p)], &b = trace[k][size_t(p)];
      env.check(b.complete >= a.complete && b.faults >= a.faults && b.misses >= a.misses, path_name(p) + ": a counter went down");
      env.check(!(a.quarantined() && b.quarantined()) || b.complete == a.complete, path_name(p) + ": jobs ran in quarantine");
    }
  }
  check_switch_times(e);
  stop_traffic(env);
  out->slot_len = e.cfg.slot_len;
  for (int p = 0; p < kPaths; p++) out->beats[p] = env.dac[p].beats;
}

void test_eng_random(HldEnv& env) {
  if (!engine_ready(env)) return;
  // a generator of its own, so both runs start from the same harness state
  HldRng plan_rng(env.seed * 104729 + 17);
  RandomPlan plan = random_plan(plan_rng);
  RunRecord events, clean;
  random_run(env, plan, true, &events);
  HldEnv twin(env.seed, true, false);
  twin.watchdog = env.watchdog;
  try {
    random_run(twin, plan, false, &clean);
  } catch (const HldWatchdog&) {
    twin.fail("cycle watchdog expired in the run without path events");
  }
  for (auto& f : twin.failures()) env.fail("run without path events: " + f);

  // paths without an event, bit for bit against the twin
  for (int p = 0; p < kPaths; p++) {
    if ((plan.event_paths >> p) & 1) continue;
    const auto &a = events.beats[p], &b = clean.beats[p];
    size_t n = std::min(a.size(), b.size()), differ = 0;
    int64_t first = -1;
    for (size_t k = 0; k < n; k++)
      if (a[k].s0.i != b[k].s0.i || a[k].s0.q != b[k].s0.q || a[k].s1.i != b[k].s1.i || a[k].s1.q != b[k].s1.q) {
        if (!differ) first = a[k].clock;
        differ++;
      }
    env.check(differ == 0 && a.size() == b.size(), path_name(p) + ": " + num(int64_t(differ)) + " of " + num(int64_t(n)) +
                                                       " DAC beats differ from the run without path events, the first in clock " +
                                                       num(first));
    if (!env.check(events.swap_list[p] == clean.swap_list[p], path_name(p) + ": swap instants moved by the events of other paths")) {
      std::string text;
      for (uint32_t v : events.swap_list[p]) text += " " + num(v);
      text += " /";
      for (uint32_t v : clean.swap_list[p]) text += " " + num(v);
      env.note(path_name(p) + ": SWAP_INDEX with events and without:" + text);
    }
  }
  std::string paths;
  for (int p = 0; p < kPaths; p++)
    if ((plan.event_paths >> p) & 1) paths += " " + num(p);
  env.note("basis functions " + num(plan.cfg.num_basis) + ", period " + num(plan.cfg.period[0]) + ", event paths" + paths);
  for (int p = 0; p < kPaths; p++)
    env.note(path_name(p) + ": phase " + num(plan.cfg.phase[p]) + " deadline " + num(plan.cfg.deadline[p]) + ", outcomes " +
             list_text(events.outcome_list[p]) + ", without events " + list_text(clean.outcome_list[p]));
}

// ============================================================================
// Work slot of every basis size
// ============================================================================
// One job of path 0 for each basis size N in slots of hld_work_slot(N). In
// ADAPT with a period of three slots the starting vector is loaded in slot 1
// and applied in slot 2, and the capture of slot 3 judges it and solves a
// candidate that is applied in slot 5. Its accumulation must end in slot 3
// and its load in slot 4, so the job commits. Slots 0 and 2 hold no work of
// their own and last 1,000 clocks to shorten the run.
//
// N = 0 runs in MONITOR with its first release in slot 3. In ADAPT its
// starting set would enable no term, and the model ends that load with a
// solver fault while the design loads it and sends zeros (section 4.4).
const int kEveryBasis[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 15, 16, 23, 24, 31, 32};
const uint32_t kIdleSlot = 1000;

void test_eng_work_slot_every_n(HldEnv& env) {
  if (!engine_ready(env)) return;
  HldEngineRef* model = env.engine_ref();
  for (int n : kEveryBasis) {
    const bool adapt = n > 0;
    const uint32_t work = hld_work_slot(n, 256);
    Eng e(env);
    e.cfg.num_basis = n;
    e.cfg.lambda = 64;
    e.cfg.slot_len = adapt ? kIdleSlot : work;
    e.cfg.mode[0] = adapt ? HLD_MODE_ADAPT : HLD_MODE_MONITOR;
    e.cfg.period[0] = 3;
    e.cfg.deadline[0] = 3;
    e.cfg.phase[0] = adapt ? 0 : 3;
    start(e);
    for (uint32_t addr : {HLD_FAULT_COUNT(0), HLD_MISS_COUNT(0), HLD_COMPLETE_COUNT(0)}) env.wr_ok(addr, 0);
    const std::string tag = std::string(adapt ? "ADAPT" : "MONITOR") + " N " + num(n) + ", slot " + num(work) + ": ";

    // slot lengths: idle, work, idle, then work
    std::vector<int64_t> starts = {e.slot0};
    const uint32_t lengths[] = {e.cfg.slot_len, work, e.cfg.slot_len, work, work, work};
    for (int k = 0; k < 5; k++) starts.push_back(starts.back() + lengths[k]);
    for (int k = 0; adapt && k < 3; k++) {
      if (starts[size_t(k)] + 100 > env.now()) env.run(starts[size_t(k)] + 100 - env.now());
      env.wr_ok(HLD_ENG_SLOT_LEN, lengths[k + 1]);
    }

    // the capture of slot 3 ends within the bound that sized the slot
    env.run(starts[4] + 100 - env.now());
    int64_t slot = -1, end = -1;
    const int64_t bound = hld_capture_end_bound(256, 64);
    bool ended = model && model->capture_end(&slot, &end) && slot == 3;
    env.check(ended && end <= bound, tag + "the model ends the capture in slot " + num(slot) + " clock " + num(end) +
                                         ", slot 3 by clock " + num(bound) + " expected");
    int64_t work_end = end + HldEngineModel::kAlignEnd + (adapt ? HldEngineModel::accumulate_clocks(n) : 0);
    env.check(work_end < int64_t(work), tag + "work of slot 3 ends in clock " + num(work_end) + ", past the slot");

    env.run(starts[5] + 300 - env.now());
    uint32_t status = env.rd(HLD_JOB_STATUS(0));
    uint32_t faults = env.rd(HLD_FAULT_COUNT(0)), misses = env.rd(HLD_MISS_COUNT(0));
    uint32_t complete = env.rd(HLD_COMPLETE_COUNT(0));
    const uint32_t jobs = adapt ? 2 : 1;
    env.check(status == kHldOutCommitted, tag + "JOB_STATUS " + hld_hex(status) + ", committed expected");
    env.check(faults == 0 && misses == 0 && complete == jobs,
              tag + "FAULT_COUNT " + num(faults) + ", MISS_COUNT " + num(misses) + ", COMPLETE_COUNT " + num(complete) +
                  ", 0, 0 and " + num(jobs) + " expected");
    env.note(tag + "JOB_STATUS " + hld_hex(status) + ", capture end " + num(end) + ", work end " + num(work_end));
  }
  stop_traffic(env);
}

// ============================================================================
// Silent path
// ============================================================================
// With ENG_OBS_OFFSET 0 the first transmit and observed segments both end in
// clock a + 255. A path fed with zero samples fails the transmit and the
// observed power checks in that clock, and the no-signal outcome ranks first.
bool has_fault(const std::vector<int>& list) {
  for (int x : list)
    if (hld_eng_outcome_is_fault(x)) return true;
  return false;
}

void check_silent(HldEnv& env, const Trace& trace, int p, const std::string& tag, int least) {
  auto list = outcomes(trace, p);
  const JobView& last = trace.back()[size_t(p)];
  bool quarantined = false;
  for (const auto& row : trace) quarantined = quarantined || row[size_t(p)].quarantined();
  env.check(count_of(list, kHldOutNoSignal) >= least,
            tag + ": fewer than " + num(least) + " no-signal outcomes, " + list_text(list));
  env.check(!has_fault(list), tag + ": fault outcome among " + list_text(list));
  env.check(last.outcome() == kHldOutNoSignal, tag + ": JOB_STATUS " + hld_hex(last.status) + ", no signal expected");
  env.check(last.faults == 0 && last.consecutive() == 0,
            tag + ": FAULT_COUNT " + num(last.faults) + ", consecutive faults " + num(last.consecutive()));
  env.check(!quarantined, tag + ": path quarantined");
  env.note(tag + ": outcomes " + list_text(list) + ", COMPLETE_COUNT " + num(last.complete));
}

void test_eng_silent_path(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  const int p = 3;
  e.cfg.settle = 0;
  e.cfg.obs_offset = 0;
  e.cfg.fault_limit = 2;
  e.cfg.mode[p] = HLD_MODE_MONITOR;
  e.cfg.period[p] = 1;
  e.cfg.phase[p] = 0;
  *e.level[p] = 0.0;
  env.mark_unhealthy(p);
  start(e);

  Trace monitor;
  trace_slots(e, 1, 8, &monitor, 1u << p);
  check_silent(env, monitor, p, "MONITOR", 6);

  // the first ADAPT job loads the starting vector, the later ones capture
  env.wr_ok(HLD_MODE(p), HLD_MODE_ADAPT);
  Trace adapt;
  trace_slots(e, 9, 18, &adapt, 1u << p);
  check_silent(env, adapt, p, "ADAPT", 4);
  auto list = outcomes(adapt, p);
  env.check(count_of(list, kHldOutCommitted) == 1, "ADAPT: starting vector not loaded once, " + list_text(list));
  check_switch_times(e);
  stop_traffic(env);
}

// Two silent paths among two healthy ones, one release in every slot. The
// silent captures run with the observed window on the transmit window and
// settle past the cable delay, so their observed segments carry no power.
void test_eng_silent_path_healthy(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.fault_limit = 2;
  const uint32_t modes[kPaths] = {HLD_MODE_ADAPT, HLD_MODE_ADAPT, HLD_MODE_MONITOR, HLD_MODE_ADAPT};
  const uint32_t phases[kPaths] = {1, 3, 2, 0};
  for (int p = 0; p < kPaths; p++) {
    e.cfg.mode[p] = modes[p];
    e.cfg.phase[p] = phases[p];
  }
  for (int p : {2, 3}) {
    *e.level[p] = 0.0;
    env.mark_unhealthy(p);
  }
  start(e);

  Trace trace;
  for (int slot = 1; slot <= 20; slot++) {
    bool silent = slot % 2 == 0;
    run_to(e, slot - 1, e.cfg.slot_len - 3000);
    env.wr_ok(HLD_ENG_OBS_OFFSET, silent ? 0 : 64);
    env.wr_ok(HLD_ENG_SETTLE, silent ? 64 : 256);
    run_to(e, slot, e.cfg.slot_len / 2);
    std::array<JobView, kPaths> row;
    for (int p = 0; p < kPaths; p++) row[size_t(p)] = view(e, p);
    trace.push_back(row);
  }

  check_silent(env, trace, 2, "path 2, MONITOR", 4);
  check_silent(env, trace, 3, "path 3, ADAPT", 4);
  for (int p : {0, 1}) {
    auto list = outcomes(trace, p);
    const JobView& last = trace.back()[size_t(p)];
    env.check(count_of(list, kHldOutCommitted) >= 4, path_name(p) + ": fewer than four commits, " + list_text(list));
    env.check(last.faults == 0 && last.misses == 0 && !last.quarantined(),
              path_name(p) + ": FAULT_COUNT " + num(last.faults) + ", MISS_COUNT " + num(last.misses) +
                  ", JOB_STATUS " + hld_hex(last.status));
    env.note(path_name(p) + ": outcomes " + list_text(list) + ", " + num(int64_t(swaps(trace, p).size())) + " swaps");
  }
  check_switch_times(e);
  stop_traffic(env);
}

// Traffic on path 0 with ENG_TX_POWER_MIN at its maximum, so that every
// transmit segment has no signal, and an observed segment that saturates or
// carries no power ending in the same clock, or an observed beat missing in
// that clock. With the limit at its reset value the same observed segments
// and beat fault.
enum SameClockFeedback { kHotFeedback = 0, kNoFeedback, kMissingBeat };

struct SameClockCase {
  int slot;
  uint32_t tx_power_min;
  int feedback;
  int outcome;
  const char* name;
};

void test_eng_silent_same_clock(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.settle = 0;
  e.cfg.obs_offset = 0;
  e.cfg.fault_limit = 8;
  e.cfg.mode[0] = HLD_MODE_MONITOR;
  e.cfg.period[0] = 3;
  e.cfg.deadline[0] = 3;
  e.cfg.phase[0] = 3;
  e.cfg.gain_ref[0] = 0x8000;
  env.mark_unhealthy(0);
  start(e);

  const SameClockCase cases[] = {{3, 0xFFFF, kHotFeedback, kHldOutNoSignal, "saturated observed segment, no signal"},
                                 {6, 0xFFFF, kNoFeedback, kHldOutNoSignal, "observed segment without power, no signal"},
                                 {9, 0x40, kHotFeedback, kHldOutSaturation, "saturated observed segment, traffic"},
                                 {12, 0x40, kNoFeedback, kHldOutFeedback, "observed segment without power, traffic"},
                                 {15, 0x40, kMissingBeat, kHldOutFeedback, "observed beat missing, traffic"},
                                 {18, 0xFFFF, kMissingBeat, kHldOutNoSignal, "observed beat missing, no signal"}};
  const int count = int(sizeof(cases) / sizeof(cases[0]));

  // A saturating or vanishing feedback starts a quarter slot early, so the cable holds none of the normal
  // feedback. The missing beat leaves the receiver the cable delay before the segment end reaches the port.
  Eng* ep = &e;
  const SameClockCase* list = cases;
  env.obs.on_clock = [ep, list, count, &env](int64_t clock, uint32_t, int64_t) {
    env.obs.overdrive[0] = 1.0;
    env.obs.vanish[0] = false;
    env.obs.valid = 1.0;
    for (int k = 0; k < count; k++) {
      const SameClockCase& c = list[k];
      if (c.feedback == kMissingBeat) {
        if (clock == ep->slot_start(c.slot) + kSelectClock + 255 - env.obs.cable_delay) env.obs.valid = 0.0;
        continue;
      }
      if (clock < ep->slot_start(c.slot) - ep->cfg.slot_len / 4 || clock >= ep->slot_start(c.slot + 1)) continue;
      if (c.feedback == kHotFeedback) env.obs.overdrive[0] = 4.0;
      else env.obs.vanish[0] = true;
    }
  };

  uint32_t faults = 0;
  for (const SameClockCase& c : cases) {
    run_to(e, c.slot - 1, e.cfg.slot_len / 2);
    env.wr_ok(HLD_ENG_TX_POWER_MIN, c.tx_power_min);
    run_to(e, c.slot + 1, 200);
    const JobView v = view(e, 0);
    faults += hld_eng_outcome_is_fault(c.outcome) ? 1 : 0;
    env.check(v.outcome() == c.outcome, std::string(c.name) + ": outcome " + num(v.outcome()) + ", " + num(c.outcome) +
                                            " expected");
    env.check(v.faults == faults && !v.quarantined(), std::string(c.name) + ": FAULT_COUNT " + num(v.faults) + ", " +
                                                          num(faults) + " expected, JOB_STATUS " + hld_hex(v.status));
    int64_t slot = -1, clock = -1;
    bool known = env.engine_ref()->capture_end(&slot, &clock);
    env.check(known && slot == c.slot && clock == kSelectClock + 255,
              std::string(c.name) + ": the model ends the capture in slot " + num(slot) + " clock " + num(clock) +
                  ", clock " + num(kSelectClock + 255) + " of slot " + num(c.slot) + " intended");
    env.note(std::string(c.name) + ": JOB_STATUS " + hld_hex(v.status));
  }
  env.obs.on_clock = nullptr;
  check_switch_times(e);
  stop_traffic(env);
}

// Slots of 264 clocks put the first segment end a + 255 in clock L - 3, so
// the checks of the silent captures drain and the jobs end in clock 7. The
// starting vector of path 0 is loaded in long slots before them, and no
// silent capture runs there.
const uint32_t kDrainSlot = 264;

void test_eng_silent_slot_end(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  e.cfg.settle = 0;
  e.cfg.obs_offset = 0;
  e.cfg.fault_limit = 2;
  e.cfg.mode[0] = HLD_MODE_ADAPT;
  for (int p : {0, 1}) {
    e.cfg.period[p] = 2;
    e.cfg.deadline[p] = 2;
    e.cfg.phase[p] = uint32_t(p);
    *e.level[p] = 0.0;
    env.mark_unhealthy(p);
  }
  start(e);

  // starting vector of path 0 loaded in slot 1, its release of slot 2 dropped for the swap, short slots and
  // MONITOR on path 1 from slot 4 on
  run_to(e, 3, 100);
  env.wr_ok(HLD_ENG_SLOT_LEN, kDrainSlot);
  env.wr_ok(HLD_MODE(1), HLD_MODE_MONITOR);
  uint32_t complete[2], misses[2];
  for (int p : {0, 1}) {
    complete[p] = env.rd(HLD_COMPLETE_COUNT(p));
    misses[p] = env.rd(HLD_MISS_COUNT(p));
    env.check(env.rd(HLD_FAULT_COUNT(p)) == 0, path_name(p) + ": a fault before the short slots");
  }
  const int64_t short_start = e.slot_start(4);
  const int short_slots = 40;
  env.run(short_start + int64_t(short_slots) * kDrainSlot + 100 - env.now());

  int64_t slot = -1, clock = -1;
  bool known = env.engine_ref()->capture_end(&slot, &clock);
  env.check(known && slot >= 4 + short_slots - 3 && clock == kSelectClock + 255,
            "the model ends the last capture in slot " + num(slot) + " clock " + num(clock) + ", clock " +
                num(kSelectClock + 255) + " of a short slot intended");
  for (int p : {0, 1}) {
    const std::string tag = path_name(p) + (p == 0 ? ", ADAPT" : ", MONITOR");
    uint32_t status = env.rd(HLD_JOB_STATUS(p));
    uint32_t faults = env.rd(HLD_FAULT_COUNT(p));
    uint32_t done = env.rd(HLD_COMPLETE_COUNT(p)) - complete[p];
    uint32_t missed = env.rd(HLD_MISS_COUNT(p)) - misses[p];
    env.check(status == kHldOutNoSignal, tag + ": JOB_STATUS " + hld_hex(status) + ", no signal expected");
    env.check(faults == 0, tag + ": FAULT_COUNT " + num(faults));
    env.check(done >= uint32_t(short_slots / 4), tag + ": " + num(done) + " jobs completed in " + num(short_slots) +
                                                     " short slots");
    env.note(tag + ": " + num(done) + " jobs and " + num(missed) + " misses in " + num(short_slots) + " slots of " +
             num(kDrainSlot) + " clocks, JOB_STATUS " + hld_hex(status));
  }
  env.wr_ok(HLD_MODE(0), HLD_MODE_OFF);
  env.wr_ok(HLD_MODE(1), HLD_MODE_OFF);
  env.run(8 * kDrainSlot);
  stop_traffic(env);
}

// ============================================================================
// Starting vector and the engine windows
// ============================================================================
// entries from 4 on are 0
struct StartVector {
  int32_t re[kHldEngMaxBasis];
  int32_t im[kHldEngMaxBasis];
};

void write_store(HldEnv& env, int p, const StartVector& v) {
  for (int j = 0; j < kHldEngMaxBasis; j++) {
    env.wr_ok(HLD_COEF_STORE(p, j), uint32_t(v.re[j]) & 0xFFFFFFu);
    env.wr_ok(HLD_COEF_STORE(p, j) + 4, uint32_t(v.im[j]) & 0xFFFFFFu);
  }
}

// first word of a window that differs from v in its first entries, -1 when all agree, with the words
// that differ. The solve window defines only the job's ENG_NUM_BASIS entries, the last good window all.
int window_differs(HldEnv& env, uint32_t base, const StartVector& v, std::string* seen = nullptr,
                   int entries = kHldEngMaxBasis) {
  int first = -1;
  for (int k = 0; k < 2 * entries; k++) {
    int32_t value = int32_t(env.rd(base + 4 * uint32_t(k)) << 8) >> 8;
    int32_t want = k & 1 ? v.im[k / 2] : v.re[k / 2];
    if (value == want) continue;
    if (seen) *seen += " word " + num(k) + " " + num(value);
    if (first < 0) first = k;
  }
  return first;
}

// each word of the window from one of the two vectors
bool window_of_either(HldEnv& env, uint32_t base, const StartVector& a, const StartVector& b, int entries) {
  bool ok = true;
  for (int k = 0; k < 2 * entries; k++) {
    int32_t value = int32_t(env.rd(base + 4 * uint32_t(k)) << 8) >> 8;
    int32_t from_a = k & 1 ? a.im[k / 2] : a.re[k / 2];
    int32_t from_b = k & 1 ? b.im[k / 2] : b.re[k / 2];
    ok = ok && (value == from_a || value == from_b);
  }
  return ok;
}

uint32_t last_solve_path(HldEnv& env) { return (env.rd(HLD_ENG_STATUS) >> 6) & 3; }

const StartVector kVectorP = {{60000, -1200, 2500, -600}, {-400, 600, -800, 200}};
const StartVector kVectorQ = {{65536, 2000, -1500, 800}, {300, -700, 900, 100}};

// Path q converts its starting vector in slot 2. Path p enters ADAPT in
// slot t = 4, where its starting-vector job is dispatched, and converts in
// slot t + 1. Through slot t the solve window and ENG_STATUS[7:6] still show
// q. With reset, an engine reset in clock 2,000 of slot t abandons the job,
// and the window keeps q's vector.
void start_vector_window(HldEnv& env, bool reset) {
  if (!engine_ready(env)) return;
  Eng e(env);
  const int p = 0, q = 1, t = 4;
  e.cfg.mode[q] = HLD_MODE_ADAPT;
  e.cfg.period[q] = 8;
  e.cfg.deadline[q] = 8;
  e.cfg.in_reset = [](HldEnv& env) {
    write_store(env, p, kVectorP);
    write_store(env, q, kVectorQ);
  };
  start(e);

  run_to(e, 3, 100);
  std::string seen;
  bool same = window_differs(env, HLD_SOLVE_WINDOW(0), kVectorQ, &seen, e.cfg.num_basis) < 0;
  env.check(same, "solve window after the conversion of path 1 differs in" + seen);
  env.check(last_solve_path(env) == uint32_t(q), "ENG_STATUS[7:6] after the conversion of path 1");
  env.wr_ok(HLD_MODE(p), HLD_MODE_ADAPT);

  run_to(e, t, 140);
  const int64_t stop = reset ? e.slot_start(t) + 2000 : e.slot_start(t + 1) - 300;
  const int64_t step = reset ? 100 : 1000;
  int passes = 0, wrong = 0, wrong_status = 0, first_wrong = -1;
  while (env.now() < stop) {
    int64_t at = env.now() - e.slot_start(t);
    if (window_differs(env, HLD_SOLVE_WINDOW(0), kVectorQ, nullptr, e.cfg.num_basis) >= 0) {
      wrong++;
      if (first_wrong < 0) first_wrong = int(at);
    }
    if (last_solve_path(env) != uint32_t(q)) wrong_status++;
    passes++;
    env.run(step);
  }
  env.check(wrong == 0, "slot t: " + num(wrong) + " of " + num(passes) +
                            " reads of the solve window differ from the vector of path 1, the first in clock " +
                            num(first_wrong));
  env.check(wrong_status == 0, "slot t: " + num(wrong_status) + " of " + num(passes) + " reads of ENG_STATUS name a path other than 1");
  env.note("slot t: " + num(passes) + " reads of the solve window and ENG_STATUS, " + num(wrong) + " and " +
           num(wrong_status) + " wrong");

  if (reset) {
    // nothing converts after the reset
    reset_and_write(e, {{HLD_MODE(p), HLD_MODE_OFF}, {HLD_MODE(q), HLD_MODE_OFF}});
    int stale = 0;
    passes = 0;
    for (int slot = 0; slot < 3; slot++) {
      for (int64_t at : {int64_t(200), int64_t(e.cfg.slot_len / 2), int64_t(e.cfg.slot_len - 1000)}) {
        run_to(e, slot, at);
        if (window_differs(env, HLD_SOLVE_WINDOW(0), kVectorQ, nullptr, e.cfg.num_basis) >= 0) stale++;
        passes++;
      }
    }
    env.check(stale == 0, "after the engine reset in slot t: " + num(stale) + " of " + num(passes) +
                              " reads of the solve window differ from the vector of path 1");
    env.check(env.rd(HLD_COMPLETE_COUNT(p)) == 0, "the abandoned job of path 0 completed");
    env.note("after the engine reset: " + num(passes) + " reads of the solve window, " + num(stale) + " wrong");
    check_switch_times(e);
    stop_traffic(env);
    return;
  }

  // slot t + 1 converts: every word is of one vector or the other
  int mixed = 0;
  passes = 0;
  while (env.now() < e.slot_start(t + 2) - 300) {
    if (!window_of_either(env, HLD_SOLVE_WINDOW(0), kVectorQ, kVectorP, e.cfg.num_basis)) mixed++;
    passes++;
    env.run(1000);
  }
  env.check(mixed == 0, "slot t + 1: " + num(mixed) + " of " + num(passes) + " reads hold words of neither vector");

  run_to(e, t + 2, 200);
  seen.clear();
  same = window_differs(env, HLD_SOLVE_WINDOW(0), kVectorP, &seen, e.cfg.num_basis) < 0;
  env.check(same, "solve window after the conversion of path 0 differs in" + seen);
  env.check(last_solve_path(env) == uint32_t(p), "ENG_STATUS[7:6] after the conversion of path 0");
  seen.clear();
  same = window_differs(env, HLD_GOOD_WINDOW(p, 0), kVectorP, &seen) < 0;
  env.check(same, "last good window of path 0 differs in" + seen);
  uint32_t status = env.rd(HLD_JOB_STATUS(p));
  env.check(status == kHldOutCommitted, "path 0: JOB_STATUS " + hld_hex(status) + " after its starting vector");
  check_switch_times(e);
  stop_traffic(env);
}

void test_eng_start_vector_window(HldEnv& env) { start_vector_window(env, false); }
void test_eng_start_vector_reset(HldEnv& env) { start_vector_window(env, true); }

// Paths 1 and 2 enter ADAPT together, with periods of three slots and
// phases 1 and 2. Slots 0 and 1 last 64, 96 or 128 clocks, so the
// starting-vector job of path 1 is dispatched in a short slot 1 and
// converts in slot 2, in which the starting-vector job of path 2 is
// dispatched. Each last good window must hold its own path's vector, and
// the candidate that path 1 solves in slot 5 around it reaches the DAC.
void start_pair(HldEnv& env, uint32_t first) {
  if (!engine_ready(env)) return;
  const int a = 1, b = 2;
  const StartVector va = {{50000, 1500, -1000, 500}, {200, -300, 400, -100}};
  const StartVector vb = {{45000, -2500, 1200, -700}, {-600, 500, -300, 250}};
  Eng e(env);
  const uint32_t work = hld_work_slot(e.cfg.num_basis, e.cfg.settle);
  e.cfg.slot_len = first;
  for (int p : {a, b}) {
    e.cfg.mode[p] = HLD_MODE_ADAPT;
    e.cfg.period[p] = 3;
    e.cfg.deadline[p] = 3;
  }
  e.cfg.in_reset = [va, vb](HldEnv& env) {
    write_store(env, a, va);
    write_store(env, b, vb);
  };
  start(e);
  const int64_t base = e.slot0;
  auto slot_start = [&](int slot) {
    return slot < 2 ? base + int64_t(slot) * first : base + 2 * int64_t(first) + int64_t(slot - 2) * work;
  };

  // slot 2 on takes the work length
  const int64_t aim = slot_start(1) + 10;
  if (aim - 20 > env.now()) env.run(aim - 20 - env.now());
  auto write = env.post_write(HLD_ENG_SLOT_LEN, work, aim - 1, true);
  env.wait(write);
  env.check(write->perform == aim, "ENG_SLOT_LEN written in clock " + num(write->perform - slot_start(1)) +
                                       " of slot 1, clock 10 intended");

  // both starting vectors loaded by slot 4
  env.run(slot_start(4) + 200 - env.now());
  std::string seen;
  bool same = window_differs(env, HLD_GOOD_WINDOW(a, 0), va, &seen) < 0;
  env.check(same, "last good window of path 1 differs from its starting vector in" + seen);
  seen.clear();
  same = window_differs(env, HLD_GOOD_WINDOW(b, 0), vb, &seen) < 0;
  env.check(same, "last good window of path 2 differs from its starting vector in" + seen);
  for (int p : {a, b}) {
    uint32_t status = env.rd(HLD_JOB_STATUS(p)), faults = env.rd(HLD_FAULT_COUNT(p));
    env.check(status == kHldOutCommitted && faults == 0, path_name(p) + ": JOB_STATUS " + hld_hex(status) +
                                                            ", FAULT_COUNT " + num(faults) + " after the starting vector");
  }

  // the candidate of path 1, solved in slot 5 around its last good vector, applied in slot 6
  int64_t compared = env.compared_beats();
  env.run(slot_start(7) + 200 - env.now());
  uint32_t status = env.rd(HLD_JOB_STATUS(a)), faults = env.rd(HLD_FAULT_COUNT(a));
  uint32_t done = env.rd(HLD_COMPLETE_COUNT(a));
  env.check(status == kHldOutCommitted && faults == 0 && done == 2,
            "path 1: JOB_STATUS " + hld_hex(status) + ", FAULT_COUNT " + num(faults) + ", COMPLETE_COUNT " + num(done) +
                " after its first candidate, committed, 0 and 2 expected");
  seen.clear();
  same = window_differs(env, HLD_GOOD_WINDOW(a, 0), va, &seen) < 0;
  env.check(same, "last good window of path 1 before the candidate is judged differs in" + seen);
  env.check(env.compared_beats() > compared, "no DAC beat compared with the model");
  env.note("slots 0 and 1 of " + num(first) + " clocks, then " + num(work) + ": path 1 JOB_STATUS " + hld_hex(status) +
           ", COMPLETE_COUNT " + num(done));
  stop_traffic(env);
}

void test_eng_start_pair_64(HldEnv& env) { start_pair(env, 64); }
void test_eng_start_pair_96(HldEnv& env) { start_pair(env, 96); }
void test_eng_start_pair_128(HldEnv& env) { start_pair(env, 128); }

// ============================================================================
// Solve at the end of its solve slot
// ============================================================================
// Path 0 refreshes at 32 basis functions (job X, dispatched in slot 4) and
// path 1 at 1 basis function (job Y, slot 5), each taking ENG_NUM_BASIS in
// clock 5 of its dispatch slot. Slot 5 is cut so that the solve busy
// stretch of X ends a few clocks before its boundary, with room for the
// accumulation of Y, which then solves in slot 6. The solve of X ended, so
// the solve window must show its vector cn while Y solves.
//
// The specification gives no clock for the solve or the load. A first run
// with a long slot 5 measures the busy stretches. The committed outcome of
// the starting vector follows the end of its busy stretch by a few clocks,
// so the busy bit covers the conversion and the load, and X is expected to
// commit in both points, its load ending before the boundary (section 6.7).
const uint32_t kEndShortSlot = 24000;

struct SlotPlan {
  std::vector<uint32_t> length;
  std::vector<int64_t> start;
  int64_t at(int slot, int64_t clock) const { return start[size_t(slot)] + clock; }
};

struct BusyStretch {
  int64_t first = -1;
  int64_t last = -1;
  int64_t idle = -1;
};

bool solving(uint32_t status, int path) { return ((status >> 5) & 1) && int((status >> 3) & 3) == path; }

// solve busy stretch of one path, polled from now until clock stop
BusyStretch watch_busy(HldEnv& env, int path, int64_t base, int64_t stop) {
  BusyStretch b;
  while (env.now() < stop) {
    HldSampled status = hld_sample(env, HLD_ENG_STATUS);
    bool busy = solving(status.value, path);
    if (busy && b.first < 0) b.first = status.clock - base;
    if (busy) b.last = status.clock - base;
    if (!busy && b.last >= 0) {
      b.idle = status.clock - base;
      break;
    }
  }
  return b;
}

std::string busy_text(const BusyStretch& b) {
  return "busy " + num(b.first) + "-" + num(b.last) + ", idle at " + num(b.idle);
}

void run_until(HldEnv& env, int64_t clock) {
  if (clock > env.now()) env.run(clock - env.now());
}

std::vector<uint32_t> read_window(HldEnv& env, uint32_t base, int entries) {
  std::vector<uint32_t> words;
  for (int j = 0; j < entries; j++)
    for (uint32_t part : {0u, 4u}) words.push_back(env.rd(base + 8u * uint32_t(j) + part));
  return words;
}

struct PathState {
  std::vector<uint32_t> good;
  uint32_t swap_index = 0;
  uint32_t bank = 0;
  uint32_t faults = 0;
};

PathState path_state(HldEnv& env, int p) {
  PathState s;
  s.good = read_window(env, HLD_GOOD_WINDOW(p, 0), 32);
  s.swap_index = env.rd(HLD_SWAP_INDEX(p));
  s.bank = env.rd(HLD_PATH_STATUS(p)) & (HLD_PATH_STATUS_DPD_BANK | HLD_PATH_STATUS_DPD_VALID);
  s.faults = env.rd(HLD_FAULT_COUNT(p));
  return s;
}

// Engine reset with paths 0 and 1 in ADAPT, slot 5 of solve_slot clocks
SlotPlan slot_end_start(Eng& e, uint32_t solve_slot) {
  e.cfg = EngConfig();
  e.cfg.slot_len = kEndShortSlot;
  e.cfg.num_basis = 32;
  e.cfg.lambda = 64;
  e.cfg.mode[0] = e.cfg.mode[1] = HLD_MODE_ADAPT;
  start(e);

  SlotPlan plan;
  const uint32_t dispatch = hld_work_slot(32);
  plan.length = {kEndShortSlot, kEndShortSlot, kEndShortSlot, kEndShortSlot, dispatch, solve_slot, kEndShortSlot,
                 kEndShortSlot};
  plan.start = {e.slot0};
  for (uint32_t len : plan.length) plan.start.push_back(plan.start.back() + len);
  return plan;
}

// obs_path_sel changes only in clock 6 of a slot of the plan, and the slot count follows the plan
void check_plan_slots(Eng& e, const SlotPlan& plan, const std::string& tag) {
  int bad = 0;
  for (auto& sw : e.env.obs.switches) {
    if (sw.first < plan.start.front() || sw.first >= plan.start.back()) continue;
    size_t slot = size_t(std::upper_bound(plan.start.begin(), plan.start.end(), sw.first) - plan.start.begin()) - 1;
    if (sw.first - plan.start[slot] != kSelectClock) bad++;
  }
  e.env.check(bad == 0, tag + num(bad) + " changes of obs_path_sel outside clock " + num(kSelectClock) + " of a slot");
  size_t now = size_t(std::upper_bound(plan.start.begin(), plan.start.end(), e.env.now()) - plan.start.begin()) - 1;
  uint32_t slot = e.env.rd(HLD_ENG_SLOT_INDEX);
  e.env.check(slot == now || slot + 1 == now, tag + "ENG_SLOT_INDEX reads " + num(slot) + ", slot " + num(int64_t(now)) + " expected");
}

// length of the next slot, and 1 basis function for the job of slot 5
void slot_end_write(Eng& e, const SlotPlan& plan, int slot) {
  run_until(e.env, plan.at(slot, 100));
  e.env.wr_ok(HLD_ENG_SLOT_LEN, plan.length[size_t(slot + 1)]);
  if (slot == 4) e.env.wr_ok(HLD_ENG_NUM_BASIS, 1);
}

struct SlotEndFigures {
  HldSolveWatch start_load;
  BusyStretch solve_x;
  BusyStretch solve_y;
  int64_t window_read = 0;
};

SlotEndFigures slot_end_measure(Eng& e) {
  HldEnv& env = e.env;
  SlotEndFigures f;
  SlotPlan plan = slot_end_start(e, hld_work_slot(32));

  // starting vector of path 0 in slot 1, JOB_STATUS still 0 before its load end
  run_until(env, plan.at(1, 0));
  f.start_load = hld_watch_solve(env, plan.at(1, 0), plan.at(2, -200), true);

  slot_end_write(e, plan, 3);
  slot_end_write(e, plan, 4);
  run_until(env, plan.at(5, 0));
  f.solve_x = watch_busy(env, 0, plan.at(5, 0), plan.at(6, -200));
  slot_end_write(e, plan, 5);
  run_until(env, plan.at(6, 0));
  f.solve_y = watch_busy(env, 1, plan.at(6, 0), plan.at(7, -200));

  run_until(env, plan.at(7, 100));
  int64_t before = env.now();
  env.rd(HLD_SOLVE_WINDOW(0));
  f.window_read = env.now() - before;
  uint32_t x = env.rd(HLD_JOB_STATUS(0));
  env.check((x & 0xF) == kHldOutCommitted, "first run: path 0 JOB_STATUS " + hld_hex(x) + ", committed expected");
  check_plan_slots(e, plan, "first run: ");
  return f;
}

// One point: slot 5 cut to solve_slot clocks, so that the solve busy
// stretch of X ends lead_min to lead_max clocks before the last clock
void slot_end_point(Eng& e, const SlotEndFigures& f, uint32_t solve_slot, int64_t lead_min, int64_t lead_max,
                    const std::string& name) {
  HldEnv& env = e.env;
  const std::string tag = name + " (slot 5 of " + num(solve_slot) + " clocks): ";
  SlotPlan plan = slot_end_start(e, solve_slot);

  // state before the solve slot
  slot_end_write(e, plan, 3);
  slot_end_write(e, plan, 4);
  run_until(env, plan.at(4, 1000));
  PathState before[kPaths];
  for (int p = 0; p < kPaths; p++) before[p] = path_state(env, p);
  slot_end_write(e, plan, 5);

  // solve of X against the boundary
  run_until(env, plan.at(5, f.solve_x.last - 2000));
  BusyStretch x = watch_busy(env, 0, plan.at(5, 0), plan.at(6, 0));
  const int64_t lead = int64_t(solve_slot) - 1 - x.last;
  env.note(tag + "solve of path 0 " + busy_text(x) + ", last busy clock " + num(lead) + " clocks before the last clock of the slot");
  env.check(x.idle >= 0 && lead >= lead_min && lead <= lead_max,
            tag + "solve of path 0 " + busy_text(x) + ", its last busy clock " + num(lead_min) + " to " + num(lead_max) +
                " clocks before the last clock of the slot expected");

  // Y solving in slot 6, the window read from clock 72, after a store of up
  // to 64 clocks from the solve end would have ended
  run_until(env, plan.at(6, 0));
  bool y_solves = false;
  while (env.now() < plan.at(6, 400) && !y_solves) y_solves = solving(hld_sample(env, HLD_ENG_STATUS).value, 1);
  if (!env.check(y_solves, tag + "path 1 does not solve in slot 6, its accumulation did not end in slot 5")) return;
  run_until(env, plan.at(6, 72));

  // Entries from the last down, each compared with the model's solve
  // window, which holds the cn of X from the end of slot 5. A read counts
  // only when ENG_STATUS shows Y still solving after it.
  HldEngineRef* model = env.engine_ref();
  int wrong = 0, zero = 0, read = 0;
  int64_t y_end = -1;
  std::string first_wrong;
  for (int j = 31; j >= 0 && y_end < 0; j--) {
    for (uint32_t part : {4u, 0u}) {
      const uint32_t addr = HLD_SOLVE_WINDOW(j) + part;
      const uint32_t want = model->reg_read(addr).data;
      const uint32_t got = env.rd(addr);
      HldSampled status = hld_sample(env, HLD_ENG_STATUS);
      if (!solving(status.value, 1)) {
        y_end = status.clock - plan.at(6, 0);
        break;
      }
      read++;
      if (got == want) continue;
      wrong++;
      if (got == 0) zero++;
      if (first_wrong.empty())
        first_wrong = ", first cn[" + num(j) + "]" + (part ? ".im " : ".re ") + hld_hex(got) + " for " + hld_hex(want);
    }
  }
  env.note(tag + num(read) + " of 64 solve window words read while path 1 solves, " + num(wrong) + " differ from the model (" +
           num(zero) + " read 0)" + first_wrong);
  env.check(read == 64, tag + "path 1 stopped solving at slot-6 clock " + num(y_end) + " after " + num(read) +
                            " of 64 solve window words");
  env.check(wrong == 0, tag + num(wrong) + " of " + num(read) + " solve window words differ from the model's cn of path 0 (" +
                            num(zero) + " read 0)" + first_wrong);

  // X and Y commit, no path faults and only their own sets move
  run_until(env, plan.at(7, 100));
  for (int p = 0; p < 2; p++) {
    uint32_t status = env.rd(HLD_JOB_STATUS(p)) & 0xF;
    env.check(status == kHldOutCommitted, tag + path_name(p) + " JOB_STATUS outcome " + num(status) + ", committed expected");
  }
  for (int p = 0; p < kPaths; p++) {
    PathState after = path_state(env, p);
    env.check(after.good == before[p].good, tag + path_name(p) + ": last good window changed");
    env.check(after.faults == before[p].faults, tag + path_name(p) + ": FAULT_COUNT " + num(before[p].faults) + " before, " +
                                                    num(after.faults) + " after");
    if (p >= 2)
      env.check(after.bank == before[p].bank && after.swap_index == before[p].swap_index,
                tag + path_name(p) + ": bank or SWAP_INDEX changed");
  }
  check_plan_slots(e, plan, tag);
}

// Run 1 measures, run 2 places the end of the solve busy stretch of X 10 to
// 40 clocks before the boundary, run 3 100 to 200 clocks before it.
void test_eng_solve_at_slot_end(HldEnv& env) {
  if (!engine_ready(env)) return;
  Eng e(env);
  SlotEndFigures f = slot_end_measure(e);
  env.note("long slot 5: starting-vector load of path 0 in slot 1 " + watch_text(f.start_load) + "; solve of path 0 at 32 " +
           "basis functions " + busy_text(f.solve_x) + "; solve of path 1 at 1 basis function in slot 6 " + busy_text(f.solve_y) +
           "; a solve window read took " + num(f.window_read) + " clocks");
  if (!env.check(f.start_load.status_new >= 0 && f.solve_x.idle >= 0 && f.solve_y.idle >= 0,
                 "first run: a busy stretch or the starting-vector load end not seen"))
    return;
  env.check(f.start_load.status_new - f.start_load.busy_last <= 8,
            "starting-vector load ends " + num(f.start_load.status_new - f.start_load.busy_last) +
                " clocks after its busy stretch, so the busy bit does not cover the load");

  // the store of X meets the solve of Y only when slot 5 also holds the work of Y
  const int64_t late = f.solve_x.last + 1 + 25, control = f.solve_x.last + 1 + 150;
  const int64_t y_work = hld_work_end(1, 256, 64);
  if (!env.check(late > y_work, "solve of path 0 ends in clock " + num(f.solve_x.last) + ", before the work of a 1-basis job ends (" +
                                    num(y_work) + "), so the case cannot be reached"))
    return;
  slot_end_point(e, f, uint32_t(late), 10, 40, "solve ending late");
  slot_end_point(e, f, uint32_t(control), 100, 200, "control");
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
      {"eng_swap_capture",        test_eng_swap_capture,        true, false, {1},       1300000},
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
      {"eng_mode_swap_edge",      test_eng_mode_swap_edge,      true, false, {1},       1200000},
      {"eng_mode_swap_held",      test_eng_mode_swap_held,      true, false, {1},       1600000},
      {"eng_mode_write_edge",     test_eng_mode_write_edge,     true, false, {1},       1500000},
      {"eng_mode_held_edge",      test_eng_mode_held_edge,      true, false, {1},       1200000},
      {"eng_window_read",         test_eng_window_read,         true, false, {1},       900000},
      {"eng_late_swap",           test_eng_late_swap,           true, false, {1},       800000},
      {"eng_no_signal",           test_eng_no_signal,           true, false, {1},       1300000},
      {"eng_monitor",             test_eng_monitor,             true, false, {1},       600000},
      {"eng_monitor_fault",       test_eng_monitor_fault,       true, false, {1},       700000},
      {"eng_reset_engine",        test_eng_reset_engine,        true, false, {1},       3000000},
      {"eng_reset_solve_slot",    test_eng_reset_solve_slot,    true, false, {1},       3000000},
      {"eng_reset_load_end",      test_eng_reset_load_end,      true, false, {1},       2200000},
      {"eng_reset_rstn",          test_eng_reset_rstn,          true, false, {1},       450000},
      {"eng_random",              test_eng_random,              true, false, {1, 2, 3, 4, 5, 6, 7, 8}, 1200000},
      {"eng_work_slot_every_n",   test_eng_work_slot_every_n,   true, false, {1},       5000000},
      {"eng_silent_path",         test_eng_silent_path,         true, false, {1},       1000000},
      {"eng_silent_path_healthy", test_eng_silent_path_healthy, true, false, {1},       1100000},
      {"eng_silent_same_clock",   test_eng_silent_same_clock,   true, false, {1},       1000000},
      {"eng_silent_slot_end",     test_eng_silent_slot_end,     true, false, {1},       400000},
      {"eng_start_vector_window", test_eng_start_vector_window, true, false, {1},       500000},
      {"eng_start_vector_reset",  test_eng_start_vector_reset,  true, false, {1},       500000},
      {"eng_start_pair_64",       test_eng_start_pair_64,       true, false, {1},       400000},
      {"eng_start_pair_96",       test_eng_start_pair_96,       true, false, {1},       400000},
      {"eng_start_pair_128",      test_eng_start_pair_128,      true, false, {1},       400000},
      {"eng_solve_at_slot_end",   test_eng_solve_at_slot_end,   true, false, {1},       2000000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
