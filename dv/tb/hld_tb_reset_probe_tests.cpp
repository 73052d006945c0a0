// ============================================================================
// hld_tb_reset_probe_tests.cpp : random engine resets against both windows
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_bench.h"
#include "hld_tb_slot.h"
#include "hld_tb_solve_watch.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kWords = 2 * kHldEngMaxBasis;
const int kTerms = 8;
const int kBins = 64;
const int64_t kLutMin = -131072;
const int64_t kLutMax = 131071;
const uint32_t kSlotMin = 64;

// The store of a solved vector can run on into a reset for up to 130
// clocks (section 3.1), so the windows are read from this clock on.
const int64_t kSettle = 300;

// slot 0 after a checked reset, which holds the window reads
const uint32_t kAfterSlot = 6000;

// solve slot of the measurements and the least solve slot of a refresh
const uint32_t kMeasureSolve = 8000;

// clock of each slot in which the length of the next one is written
const int64_t kLengthClock = 8;

const int kRounds = 48;
const int kRefreshRounds = 3;

std::string num(int64_t v) { return std::to_string(v); }

// vector entry as read back, sign-extended from 24 bits
uint32_t as_read(int32_t value) { return uint32_t(int32_t(uint32_t(value) << 8) >> 8); }

// word 2j holds the real part of entry j, word 2j + 1 its imaginary part,
// each as read back
using Words = std::vector<uint32_t>;

// the first count words, for messages
std::string words_text(const Words& words, int count) {
  std::string text;
  for (int k = 0; k < count && k < int(words.size()); k++) text += " " + hld_hex(words[size_t(k)]);
  return text;
}

bool same_prefix(const Words& a, const Words& b, int count) {
  return int(a.size()) >= count && int(b.size()) >= count && std::equal(a.begin(), a.begin() + count, b.begin());
}

// ============================================================================
// Rounds
// ============================================================================
enum Kind { kGood, kFault, kRefresh };

// where the reset of a round begins
enum Target {
  kBefore,        // a slot up to the dispatch slot of the starting vector
  kCopy,          // first clocks of its solve slot
  kLoadEnd,       // around its measured load end or fault
  kSolveSlot,     // anywhere else in its solve slot
  kAfter,         // a later slot of the round
  kSecondSolve,   // solve slot of the second copy of a faulting vector
  kCapture,       // capture slot of the refresh
  kRefreshSolve,  // solve slot of the refresh
  kRefreshEnd,    // around the measured end of the refresh
  kJudge,         // slot that judges the candidate
  kJudgeEnd,      // around the alignment end of that slot
  kTargets
};

const char* kTargetNames[kTargets] = {"before",     "copy",        "load end",     "solve slot",
                                      "after",      "second solve", "capture",     "refresh solve",
                                      "refresh end", "judge",        "judge end"};

const char* kKindNames[] = {"good", "faulting", "refresh"};

struct Round {
  int index = 0;
  int kind = kGood;
  int target = kBefore;
  uint32_t phase = 0;
  uint32_t period = 3;
  Words vector;
  std::vector<uint32_t> length;
  int reset_slot = 0;
  // slot clock of the first reset clock, -1 while it waits for the capture end
  int64_t reset_clock = 0;
  int64_t judge_offset = 0;
  // 0 back to back, 1 short, 2 with the window reads inside
  int hold_kind = 0;
  int64_t hold = 0;
  int solve_slot() const { return int(phase) + 1; }
};

// what the windows showed after the resets of one kind of target
struct Tally {
  int rounds = 0;
  int kept = 0;
  int moved = 0;
  int solve_only = 0;
  int good_only = 0;
};

struct EndRange {
  int64_t first = -1;
  int64_t last = -1;
  void add(int64_t a, int64_t b) {
    first = first < 0 ? a : std::min(first, a);
    last = std::max(last, b);
  }
  void narrow(int64_t a, int64_t b) {
    first = first < 0 ? a : std::max(first, a);
    last = last < 0 ? b : std::min(last, b);
  }
  bool known() const { return first >= 0 && last >= first; }
  std::string text() const { return num(first) + " .. " + num(last); }
};

class ResetProbe {
 public:
  explicit ResetProbe(HldEnv& env) : env_(env), rng_(env.seed * 2246822519u + 3) {}
  void run();

 private:
  // engine reset and slots
  int64_t begin_reset(int64_t aim);
  void end_reset(uint32_t first_length, int64_t at = 0);
  int64_t slot_start(int slot) const { return starts_[size_t(slot)]; }
  void plan_epoch(const std::vector<uint32_t>& length);
  void plan_write(int64_t at, uint32_t addr, uint32_t data, int slot = -1);
  void post_due(int64_t ahead);
  void advance(int64_t clock);
  void check_lengths();

  // vectors and the store
  std::vector<int> out_of_range(const Words& v) const;
  Words good_vector();
  Words mild_vector();
  Words fault_vector();
  Words fresh(int kind);
  void write_store(int path, const Words& v);

  // measurements on path 0
  void measure();
  HldSolveWatch measure_start(const Words& v, bool good, int64_t shift, bool refresh, HldSolveWatch* solve);

  // random rounds
  Round plan_round();
  void choose_target(Round* r);
  void round(int index);
  void poll(int slot, int64_t stop, std::vector<HldSampled>* samples);
  int64_t judge_clock(const Round& r);
  void check_round(const Round& r, int64_t reset_first, const std::map<int, std::vector<HldSampled>>& polls);
  void check_outcome_clock(const std::string& where, const std::vector<HldSampled>& samples, int slot, int outcome,
                           const EndRange& range);

  // window reads
  Words read_window(uint32_t base, int count, bool own = false);
  Words model_window(uint32_t base, int count, bool old) const;

  HldEnv& env_;
  HldRng rng_;
  int basis_ = 1;
  uint32_t term_cfg_ = 0;
  int path_ = 0;
  int fault_entry_ = 0;
  int fault_part_ = 0;
  bool fault_negative_ = false;
  std::vector<int> fault_set_;
  uint32_t work_slot_ = 0;

  // clocks measured from outside, in slot clocks
  EndRange load_, fault_, after_load_, after_fault_;
  int64_t refresh_offset_ = 0;
  int64_t load_busy_last_ = -1;

  // epoch since the last engine reset, with the writes planned in it
  struct Planned {
    int64_t at;
    uint32_t addr;
    uint32_t data;
    int slot;
  };
  std::vector<int64_t> starts_;
  std::vector<uint32_t> length_;
  std::vector<Planned> planned_;
  std::vector<std::pair<int, HldAxiOpPtr>> length_ops_;
  bool in_reset_ = false;
  int64_t reset_first_ = -1;
  int64_t release_at_ = 0;

  // windows and store as the rounds left them
  Words store_[kPaths];
  Words solve_old_;
  Words good_old_;

  // The model leaves a window open between two vectors after a reset among
  // the possible outcome clocks, and forgets the newer one at the next such
  // reset. While the design shows a vector other than the model's, the
  // probe checks that window alone, against the vector the design showed.
  bool solve_behind_ = false;
  bool good_behind_ = false;
  int solve_own_ = 0;
  int good_own_ = 0;
  // good rounds reset near the load end that kept both windows and that moved both
  int load_end_kept_ = 0;
  int load_end_moved_ = 0;

  // last conversion that got far ended in a fault, a guess at the load end
  bool after_fault_seen_ = false;

  int refresh_rounds_ = 0;
  int outside_ = 0;
  std::map<int, Tally> tally_;
  std::vector<std::string> rounds_log_;
};

// ----------------------------------------------------------------------------
// Engine reset and slots
// ----------------------------------------------------------------------------
// The reset begins in clock aim, or as soon as the write is performed when
// aim is 0. Returns its first clock.
int64_t ResetProbe::begin_reset(int64_t aim) {
  auto write = aim > 0 ? env_.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET, aim - 2, true)
                       : env_.post_write(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env_.wait(write);
  in_reset_ = true;
  reset_first_ = write->perform + 1;
  planned_.clear();
  return reset_first_;
}

// Slot 0 takes first_length, written while the reset is held
void ResetProbe::end_reset(uint32_t first_length, int64_t at) {
  env_.wr_ok(HLD_ENG_SLOT_LEN, first_length);
  auto release = env_.post_write(HLD_CTRL, 0, at, at > 0);
  env_.wait(release);
  in_reset_ = false;
  starts_.assign(1, release->perform + 1);
  length_.assign(1, first_length);
  length_ops_.clear();
}

// Slot lengths of the epoch, each written in clock kLengthClock of the slot
// before. The reset that ends the epoch comes before any later slot.
void ResetProbe::plan_epoch(const std::vector<uint32_t>& length) {
  length_ = length;
  for (size_t k = 1; k < length_.size(); k++) starts_.push_back(starts_.back() + std::max(kSlotMin, length_[k - 1]));
  for (int k = 0; k + 1 < int(length_.size()); k++)
    plan_write(slot_start(k) + kLengthClock, HLD_ENG_SLOT_LEN, length_[size_t(k) + 1], k);
}

void ResetProbe::plan_write(int64_t at, uint32_t addr, uint32_t data, int slot) {
  Planned w{at, addr, data, slot};
  auto later = [](const Planned& a, const Planned& b) { return a.at < b.at; };
  planned_.insert(std::upper_bound(planned_.begin(), planned_.end(), w, later), w);
}

// The write channel serves writes in the order they are posted, so each
// planned write is posted a few clocks ahead of its clock, in clock order.
void ResetProbe::post_due(int64_t ahead) {
  while (!planned_.empty() && planned_.front().at <= env_.now() + ahead) {
    const Planned& w = planned_.front();
    auto op = env_.post_write(w.addr, w.data, w.at, true);
    if (w.slot >= 0) length_ops_.push_back({w.slot, op});
    planned_.erase(planned_.begin());
  }
}

void ResetProbe::advance(int64_t clock) {
  while (env_.now() < clock) {
    post_due(8);
    int64_t next = clock;
    if (!planned_.empty()) next = std::min(next, std::max(env_.now() + 1, planned_.front().at - 8));
    env_.run(next - env_.now());
  }
  post_due(8);
}

// every length performed in the slot before the one it sets
void ResetProbe::check_lengths() {
  for (auto& entry : length_ops_) {
    const int k = entry.first;
    const HldAxiOp& op = *entry.second;
    const bool inside = op.perform >= slot_start(k) && (k + 1 >= int(starts_.size()) || op.perform < slot_start(k + 1));
    env_.check(op.state == HldAxiOp::DONE && inside,
               "ENG_SLOT_LEN for slot " + num(k + 1) + " performed in clock " + num(op.perform) + ", outside slot " + num(k));
  }
}

// ----------------------------------------------------------------------------
// Vectors
// ----------------------------------------------------------------------------
// LUT entries of the conversion of a starting vector (section 6.5, Hf = 63)
// outside the signed 18-bit range, by the model's arithmetic, each as
// 128 * term + 2 * bin + part
std::vector<int> ResetProbe::out_of_range(const Words& v) const {
  HldEngCoef coef[kHldEngMaxBasis];
  HldEngBasis basis;
  basis.count = basis_;
  for (int j = 0; j < kHldEngMaxBasis; j++) {
    coef[j].re = int32_t(v[size_t(2 * j)]);
    coef[j].im = int32_t(v[size_t(2 * j + 1)]);
    basis.power[j] = j < basis_ ? j : 0;
  }
  uint32_t cfg[kTerms] = {term_cfg_};
  basis.sig_delay[0] = int((term_cfg_ >> 1) & 3);
  basis.env_delay[0] = int((term_cfg_ >> 3) & 3);
  HldEngTables tables;
  hld_eng_convert(coef, basis, cfg, 63, &tables);
  std::vector<int> list;
  for (int t = 0; t < kTerms; t++)
    for (int i = 0; i < kBins; i++) {
      if (tables.lut_re[t][i] < kLutMin || tables.lut_re[t][i] > kLutMax) list.push_back(128 * t + 2 * i);
      if (tables.lut_im[t][i] < kLutMin || tables.lut_im[t][i] > kLutMax) list.push_back(128 * t + 2 * i + 1);
    }
  return list;
}

// Entries from ENG_NUM_BASIS on are never converted and take any word
Words ResetProbe::good_vector() {
  Words v(kWords);
  for (int k = 2 * basis_; k < kWords; k++) v[size_t(k)] = as_read(int32_t(rng_.u32()));
  int bound = 1 << rng_.range(8, 20);
  for (;;) {
    for (int k = 0; k < 2 * basis_; k++) v[size_t(k)] = as_read(rng_.range(-bound, bound));
    if (out_of_range(v).empty()) return v;
    bound = std::max(64, bound / 2);
  }
}

// Close to the recommended starting vector of section 6.9, so that the
// capture of a refresh sees a signal
Words ResetProbe::mild_vector() {
  for (;;) {
    Words v(kWords);
    for (int k = 2 * basis_; k < kWords; k++) v[size_t(k)] = as_read(int32_t(rng_.u32()));
    for (int k = 0; k < 2 * basis_; k++) v[size_t(k)] = as_read(rng_.range(-2000, 2000));
    v[0] = as_read(65536 + rng_.range(-3000, 3000));
    if (out_of_range(v).empty()) return v;
  }
}

// The entry of the fault, its part and its sign are those of the measured
// fault, and the other entries are small, so every faulting vector leaves
// the range in the same LUT entries and faults in the measured clock.
Words ResetProbe::fault_vector() {
  for (;;) {
    Words v(kWords);
    for (int k = 2 * basis_; k < kWords; k++) v[size_t(k)] = as_read(int32_t(rng_.u32()));
    for (int k = 0; k < 2 * basis_; k++) v[size_t(k)] = as_read(rng_.range(-40, 40));
    const int32_t r63 = hld_eng_r(63, fault_entry_);
    const int64_t least = ((kLutMax + 1) * 32768 + r63 - 1) / r63;
    int64_t magnitude = least + 200 + rng_.range(0, 400);
    v[size_t(2 * fault_entry_ + fault_part_)] = as_read(int32_t(fault_negative_ ? -magnitude : magnitude));
    std::vector<int> set = out_of_range(v);
    if (fault_set_.empty() && !set.empty()) fault_set_ = set;
    if (set == fault_set_) return v;
  }
}

// A new vector that differs from the vectors the windows and the store hold
// in its converted entries
Words ResetProbe::fresh(int kind) {
  const bool good = kind != kFault;
  for (;;) {
    Words v = kind == kFault ? fault_vector() : kind == kRefresh || rng_.chance(0.3) ? mild_vector() : good_vector();
    // at times some entries are kept from the store
    if (kind != kRefresh && rng_.chance(0.3) && !store_[path_].empty())
      for (int j = 0; j < kHldEngMaxBasis; j++)
        if (rng_.chance(0.5)) {
          v[size_t(2 * j)] = store_[path_][size_t(2 * j)];
          v[size_t(2 * j + 1)] = store_[path_][size_t(2 * j + 1)];
        }
    if (out_of_range(v).empty() != good) continue;
    if (!good && out_of_range(v) != fault_set_) continue;
    const int n = 2 * basis_;
    if (same_prefix(v, solve_old_, n) || same_prefix(v, good_old_, n) || same_prefix(v, store_[path_], n)) continue;
    return v;
  }
}

// The words that change and a few others, in random order. Only a path
// outside ADAPT or in an engine reset takes them.
void ResetProbe::write_store(int path, const Words& v) {
  Words& store = store_[path];
  std::vector<int> words;
  for (int k = 0; k < kWords; k++)
    if (store.empty() || store[size_t(k)] != v[size_t(k)] || rng_.chance(0.1)) words.push_back(k);
  for (size_t k = words.size(); k > 1; k--) std::swap(words[k - 1], words[size_t(rng_.range(0, int(k) - 1))]);
  for (int k : words) env_.wr_ok(HLD_COEF_STORE(path, k / 2) + 4u * uint32_t(k & 1), v[size_t(k)] & 0xFFFFFFu);
  store = v;
}

// ----------------------------------------------------------------------------
// Window reads
// ----------------------------------------------------------------------------
// Read through the harness, which compares each word with the model, or
// with own set checked by the probe alone
Words ResetProbe::read_window(uint32_t base, int count, bool own) {
  Words words;
  for (int k = 0; k < count; k++) {
    auto op = env_.post_read(base + 4u * uint32_t(k));
    op->own_check = own;
    env_.wait(op);
    env_.check(op->resp == HLD_RESP_OKAY, "read of " + hld_hex(op->addr) + " answered " + num(op->resp));
    words.push_back(as_read(int32_t(op->rdata)));
  }
  return words;
}

// the model's window, or its words from before an open change
Words ResetProbe::model_window(uint32_t base, int count, bool old) const {
  Words words;
  for (int k = 0; k < count; k++) {
    HldEngineRead r = env_.engine_ref()->reg_read(base + 4u * uint32_t(k));
    words.push_back(as_read(int32_t(old && r.have_old ? r.old : r.data)));
  }
  return words;
}

// ============================================================================
// Measurements
// ============================================================================
// Path 0 converts v in slot 1 of a fresh epoch, polled from clock shift, and
// with refresh goes on to capture in slot 4 and solve in slot 5. Slots
// without work are short.
HldSolveWatch ResetProbe::measure_start(const Words& v, bool good, int64_t shift, bool refresh,
                                        HldSolveWatch* solve) {
  begin_reset(0);
  write_store(0, v);
  env_.wr_ok(HLD_JOB_PHASE(0), 0);
  env_.wr_ok(HLD_JOB_PERIOD(0), 4);
  env_.wr_ok(HLD_MODE(0), HLD_MODE_ADAPT);
  end_reset(200);
  std::vector<uint32_t> length = {200, kMeasureSolve, 200, 200};
  if (refresh) length.insert(length.end(), {work_slot_, kMeasureSolve, 200});
  plan_epoch(length);
  // nothing else is written, so the lengths are queued at once
  post_due(int64_t(1) << 40);

  hld_run_until(env_, slot_start(1) + shift);
  HldSolveWatch w = good ? hld_watch_solve(env_, slot_start(1), slot_start(2) - 200, true)
                         : hld_watch_outcome(env_, slot_start(1), slot_start(2) - 200, kHldOutConversion);
  if (refresh) {
    hld_run_until(env_, slot_start(5));
    *solve = hld_watch_solve(env_, slot_start(5), slot_start(6) - 200, false);
  }
  hld_run_until(env_, starts_.back() + 100);
  check_lengths();
  return w;
}

// The load end and the conversion fault of a starting vector depend on the
// job before, so both are measured after a load and after a fault, each
// load end twice with the polls shifted, which narrows it. The model gets
// the union of all and the solve clocks that a refresh adds.
void ResetProbe::measure() {
  struct Step {
    bool good;
    int64_t shift;
    const char* name;
  };
  const std::vector<Step> steps = {{true, 0, "first load"},       {true, 0, "load after a load"},
                                   {true, 3, "load after a load"}, {false, 0, "fault after a load"},
                                   {false, 0, "fault after a fault"}, {true, 0, "load after a fault"},
                                   {false, 0, "fault after a load"}, {true, 3, "load after a fault"}};
  std::string text;
  HldSolveWatch refresh, last_load;
  bool after_load = false;
  for (size_t k = 0; k < steps.size(); k++) {
    const Step& step = steps[k];
    const bool with_refresh = k + 1 == steps.size();
    Words v = !step.good ? fault_vector() : with_refresh ? mild_vector() : good_vector();
    HldSolveWatch w = measure_start(v, step.good, step.shift, with_refresh, &refresh);
    text += std::string(" ") + step.name + " " + num(hld_event_first(w)) + " .. " + num(w.status_new) + ";";
    const bool history = k > 0 && after_load;
    after_load = step.good;
    if (!env_.check(w.status_new >= 0, std::string("measurement, ") + step.name + ": no outcome seen")) continue;
    if (!step.good) {
      fault_.add(hld_event_first(w), w.status_new);
      continue;
    }
    load_.add(hld_event_first(w), w.status_new);
    last_load = w;
    if (k == 0) continue;
    EndRange& range = history ? after_load_ : after_fault_;
    range.narrow(hld_event_first(w), w.status_new);
  }
  env_.note("measured on path 0, outcome in slot clocks:" + text);
  env_.note("refresh in slot 5: " + hld_watch_text(refresh));
  env_.check(refresh.busy_last >= 0 && last_load.busy_last >= 0, "no solve of the refresh or of the starting vector seen");
  refresh_offset_ = refresh.busy_last - last_load.busy_last;
  load_busy_last_ = last_load.busy_last;
  env_.note("load end " + load_.text() + " (after a load " + after_load_.text() + ", after a fault " +
            after_fault_.text() + "), conversion fault " + fault_.text() + ", refresh adds " + num(refresh_offset_));
  env_.check(load_.known() && fault_.known() && after_load_.known() && after_fault_.known() &&
                 load_.last + 200 < int64_t(kMeasureSolve) && refresh.busy_last + 200 < int64_t(kMeasureSolve),
             "measured clocks missing, disjoint or too close to the end of the measurement solve slot");
  if (HldEngineRef* model = env_.engine_ref())
    model->set_solve_end_clocks(load_.first, load_.last, fault_.first, fault_.last, refresh_offset_);
}

// ============================================================================
// Random rounds
// ============================================================================
Round ResetProbe::plan_round() {
  Round r;
  r.kind = rng_.chance(0.4) ? kFault : kGood;
  if (r.kind == kGood && refresh_rounds_ < kRefreshRounds && rng_.chance(0.2)) {
    r.kind = kRefresh;
    refresh_rounds_++;
  }
  r.phase = uint32_t(rng_.range(0, 2));
  r.period = uint32_t(rng_.range(3, 4));
  r.vector = fresh(r.kind);

  // idle slots short, solve slots past the measured outcome
  const uint32_t solve = uint32_t(std::max(load_.last, fault_.last)) + uint32_t(rng_.range(200, 3000));
  const int p = int(r.phase), t = int(r.period);
  const int last = r.kind == kGood ? p + t - 1 : r.kind == kFault ? p + t + 1 : p + 2 * t;
  for (int k = 0; k <= last; k++) {
    uint32_t len = uint32_t(rng_.chance(0.2) ? rng_.range(0, 63) : rng_.range(64, 2500));
    if (k == p + 1 || (r.kind == kFault && k == p + t + 1)) len = solve;
    if (r.kind == kRefresh && (k == p + t || k == p + 2 * t)) len = work_slot_ + uint32_t(rng_.range(0, 2000));
    if (r.kind == kRefresh && k == p + t + 1)
      len = std::max(kMeasureSolve, uint32_t(load_busy_last_ + refresh_offset_ + rng_.range(500, 3000)));
    r.length.push_back(len);
  }
  choose_target(&r);

  int pick = rng_.range(0, 99);
  r.hold_kind = pick < 30 ? 0 : pick < 60 ? 1 : 2;
  r.hold = r.hold_kind == 1 ? rng_.range(20, 400) : rng_.range(0, 3000);
  return r;
}

void ResetProbe::choose_target(Round* r) {
  const int p = int(r->phase), t = int(r->period);
  auto len = [&](int k) { return int64_t(std::max(kSlotMin, r->length[size_t(k)])); };
  auto anywhere = [&](int first, int last) {
    r->reset_slot = rng_.range(first, last);
    r->reset_clock = rng_.range(0, int(len(r->reset_slot)) - 1);
  };
  // The model cannot place a reset against a conversion fault, so none
  // begins after the first clock in which the fault may lie and up to its last.
  auto clear_of_fault = [&](int64_t clock) {
    if (clock <= fault_.first || clock > fault_.last) return clock;
    return rng_.chance(0.5) ? fault_.first : fault_.last + 1;
  };
  // The load end depends on the job before, so the measured range of the
  // job the rounds before suggest is aimed at, mostly, at times with a few
  // clocks either side.
  auto near_end = [&](int64_t offset) {
    const bool fault_side = rng_.chance(0.8) ? after_fault_seen_ : !after_fault_seen_;
    const EndRange& range = fault_side ? after_fault_ : after_load_;
    const int spread = rng_.chance(0.25) ? 3 : 0;
    return rng_.range(int(range.first + offset) - spread, int(range.last + offset) + spread);
  };

  int pick = rng_.range(0, 99);
  if (r->kind == kGood) {
    r->target = pick < 55 ? kLoadEnd : pick < 70 ? kSolveSlot : pick < 78 ? kCopy : pick < 86 ? kBefore : kAfter;
  } else if (r->kind == kFault) {
    r->target = pick < 35 ? kLoadEnd : pick < 55 ? kSolveSlot : pick < 65 ? kCopy : pick < 75 ? kBefore
                : pick < 85 ? kAfter : kSecondSolve;
  } else {
    r->target = pick < 15 ? kLoadEnd : pick < 25 ? kCapture : pick < 35 ? kRefreshSolve : pick < 50 ? kRefreshEnd
                : pick < 60 ? kAfter : pick < 75 ? kJudge : kJudgeEnd;
  }

  r->reset_slot = p + 1;
  switch (r->target) {
    case kBefore: anywhere(0, p); break;
    case kCopy: r->reset_clock = rng_.range(1, 2 * basis_ + 80); break;
    case kLoadEnd:
      r->reset_clock = r->kind == kFault ? (rng_.chance(0.5) ? fault_.first - rng_.range(0, 12)
                                                              : fault_.last + 1 + rng_.range(0, 12))
                                         : near_end(0);
      break;
    case kSolveSlot: r->reset_clock = rng_.range(0, int(len(p + 1)) - 1); break;
    case kAfter: anywhere(p + 2, r->kind == kRefresh ? p + t - 1 : r->kind == kFault ? p + t : p + t - 1); break;
    case kSecondSolve:
      r->reset_slot = p + t + 1;
      r->reset_clock = rng_.chance(0.5) ? rng_.range(0, int(len(p + t + 1)) - 1)
                                        : (rng_.chance(0.5) ? fault_.first - rng_.range(0, 12)
                                                            : fault_.last + 1 + rng_.range(0, 12));
      break;
    case kCapture: anywhere(p + t, p + t); break;
    case kRefreshSolve: anywhere(p + t + 1, p + t + 1); break;
    case kRefreshEnd:
      r->reset_slot = p + t + 1;
      r->reset_clock = near_end(refresh_offset_);
      break;
    case kJudge: anywhere(p + 2 * t, p + 2 * t); break;
    case kJudgeEnd:
      r->reset_slot = p + 2 * t;
      r->reset_clock = -1;
      r->judge_offset = rng_.range(-3, 3);
      break;
  }
  const bool start_solve = r->reset_slot == p + 1 || (r->kind == kFault && r->reset_slot == p + t + 1);
  if (r->kind == kFault && start_solve) r->reset_clock = clear_of_fault(r->reset_clock);
  // slot 0 begins with the release, so its reset leaves room for the write
  const int64_t least = r->reset_slot == 0 ? 16 : 0;
  if (r->reset_clock >= 0) r->reset_clock = std::max(least, std::min(r->reset_clock, len(r->reset_slot) - 1));
  r->length.resize(size_t(r->reset_slot) + 1);
}

// JOB_STATUS of the round's path read back to back in one slot, up to clock
// stop. An engine reset may cut the slot, and the model publishes the
// outcome at the slot end, so the samples are checked here and not by the
// harness.
void ResetProbe::poll(int slot, int64_t stop, std::vector<HldSampled>* samples) {
  if (stop <= slot_start(slot)) return;
  advance(slot_start(slot));
  while (env_.now() < stop) {
    post_due(8);
    auto op = env_.post_read(HLD_JOB_STATUS(path_), 0, true);
    op->own_check = true;
    env_.wait(op);
    samples->push_back({op->ar_hs + 1, op->rdata});
  }
}

// Section 6.3: the alignment outcome, and with it the judgement of the
// candidate (section 6.6), falls in clock e + 13,628 of a capture that ends
// in clock e. The capture end is taken from the model once it is known.
int64_t ResetProbe::judge_clock(const Round& r) {
  const int slot = r.reset_slot;
  const int64_t limit = slot_start(slot) + int64_t(length_[size_t(slot)]) - 200;
  int64_t end_slot = -1, end_clock = -1;
  while (env_.now() < limit) {
    advance(env_.now() + 50);
    if (env_.engine_ref()->capture_end(&end_slot, &end_clock) && end_slot == slot) break;
  }
  if (end_slot != slot) return -1;
  return end_clock + HldEngineModel::kAlignEnd + r.judge_offset;
}

void ResetProbe::round(int index) {
  Round r = plan_round();
  r.index = index;
  const int p = int(r.phase), t = int(r.period);
  const std::string tag = "round " + num(index) + ": ";

  // in the engine reset that ended the round before
  write_store(path_, r.vector);
  env_.wr_ok(HLD_JOB_PHASE(path_), r.phase);
  env_.wr_ok(HLD_JOB_PERIOD(path_), r.period);
  env_.wr_ok(HLD_JOB_DEADLINE(path_), r.period);
  env_.wr_ok(HLD_MODE(path_), HLD_MODE_ADAPT);
  end_reset(r.length[0], std::max(env_.now(), release_at_));
  plan_epoch(r.length);

  // a store write refused in ADAPT (section 6.8), judged by the harness
  const int quiet = p + 2;
  if (r.kind != kFault && r.reset_slot > quiet && rng_.chance(0.3)) {
    const int word = rng_.range(0, kWords - 1);
    plan_write(slot_start(quiet) + 40, HLD_COEF_STORE(path_, word / 2) + 4u * uint32_t(word & 1), rng_.u32() & 0xFFFFFFu);
  }

  // JOB_STATUS through the solve slots of the starting vector
  std::map<int, std::vector<HldSampled>> polls;
  auto aim = [&]() { return slot_start(r.reset_slot) + r.reset_clock; };
  std::vector<int> solves = {p + 1};
  if (r.kind == kFault) solves.push_back(p + t + 1);
  for (int slot : solves) {
    if (slot > r.reset_slot) break;
    const bool last = slot == r.reset_slot;
    if (last && r.reset_clock < 0) break;
    poll(slot, last ? aim() - 10 : slot_start(slot + 1) - 10, &polls[slot]);
  }
  if (r.reset_clock < 0) {
    advance(slot_start(r.reset_slot));
    const int64_t clock = judge_clock(r);
    const int64_t len = std::max<int64_t>(kSlotMin, length_.back());
    r.reset_clock = clock;
    if (!env_.check(clock >= 0 && clock + 20 < len, tag + "no capture end seen in the judging slot")) r.reset_clock = len / 2;
  }

  // the reset, with no write in flight before it
  const int64_t first = aim();
  advance(first - 12);
  for (auto& entry : length_ops_) env_.wait(entry.second);
  const int64_t reset_first = begin_reset(first);
  env_.check(reset_first == first, tag + "reset began " + num(reset_first - first) + " clocks from its aim");
  check_lengths();

  if (r.hold_kind != 2) end_reset(kAfterSlot, r.hold_kind == 1 ? reset_first + r.hold - 1 : 0);
  hld_run_until(env_, reset_first + kSettle);
  check_round(r, reset_first, polls);
  release_at_ = reset_first + r.hold;
  if (!in_reset_) {
    env_.check(env_.now() < starts_[0] + int64_t(kAfterSlot) - 200, tag + "window reads ran past slot 0 after the reset");
    begin_reset(0);
    release_at_ = 0;
  }
}

// Section 3.1: the reset abandons a load or conversion in flight in its
// first clock and returns JOB_STATUS to its reset value. Section 5.7: a
// starting vector moves the solve window when its conversion ends and the
// last good window when its load ends without a fault, never before the
// conversion. So after the reset each window shows a whole vector that it
// held legitimately, and the last good window moves in a round only where
// the solve window moves too.
void ResetProbe::check_round(const Round& r, int64_t reset_first, const std::map<int, std::vector<HldSampled>>& polls) {
  const int p = int(r.phase);
  const int n = 2 * basis_;
  const std::string held = r.hold_kind == 0 ? "briefly" : r.hold_kind == 1 ? num(r.hold) + " clocks" : "through the reads";
  const std::string where = "round " + num(r.index) + ", " + kKindNames[r.kind] + ", reset at " + kTargetNames[r.target] +
                            " in slot " + num(r.reset_slot) + " clock " + num(r.reset_clock) + " held " + held + ": ";

  // JOB_STATUS of every path at its reset value
  for (int q = 0; q < kPaths; q++) {
    uint32_t status = env_.rd(HLD_JOB_STATUS(q));
    env_.check(status == 0, where + "JOB_STATUS of path " + num(q) + " reads " + hld_hex(status));
  }

  Words solve = read_window(HLD_SOLVE_WINDOW(0), n, solve_behind_);
  Words good = read_window(HLD_GOOD_WINDOW(path_, 0), kWords, good_behind_);
  solve_own_ += solve_behind_;
  good_own_ += good_behind_;

  // A refresh adds the vector it solved, and a judgement that vector, so
  // the model's windows join the vectors of a refresh round.
  std::vector<std::pair<std::string, Words>> solve_from = {{"old", solve_old_}, {"new", r.vector}};
  std::vector<std::pair<std::string, Words>> good_from = {{"old", good_old_}};
  if (r.kind != kFault) good_from.push_back({"new", r.vector});
  if (r.kind == kRefresh) {
    for (bool old : {false, true}) {
      solve_from.push_back({"solved", model_window(HLD_SOLVE_WINDOW(0), n, old)});
      good_from.push_back({"judged", model_window(HLD_GOOD_WINDOW(path_, 0), kWords, old)});
    }
  }
  auto find = [](const Words& seen, const std::vector<std::pair<std::string, Words>>& from, int count) {
    for (size_t k = 0; k < from.size(); k++)
      if (same_prefix(seen, from[k].second, count)) return int(k);
    return -1;
  };
  const int solve_is = find(solve, solve_from, n), good_is = find(good, good_from, kWords);
  env_.check(solve_is >= 0, where + "solve window" + words_text(solve, n) + " is not one whole vector it held, old" +
                                words_text(solve_old_, n) + ", new" + words_text(r.vector, n));
  env_.check(good_is >= 0, where + "last good window is not one whole vector it held" +
                               (same_prefix(good, solve, n) ? " but that of the solve window" : "") + ", words 0 to 3" +
                               words_text(good, 4) + ", old" + words_text(good_old_, 4) + ", new" +
                               words_text(r.vector, 4));

  const bool solve_moved = !same_prefix(solve, solve_old_, n);
  const bool good_moved = good != good_old_;
  const std::string solve_name = solve_is < 0 ? "neither" : solve_from[size_t(solve_is)].first;
  const std::string good_name = good_is < 0 ? "neither" : good_from[size_t(good_is)].first;
  env_.check(!good_moved || solve_moved,
             where + "last good window moved to the " + good_name + " vector while the solve window kept the old vector");

  // nothing of the round's solve slots is done before them
  if (r.reset_slot < r.solve_slot() || (r.reset_slot == r.solve_slot() && r.reset_clock == 0))
    env_.check(!solve_moved && !good_moved, where + "a window moved before the solve slot of the starting vector");

  // an outcome seen before the reset stays (section 5.7)
  int seen = -1;
  for (auto& entry : polls)
    for (const HldSampled& s : entry.second)
      if (s.clock < reset_first && (s.value & 0xF) != 0 && seen < 0) seen = int(s.value & 0xF);
  // a refresh moves the solve window in its solve slot and a judgement the
  // last good window in the slot after
  const bool before_refresh = r.kind != kRefresh || r.reset_slot <= p + int(r.period);
  const bool before_judge = r.kind != kRefresh || r.reset_slot < p + 2 * int(r.period);
  if (seen == kHldOutCommitted) {
    if (before_judge)
      env_.check(r.kind != kFault && good == r.vector,
                 where + "committed before the reset, but the last good window is not the new vector");
    if (before_refresh)
      env_.check(same_prefix(solve, r.vector, n),
                 where + "committed before the reset, but the solve window is not the new vector");
  }
  if (seen == kHldOutConversion)
    env_.check(r.kind == kFault && same_prefix(solve, r.vector, n),
               where + "conversion fault before the reset, but the solve window is not the new vector");
  if (r.kind == kFault) env_.check(!good_moved, where + "a faulting starting vector moved the last good window");
  const int outcome = r.kind == kFault ? kHldOutConversion : kHldOutCommitted;
  for (auto& entry : polls) {
    for (const HldSampled& s : entry.second) {
      const int value = int(s.value & 0xF);
      env_.check(value == 0 || value == outcome, where + "JOB_STATUS " + hld_hex(s.value) + " polled in slot " +
                                                     num(entry.first));
    }
    check_outcome_clock(where, entry.second, entry.first, outcome, r.kind == kFault ? fault_ : load_);
  }

  std::string polled;
  for (auto& entry : polls) {
    int64_t at = -1;
    for (const HldSampled& s : entry.second)
      if ((s.value & 0xF) != 0 && at < 0) at = s.clock - slot_start(entry.first);
    if (at >= 0) polled += ", outcome polled at slot " + num(entry.first) + " clock " + num(at);
  }
  rounds_log_.push_back(where + "solve window " + solve_name + ", last good window " + good_name + polled);

  if (r.target == kLoadEnd && r.kind != kFault) (solve_moved ? load_end_moved_ : load_end_kept_) += 1;

  Tally& tally = tally_[r.target];
  tally.rounds++;
  if (!solve_moved && !good_moved) tally.kept++;
  else if (solve_moved && good_moved) tally.moved++;
  else if (solve_moved) tally.solve_only++;
  else tally.good_only++;

  const bool converted = r.reset_slot > r.solve_slot() || r.reset_clock > 2 * basis_ + 80;
  if (r.kind == kFault && solve_moved) after_fault_seen_ = true;
  else if (r.kind != kFault && converted) after_fault_seen_ = false;

  solve_old_ = solve;
  solve_old_.resize(kWords);
  good_old_ = good;
  solve_behind_ = !same_prefix(solve, model_window(HLD_SOLVE_WINDOW(0), n, false), n);
  good_behind_ = good != model_window(HLD_GOOD_WINDOW(path_, 0), kWords, false);
}

// The outcome polled in a solve slot must lie in the clocks that the model
// was given, or the model places the resets of the run by wrong clocks.
void ResetProbe::check_outcome_clock(const std::string& where, const std::vector<HldSampled>& samples, int slot,
                                     int outcome, const EndRange& range) {
  int64_t before = -1;
  for (const HldSampled& s : samples) {
    const int64_t clock = s.clock - slot_start(slot);
    if (int(s.value & 0xF) != outcome) {
      before = clock;
      continue;
    }
    if (before >= 0 && (clock < range.first || before - 2 > range.last)) {
      outside_++;
      env_.check(false, where + "outcome " + num(outcome) + " in slot clocks " + num(before - 2) + " .. " + num(clock) +
                            " of slot " + num(slot) + ", outside the measured " + range.text());
    }
    return;
  }
}

// ============================================================================
// Run
// ============================================================================
void ResetProbe::run() {
  hld_drive_multitone(env_, 997);
  for (int q = 0; q < kPaths; q++) env_.mark_unhealthy(q);
  basis_ = rng_.range(1, 4);
  term_cfg_ = uint32_t(rng_.range(0, 3)) << 1 | uint32_t(rng_.range(0, 3)) << 3;
  path_ = rng_.range(0, kPaths - 1);
  // power 0 faults in every bin, a higher power in bin 63 alone
  fault_entry_ = basis_ > 1 && rng_.chance(0.5) ? rng_.range(1, basis_ - 1) : 0;
  fault_part_ = rng_.range(0, 1);
  fault_negative_ = rng_.chance(0.5);
  work_slot_ = hld_work_slot(basis_);

  // configuration, every path OFF. A limit of 0 never quarantines.
  begin_reset(0);
  env_.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(basis_));
  for (int j = 0; j < basis_; j++) env_.wr_ok(HLD_ENG_BASIS(j), uint32_t(j) << 3);
  env_.wr_ok(HLD_ENG_TERM_CFG(0), term_cfg_);
  env_.wr_ok(HLD_ENG_FAULT_LIMIT, 0);
  for (int q = 0; q < kPaths; q++) {
    env_.wr_ok(HLD_GAIN_REF(q), 0);
    env_.wr_ok(HLD_MODE(q), HLD_MODE_OFF);
  }
  end_reset(200);

  measure();
  if (env_.failed()) return;

  // path 0 leaves ADAPT, the probe path starts from the windows as they are
  begin_reset(0);
  env_.wr_ok(HLD_MODE(0), HLD_MODE_OFF);
  solve_old_ = read_window(HLD_SOLVE_WINDOW(0), 2 * basis_);
  solve_old_.resize(kWords);
  good_old_ = read_window(HLD_GOOD_WINDOW(path_, 0), kWords);
  if (path_ != 0) env_.check(std::all_of(good_old_.begin(), good_old_.end(), [](uint32_t w) { return w == 0; }),
                             "last good window of path " + num(path_) + " not 0 before its first load");

  for (int k = 0; k < kRounds; k++) {
    round(k);
    if (env_.failed()) break;
  }

  env_.wr_ok(HLD_MODE(path_), HLD_MODE_OFF);
  end_reset(200);
  env_.run(2000);

  env_.note("basis " + num(basis_) + ", term configuration " + hld_hex(term_cfg_) + ", path " + num(path_) +
            ", faults at entry " + num(fault_entry_) + (fault_part_ ? " im" : " re") + (fault_negative_ ? " low" : " high") +
            ", " + num(int64_t(fault_set_.size())) + " LUT entries out of range");
  for (auto& entry : tally_) {
    const Tally& t = entry.second;
    env_.note(std::string(kTargetNames[entry.first]) + ": " + num(t.rounds) + " resets, " + num(t.kept) +
              " kept both windows, " + num(t.moved) + " moved both, " + num(t.solve_only) + " moved the solve window only, " +
              num(t.good_only) + " moved the last good window only");
  }
  env_.note("the model could not follow the solve window in " + num(solve_own_) + " and the last good window in " +
            num(good_own_) + " of " + num(int64_t(rounds_log_.size())) + " rounds, which the probe checked alone");
  for (const std::string& line : rounds_log_) env_.note(line);
  env_.check(env_.failed() || (load_end_kept_ > 0 && load_end_moved_ > 0),
             "no good round reset near the load end on both sides of it (" + num(load_end_kept_) + " before, " +
                 num(load_end_moved_) + " after)");
  env_.check(outside_ == 0, num(outside_) + " outcomes outside the measured clocks");
  for (int q = 0; q < kPaths; q++) env_.tx[q].enabled = false;
  env_.run(400);
}

// Each round writes a new starting vector of one path in an engine reset,
// good or faulting, lets the path convert it and at times refresh it, and
// ends with another engine reset at a random clock and of a random length.
// Path 0 first measures the clocks that the specification leaves open.
void test_eng_reset_window_random(HldEnv& env) {
  if (!hld_bench_ready(env)) return;
  ResetProbe probe(env);
  probe.run();
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_reset_probe_tests(std::vector<HldTestInfo>* list) {
  list->push_back({"eng_reset_window_random", test_eng_reset_window_random, true, false, {1, 2, 3, 4, 5}, 1000000});
}
