// ============================================================================
// hld_tb_lin_tests.cpp : linearization and held delay tests
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "hld_tb_slot.h"
#include "hld_tb_tests.h"

#if HLD_TB_HAVE_ENGINE_DOUBLE && HLD_TB_HAVE_PA
#include "hld_engine_double.h"
#include "hld_pa_model.h"
#define HLD_TB_LIN_DOUBLE 1
#else
#define HLD_TB_LIN_DOUBLE 0
#endif

namespace {

const int kPaths = 4;
const double kFsIn = 368.64e6;
const double kFsDac = 737.28e6;
const int kRecordLen = 8192;
const int kPeriodBeats = kRecordLen;
const double kRms = 8000.0;
const int kMild = 0;
const int kHard = 1;

// Refreshes before the targets are measured, and the recommended ENG_LAMBDA
const int kRefreshes = 6;
const uint32_t kLambda = 64;

// Lag range of the output NMSE fit. The top-level record lags by about 67
// samples (36 of them in the actuator and output stages), the
// double-precision record by about 31.
const int kNmseMaxLag = 128;

// Hard operating point: crest limit of the stimulus and GAIN_REF over its
// latched value (1 dB)
const double kHardPapr = 5.0;
const double kHardBackOff = 1.122;

std::string num(int64_t v) { return std::to_string(v); }

std::string fixed(double v, int digits) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.*f", digits, v);
  return text;
}

// ============================================================================
// Basis sets of the recommended configuration
// ============================================================================
struct Term {
  int sig;
  int env;
  int first;
  int last;
};

const std::vector<Term> kSet24 = {{0, 0, 0, 6}, {1, 1, 0, 4}, {2, 2, 0, 4}, {0, 1, 1, 4}, {3, 3, 0, 2}};
const std::vector<Term> kSet32 = {{0, 0, 0, 7}, {1, 1, 0, 6}, {2, 2, 0, 6}, {0, 1, 1, 4}, {3, 3, 0, 2}, {1, 0, 1, 3}};

struct BasisSet {
  std::vector<uint32_t> basis;
  uint32_t term_cfg[8] = {};
};

BasisSet make_set(const std::vector<Term>& terms) {
  BasisSet set;
  for (size_t t = 0; t < terms.size(); t++) {
    set.term_cfg[t] = uint32_t(terms[t].sig) << 1 | uint32_t(terms[t].env) << 3;
    for (int p = terms[t].first; p <= terms[t].last; p++) set.basis.push_back(uint32_t(t) | uint32_t(p) << 3);
  }
  return set;
}

// ============================================================================
// Set-up
// ============================================================================
struct Lin {
  HldEnv& env;
  int point = kMild;
  BasisSet set;
  uint32_t slot_len = 0;
  uint32_t mode[kPaths] = {HLD_MODE_ADAPT, HLD_MODE_ADAPT, HLD_MODE_ADAPT, HLD_MODE_ADAPT};
  uint32_t period = 4;
  int64_t slot0 = 0;
  std::vector<HldIq> record;

  explicit Lin(HldEnv& e) : env(e) {}
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * slot_len; }
};

bool engine_ready(HldEnv& env) {
  bool ok = true;
  if (!env.engine_model()) ok = env.check(false, "the engine model is not built into this testbench");
  if (!env.obs.available()) ok = env.check(false, "the PA model is not built into this testbench") && ok;
  return ok;
}

void drive_record(Lin& l, int p) {
  auto record = std::make_shared<std::vector<HldIq>>(l.record);
  auto next = std::make_shared<size_t>(0);
  l.env.tx[p].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
  l.env.tx[p].enabled = true;
  l.env.tx[p].gap = 0.0;
  l.env.dac[p].ready = 1.0;
  l.env.dac[p].stalled = false;
}

// configuration in the engine reset, slot 0 starts after its release
void start(Lin& l) {
  HldEnv& env = l.env;
  const int n = int(l.set.basis.size());
  if (l.slot_len == 0) l.slot_len = hld_work_slot(n);
  l.record = hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, kRms, l.point == kHard ? kHardPapr : 0.0);
  env.obs.point = l.point;
  env.obs.setup(true, 120.0);
  for (int p = 0; p < kPaths; p++) drive_record(l, p);

  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, l.slot_len);
  env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(n));
  env.wr_ok(HLD_ENG_LAMBDA, kLambda);
  for (int j = 0; j < n; j++) env.wr_ok(HLD_ENG_BASIS(j), l.set.basis[size_t(j)]);
  for (int t = 0; t < 8; t++) env.wr_ok(HLD_ENG_TERM_CFG(t), l.set.term_cfg[t]);
  for (int p = 0; p < kPaths; p++) {
    env.wr_ok(HLD_JOB_PERIOD(p), l.period);
    env.wr_ok(HLD_JOB_DEADLINE(p), l.period);
    env.wr_ok(HLD_GAIN_REF(p), 0);
    for (int j = 0; j < n; j++) {
      env.wr_ok(HLD_COEF_STORE(p, j), j == 0 ? 65536 : 0);
      env.wr_ok(HLD_COEF_STORE(p, j) + 4, 0);
    }
    env.wr_ok(HLD_MODE(p), l.mode[p]);
  }
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  l.slot0 = release->perform + 1;
}

void run_to(Lin& l, int slot, int64_t offset) {
  int64_t target = l.slot_start(slot) + offset;
  if (target > l.env.now()) l.env.run(target - l.env.now());
}

void record_window(HldEnv& env, int64_t clocks) {
  for (int p = 0; p < kPaths; p++) {
    env.obs.taps[p].clear();
    env.obs.tap_index[p].clear();
    env.obs.pa_out[p].clear();
    env.obs.recording[p] = true;
  }
  env.run(clocks);
  for (int p = 0; p < kPaths; p++) env.obs.recording[p] = false;
}

// ============================================================================
// Double-precision loop on the same captures
// ============================================================================
struct DoubleResult {
  bool ok = false;
  std::string error;
  double nmse = 0.0;
  int nmse_lag = 0;
  double aclr = 0.0;
};

#if HLD_TB_LIN_DOUBLE
// u: one period of the actuator input at the DAC rate, index: beat index of
// each of its beats, captures: beat index of each capture start. gain_ref 0
// latches as the engine does.
DoubleResult double_loop(int p, int point, const BasisSet& set, const std::vector<HldCx>& u,
                         const std::vector<uint32_t>& index, const std::vector<uint32_t>& captures, double gain_ref) {
  DoubleResult out;
  const int length = int(u.size());
  if (length != 2 * kPeriodBeats || int(index.size()) != kPeriodBeats) {
    out.error = "record of " + num(int64_t(index.size())) + " beats, one period of " + num(kPeriodBeats) + " expected";
    return out;
  }
  for (int b = 1; b < kPeriodBeats; b++)
    if (index[size_t(b)] != index[0] + uint32_t(b)) {
      out.error = "record is not one run of consecutive beats";
      return out;
    }

  HldEngineDoubleConfig config;
  config.basis.count = int(set.basis.size());
  for (int j = 0; j < config.basis.count; j++) {
    config.basis.term[j] = int(set.basis[size_t(j)] & 7);
    config.basis.power[j] = int(set.basis[size_t(j)] >> 3 & 7);
  }
  for (int t = 0; t < 8; t++) {
    config.basis.sig_delay[t] = int(set.term_cfg[t] >> 1 & 3);
    config.basis.env_delay[t] = int(set.term_cfg[t] >> 3 & 3);
  }
  config.mu = 1.0;
  config.lambda = kLambda / 65536.0;
  config.corr_min = 0.25;
  config.gain_ref = gain_ref;
  HldEngineDouble engine(config);
  std::vector<HldDcx> start(size_t(config.basis.count), HldDcx(0, 0));
  start[0] = 1.0;
  engine.set_applied(start, 63);
  HldPaPath pa(hld_pa_params(p, point));

  // periodic loop output of one period with the applied set
  std::vector<HldDcx> twice(u);
  twice.insert(twice.end(), u.begin(), u.end());
  auto second = [&](const std::vector<HldCx>& v) { return std::vector<HldCx>(v.begin() + length, v.end()); };
  auto loop_output = [&]() {
    std::vector<HldCx> x = engine.actuate(twice, engine.applied(), engine.applied_bin());
    return second(pa.delay_block(pa.run(x)));
  };

  for (size_t k = 0; k < captures.size(); k++) {
    std::vector<HldCx> y = loop_output();
    int begin = 2 * int((captures[k] - index[0]) % uint32_t(kPeriodBeats));
    std::vector<HldDcx> uc(kHldEngSamples), yc(kHldEngSamples);
    for (int n = 0; n < kHldEngSamples; n++) {
      uc[size_t(n)] = u[size_t((begin + n) % length)];
      yc[size_t(n)] = y[size_t((begin + n - 4 + length) % length)];
    }
    HldEngineDoubleStep step = engine.step(uc, yc);
    if (!step.aligned || !step.solved) {
      out.error = "capture " + num(int64_t(k)) + (step.aligned ? " not solved" : " not aligned");
      return out;
    }
  }

  std::vector<HldCx> x = engine.actuate(twice, engine.applied(), engine.applied_bin());
  std::vector<HldCx> pa_out = pa.run(x);
  HldTbNmse nmse = hld_tb_nmse(u, second(pa.delay_block(pa_out)), kNmseMaxLag);
  if (!nmse.inside) {
    out.error = "best NMSE fit centred at lag " + num(nmse.lag) + ", at the end of the range 0 .. " + num(kNmseMaxLag);
    return out;
  }
  out.aclr = hld_tb_aclr_db(second(pa_out), kFsDac, 80e6);
  out.nmse = nmse.db;
  out.nmse_lag = nmse.lag;
  out.ok = true;
  return out;
}

// GAIN_REF for a PA in compression, from the PA model without predistortion
uint32_t hard_gain_ref(int p, const std::vector<HldCx>& u) {
  HldPaParams params = hld_pa_params(p, kHard);
  HldPaPath pa(params);
  std::vector<HldCx> y = pa.run(u);
  HldCx cross = 0.0;
  double power = 0.0;
  for (size_t n = 0; n < u.size(); n++) {
    HldCx v = y[n] * params.loop_gain;
    cross += u[n] * std::conj(v);
    power += std::norm(v);
  }
  return uint32_t(std::lround(kHardBackOff * 32768.0 * std::abs(cross) / power));
}
#endif

// ============================================================================
// Linearization at one operating point
// ============================================================================
void linearization(HldEnv& env, int point, const std::vector<Term>& terms) {
  if (!engine_ready(env)) return;
  Lin l(env);
  l.point = point;
  l.set = make_set(terms);
  start(l);

  // No predistortion yet: the passthrough and the unit starting vector are exact
  run_to(l, 0, 2000);
  record_window(env, kPeriodBeats);
  double aclr_before[kPaths], nmse_before[kPaths];
  std::vector<HldCx> u_before[kPaths];
  std::vector<uint32_t> index_before[kPaths];
  uint32_t gain_ref[kPaths] = {0, 0, 0, 0};
  for (int p = 0; p < kPaths; p++) {
    aclr_before[p] = hld_tb_aclr_db(env.obs.pa_out[p], kFsDac, 80e6);
    nmse_before[p] = hld_tb_nmse(env.obs.taps[p], env.obs.pa_out[p], kNmseMaxLag).db;
    u_before[p] = env.obs.taps[p];
    index_before[p] = env.obs.tap_index[p];
#if HLD_TB_LIN_DOUBLE
    if (point == kHard) {
      gain_ref[p] = hard_gain_ref(p, u_before[p]);
      env.wr_ok(HLD_GAIN_REF(p), gain_ref[p]);
    }
#endif
  }

  // Captures of each path, from CAPTURE_INDEX in the middle of every slot.
  // Path p captures its refresh k in slot p + 4k, and the set of its sixth
  // refresh is applied from slot p + 26 to the swap of the seventh in p + 30.
  const int measure = kPaths - 1 + 4 * kRefreshes + 2;
  std::vector<uint32_t> captures[kPaths];
  uint32_t last_index[kPaths] = {0, 0, 0, 0};
  for (int slot = 1; slot < measure; slot++) {
    run_to(l, slot, l.slot_len / 2);
    for (int p = 0; p < kPaths; p++) {
      uint32_t index = env.rd(HLD_CAPTURE_INDEX(p));
      if (index != last_index[p] && int(captures[p].size()) < kRefreshes) captures[p].push_back(index);
      last_index[p] = index;
    }
  }
  run_to(l, measure, 1000);
  record_window(env, kPeriodBeats);

  for (int p = 0; p < kPaths; p++) {
    std::string name = "path " + num(p);
    double aclr_after = hld_tb_aclr_db(env.obs.pa_out[p], kFsDac, 80e6);
    HldTbNmse fixed_fit = hld_tb_nmse(env.obs.taps[p], env.obs.pa_out[p], kNmseMaxLag);
    double nmse_fixed = fixed_fit.db;
    double gain = aclr_before[p] - aclr_after;
    uint32_t faults = env.rd(HLD_FAULT_COUNT(p)), misses = env.rd(HLD_MISS_COUNT(p));
    env.check(int(captures[p].size()) == kRefreshes,
              name + ": " + num(int64_t(captures[p].size())) + " refreshes seen, " + num(kRefreshes) + " expected");
    env.check(gain >= 15.0, name + ": ACLR improved by " + fixed(gain, 1) + " dB, target 15");
    env.check(misses == 0, name + ": " + num(misses) + " deadline misses");
    env.check(fixed_fit.inside, name + ": best NMSE fit centred at lag " + num(fixed_fit.lag) + ", at the end of the range 0 .. " +
                                    num(kNmseMaxLag));
    std::string line = name + ": ACLR " + fixed(aclr_before[p], 1) + " -> " + fixed(aclr_after, 1) + " dB (" +
                       fixed(gain, 1) + " dB, target 15), NMSE " + fixed(nmse_before[p], 1) + " -> " +
                       fixed(nmse_fixed, 1) + " dB (lag " + num(fixed_fit.lag) + ") after " + num(int64_t(captures[p].size())) + " refreshes, " +
                       num(faults) + " faults, ENG_DELAY 0x" + [&] {
                         char text[16];
                         std::snprintf(text, sizeof(text), "%05X", env.rd(HLD_ENG_DELAY(p)));
                         return std::string(text);
                       }();
#if HLD_TB_LIN_DOUBLE
    DoubleResult reference = double_loop(p, point, l.set, u_before[p], index_before[p], captures[p], gain_ref[p] / 32768.0);
    if (env.check(reference.ok, name + ": double-precision loop failed: " + reference.error)) {
      env.check(nmse_fixed <= reference.nmse + 1.0, name + ": fixed-point NMSE " + fixed(nmse_fixed, 2) +
                                                        " dB, double-precision " + fixed(reference.nmse, 2) + " dB, limit +1 dB");
      line += ", double-precision NMSE " + fixed(reference.nmse, 1) + " dB (lag " + num(reference.nmse_lag) + "), ACLR " +
              fixed(reference.aclr, 1) + " dB";
    }
#else
    env.fail("the double-precision engine model is not built into this testbench");
#endif
    env.note(line);
  }

  for (int p = 0; p < kPaths; p++) env.tx[p].enabled = false;
  env.run(400);
}

void test_eng_linearization(HldEnv& env) { linearization(env, kMild, kSet24); }
void test_eng_linearization_hard(HldEnv& env) { linearization(env, kHard, kSet24); }
void test_eng_linearization_32(HldEnv& env) { linearization(env, kMild, kSet32); }
void test_eng_linearization_32_hard(HldEnv& env) { linearization(env, kHard, kSet32); }

// ============================================================================
// Held delay
// ============================================================================
struct DelayRead {
  int slot = 0;
  uint32_t value = 0;
  uint32_t delay() const { return value & HLD_ENG_DELAY_VALUE_MASK; }
  bool held() const { return (value & HLD_ENG_DELAY_HELD) != 0; }
};

// Path 0 in MONITOR captures in every even slot. ENG_DELAY is read in the
// middle of each odd slot, where it holds its final value.
DelayRead read_delay(Lin& l, int slot) {
  run_to(l, slot, l.slot_len / 2);
  DelayRead r;
  r.slot = slot;
  r.value = l.env.rd(HLD_ENG_DELAY(0));
  return r;
}

std::string delay_text(const DelayRead& r) {
  char text[64];
  std::snprintf(text, sizeof(text), "slot %d: DH %u (%.3f samples) HELD %d", r.slot, r.delay(), r.delay() / 32.0, r.held());
  return text;
}

void test_eng_delay_hold(HldEnv& env) {
  if (!engine_ready(env)) return;
  Lin l(env);
  l.set = make_set({{0, 0, 0, 0}});
  l.slot_len = hld_work_slot(1);
  l.period = 2;
  l.mode[0] = HLD_MODE_MONITOR;
  l.mode[1] = l.mode[2] = l.mode[3] = HLD_MODE_OFF;
  start(l);

  // Acquisition, then the hold over four more captures
  DelayRead first = read_delay(l, 1);
  env.check(first.held(), "HELD not set after the first capture, " + delay_text(first));
  for (int slot = 3; slot <= 9; slot += 2) {
    DelayRead r = read_delay(l, slot);
    env.check(r.value == first.value, "held delay moved without a step: " + delay_text(r) + ", first " + delay_text(first));
  }
  env.note("acquired " + delay_text(first));

  // Loop delay longer by half a sample: the peak stays in the window
  env.obs.delay_step[0] = 0.5;
  env.obs.set_pa(0, true);
  for (int slot = 11; slot <= 15; slot += 2) {
    DelayRead r = read_delay(l, slot);
    env.check(r.value == first.value, "held delay moved after a step of half a sample: " + delay_text(r));
  }

  // Four samples more: the peak leaves the window and the delay is acquired again
  env.obs.set_cable_delay(env.obs.cable_delay + 2);
  DelayRead moved = read_delay(l, 17);
  int step = int(moved.delay()) - int(first.delay());
  env.check(moved.held() && step >= 4 * 32 && step <= 5 * 32,
            "delay not acquired again after a step of 4.5 samples: " + delay_text(moved) + ", step " + num(step));
  for (int slot = 19; slot <= 21; slot += 2) {
    DelayRead r = read_delay(l, slot);
    env.check(r.value == moved.value, "new held delay moved: " + delay_text(r) + ", acquired " + delay_text(moved));
  }
  env.note("after 4.5 samples more " + delay_text(moved) + ", step " + num(step) + "/32");

  // QUARANTINE_CLEAR clears HELD and keeps DH, the next capture acquires again
  env.wr_ok(HLD_QUARANTINE_CLEAR(0), 1);
  env.run(4);
  uint32_t cleared = env.rd(HLD_ENG_DELAY(0));
  env.check(cleared == moved.delay(), "ENG_DELAY after QUARANTINE_CLEAR reads " + num(cleared) + ", DH without HELD expected");
  DelayRead again = read_delay(l, 23);
  env.check(again.held() && std::abs(int(again.delay()) - int(moved.delay())) <= 4,
            "no acquisition after QUARANTINE_CLEAR: " + delay_text(again));

  // A change of the effective mode clears HELD and keeps DH
  env.wr_ok(HLD_MODE(0), HLD_MODE_OFF);
  DelayRead off = read_delay(l, 25);
  env.check(!off.held() && off.delay() == again.delay(), "MODE OFF must clear HELD only: " + delay_text(off));
  env.wr_ok(HLD_MODE(0), HLD_MODE_MONITOR);
  DelayRead back = read_delay(l, 29);
  env.check(back.held(), "no acquisition after the return to MONITOR: " + delay_text(back));

  // Engine reset clears both
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.run(4);
  uint32_t reset = env.rd(HLD_ENG_DELAY(0));
  env.check(reset == 0, "ENG_DELAY reads " + num(reset) + " in the engine reset, 0 expected");
  env.wr_ok(HLD_CTRL, 0);

  uint32_t faults = env.rd(HLD_FAULT_COUNT(0));
  env.check(faults == 0, "path 0: " + num(faults) + " faults");
  env.tx[0].enabled = false;
  env.run(400);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_lin_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_linearization",         test_eng_linearization,         true, false, {1}, 4500000},
      {"eng_linearization_hard",    test_eng_linearization_hard,    true, false, {1}, 4500000},
      {"eng_linearization_32",      test_eng_linearization_32,      true, false, {1}, 6000000},
      {"eng_linearization_32_hard", test_eng_linearization_32_hard, true, false, {1}, 6000000},
      {"eng_delay_hold",            test_eng_delay_hold,            true, false, {1}, 1200000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
