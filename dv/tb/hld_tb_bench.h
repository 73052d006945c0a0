// ============================================================================
// hld_tb_bench.h : shared setup of the engine test benches
// ============================================================================
#ifndef HLD_TB_BENCH_H
#define HLD_TB_BENCH_H

#include <cmath>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_env.h"
#include "hld_tb_obs.h"

// engine and PA models built in, each one missing a failure
inline bool hld_bench_ready(HldEnv& env) {
  bool ok = true;
  if (!env.engine_model()) ok = env.check(false, "the engine model is not built into this testbench");
  if (!env.obs.available()) ok = env.check(false, "the PA model is not built into this testbench") && ok;
  return ok;
}

inline void hld_run_until(HldEnv& env, int64_t clock) {
  if (clock > env.now()) env.run(clock - env.now());
}

// Multitone traffic on every path with the DAC always ready, path p reading
// the record from sample p * stride, so captures and the DAC compare run
inline void hld_drive_multitone(HldEnv& env, size_t stride) {
  auto record =
      std::make_shared<std::vector<HldIq>>(hld_tb_multitone(env.seed * 7919 + 1, 8192, 368.64e6, 36e6, 8000.0));
  env.obs.setup(true, 120.0);
  for (int p = 0; p < 4; p++) {
    auto next = std::make_shared<size_t>(size_t(p) * stride);
    env.tx[p].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
    env.tx[p].enabled = true;
    env.tx[p].gap = 0.0;
    env.dac[p].ready = 1.0;
    env.dac[p].stalled = false;
  }
}

// ============================================================================
// Late capture bench
// ============================================================================
// Engine tests that end a capture of path 0 at a chosen clock near the slot
// end, with traffic on that path alone and a linear PA
namespace hld_late {

const int kPaths = 4;
const int kPath = 0;
const double kFsIn = 368.64e6;
const int kRecordLen = 8192;

inline std::string num(int64_t v) { return std::to_string(v); }

// ============================================================================
// Clocks of the specification
// ============================================================================
// Capture windows and checks (section 6.2)
const int64_t kBeats = 2048;
const int64_t kSegmentBeats = 256;
const int64_t kObsOffset = 64;
const int64_t kSettle = 16;

// Clocks of the job after its capture end (sections 6.2 and 6.3), kept with the model
const int64_t kCheckLatency = HldEngineModel::kCheckLatency;
const int64_t kDrainEnd = HldEngineModel::kDrainEndClock;
const int64_t kAlignEnd = HldEngineModel::kAlignEnd;
inline int64_t accumulate_clocks(int n) { return HldEngineModel::accumulate_clocks(n); }

// Status fields may follow their event by up to 3 clocks (section 5.1)
const int64_t kStatusLag = 3;

// A capture that ends in clock e of a slot whose last clock is last ends its
// job in step 1 when its checks report by clock 0 of the next slot
inline bool drains(int64_t e, int64_t last) { return e + kCheckLatency > last + 1; }

// Last capture end that still gives an outcome, with or without the
// accumulation
inline int64_t last_outcome_end(int64_t last, bool accumulates, int n) {
  return last - kAlignEnd - (accumulates ? accumulate_clocks(n) : 0);
}

// ============================================================================
// Bench
// ============================================================================
enum LateKind { kGap, kFeedback, kSaturation, kNoSignal };

inline const char* kind_name(int kind) {
  static const char* const names[] = {"capture gap", "feedback loss", "saturation", "no signal"};
  return names[kind];
}

inline int kind_outcome(int kind) {
  static const int outcomes[] = {kHldOutCaptureGap, kHldOutFeedback, kHldOutSaturation, kHldOutNoSignal};
  return outcomes[kind];
}

inline bool kind_fault(int kind) { return kind != kNoSignal; }

// Stimulus of one capture, in absolute clocks. Observed ranges are port
// clocks, the receiver runs cable_delay clocks ahead of the port.
struct Stimulus {
  int64_t blind_from = -1, blind_until = -1;
  int64_t lost = -1;
  int64_t stall = -1;
  int64_t hot_from = -1, hot_until = -1;
  int64_t quiet_from = -1, quiet_until = -1;
};

struct IndexStamp {
  uint32_t value = 0;
  int64_t clock = 0;
};

struct Bench {
  HldEnv& env;
  uint32_t slot_len = 0;
  int64_t slot0 = 0;
  std::shared_ptr<double> level = std::make_shared<double>(1.0);
  std::shared_ptr<Stimulus> stimulus = std::make_shared<Stimulus>();
  IndexStamp stamp;

  explicit Bench(HldEnv& e) : env(e) {}
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * slot_len; }
  int64_t last() const { return int64_t(slot_len) - 1; }
};

struct Setup {
  uint32_t slot_len = 0;
  uint32_t mode = HLD_MODE_MONITOR;
  uint32_t period = 1;
  uint32_t deadline = 4;
  uint32_t fault_limit = 4;
  uint32_t gain_ref = 0;
  int num_basis = 1;
};

// traffic on path 0 only, a linear PA and the stimulus hook
inline void bench_start(Bench& b) {
  HldEnv& env = b.env;
  auto record = std::make_shared<std::vector<HldIq>>(hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, 8000.0));
  auto next = std::make_shared<size_t>(0);
  auto level = b.level;
  env.obs.setup(false);
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = p == kPath;
    env.dac[p].ready = 1.0;
    env.dac[p].stalled = false;
  }
  env.tx[kPath].gap = 0.0;
  env.tx[kPath].source = [record, next, level]() {
    const HldIq& s = (*record)[(*next)++ % record->size()];
    return HldIq{int32_t(std::lround(s.i * *level)), int32_t(std::lround(s.q * *level))};
  };
  env.mark_unhealthy(kPath);
  // real beats fill the path before the first capture
  env.run(400);

  // The DAC ready and the input level are drawn before the hook in each
  // clock, so the hook sets them for the next clock
  auto stimulus = b.stimulus;
  HldEnv* ep = &env;
  env.obs.on_clock = [stimulus, level, ep](int64_t now, uint32_t, int64_t) {
    const Stimulus& s = *stimulus;
    int64_t port = now + ep->obs.cable_delay;
    bool blind = port >= s.blind_from && port < s.blind_until;
    ep->obs.valid = blind || port == s.lost ? 0.0 : 1.0;
    ep->obs.overdrive[kPath] = port >= s.hot_from && port < s.hot_until ? 4.0 : 1.0;
    ep->dac[kPath].stalled = now + 1 == s.stall;
    *level = now + 1 >= s.quiet_from && now + 1 < s.quiet_until ? 0.0 : 1.0;
  };
}

// sample index of path 0 at a known clock, valid while the path advances in every clock
inline void stamp_index(Bench& b) {
  auto op = b.env.post_read(HLD_SAMPLE_INDEX(kPath));
  b.env.wait(op);
  b.stamp = IndexStamp{op->rdata, op->ar_hs + 1};
}

inline uint32_t index_at(const Bench& b, int64_t clock) {
  return b.stamp.value + uint32_t(clock - b.stamp.clock) - HLD_DPD_INDEX_OFFSET;
}

inline int64_t clock_of(const Bench& b, uint32_t index) {
  return b.stamp.clock + int64_t(int32_t(index + HLD_DPD_INDEX_OFFSET - b.stamp.value));
}

// configuration in the engine reset, counters and flags cleared, slot 0 after it
inline void bench_reset(Bench& b, const Setup& s) {
  HldEnv& env = b.env;

  // Observed beats reach the port cable_delay clocks after the hook sees
  // them, so the first capture waits for its stimulus from here
  *b.stimulus = Stimulus();
  b.stimulus->blind_from = env.now();
  b.stimulus->blind_until = INT64_MAX;
  auto hold = env.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wait(hold);
  b.slot_len = s.slot_len;
  env.wr_ok(HLD_ENG_SLOT_LEN, s.slot_len);
  env.wr_ok(HLD_ENG_SETTLE, uint32_t(kSettle));
  env.wr_ok(HLD_ENG_OBS_OFFSET, uint32_t(kObsOffset));
  env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(s.num_basis));
  // term j / 4 at power j % 4, terms past 0 delayed so that the powers stay apart
  for (int j = 0; j < s.num_basis; j++) env.wr_ok(HLD_ENG_BASIS(j), uint32_t(j % 4) << 3 | uint32_t(j / 4));
  env.wr_ok(HLD_ENG_TERM_CFG(0), 0);
  for (int t = 1; t < (s.num_basis + 3) / 4; t++) env.wr_ok(HLD_ENG_TERM_CFG(t), uint32_t(t & 3) << 1 | uint32_t(t & 3) << 3);
  env.wr_ok(HLD_ENG_FAULT_LIMIT, s.fault_limit);
  for (int p = 0; p < kPaths; p++) env.wr_ok(HLD_MODE(p), p == kPath ? s.mode : HLD_MODE_OFF);
  env.wr_ok(HLD_JOB_PERIOD(kPath), s.period);
  env.wr_ok(HLD_JOB_DEADLINE(kPath), s.deadline);
  env.wr_ok(HLD_JOB_PHASE(kPath), 0);
  env.wr_ok(HLD_GAIN_REF(kPath), s.gain_ref);
  for (int j = 0; j < s.num_basis; j++) {
    env.wr_ok(HLD_COEF_STORE(kPath, j), j == 0 ? 65536 : 0);
    env.wr_ok(HLD_COEF_STORE(kPath, j) + 4, 0);
  }
  env.wr_ok(HLD_BOUNDARY_OFFSET(kPath), 0);
  env.wr_ok(HLD_BOUNDARY_PERIOD(kPath), 1);
  for (uint32_t addr : {HLD_FAULT_COUNT(kPath), HLD_MISS_COUNT(kPath), HLD_COMPLETE_COUNT(kPath)}) env.wr_ok(addr, 0);
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  stamp_index(b);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  b.slot0 = release->perform + 1;
}

// Only path 0 captures, so obs_path_sel never leaves it, and the slot
// count runs from the last engine reset
inline void check_engine_end(Bench& b) {
  HldEnv& env = b.env;
  int moved = 0;
  for (const auto& sw : env.obs.switches) moved += sw.second != uint32_t(kPath);
  env.check(moved == 0, num(moved) + " changes of obs_path_sel away from path 0");
  int64_t slot = (env.now() - b.slot0) / int64_t(b.slot_len);
  int64_t read = env.rd(HLD_ENG_SLOT_INDEX);
  env.check(read == slot || read == slot - 1, "ENG_SLOT_INDEX reads " + num(read) + ", slot " + num(slot) + " expected");
}

inline void run_to(Bench& b, int slot, int64_t clock) {
  int64_t target = b.slot_start(slot) + clock;
  if (target > b.env.now()) b.env.run(target - b.env.now());
}

// read sampled in the given clock of a slot, compared by the scoreboard
inline uint32_t read_at(Bench& b, uint32_t addr, int slot, int64_t clock) {
  HldEnv& env = b.env;
  int64_t sample = b.slot_start(slot) + clock;
  if (sample - 1 > env.now() + 1) env.run(sample - 2 - env.now());
  auto op = env.post_read(addr, sample - 1, true);
  env.wait(op);
  env.check(op->ar_hs + 1 == sample, "read of " + hld_hex(addr) + " sampled " + num(op->ar_hs + 1 - sample) +
                                         " clocks from its aim");
  return op->rdata;
}

// Observed beats withheld from clock 0 of the slot, so that the first
// transmit clock of the capture is slot clock a
inline void place_start(Bench& b, Stimulus* s, int slot, int64_t a) {
  bool waiting = b.stimulus->blind_until == INT64_MAX;
  s->blind_from = waiting ? b.stimulus->blind_from : b.slot_start(slot);
  s->blind_until = b.slot_start(slot) + a - kSettle;
}

// Stimulus that ends the capture of the slot by the kind in slot clock e.
// Returns the slot clock of the first transmit clock.
inline int64_t place_late(Bench& b, Stimulus* s, int slot, int kind, int64_t e) {
  int64_t base = b.slot_start(slot);
  int64_t a = 0;
  switch (kind) {
    case kGap:
      // a DAC beat refused in clock e - 1 fills the output slice, so the path does not advance in clock e
      a = e - 1000;
      s->stall = base + e - 1;
      break;
    case kFeedback:
      a = e - kObsOffset - 1000;
      s->lost = base + e;
      break;
    case kSaturation:
      // the first observed segment ends the capture
      a = e - kObsOffset - (kSegmentBeats - 1);
      s->hot_from = base;
      s->hot_until = b.slot_start(slot + 1);
      break;
    default:
      // the first transmit segment ends the capture, zero traffic reaches the actuator 103 advances later
      a = e - (kSegmentBeats - 1);
      s->quiet_from = base + e - 700;
      s->quiet_until = base + e - 60;
      break;
  }
  place_start(b, s, slot, a);
  return a;
}

// the model ended the capture of the slot in the intended clock
inline bool check_end(Bench& b, const std::string& tag, int slot, int64_t e) {
  int64_t model_slot = -1, model_clock = -1;
  HldEngineRef* model = b.env.engine_ref();
  bool known = model && model->capture_end(&model_slot, &model_clock);
  return b.env.check(known && model_slot == slot && model_clock == e,
                     tag + "the model ends the capture in slot " + num(model_slot) + " clock " + num(model_clock) +
                         ", slot " + num(slot) + " clock " + num(e) + " intended");
}

inline std::string status_text(uint32_t status) {
  return "outcome " + num(status & 0xF) + ", quarantine " + num((status >> 4) & 1) + ", consecutive " +
         num((status >> 8) & 0xFF);
}

// JOB_FAULT and QUARANTINE of path 0 raised in the clock of the job end, read
// two clocks before it and once the lag allowed has passed
inline void check_flags(Bench& b, const std::string& tag, bool fault, bool quarantine, int slot, int64_t clock) {
  uint32_t before = read_at(b, HLD_IRQ_RAW, slot, clock - 2);
  uint32_t after = read_at(b, HLD_IRQ_RAW, slot, clock + kStatusLag + 1);
  struct Flag {
    const char* name;
    uint32_t bit;
    bool raised;
  };
  for (const Flag& f : {Flag{"JOB_FAULT", HLD_IRQ_JOB_FAULT(kPath), fault}, Flag{"QUARANTINE", HLD_IRQ_QUARANTINE(kPath), quarantine}}) {
    bool was = (before & f.bit) != 0, is = (after & f.bit) != 0;
    if (!f.raised) {
      b.env.check(!is, tag + f.name + " raised, none expected");
      continue;
    }
    b.env.check(!was && is, tag + f.name + (was ? " already set in clock " + num(clock - 2) :
                                                  " not set in clock " + num(clock + kStatusLag + 1)) +
                                " of slot " + num(slot) + ", raised in clock " + num(clock) + " expected");
  }
}

// slot of an ADAPT job at n basis functions, its accumulation included
inline uint32_t adapt_slot(int n) {
  int64_t capture = kSettle + kObsOffset + kBeats + 100;
  return uint32_t((capture + kAlignEnd + accumulate_clocks(n) + 999) / 1000 * 1000);
}

}  // namespace hld_late

#endif
